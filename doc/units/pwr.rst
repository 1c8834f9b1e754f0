Way power gating
================

Power management of the cache: way power gating with retention and idle clock gating of the
banks.

This chapter describes way-level power gating with retention (``axl_pwr_ctrl`` and its package
``axl_pwr_pkg`` in ``rtl/pwr``, the bank's access gate and wake path, the power walks of the
maintenance engine, the power inputs of the RAM wrappers) and the idle clock gating of the banks.
The registers are the group 0x400 to 0x4FF (``axl_regs_pwr``, Registers chapter); the SoC power
interface and its timing contract are in the Integration chapter, section "Power interface";
the top-level ports and the state encoding ``axl_way_pwr_e`` are fixed in the Interfaces
chapter, section "Next-release links: way power gating and bank sparing".

Power domains and states
------------------------

A way's power domain is its data RAMs in every bank; tag arrays, pseudo-LRU bits and all other
storage stay powered. Each way ``w`` (0 to ``ways - 1``) is in one of three states
(``axl_way_pwr_e``):

=========  ====  =============================================================================
state      code  meaning
=========  ====  =============================================================================
``ON``     0     powered; the way's data RAMs are accessed as in every earlier release
``RET``    1     retention: contents kept, no access; lines stay valid in the tags and keep
                 their dirty bits; the way takes no allocation
``OFF``    2     powered off: contents lost; the way holds no valid line and takes no allocation
=========  ====  =============================================================================

Software requests a state per way through WAY_PWR (field REQ of the way); a hardware sequence
reaches it. WAY_STATE gives the state reached last (STATE), WAY_BUSY whether a sequence runs or
waits to start (BUSY) and whether a wake request is pending (WAKE). A way is *settled* when its
STATE equals its REQ and BUSY is clear. Hardware changes REQ in two cases only: a wake (a
demand access found a line in a RET way) sets it to ON, and the idle timer sets it to RET.

Two per-way controls go from ``axl_pwr_ctrl`` to every bank, both registers:

* **Allocation off** (``alloc_off[w]``): the way is removed from every partition's allocation
  mask. The top level folds it into the configuration the banks read
  (``part_way_mask[p] & ~alloc_off`` for every partition ``p``), beside the scratchpad
  ``sp_alloc_off``, so no miss chooses the way as its victim; a partition whose ways are all off
  becomes non-allocating, as an empty mask always did. The bank registers its configuration, so
  a change reaches the S2 decision two cycles after the controller's edge; nothing is added to
  the S2 path.
* **Access gate** (``way_on[w]``): when low, no operation may access the way's data RAMs. The
  S2 decision reads it directly (a register of the controller): a demand access that hits a
  line of a gated way does not access it but replays (wake path, below).

``alloc_off[w]`` is high in every state but ``ON`` and during every sequence that leaves or
returns to ``ON``; ``way_on[w]`` is low from the moment a sequence closes the gate (table below)
until the way is ``ON`` again. The gate only stops new S2 decisions: operations decided before it
closed finish their accesses during the drain (below), and no access of any kind reaches the
way's RAMs while their retention or power-down input is high.

Sequences
---------

Each way has its own sequencer (one-hot state, ``axl_pwr_seq_e``). A sequence starts when REQ
differs from STATE and the way's sequencer is idle; a sequence in progress always runs to its
end state (it is never aborted, except the wake abort of a retention drain, below). From a
low-power state to the other one the way passes through ``ON`` (RET to OFF: exit to ON, then the
OFF entry; OFF to RET: exit and initialization to ON, then the RET entry). A new REQ written
while a sequence runs is taken at its end.

================  ======================================================  ==============
sequencer state   action                                                  next
================  ======================================================  ==============
``PS_ON``         gate open, allocation open, while REQ = ON;             ``PS_RDRAIN``
                  REQ = RET: allocation off in the next cycle, gate
                  closed one cycle later
                  REQ = OFF: allocation off in the next cycle             ``PS_OWALK``
``PS_RDRAIN``     settle count of 8 cycles, then wait until no bank       ``PS_RREQ``
                  reports the way busy
                  a wake request here aborts: gate and allocation         ``PS_ON``
                  open, REQ = ON, wake event
