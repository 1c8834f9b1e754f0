Atomic unit
===========

Each bank performs the AMBA 5 atomic transactions on its own lines: ``axl_atomic_unit`` (in
``axl_bank_s4``) with the 8-byte ALU ``axl_atomic_alu``. The port front end sends every atomic
as one line request (``op = AXL_OP_ATOMIC``, Interfaces chapter): ``atop`` is AWATOP, ``size``
the log2 of the operand size (1 to 8 bytes; for AtomicCompare half the outbound size),
``offset`` the operand's first byte, aligned to its size; ``wline.data`` carries the outbound
bytes at their line lanes (for AtomicCompare the compare value at ``offset`` and the swap value
at ``offset XOR operand size``, the other half of the aligned window). Operands wider than
8 bytes are answered by the front end and never reach a bank.

Answers: every atomic gets one ack (``wtrk``, OKAY or SLVERR). AtomicLoad, Swap and Compare
also get the whole line on the read data link to ``rob_slot``, with the data as it was before
the operation and the same response code; the front end extracts the operand bytes.

Operations
----------

The ALU follows the AMBA AXI Protocol Specification, section on atomic transactions:

============================ ======================================================
AWATOP                        new value at the operand's bytes
============================ ======================================================
``01e000`` / ``10e000`` ADD   memory + operand (modulo the operand size)
``01e001`` / ``10e001`` CLR   memory AND NOT operand
``01e010`` / ``10e010`` EOR   memory XOR operand
``01e011`` / ``10e011`` SET   memory OR operand
``01e100`` / ``10e100`` SMAX  the larger, as signed numbers of the operand size
``01e101`` / ``10e101`` SMIN  the smaller, signed
``01e110`` / ``10e110`` UMAX  the larger, unsigned
``01e111`` / ``10e111`` UMIN  the smaller, unsigned
``110000`` Swap               the operand
``110001`` Compare            the swap value if the memory bytes equal the compare value,
                              else unchanged (nothing written)
============================ ======================================================

``e`` (AWATOP[3]) is the endianness of AtomicStore and AtomicLoad: 1 means the operand's byte at
the lowest address is its most significant byte, for the arithmetic; the bytes stay at their
lanes. Swap and Compare move bytes only; Compare's equality is byte-wise, so endianness does
not apply to them. Reserved AWATOP values write nothing (the front end does not send them).

The ALU works in place on the 64-bit word that holds the operand: both the memory word and
the operand word are masked to the operand's lanes; a big-endian operand has its bytes
reversed within its aligned window (byte ``i`` of the word moves to ``i XOR (size - 1)``,
the same permutation for every lane); for SMAX and SMIN the operand's sign bit is inverted
in both. One 64-bit adder and one 64-bit unsigned comparator then serve every size and lane:
bytes below the operand are zero in both addends, so no carry enters it, and the carry out of
its top byte lands outside it and is masked off. The result is permuted back and merged with
the memory word outside the operand.

Pipeline
--------

::

   S2   decide: hit on a valid, not poisoned line (or a scratchpad way) -> perform;
        tag write only when the line becomes dirty or loses ``prefetched``
   S3   data array read of the line                         set lock active
   S4   correct, forward merge buffer words (the original   line lock active (writes)
        line), read data and ack queues; operand words registered into the unit
   S5   ALU; result word written into the write merge buffer at the end of S5;
        ``lock_rel`` (line unlocked) pulses with the line address

The ALU stage follows S4 because the S4 path (SECDED correction of eight words, merge buffer
forwarding, byte merge) leaves no room for a 64-bit add and compare at 2.0 ns; S5 starts from
registers: byte permutation, mask, add or compare, result selection, permutation back, and the
merge buffer's data input.

The result goes into the write merge buffer through a second insert port (S4 keeps the first for
partial writes and in-place corrections). The two ports never carry one location in one cycle
(the locks below); both take a free entry when they do not coalesce, so S2 reserves an entry
for an atomic as for a partial write: free entries minus the inserts of partial writes in S3
and S4 and of atomics in S3, S4 and S5 (``at_pend``). The line becomes dirty; the merge buffer
drains it into the data array like any merged write.

Lock
----

Every access reads the line in S4, two cycles after its S2, and sees newer merge buffer words
there. So an access decided in S2 one cycle after the atomic would read the line in the cycle of
the result's write and miss it; one decided two or more cycles after reads it after the write,
through the merge buffer (forwarding), or from the data array once the entry has drained. The
lock holds back exactly what would miss the result:

* set lock (``at_set_lock``): while the atomic is in S3, every operation of its set in S2
  replays, as for a set hazard (one cycle). This covers the line itself and an allocating miss
  of another line of the set whose victim choice could take the atomic's way (its victim would
  be read before the result is in the merge buffer, and the result would then land in the way's
  new line).
* line lock (``at_line_lock``): while the atomic is in S4, a write of its line in S2 replays: a
  whole-word write puts its words into the data array in S3, in the cycle of the result's write,
  and clears its words from the merge buffer; the older result would be inserted after and later
  drain over the newer data.

The line unlocked event (``lock_rel_valid``, ``lock_rel_la`` in ``axl_bank``) pulses in S5, the
cycle after the last cycle of the lock. Every write replayed on the line lock was pushed into the
replay queue before it, so a replay queue that wakes operations on this event may grant them from
the pulse cycle on; operations replayed on the set lock wait one cycle, as for a set hazard.

