Port front end (``rtl/port``)
=============================

``axl_port_fe`` is one AXI4 subordinate port of the cache. It splits bursts into line requests
to the banks, keeps R and B in order within an ID, holds the read reorder buffer and gathers
write data per line. Its port list is that of the Interfaces chapter (Unit port lists). One
instance serves each requester port (``PortIdx``); every configuration point uses the same
source (data width 64 or 128 bits, one to four banks).

Structure
---------

====================== =========================================================================
module                 function
====================== =========================================================================
``axl_port_inbuf``     AR, AW and W input buffers: one-entry flop FIFO, ready from a register
                       (low until ``init_done_i``), pass-through while empty
``axl_port_rd``        AR job queue (two entries), FIXED and exclusive decode, walk of the head
                       burst one line item a cycle, bank hash or scratchpad mapping, request
                       fields
``axl_port_rob``       32 reorder buffer slots over one ``axl_ram_1r1w`` (64 half lines of 256
                       bits), per-ID order, beat cursor, R output register, bypass, EXOKAY of
                       exclusive reads
``axl_port_wr``        AW job queue (two entries), atomic and exclusive decode, W walk, per-line
                       gather with byte mask, write line buffer, line queue (16 entries),
                       atomic read job queue (two entries), queue of reorder buffer slots of
                       atomics (four entries)
``axl_port_wlb``       write line buffer: 16 line slots over one ``axl_ram_1r1w``, free mask
``axl_port_lq``        line queue: commands of complete lines in an ``axl_ram_1r1w``, the head
                       at the RAM output
``axl_port_wtrk``      16 write trackers, response merge, per-ID B order, B output register
``axl_port_excl``      exclusive monitor: eight reservation slots (ID, line, size), least
                       recently used replacement, lookup of exclusive writes
``axl_port_atop``      combinational: AWATOP decode, legal atomic shape, operand size, R beats
``axl_port_excl_rule`` combinational: AXI4 exclusive access rules, one line
``axl_port_issue``     per-bank credit counters, read/write arbitration of the one request
                       output
``axl_port_split``     combinational: beats of a line item, wrap mask, address of the next item
``axl_port_apdec``     combinational: scratchpad aperture and window decode, direct bank and way
====================== =========================================================================

Burst splitting
---------------

A burst is walked as line items: the beats that fall in one 64-byte line. ``axl_port_split``
takes the address of the item's first beat and the beats left, and gives the item's beat count,
whether it ends the burst, a wrap mask for stepping beat offsets inside the line, and the
address of the next item's first beat.

* INCR: beats from the (possibly unaligned) first address to the end of the line, limited by
  the beats left; the next item starts at the next line. Narrow beats (AxSIZE below the bus
  width) step by their size, so several beats may share one bus word.
* WRAP with a container ((AxLEN+1) x bytes) of at most 64 bytes: one item of all beats, beat
  offsets wrap inside the container.
* WRAP with a larger container (128 or 256 bytes, 128-bit port): line by line; after the last
  line of the container the walk goes to the container base, so the line of the start address
  is visited twice (first the bytes from the start address, last the bytes below it).
* FIXED (and the reserved burst code): not performed. The job is walked as INCR beats of the
  bus width from address zero, only to count beats: reads return AxLEN+1 beats of SLVERR,
  writes take their W beats and answer B SLVERR.
* A 4 KiB crossing is a requester violation and is not handled.

Line request fields (``axl_req_t``): ``la`` the item's line, ``offset`` the byte offset of the
item's first beat (the critical word of the first line, zero on later lines, except the start
offset of a small WRAP), ``size`` AxSIZE, ``qos`` AxQOS, ``part`` AxUSER[2:0] folded to 0 when
at or above the configured partition count, ``hint`` AxUSER[4:3], ``alloc`` the Allocate bit
(ARCACHE[2] for reads, AWCACHE[3] for writes), ``port`` = ``PortIdx``, ``rob_slot`` (reads,
atomics that return data) and ``wtrk`` (writes, atomics), ``excl`` and ``excl_slot`` for
exclusive accesses (section Exclusive accesses), ``atop`` for atomics (section Atomic
transactions). The other AxCACHE bits are not used: the cache is the point of serialization of
the memory behind it, so every access is performed as to Normal memory (a write's B comes from
the cache whatever AWCACHE[0]; a read may fetch its whole line). Place no device memory behind
it.