``PS_RREQ``       ``pwr_ret_req_o[w]`` high; wait for the                 ``PS_RET``
                  synchronized acknowledge high; STATE = RET in the
                  cycle after
``PS_RET``        request and acknowledge high; leaves on REQ != RET,     ``PS_REXIT``
                  or on a wake request (REQ = ON then)
``PS_REXIT``      ``pwr_ret_req_o[w]`` low; wait for the acknowledge      ``PS_ON``
                  low; then STATE = ON, gate and allocation open,
                  wake event
``PS_OWALK``      power walk CLEAN_INV of way ``w`` (maintenance          ``PS_ODRAIN``
                  engine, below); gate open, allocation off; wait for
                  its done
``PS_ODRAIN``     gate closed; settle count of 8 cycles, then wait        ``PS_OREQ``
                  until no bank reports the way busy
``PS_OREQ``       ``pwr_off_req_o[w]`` high; wait for the                 ``PS_OFF``
                  synchronized acknowledge high; STATE = OFF in the
                  cycle after
``PS_OFF``        request and acknowledge high; leaves on REQ != OFF      ``PS_OEXIT``
``PS_OEXIT``      ``pwr_off_req_o[w]`` low; wait for the acknowledge      ``PS_OINIT``
                  low
``PS_OINIT``      power walk INVAL of way ``w``: every tag entry of       ``PS_ON``
                  the way in every bank written invalid with valid
                  check bits; wait for its done; then STATE = ON,
                  gate and allocation open
================  ======================================================  ==============

The acknowledges are synchronized by two flops (``axl_sync``) before the sequencers see them,
so a state change follows the acknowledge edge at the port by two to three cycles. Sequencers
of different ways run in parallel; the power walks of the maintenance engine run one at a time.

ON to RET in detail. In the cycle after the sequence starts ``alloc_off[w]`` rises, and one
cycle later ``way_on[w]`` falls, so that both reach the S2 decision in the same cycle (the
allocation mask passes the bank's configuration register, the gate does not); no S2 decision
can choose the way as a victim after its gate has closed. On the way back the gate opens first
and the allocation mask one cycle later. Operations decided in S2 before the gate closed may
still access the way:
the S3 access of a hit, a write merge buffer entry of the way (drained into the data array
later), an atomic's result written into the merge buffer after S4, and the refill of a miss
that chose the way as victim before the allocation mask reached it (the configuration
register of the bank adds a cycle). The bank reports each of these as *busy* for the way
(``pwr_busy_o[w]``, a register):

* an operation in S3 that reads or writes the data array at the way (a merge buffer drain
  included),
* an operation in S4 or the atomic unit's S5 that will write a merge buffer word of the way,
* a valid write merge buffer entry whose location is in the way,
* an allocated MSHR (``allocate`` set) whose victim way is the way, until its FILL.

The settle count of 8 cycles covers the delay from the gate to a bank's busy register (an
allocation in S3 two cycles after the gate, seen in the MSHR file one cycle later and in the
busy register one more). After it, the sequencer waits until every bank's busy bit of the way is
low in the same cycle; no access can start later, so the retention request rises in the next
cycle. The wait is bounded: the refills complete, and merge buffer entries drain in idle S3
cycles or by the drain slots of a full buffer.

ON to OFF in detail. The allocation mask closes first and the gate stays open, so the way's
lines still hit while the power walk cleans them. The walk is the by-way walk of the scratchpad
split (Maintenance engine chapter, Walk per scope, scope ``WAY``): one ``BY_WAY`` CLEAN_INV
operation per (bank, set) of the way; each writes the line back if it is dirty (the write-back
carries partition 0 in ``AWUSER``, as split commands do), writes the tag entry invalid and drops
the merge buffer entry of the location; it waits for a refill into the way (a fill-pending way in
scope), as the split does. The walk completes under the maintenance completion rules: every
operation done and every write-back it caused (and every write-back older than it) answered by
its B. From then on every line the way held is in memory and no line can enter the way again.
The gate then closes, the drain wait runs as for RET (it finds nothing but operations that hit
just before the invalidation), and the power-off request rises.

