Maintenance engine (``axl_maint_engine``)
=========================================

One engine for the cache (``rtl/maint``). It takes clean, invalidate and clean-and-invalidate
commands from the register block (a four-command queue) and from partition control (the
scratchpad split), walks each command's scope into per-bank maintenance operations, issues one
operation a cycle to every bank in parallel, beside live traffic, and reports completion. The
port list and the link formats are those of the Interfaces chapter (Maintenance engine,
partition control and scrubber; Prefetcher, maintenance, scrubber links of a bank). What a
bank does with an operation is in the Bank pipeline chapter (Maintenance operations), with the
share of a bank's eviction entries: the write-backs of a command and the misses beside it take
the last free entry in turns, so neither stops the other.

========================== ===================================================================
module                     function
========================== ===================================================================
``axl_maint_engine``       command queue, split command, command sequencing, completion,
                           status
``axl_maint_engine_walk``  the walk of the running command into per-bank operations, the
                           per-bank operation registers
========================== ===================================================================

Semantics
---------

The architecture's maintenance semantics, made precise for the tests:

* **Clean.** Every write whose response (B) was sent before the command was queued, to a line of
  the scope, is in memory when the command completes (ordering rule 6).
* **Invalidate.** At completion no line of the scope is valid, unless an access (read or write)
  performed after the command was queued brought it back; dirty data of the scope is discarded.
  A read performed after the command was queued may return the discarded data or memory's data.
  A write to a line of the scope performed after the command was queued and before the command
  completes races with the invalidation: it is kept if it reaches the bank after the
  operation that acts on its line, and discarded with the line if it reaches it before (the
  bank cannot tell when a dirty line was last written). Software that needs the writes kept
  cleans first (CLEAN_INV) or does not write the scope while an invalidation runs.
* **Clean and invalidate.** Both: the dirty data is first written to memory.
* Scratchpad ways are outside every scope. Live traffic continues; an access to a line of the
  scope while the command runs is served normally.

Command queue
-------------

An ``axl_fifo`` of four ``axl_mnt_cmd_t`` entries. ``mnt_cmd_ready_o`` is high while it is not
full (the register block answers a MAINT_CMD push while it is low with PSLVERR and queues
nothing). The running register command stays at the head until it completes; then it is
popped. ``mnt_status_o.queued`` is the number of entries, the running one included.

Split commands
--------------

``split_cmd`` from partition control is started ahead of the queue at the next command
boundary: when the engine is idle and ``split_cmd_valid_i`` is high it takes the split command
(``split_cmd_ready_o`` high in that cycle), even if the queue holds commands. Its completion
pulses ``split_done_o`` and does not touch ``done_cnt``, ``done`` or ``wb_err`` of the status.
Partition control sends one split command at a time and waits for its ``split_done``.

Power walks
-----------

The way power controller (Way power gating chapter) sends walks of one way through its own
port, ``pwr_cmd_valid_i``/``pwr_cmd_i``/``pwr_cmd_ready_o`` and ``pwr_done_o``, with the same
rules as the split port: valid held with a stable command until ready, one walk at a time, a
completion pulse (a register). The engine takes a power walk at a command boundary when no
split command is waiting, ahead of the register queue. Its scope is ``WAY``, its kind CLEAN_INV
(before a way is powered off) or INVAL (after it is powered on again), its partition 0. Its
completion pulses ``pwr_done_o`` and, like a split command's, does not touch ``done_cnt``,
``done`` or ``wb_err``; ``run_scope`` reads ``WAY`` (5) while it runs.

Command sequence
----------------

``IDLE`` -> ``SETUP`` (one cycle: the range's first and last lines, their tags and bank
bits, the tag bounds of the set walk, the choice between a line walk and a set walk) ->
``WALK`` (operations issued, per bank) -> ``DRAIN`` (every accepted operation acknowledged by
``mnt_done``) -> ``WBWAIT`` (every eviction tracker entry valid at the end of the walk freed)
-> ``IDLE``, with the completion pulse.

Walk per scope
--------------