Scratchpad aperture
-------------------

``axl_port_apdec`` decodes the aperture [``sp_base``, ``sp_base`` + capacity), with the base
aligned to the capacity. With k = ``cfg.sp_ways`` open ways the window is the first
k x (capacity / ways) bytes. For L = offset >> 6 the request carries ``scratch`` = 1, bank
L[b-1:0], ``sp_way`` = (ways-1) - (L >> (b+s)), and ``la`` the line address (its set bits are
L's, the base being aligned). Outside the window, and with k = 0 everywhere in the aperture, the
access gets DECERR and nothing is sent: reads return DECERR beats, writes take their W beats
and answer B DECERR. The window edges are multiples of 4 KiB, so a legal burst lies wholly on
one side; reads decode the burst's first item, writes its first beat, and the decision (in the
window, DECERR, or outside the aperture) is held for the rest of the burst, while the bank and
way of each line come from the line's own address. Outside the aperture the bank comes from
``axl_bank_hash`` with ``cfg.hash_mask``.

The partition controller changes ``cfg.sp_ways`` at run time (Interfaces, Maintenance engine,
partition control and scrubber). The decode is combinational from ``cfg.sp_ways`` at every
access, with no copy held in the front end beyond the burst being walked: a read burst is
decoded when its first item is taken, a write burst at its first W beat, so the next access
after a change sees the new window. An access decided before the change completes as decided,
all its lines alike (a burst is never split between scratchpad lines and cached or DECERR
lines); the partition controller waits for the accesses in flight before it reuses ways that
left the window. Atomics follow the write rule:
in the window an atomic is carried to its bank as a scratchpad access (``scratch``,
``sp_way``), outside it in the aperture it answers DECERR.

Scratchpad items pending issue
------------------------------

``sp_pend_ways_o`` (Interfaces, Maintenance engine, partition control and scrubber) tells
partition control which scratchpad ways the port holds decided but not yet issued line items
of. Bit ``w`` is set while the front end holds a line item that was decoded in the window
(``scratch`` = 1) with ``sp_way`` = ``w``, up to and including the cycle its line request
leaves on ``req_valid_o``; the in-flight tracker sees the request from the next cycle, so the
two views overlap and leave no gap. A bit that is set while the window changes is never
cleared by the change: the window decision of an access is held until its last line issues.

Where a decoded scratchpad item can wait, and the register that covers it:

* AR job queue: not decoded. A read burst is decoded when its first item is taken, and that
  item issues in the same cycle (the item is taken only with its request granted), so the
  job queue holds no decided item and the first item needs no pending bit.
* Read burst being walked: after the first item of a burst of several lines issues in the
  window, its later lines are scratchpad lines of the same way (a burst lies within 4 KiB and
  a way of the window spans at least 4 KiB). A per-way register of the read side is loaded at
  that take with the one-hot way and cleared at the take of the burst's last item; it covers
  every later line up to and including the last line's issue cycle. Bursts answered with an
  error (FIXED, DECERR) and the items of atomics (no request) never set it.