OFF to ON in detail. The power-off request falls; after the acknowledge has fallen the data
RAMs are powered (their contents are unknown). The power walk INVAL (scope ``WAY``, no ``zero``)
writes every tag entry of the way in every bank invalid with valid check bits and drops its
merge buffer entries; it reads no data. The tags were invalidated before power-off and stayed
powered, so this walk is the guarantee against anything written there since (a tag error
correction, for instance); it costs ``sets_per_bank`` operations per bank at the maintenance
share of S0. Then the gate and allocation open and STATE reads ON.

The scratchpad window
---------------------

Ways of the scratchpad stay ON. The protected ways are the top ``max(sp_ways, sp_alloc_off)``
ways (the open window and the ways a running split change moves; Partition control chapter):

* a WAY_PWR write that asks a protected way for a state other than ON answers PSLVERR and
  changes nothing (no field of the write is taken);
* an SP_WAYS write of ``k`` answers PSLVERR and changes nothing when any of the top ``k`` ways is
  not settled ON (its REQ, in the value it takes at the end of the cycle of the access, is not
  ON, its STATE is not ON, or its BUSY is set);
* the idle timers do not act on protected ways, nor on any way while a split change runs or has
  been requested (``sp_req`` pulse, SP_STATUS.BUSY).

Since REQ is read as it will be after the cycle of the access, an idle timer that expires in
that cycle is seen by the SP_WAYS check, and from the next cycle on the timers are held by the
split request; so no way of a window can leave ON.

Wake path
---------