=============== ================================================================================
scope           operations
=============== ================================================================================
``RANGE``       ``F`` = ``start_pa >> 6``, ``L`` = ``end_pa >> 6``; nothing when ``L < F``. If
                ``L - F`` is below ``sets_per_bank`` (fewer lines than sets): a **line walk**,
                one ``BY_LINE`` operation per line from ``F`` to ``L``, each to the bank that the
                shared hash (``axl_bank_hash``, the request crossbar's) gives; one line a cycle,
                waiting while that bank's operation register is full. Otherwise a **set walk**:
                one ``BY_TAGS`` operation per (bank, set), every bank in parallel
``SET_WAY``     one ``BY_WAY`` operation to bank ``bank``, set ``set``, way ``way``
``PART``        one ``BY_PART`` operation per (bank, set)
``ALL``         one ``BY_SET`` operation per (bank, set)
``TOP_WAYS``    one ``BY_WAY`` operation per (bank, way, set) for ways ``way`` to ``ways - 1``,
                every set of a way before the next way, so that consecutive operations of a
                bank are in different sets and none waits for the tag write of the one before;
                with ``zero`` from the command (partition control only)
``WAY``         one ``BY_WAY`` operation per (bank, set) for way ``way`` only, every bank in
                parallel, without ``zero`` (way power control only)
=============== ================================================================================

Reserved scope encodings complete at once with nothing walked. Every operation carries the
command's partition in ``part`` (MAINT_CMD.PART; 0 for a split command): the scope of a
``BY_PART`` operation, and for every operation the partition (``AWUSER``) of the write-backs it
causes.

Tag range of a set walk. With ``b`` bank bits and ``s`` set bits a line address is
``LA = {tag, set, bb}`` with ``bb = bank XOR h({tag, set})`` (architecture, Address map). The
lines of bank ``n``, set ``x`` within ``[F, L]`` are those whose tag is within:

* lower bound: ``F.tag`` if ``x > F.set``; ``F.tag + 1`` if ``x < F.set``; for ``x = F.set``,
  ``F.tag`` if ``n XOR h(F)`` is at least ``F.bb``, else ``F.tag + 1`` (``h(F)`` is the hash of
  ``F``'s own upper bits, the same for every bank);
* upper bound: ``L.tag`` if ``x < L.set``; ``L.tag - 1`` if ``x > L.set``; for ``x = L.set``,
  ``L.tag`` if ``n XOR h(L)`` is at most ``L.bb``, else ``L.tag - 1``.

A bound that would leave the tag range (``F.tag + 1`` above the largest tag, ``L.tag - 1``
below zero) makes the set's range empty (``tag_lo`` all ones, ``tag_hi`` zero). The engine
computes ``F.tag + 1``, ``L.tag - 1``, ``h(F)`` and ``h(L)`` once, in ``SETUP``; per operation it
only selects among them with set and bank compares.

Why the bank compares tags: a set walk must find, in one tag access, which ways of a set hold a
line of the range. Putting the two 34-bit line addresses in the operation would make every way
rebuild its line address through the hash and compare it twice in S2; a tag range per set needs
two tag compares per way, beside the tag compare every access already has, and no hash. The
bank keeps one tag access a cycle, and the engine's per-set work is a few compares of set and
bank indices. The line walk serves short ranges, where walking every set would take longer than
walking the lines.

Per-bank issue
--------------

Each bank has an operation register (``mnt_valid_o``, ``mnt_op_o``), valid/ready: the payload
is held until the bank's ``mnt_ready_i`` (its S0 grant of the maintenance source). A register
that is empty or taken in this cycle is loaded with the bank's next operation, so each bank
takes one operation a cycle while it grants one. Set walks keep a set (and way) counter per
bank, so a bank busy with demand traffic does not hold the others back. The line walk has one
line counter and loads the register of the line's bank.

Completion
----------

Per bank a counter of accepted operations not yet acknowledged (``+1`` on
``mnt_valid_o && mnt_ready_i``, ``-1`` on ``mnt_done_i``). The walk is finished when every
operation has been generated and every register is empty. ``DRAIN`` waits until every counter
is zero; then the engine records the eviction tracker entries that are valid
(``wb_trk_valid_i``, minus entries freed in that cycle) and ``WBWAIT`` waits until each recorded
entry has pulsed ``wb_trk_free_i``. Every write-back of the command holds a tracker entry when its
``mnt_done`` pulses, and so does every write-back of a line evicted or written back before the
command was queued: at completion all of them have their B response, which is ordering rule 6
and the clean semantics above.

Error flag
----------

A write-back error event of any bank (``wb_err_i``) between the start and the completion of a
register command sets a sticky flag; at completion ``mnt_status_o.wb_err`` takes it, and the
next register command's start clears it. The flag covers every write-back answered with an
error in that time, including those of lines the command did not clean (the error log has the
line address).

Status
------

``mnt_status_o``: ``queued`` (queue entries), ``busy`` (a register or split command is running),
``run_kind`` and ``run_scope`` (of the running command, zero when idle), ``wb_err``,
``done_cnt`` (completed register commands, wrapping) and ``done``, a one-cycle pulse at the
completion of a register command (the register block sets IRQ_STATUS.MAINT from it). All are
registers.

Timing
------

Every output is a register. The per-bank next-operation logic is a few set and bank compares
and a multiplexer into the operation register, enabled by the bank's ready; the line walk's bank
is the hash of the line counter (a parity tree of 32 inputs per bank bit). The ``SETUP`` cycle
holds the only adders (34-bit line subtraction, 28-bit tag increment and decrement). No divide,
no search.

Figures (cycles): a command starts the cycle after it is at the queue head with the engine
idle; ``SETUP`` takes one cycle; a set walk of an idle bank takes about ``sets_per_bank``
cycles plus the bank's extra passes (one per additional way to clean or invalidate, see the
Bank pipeline chapter); completion follows the last ``mnt_done`` by two cycles plus the B
round trip of the last write-back.

Verification
------------

Top-level maintenance tests are written from this chapter and the registers chapter (Test
plan): ``maint_cmds`` (every kind and scope beside traffic, through the MAINT registers),
``maint_race`` (range cleans overlapping live writes), ``sp_split`` (the split commands).
``maint_smoke`` is the engine's bring-up test: the testbench drives the engine's command link
itself, one-cycle pushes while ``mnt_cmd_ready`` is high as the register block pushes; it writes
lines and checks, against the reference model and the DRAM image, a whole-cache clean, short
and long ranges with dirty lines just outside them, partition 0, set and way, the top ways with
zero, four queued commands with ready low, a clean beside random traffic and a whole-cache
invalidate before the read-back. The bank side has its own unit test (Bank pipeline chapter,
Maintenance operations).