* AW job queue: not decoded. A write burst is decoded at its first W beat.
* Write burst being walked, and the open gather line: at the first W beat of a burst of
  several beats that is performed in the window (not an error answer, not a failed exclusive
  write), a per-way register of the write side is loaded with the one-hot way of the burst
  (from the first beat's address); it is cleared at the burst's last W beat. It covers the line
  being gathered and every line whose beats have not arrived, however long W is held back.
* Write line queue (16 entries, complete lines waiting for a credit, or an atomic waiting for
  its reorder buffer slot): a count per way of queued scratchpad lines, incremented at the push
  of a line with ``scratch`` and decremented when the queue head of that way issues; the
  output bit of a way is registered from the next count being non-zero. The line of the
  burst's last beat enters the queue at the same edge as the burst register clears, so the
  bit stays set.
* ``axl_port_issue`` holds no request: the read item and the line queue head go straight to
  ``req_valid_o``.

``sp_pend_ways_o`` is the OR of these three registered per-way vectors (read burst, write
burst, line queue). A single-beat write or a single-line read sets no burst register: the
write line enters the line queue at its decode edge, the read issues in its decode cycle.
The mapping of a burst to one way relies on a way of the window spanning at least 4 KiB
(capacity / ways >= 4096), which ``axl_port_fe`` checks at elaboration; every shipped
configuration meets it.

Read path
---------

Pipeline, unloaded read hit (edges after the AR handshake, edge 0):

==== ============================================================================================
edge event
==== ============================================================================================
0    AR handshake: the AR input buffer is empty, so the burst passes straight through it and is
     written into the AR job queue
1    the queue head gives the first line item combinationally; with a free slot and a credit
     of its bank the request is on ``req_valid_o`` in cycle 1 and written into the request
     crossbar queue at edge 1; the slot is allocated at the same edge
8    in cycle 8 the bank's response queue presents the first half and the response crossbar
     passes it to ``rdata_valid_i`` in the same cycle; the ROB steers the beat (bypass around
     the RAM) into the R output register, which takes it at edge 8
9    RVALID from that register: first R handshake at edge 9 (with RREADY high); further beats
     at one per cycle
==== ============================================================================================

The response crossbar's cycle and the R output cycle of the latency budget (architecture,
Latency and throughput budget) are one edge: the crossbar no longer registers read data, and
the front end's R register is the register of that cycle. Every AXI output of the front end
comes from a flop: AR, AW and W ready from the input buffers, R from the R output register, B
from the write trackers' output register.

The unit test measures 9 cycles from AR to the first R handshake and four beats in four
consecutive cycles.

Slots. A slot is allocated when its item is taken: with a line request (it issues in that
cycle), or without one for an item that carries an error code (FIXED, DECERR, atomic read
response). Allocation takes the lowest free slot (``axl_prio_enc``); an item waits while no
slot is free, so a long burst recycles slots as its early lines leave. A slot holds the beat
layout of its item (ID, first offset, size, wrap mask, beat count, whether it holds the burst's
last beat, error code), two half-valid bits and a response per half. It is freed when its last
beat has left on R and both halves have arrived (a half that arrives after the needed beats
left must not land in a reallocated slot); an error slot frees at its last beat. The 32 slots
are also the read trackers: 32 single-line reads can be outstanding, and further ARs wait in
the job queue.

Order within an ID. At allocation a slot records its predecessor: the youngest slot of the same
ID that has not yet handed out its last beat. A flag per slot marks the youngest unfinished slot
of its ID: the allocation compares its ID with the IDs of the 32 slots, takes the flagged slot
of its ID as predecessor and takes the flag from it, and a slot drops its flag when it hands out
its last beat (so at most one slot of an ID is flagged, and a flagged slot is allocated). A slot
may start only when that predecessor has handed out its last beat (into the output register or
straight onto R). Slots of different IDs are independent, so R interleaves IDs at slot (line) boundaries,
which AXI4 allows; beats of one slot are never interleaved with others.

Cursor and output. The cursor holds the started slot and its next beat (offset, beats left).
When the cursor is idle a slot is chosen: a half arriving on ``rdata_i`` for a startable slot
whose first beat it holds is taken directly (so it can be bypassed), else a round-robin arbiter
(``axl_rr_arb``) picks among startable slots whose first half is stored (or that carry an error
code). While the cursor hands out a slot's last beat the arbiter picks the next slot, including
the successor of that slot, so consecutive lines of a burst follow without a bubble.