A demand access (read, write, atomic, exclusive; of a subordinate port or of the list
prefetcher's internal requester) whose S2 decision finds its line valid in a way whose gate is
closed does not access the data array: it replays, parked in the replay queue with the wait
kind ``AXL_WAIT_PWR``, and the bank raises its wake request for the way (``pwr_wake_req_o[w]``,
a register, the cycle after the decision). The check is the tag compare's hit vector ANDed with
``~way_on``, taken in the hit branch of the decision after every hazard and before the hit's own
actions; a prefetch that hits such a line is dropped as any prefetch hit is, and requests
nothing. The access keeps its place among the accesses of its line (order hazard), as every
replay does.

``axl_pwr_ctrl`` ORs the banks' wake requests per way and keeps a pending bit (WAY_BUSY.WAKE):

* way in ``PS_RET``: REQ becomes ON and the exit starts; at its end the wake event pulses;
* way in ``PS_RDRAIN``: the drain is abandoned (no request has gone out): REQ becomes ON, gate
  and allocation open in the next cycle, the wake event pulses;
* way in ``PS_RREQ``: the handshake completes (the request is never withdrawn before its
  acknowledge); the way reaches RET and leaves it at once as in ``PS_RET``;
* way in ``PS_REXIT``: nothing more; its end pulses the wake event;
* way in ``PS_ON`` with the gate open: the request raced the way's return to ON; the wake event
  pulses again, so that no parked access waits for an event that has passed;
* way in any OFF state: the way holds no valid line from the end of its walk, so no demand hit
  can find one; a wake request there is ignored and flagged by an assertion.

A wake caused by a request counts once in WAKE_COUNT, when REQ is set to ON by it. The wake
event (``pwr_wake``) is one pulse to every bank; it wakes every entry parked with
``AXL_WAIT_PWR`` in every bank, whatever its way, and one whose way is still gated parks again
and requests again. An event in the push cycle counts, as for the other wait kinds. The wake
costs the retention exit (the acknowledge's round trip through the SoC and the synchronizer,
about 4 cycles plus the SoC's delay), the replay's pass through S0 to S2 and nothing else.

The way then stays ON (REQ = ON) until software writes RET again or its idle timer expires.
No wait is forever: a wake request always leads to a wake event (a RET way exits; the SoC
acknowledges by contract).

Maintenance and scrub on a gated way:

* a maintenance operation whose chosen way needs a write-back (CLEAN or CLEAN_INV of a dirty
  line) and whose gate is closed replays with the next-cycle event and raises the wake request of
  the way; once the way is ON it is performed. Invalidations need no data and are performed at
  once (a dirty line of a RET way invalidated by INVAL is discarded as in any way);
* a patrol scrub of a gated way checks the tag entries of the set only (no data read, so the
  way's data is checked again on a later pass once the way is ON);
* power walks and the scratchpad split never meet a gated way: a power walk CLEAN_INV runs with
  the gate open, a power walk INVAL needs no data, and split ways are ON.

Idle timer
----------

IDLE_LIMIT\ *w* (0 at reset: off) sets, per way, the number of consecutive idle cycles after
which the way's REQ becomes RET. A cycle is idle for the way when its IDLE_LIMIT is not zero,
STATE and REQ are ON and BUSY is clear, the way is not protected (scratchpad window, split
change running or requested), and no bank reports the way busy (an access of the way in S3, a
merge buffer word, an atomic result or a refill due into it: the busy bits above). The idle
count of the way increments at the end of every idle cycle and is cleared at the end of every
other cycle; at the end of the IDLE_LIMIT-th consecutive idle cycle REQ becomes RET (the count
is cleared) and the ON to RET sequence starts in the next cycle. A write of IDLE_LIMIT clears
the way's count. A busy report lags the access in S3 by one cycle, so the timer counts cycles
since the way's last data array access to within two cycles.

Interrupt
---------

IRQ_STATUS bit 4 PWR_DONE sets in the cycle after every way is settled following a cycle in
which some way was not settled (the last running sequence ended, whatever started it: software,
a wake, an idle timer), and in the cycle after an accepted WAY_PWR write after which every way
is already settled. It drives ``irq_maint_o`` under IRQ_ENABLE bit 4 with bits 1 and 2 and is
cleared by IRQ_CLEAR bit 4.

Counters
--------

All counters are 32 bits, wrapping, in the register block (``axl_regs_pwr``), counted from the
controller's and banks' signals of the cycle:

* per way, cycles with STATE ON, RET and OFF (three counters per way, read through the window
  selected by PWR_CNT_SEL); every cycle counts in exactly one of the three, so their sum is the
  cycles since reset or since their clear;
* WAKE_COUNT: wake-ups (a wake request that set REQ to ON);
* CG_GATED_CYCLES\ *b*: cycles in which bank *b*'s pipeline clock was gated (its gate enable
  low).

SoC power interface and RAM power inputs
----------------------------------------

Per way two four-phase request and acknowledge pairs leave the block: ``pwr_ret_req_o[w]`` with
``pwr_ret_ack_i[w]`` (retention) and ``pwr_off_req_o[w]`` with ``pwr_off_ack_i[w]`` (power off).
The requests come from registers; at most one of the two pairs of a way is away from idle (both
low) at a time. The timing contract is in the Integration chapter, section "Power interface".

The same request registers drive the power inputs of the way's data RAMs in every bank: the RAM
wrappers' ``ret_i`` (retention) and ``pd_i`` (power-down) per power segment. The data array of
a bank is eight word columns of ``sets x ways`` 72-bit words, addressed ``{way, set}`` inside the
array, so that the way is the upper address field and each way is one power segment of
``sets_per_bank`` words (``PwrSegs`` = ways; Common cells chapter, RAM wrappers). The tag array
and every other RAM of the design keep their power inputs at the default, constant ON.

Idle clock gating of the banks
------------------------------

Each bank clocks its pipeline through one ``axl_clk_gate`` inside ``axl_bank``. The gated
clock drives every submodule of the bank: the initialization walk, the front end (input queue,
S0, the replay and maintenance queues, the landing buffer, S1 and S2), the arrays, S3 with the
MSHR file and the eviction buffer, and the back end (S4, the atomic unit, the response queues,
the status). Only the bank's configuration register (``cfg_q``) and the gate control (the quiet
count and the gated-cycle flag) run on the core clock.

The bank is *quiet* in a cycle when, from its registers: the initialization walk is done; S0
grants nothing in the cycle (no source is eligible: the input queue, the woken replays, the
maintenance sources, prefetch and scrub have nothing to issue); no operation is valid in S1, S2,
S3 or S4 and no atomic is in S4 or S5; no MSHR operation (FWD or FILL) is offered; the write
merge buffer is empty; the read data queue and the ack queue present nothing and the fill
bypass holds nothing; every MSHR is free (no refill due); every eviction data slot is free and
no write-back tracker entry is valid (no write-back or B response due). Replays parked in the
replay queue wait for an event that either comes from one of these (an MSHR, an eviction entry,
a merge buffer drain, an unlock) or arrives from outside (the wake event, a regulation window
start or state change), so a quiet bank with parked replays is woken by their event. The
registered one-cycle outputs (credit returns, landing slot frees, done pulses, events) end
within the four cycles the gate stays open after the last activity.

Something *arrives* when, in the cycle, any input of the bank that can start work or change its
registered state is active: ``req_valid_i``, ``wdata_valid_i``, ``fill_valid_i``,
``wb_resp_valid_i``, ``pf_req_valid_i``, ``mnt_valid_i``, ``scrub_valid_i``, the wake event
``pwr_wake_i``, a regulation state that differs from its value of the previous cycle
(``bw_state_i``, the window start included), or a configuration that differs from ``cfg_q``.

The gate enable is ``en = cg_dis | !quiet | arrive | (quiet_cnt < 4)``, where ``quiet_cnt``
(core clock) counts consecutive cycles that are quiet with nothing arriving, saturating at 4,
and is cleared in every other cycle; ``cg_dis`` is PWR_CTRL.CG_DIS; ``test_en_i`` opens the gate
inside the cell. The enable of cycle ``n`` acts at the edge that ends cycle ``n``
(``axl_clk_gate``): a request that arrives in cycle ``n`` while the gate is closed is written into
the input queue at the same edge as without gating, so no path gains a cycle and the unloaded
read-hit latency stays 9 cycles. After the last activity the gate stays open four more cycles,
for the registered pulses and credit returns to end; then it closes until something arrives.
While closed the bank's state does not change, so ``quiet`` stays true, and every input that
could change it is an arrival. Outputs stay at their registered values: the response, memory
and maintenance links are idle, ``req_credit_o`` and the other pulses are low, the valid-set
count is unchanged. ``cg_gated_o`` (a register on the core clock) is high in the cycles after
an edge the gate suppressed, one per gated cycle, and feeds CG_GATED_CYCLES.

Clock gating does not change the bank's behaviour: every register it stops holds either its
value or a value that no valid operation uses. A test with PWR_CTRL.CG_DIS set must give the
same responses and the same outputs, cycle for cycle, as with it clear.

Links
-----

``axl_pwr_ctrl`` sits in the top level (one instance). Its links, all registers unless named:

* register block (``axl_regs_pwr``): ``pwr_cfg`` (``axl_pwr_cfg_t``: REQ write strobe and value
  of every way, IDLE_LIMIT of every way with its write strobe, CG_DIS); ``pwr_status``
  (``axl_pwr_status_t``: REQ, STATE, BUSY, WAKE per way, the walk, SETTLED, the done and wake
  pulses); ``sp_ok_ways`` (combinational: per way, settled ON with REQ as it will be at the end
  of the cycle; the SP_WAYS check reads it);
* partition control: ``sp_ways``, ``sp_alloc_off``, ``sp_status.busy`` and the ``sp_req``
  pulse (protection of the window);
* maintenance engine: ``pwr_cmd_valid``/``pwr_cmd``/``pwr_cmd_ready`` (valid held with a stable
  command until ready) and ``pwr_done`` (a pulse at the walk's completion);
* every bank: ``way_on`` and ``ram_ret``/``ram_pd`` (the request registers) per way, the wake
  event ``pwr_wake``, ``cg_dis``; from every bank ``pwr_busy`` and ``pwr_wake_req`` per way and
  ``cg_gated``;
* the top-level ports ``pwr_ret_req_o``, ``pwr_ret_ack_i``, ``pwr_off_req_o``,
  ``pwr_off_ack_i``.

New ports of ``axl_bank`` (and the bank array ``axl_l2c_banks``, as arrays over the banks):

=====================  =====  ==================================================================
port                   dir    function
=====================  =====  ==================================================================
``test_en_i``          in     test mode: opens the clock gate
``pwr_way_on_i``       in     ways: access gate per way (1: the data RAMs may be accessed)
``pwr_ram_ret_i``      in     ways: retention input of the way's data RAMs
``pwr_ram_pd_i``       in     ways: power-down input of the way's data RAMs
``pwr_wake_i``         in     wake event: wakes the replays parked on ``AXL_WAIT_PWR``
``pwr_cg_dis_i``       in     PWR_CTRL.CG_DIS: keeps the pipeline clock running
``pwr_busy_o``         out    ways: the way has an access in flight (register)
``pwr_wake_req_o``     out    ways: a demand access or clean parked on the way (register pulse)
``cg_gated_o``         out    the pipeline clock was gated in this cycle (register)
=====================  =====  ==================================================================

The maintenance engine gains the power walk port (above) and the scope ``AXL_MNT_SCOPE_WAY``
(one ``BY_WAY`` operation per (bank, set) of way ``way``); MAINT_STATUS.RUN_SCOPE reads 5 while
a power walk runs. Power walks are started at a command boundary after a waiting split command
and before the register command queue; they touch neither DONE_COUNT, nor MAINT_STATUS.DONE,
nor WB_ERR, nor IRQ_STATUS.MAINT.

Assertions
----------

``axl_pwr_ctrl``:

* each way's sequencer state is one-hot;
* four-phase protocol per pair: a request rises only while its acknowledge is low, stays high
  until the acknowledge is high, falls only while the acknowledge is high, stays low until the
  acknowledge is low; at most one pair of a way away from idle;
* the acknowledge changes only as the protocol allows (it rises only while its request is high,
  falls only while it is low), as a check of the SoC model;
* ``way_on[w]`` low whenever a request of the way is high or its acknowledge (synchronized) is
  high, and ``alloc_off[w]`` high whenever ``way_on[w]`` is low;
* a protected way is ON and its REQ is ON;
* the power walk command valid and stable until taken; at most one walk in flight; its done only
  while a walk runs;
* no wake request for a way in an OFF state.

In the bank and the arrays:

* an S3 data array access of an operation decided in S2 only at a way whose gate was open at
  that decision; no data array access at all (S3 operation, FILL, merge buffer drain) while the
  way's RAM ``ret_i`` or ``pd_i`` is high (also in the RAM wrapper's behavioural model, below);
* a wake request only with a replay parked on ``AXL_WAIT_PWR``;
* the gate enable high in every cycle in which the bank is not quiet or something arrives.

In the RAM wrappers (behavioural model): no access (``en_i`` of ``axl_ram_sp``; ``re_i`` or
``we_i`` of ``axl_ram_1r1w``) to a segment whose ``ret_i`` or ``pd_i`` is high, and ``ret_i`` and
``pd_i`` of a segment never both high. On entry into power-down (``pd_i`` rising) every word of
the segment is overwritten with random data in simulation; retention keeps the contents.

Timing
------

Every output of ``axl_pwr_ctrl`` is a register. The per-way logic is a few compares and a
24-bit idle counter; the wake-request OR is over the banks. The bank's additions on the S2 path
are the AND of the hit vector with ``~way_on`` and one more term in the replay choice; the
allocation mask is folded into the configuration ahead of the bank's configuration register.
The gate enable is an OR of registered quiet terms and a few input valids; the configuration
compare is registered-to-register.

Verification
------------

The tests are written by the verification engineer from this chapter, the Registers chapter
and the Integration chapter's power interface (Test plan): a power controller model with
programmable acknowledge delay that corrupts the data of an OFF way and checks that no access
reaches a way that is not ON; directed tests of RET and OFF with dirty lines under traffic, a
demand hit on a RET way, OFF to ON and reuse, the scratchpad refusals, the idle timer, clock
gating on and off; a stress mode that toggles way states at random with cover points for every
transition and the wake path. The designer's own checks are lint, elaboration, smoke and the
random mixed test on Controller and Midpoint, the bank unit testbench, and ``perf_latency`` on
Gateway with gating enabled and disabled.