Back-to-back atomics to one address (A decided in S2 in cycle t):

* B in S2 at t+1: set lock, replay; the replay queue gives S0 at t+2, S2 at t+4; B's S4 at t+6
  reads A's result. One per four cycles.
* B in S2 at t+2 or t+3: performed at once; its S4 (t+4 or t+5) reads A's result from the merge
  buffer. Two or three cycles.
* If A wrote the tag (the line was clean or prefetched), the set hazard of that tag write also
  replays B at t+2 and t+3, so B returns at t+5 or t+6: once per line, for the first atomic
  after the line was clean.

A stream that reaches S2 one atomic a cycle settles at one per four cycles: B performs at t+4,
C (behind B in the replay queue) meets B's set lock at t+5 and returns at t+8, and so on. The
bank unit test runs 64 AtomicLoad-adds of one 8-byte word from one port at the rate its credits
allow and measures 144 to 248 cycles from the first to the last ack over three seeds and presets
(the specification allows 63 x 4 = 252); the top-level figure is the performance test's.

Misses, errors, scratchpad, exclusives
--------------------------------------

* A miss allocates an MSHR with no target (not marked prefetched) and always allocates (the
  AWCACHE allocate bit is ignored), then replays; after the FILL it is performed as a hit. It is
  never a secondary target: an atomic that meets an MSHR of its line replays until the fill is
  written. While every way it may take is reserved by refills it replays; a partition without a
  cache way (its way mask minus the scratchpad ways is empty) answers SLVERR.
* A refill that fails downstream (SLVERR or DECERR on any beat, MSHR chapter, Refill errors)
  does not allocate the line, so the atomic waiting for it would miss again and fetch the line
  again for as long as memory keeps failing it (a DRAM error range, or a line written back
  poisoned). Instead the failed FILL wakes the atomic with the refill error: every atomic of
  the line in the demand replay queue at the FILL's S3 (parked for the FILL or waiting for
  another event), and one pushed into it in that cycle, takes the flag ``fill_err`` with the
  refill's response (``fill_resp``). At its next pass that meets no hazard (set, tag, order,
  line or lock hazards replay it with the flag kept), S2 answers the atomic with that response,
  SLVERR or DECERR: the ack and, for AtomicLoad, Swap and Compare, the read data, which is
  zero (every byte of every R beat: the line is not read, and S4 sends zeros for a response
  without a line read). Nothing is written, no MSHR is allocated, no tag is written and the exclusive
  reservations of the line stay (the atomic is not performed). The flag is acted on whatever
  the line's state at that pass, so an atomic is fetched at most once per pass through the
  replay queue's FILL wait, and no fetch loop is possible. An atomic in S0 or S1 during the
  failed FILL's S3 (not in the queue) finds the line missing and fetches it once more; it is
  then parked for that refill, which the refill latency keeps well after the next pass.
* An atomic on a poisoned line answers SLVERR (ack, and read data for the returning kinds) and
  writes nothing. An uncorrectable word anywhere in the line read in S4 (a cached line that is
  not poisoned) writes no result and sends no answer: the atomic is retried from S4 (bank
  chapter, ECC handling). If the line was clean it is invalidated and fetched again, and the
  atomic is then performed on the correct data with OKAY; if it was dirty the line becomes
  poisoned and the atomic answers SLVERR. In the scratchpad window an uncorrectable word
  answers SLVERR and writes nothing. A correctable word is corrected in the operand and in the
  returned line.
* The line lock replays a write of the line in S2 with the line unlocked event as its wait:
  it re-enters S0 the cycle after the unlock pulse, not before. In the cache such a write also
  meets the hazard of a write behind an access that S4 may retry (an atomic hit is one), which
  the decision takes first (next-cycle wait; the write reaches S2 again after the result's
  write); only in the scratchpad window does a write wait for the unlock (bank chapter, Line
  unlocked event).
* An uncorrectable tag answers SLVERR as for a read or write (the way is invalidated).
* In the scratchpad window (``scratch``) the atomic is performed at ``sp_way`` of the set with no
  tag check; the set lock and line lock hold as in the cache.
* A performed atomic clears every exclusive reservation of its line at S2 (a Compare that does
  not match as well: the decision is made before the compare).

Known limits
------------

* A Compare that does not match still leaves the line dirty when it was clean (the tag write
  is decided in S2). An atomic retried on an uncorrectable word of a clean line leaves it dirty
  only until its retry invalidates it.
* The ALU stage has not been through synthesis timing yet.

Verification
------------

``dv/unit/bank/tb_axl_bank_atomic.sv`` (the bank unit file lists, three presets): random atomics
of every kind, size, aligned offset and endianness mixed with reads, whole-line and partial
writes, exclusive pairs and prefetches over two sets with more lines than ways, under response
and memory back-pressure; expected values from a line model with the operations as the AXI
specification defines them, written apart from the ALU (value extraction, sign extension,
arithmetic on integers); then the 64-atomic same-address throughput check above.

The top-level test ``atomic_fill_err`` (three presets) sends an atomic of every type and
operation to lines whose refill the DRAM model answers SLVERR or DECERR, each followed by a read
of the line and an atomic of a good line with the same ID, then atomics of every port at once to
one such line; it checks BRESP and RRESP against the reference model and the injected error,
that the R data of every such atomic with a return value is zero, that no error line is
written to memory, that each error line is fetched at most twice per
atomic sent to it, and that everything completes within the watchdog.