Each cycle the next beat comes from one of three sources:

* bypass: the output register is empty and the beat's half is arriving on ``rdata_i`` now: the
  beat goes from ``rdata_i`` to the R output register in the same cycle (on R in the next);
* RAM: the beat's half is stored; its RAM read is planned one cycle ahead (the read address is
  issued while the previous beat is on R), so stored beats flow at one per cycle;
* register: the beat's half is arriving now but the R output is busy this cycle, or the beat
  follows a bypassed beat in the same half (the RAM returns the old data for an address written
  in the same cycle): the beat is taken from ``rdata_i`` into the output register.

Up to two beats of the cursor's slot are consumed a cycle (a bypassed beat and the planned
one). The beat chosen each cycle is offered to the R output register: RVALID and the R payload
come straight from it, and it takes the offered beat when it is empty or its own beat leaves
(RREADY high). A beat that is offered but not taken moves into the reorder buffer's output
register and is offered again (a beat from the RAM is copied there, so the reorder buffer RAM
is read only in the cycle before its word is used and has no hold register behind the macros).
With RREADY high beats flow at one per cycle. Error beats
carry zero data and the slot's code; data beats carry the response of their half. After the
last beat the R payload keeps its last value (RVALID low).

Input buffers. AR, AW and W each pass through an ``axl_port_inbuf`` of one entry: a flop
whose ready is a register, computed from the fill level after the current cycle (high when the
entry will be empty), and low until ``init_done_i``. While the buffer is empty a transfer
passes straight to the read or write side in its own cycle, so the buffers add no cycle; when
the read or write side holds its ready low, one transfer waits in the buffer, and AXI ready is
low until the cycle after it has left (one cycle more than a combinational ready would cost).
One entry, not two, keeps the front end within its cell budget.

Write path
----------

AW bursts enter a two-entry job queue (held until ``init_done_i``). The W walk takes the head
burst's beats one per cycle: the first beat allocates a write tracker (``axl_port_wtrk``); each
beat's active lanes (from its address and size: a narrow or unaligned beat uses only part of the
bus word) under WSTRB are merged byte by byte into the line being gathered, and set its byte
mask. The line is gathered in flops (the RAM behind the buffer has no useful write mask). It is
complete at its last beat by the burst's beat count (the last beat of the line, or of the burst;
WLAST is checked against the count by an assertion).

Write line buffer (``axl_port_wlb``). Every line is stored once, in one of ``AXL_WLB_SLOTS``
(16) slots of an ``axl_ram_1r1w`` one line wide (512 data bits and the 64-bit byte mask, 9,216
bits, so a macro array on ASAP7). At a line's last beat the lowest free slot is taken (a
priority encoder over a free mask) and the line's command, with the slot in ``req.wslot``,
enters the line queue; in the next cycle the whole line, data outside the mask zeroed, is
written into the slot from the gather flops (they hold it for that cycle: a first beat of the
next line overwrites them only at its end). The command can issue in that cycle at the
earliest and the crossbar reads the slot at least two cycles after the issue, so a read never
meets the write of its slot. The request crossbar reads a slot (``wlb_rd_valid_i``,
``wlb_rd_slot_i`` from its registers) after it has granted the command to its bank; the line is
on ``wlb_rdata_o`` (the RAM output) in the next cycle only, and the slot is free from then on.
The crossbar passes the line to its bank in that cycle, so the RAM has no hold register behind
the macros (the wrapper's ``Hold`` off).

The line queue (``axl_port_lq``) holds commands only, ``AXL_WLB_SLOTS`` deep: every queued
command holds a slot, so the queue is never full while a slot is free, and W ready needs the
burst's AW, a tracker for a new burst and a free slot (for an atomic's first beat also room in
the atomic read job queue). With one slot per write tracker, 16 single-line writes can be
outstanding; a slot is held from a line's last beat until its bank's landing buffer has taken
it, which under load is the queueing in the line queue and the crossbar. A write line request
issues only from the line queue, that is with all its data stored.

Line queue storage. An entry keeps only the fields that differ between lines (81 bits: bank,
write or atomic, line, tracker, offset, size, AWATOP, QoS, partition, hint, allocate, exclusive
flag and slot, scratchpad flag and way, buffer slot); the requester port is the port's own, the
landing slot is the crossbar's and a write has no reorder buffer slot (an atomic that returns
data gets its slot at the queue head), so none of them is stored. The 16 entries are in an
``axl_ram_1r1w`` (1,296 bits, on register file macros from 1,024 bits on, as in the bank) read
every cycle at the address of the next cycle's head, so the head is the RAM output and no
entry is held in flops. An entry pushed in the cycle before it becomes the head cannot be read
from the RAM then (a read in the cycle of the write returns the old word); it is taken from the
gather registers instead, which hold that line's command and bank (and ``wlb_wr_slot_q`` its
slot) for the whole cycle after its last beat (asserted in ``axl_port_lq``). The queue keeps the
FIFO's cycle behaviour: a push into an empty queue is at the head the next cycle, one push and
one pop a cycle.

Write trackers. 16, one per burst in flight. A tracker counts its lines queued minus the
completions received (``wack_i.wtrk``), notes the burst's last beat, and merges the responses:
SLVERR or DECERR win over OKAY (the first error is kept), EXOKAY only if every line answered
EXOKAY. Like the read slots it records the youngest earlier tracker of its ID (a flag per
tracker marks the youngest of its ID, found by comparing the IDs of the 16 trackers); a tracker
whose burst is complete, whose lines are all acknowledged and whose predecessor has answered is
eligible, and a round-robin arbiter moves one a cycle into the B output register (the tracker is
then free). B is valid two cycles after the last completion.

Atomic transactions
-------------------

An AW with AWATOP[5:4] not zero is an AMBA 5 atomic transaction (AMBA AXI Protocol
Specification, atomic transactions). ``axl_port_atop`` decodes it at the AW queue input:

* type AWATOP[5:4]: 01 AtomicStore, 10 AtomicLoad (operation AWATOP[2:0]: add, clear,
  exclusive-or, set, signed max, signed min, unsigned max, unsigned min; AWATOP[3] the
  endianness, 1 big), 11 with AWATOP[3:0] = 0000 AtomicSwap or 0001 AtomicCompare; the other
  encodings of type 11 are reserved and illegal. The front end passes AWATOP unchanged to the
  bank, whose atomic unit performs the operation.
* legal shapes: Store, Load and Swap send 1, 2, 4 or 8 bytes in one beat (AWLEN = 0, AWSIZE the
  size), the address aligned to the size, INCR. Compare sends 2, 4, 8 or 16 bytes (a compare and
  a swap value of 1 to 8 bytes each), the address aligned to the operand (half the outbound
  data): in one INCR beat when it fits the bus, else in two full-width beats (a 16-byte Compare
  on a 64-bit port), INCR when the address is aligned to the whole 16 bytes, WRAP when it is
  the upper half. AWLOCK must be low (an atomic is never exclusive). A 32-byte Compare, a
  misaligned atomic, a reserved encoding, another burst type (FIXED included), AWLOCK set, or
  more beats than the size needs (narrow multi-beat bursts, more than two beats) is illegal:
  the burst takes its W beats, answers B SLVERR and, for Load, Swap and Compare, R beats with
  SLVERR, and nothing is sent to a bank.
* R beats of Load, Swap and Compare, also for an illegal shape: AWLEN+1 for Load and Swap, half
  of them (at least one) for Compare, one beat for every legal shape, all with RID = AWID. A
  reserved encoding returns no R beats.
* data placement: the outbound data sits at its addresses, the compare value at AWADDR and the
  swap value in the other half of the 2 x operand aligned window (AWADDR XOR operand size):
  the AXI rule that the compare value is sent at the addressed location, first on the bus. An
  atomic beat carries its whole AWSIZE-aligned container (a one-beat Compare addressed to its
  upper half sends the swap value below AWADDR), and WSTRB is not used for it (the protocol
  requires the strobes of the data set).

A legal atomic is one line request: ``op`` = ``AXL_OP_ATOMIC``, ``atop`` = AWATOP, ``size`` =
log2 of the operand (half the outbound size for Compare), ``offset`` = AWADDR[5:0], ``wtrk``,
and for Load, Swap and Compare ``rob_slot``; its buffer slot holds the outbound bytes at their
line lanes and a mask of exactly those bytes. The bank answers one completion (the B response) and,
for Load, Swap and Compare, both halves of the line with the original data to ``rob_slot``; the
front end returns the bus word that holds the operand (its bytes at the lanes of AWADDR) on R.
In the scratchpad window an atomic carries ``scratch`` and ``sp_way`` and is performed by the
bank; in the aperture outside the window it answers B DECERR (and R beats DECERR) and is not
sent.

Read slot of an atomic. The R of an atomic counts against the port's 32 reads outstanding: it
takes a reorder buffer slot, which is also its read tracker. At the atomic's first W beat, when
its answer is known (OKAY, SLVERR or DECERR), the write side queues an atomic read job (two
entries; W stalls while it is full). The read side takes these jobs into its job queue ahead of
AR. The item of an answered atomic takes an error slot, like a FIXED burst. The item of a
performed atomic (one beat at the operand) takes a data slot without a request and pushes the
slot number into a four-entry queue toward the write side; the atomic's line, at the line queue
head, issues only with the slot at that queue's head. Slots therefore go to atomics in AW order.

Ordering and deadlock. AXI forbids an ID of an atomic to be used by outstanding non-atomic
transactions, so there is no order to keep between an atomic's R and plain reads; the reorder
buffer still orders them within an ID, and orders R of atomics of one ID in AW order. B of an
atomic is ordered with other writes of its ID by the write trackers; its R and its B are not
ordered with each other. No cycle of waits exists: a performed atomic waits for a slot only
while every slot is held by reads (whose requests have issued and whose data always comes) or
by earlier atomics (which are ahead in the in-order write path and so issue first); the slot
queue holds at most the atomics of the line queue and the open line, and the read side waits
for room in it while the write side pops it. An AW accepted while all 32 slots are taken
therefore waits at the line queue head, W stops when the line queue is full, and both resume
as read data drains. Slot and tracker exist before the request leaves, so the read data and the
completion of an atomic are always accepted.

Exclusive accesses
------------------

``axl_port_excl`` is the port's exclusive monitor (architecture, Exclusive accesses). An access
with AxLOCK set is exclusive only within the AXI4 rules (AMBA AXI Protocol Specification,
exclusive accesses: total bytes (AxLEN+1) x 2^AxSIZE a power of two up to 128, the address
aligned to the total, at most 16 beats) and only if it lies in one line (total up to 64 bytes);
``axl_port_excl_rule`` checks this at the AR and AW queue inputs. An access with AxLOCK that
breaks the rules, or a 128-byte one, is performed as a normal access and answered OKAY. FIXED
bursts answer SLVERR and atomics are never exclusive.

Reservation. A slot holds (ID, line, size), the size being the AxSIZE and AxLEN of the
exclusive read. It covers the whole 64-byte line: the bank's slot table records the line, and
any write to the line at the bank's S2 (from any port or source, including atomics,
non-allocating write-backs and scratchpad writes) clears it there. Replacement is least
recently used: a slot becomes the youngest when an exclusive read takes it (new or refreshed by
the same ID).

* Exclusive read: at its line request the read takes the slot of its ID if one is valid (a new
  exclusive read of an ID replaces that ID's reservation), else a free slot, else the least
  recently used valid slot; the request carries ``excl`` = 1 and ``excl_slot`` and the bank
  records the line at S2. Its R beats answer EXOKAY (an error answer stays an error). An
  exclusive read in the aperture outside the window answers DECERR and reserves nothing. An
  exclusive read that the bank answers SLVERR at S2 (a poisoned line, an uncorrectable tag, or
  an uncorrectable word of a dirty line found in S4, whose retry answers at S2) records no
  reservation: the bank clears its slot's entry, and the exclusive write of the ID that
  follows fails there (OKAY, nothing written) although the front end's slot still matches. The
  same holds for an exclusive read that misses and whose refill fails downstream (SLVERR or
  DECERR): the bank clears the entry at the FILL that carries the error (Bank chapter,
  Operations, exclusives), before any later access of the line reaches S2.
* Exclusive write: at its first W beat it looks for a valid slot of its ID, line and size (AXI
  requires the address, size and length of an exclusive write to equal those of its exclusive
  read; a write whose AxSIZE or AxLEN differs finds no slot and fails). With one, its line
  request carries ``excl`` = 1 and the slot, and the bank performs it with EXOKAY
  if its table entry is still valid for the line, else drops it with OKAY (nothing written).
  Without one the front end fails it: the W beats are taken, nothing is sent, B answers OKAY in
  ID order. Either way the decision ends the ID's reservation (also when the write answers
  DECERR in the aperture).
* A slot whose exclusive write went to the bank is held until that write's completion returns
  (matched by its write tracker), and is not given to another ID meanwhile, so that a younger
  reservation of the same slot cannot overwrite the bank's entry before the write is decided
  there. An exclusive read that finds every slot held waits (completions always come).
* An exclusive access in the scratchpad window is served like any other: the read reserves
  its line (``scratch`` and ``excl`` both set), the write carries its slot and the bank decides
  it at S2 against its slot table.
* An exclusive read and an exclusive write of one ID decided in the same cycle: the read's new
  reservation stands. A requester that starts the write before its read has completed may see
  it fail.

Issue and credits
-----------------

``axl_port_issue`` has one ``axl_credit_cnt`` per bank, reset to ``AXL_VOQ_DEPTH``; a request
takes one of its bank, ``req_credit_i[b]`` returns one. The read item (with a free slot) and the
line queue head each need a credit of their own bank; when both can go, the one that lost last
time wins (alternating priority), otherwise whichever can go. ``req_valid_o`` is combinational
from the front end's registers and the credit counters, never from a crossbar signal of the
same cycle. Reads need a quarter line request per R beat, so one request a cycle serves both.

Hazards and ordering
--------------------

* Two requests of the port to one line leave in the order the bursts were accepted within each
  of the read and write paths; between a read and a write of different IDs AXI gives no order.
* ``rdata_i`` and ``wack_i`` are always accepted: the slot or tracker exists before its request
  leaves.
* A RAM read never targets a half written in the same cycle: only halves with their valid bit
  registered are read, the arriving half is taken from ``rdata_i``.
* A slot cannot be reallocated while a half of its line is still to come.

Error cases
-----------

============================================ ===================================================
case                                         answer
============================================ ===================================================
FIXED burst                                  R: AxLEN+1 beats SLVERR; W consumed, B SLVERR
aperture, outside the window (or no way)     R: DECERR beats; W consumed, B DECERR
illegal atomic (section Atomic transactions) B SLVERR; Load, Swap, Compare also R beats SLVERR
atomic outside the window (aperture)         B DECERR; Load, Swap, Compare also R beats DECERR
bank answers SLVERR or DECERR for a half     R beats of that half carry it
a line of a write answers an error           B carries the first error of the burst
exclusive outside the rules, or 128 bytes    performed as normal, OKAY
exclusive write without its reservation      not performed, B OKAY
============================================ ===================================================

Assertions
----------

Handshake stability of R and B, AR/AW only after ``init_done_i``, AR/AW/W valid held until
ready, no allocation of a used slot or tracker, a performed atomic in one line and its read item
in one beat, an exclusive read in one line and only with a reservation slot, one-hot reservation
lookups and replacement choice, room in the atomic queues before a push, read data only for an
allocated data slot and each half once, completions only for a tracker with lines outstanding,
one source per planned beat, cursor slot allocated and started, one-hot arbiter grants, read and
write grants exclusive, a request only with a credit of its bank, bank index in range, a
scratchpad line request only with its way's bit of ``sp_pend_ways_o`` set or in the cycle it
is decoded, no unknown value on any valid or on a payload while valid; at most one youngest
flag per ID and only on an allocated slot or a used tracker; the line queue's entry of the
previous cycle equal to its push, its head held without a pop and a push into an empty queue the
next head; the output register's data enabled whenever a beat must be held there, and the
idle-cursor take equal to the planned one. The common cells carry their own FIFO and credit
assertions.

Verification
------------

``dv/unit/port/tb_axl_port_fe.sv`` (Gateway; with ``+define+AXL_CONTROLLER`` the Controller
point, 64-bit data, one bank, two partitions) drives the port with directed and random bursts
and answers line requests with a behavioural bank: per-bank queues bounded by the credits,
random service, and read halves and completions after random delays in random order across
requests (both halves of a line in either order). It reads a write's line through the write line
buffer's read port the cycle after the command arrives, as the request crossbar does, checks
that no slot is named by two commands at once and that reads carry no slot, and performs the
write with the line it read. The bank model performs atomics with the
test's own ALU (written from the AXI operation definitions) and keeps an exclusive slot table as
the architecture describes the bank's. Expected data and responses come from the test's own byte
memory, updated from the AXI write rules, its own atomic legality rules and ALU, and its own
exclusive rules; written pages are read back through the port. The bank model checks every
request's bank (its own hash, or the window mapping), way, partition fold, hint, allocate, QoS
and exclusive flag, every atomic request's line, offset, size, AWATOP, mask and data against the
test's expected layout (in AW order), and that no request reaches a DECERR address or the line
of an exclusive write that must fail. Directed parts: AR and AW held before ``init_done``,
9-cycle read latency, 256-beat read and write at one beat per cycle, atomics in the window,
exclusive sequences (pass, fail at the bank after another ID's write, fail without a
reservation, eight reservations and least recently used replacement, replacement by the same
ID and end by a failed write, a write of another size than the read's fails in the front end,
misaligned and 128-byte exclusives performed as normal, a whole-line WRAP exclusive), a window
of one way and of ways-1 ways set at run time (a line of every way slot of the aperture
written, read and hit by an AtomicLoad: inside the window at its way, above it DECERR), whole
aperture DECERR with no scratchpad way. Random part: INCR, WRAP and FIXED, sizes 1 byte to the bus width, unaligned
starts, 1 to 256 beats, exclusives (within and outside the rules), atomics of every type with
legal and illegal sizes, alignments, beat counts and bursts, Compare values equal and unequal to
memory, window and DECERR areas, RREADY and BREADY backpressure, gaps on AR, AW and W. The test
requires minimum counts of performed, illegal and DECERR atomics, checked atomic R values and
EXOKAY answers.
Pending scratchpad items: the test keeps its own count per way of the scratchpad line items
the port must hold, from the bursts it sent and the line requests it has seen (a read burst in
the window of n lines holds n-1 lines after its first request; a performed write burst in the
window holds its lines from its first W beat to each line's request), and checks every cycle
that ``sp_pend_ways_o`` has the bit of every way with a held item set (the issue cycle
included), that no bit is set for a way the model held nothing of in this cycle and the one
before, and that no bit beyond the configured ways is set. Besides the random traffic, a
directed part writes three-line bursts into two way slots of the window with W valid in one
cycle of five, so that write lines are held for long. The test requires a minimum number of
cycles with held read and held write items, and nothing held at the end.