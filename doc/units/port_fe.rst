Port front end (``rtl/port``)
=============================

``axl_port_fe`` is one AXI4 subordinate port of the cache. It splits bursts into line requests
to the banks, keeps R and B in order within an ID, holds the read reorder buffer and gathers
write data per line. Its port list is that of the Interfaces chapter (Unit port lists). One
instance serves each requester port (``PortIdx``); every configuration point uses the same
source (data width 64 or 128 bits, one to four banks).

Structure
---------

================== =============================================================================
module             function
================== =============================================================================
``axl_port_rd``    AR job queue (two entries), FIXED decode, walk of the head burst one line item
                   a cycle, bank hash or scratchpad mapping, request fields
``axl_port_rob``   32 reorder buffer slots over one ``axl_ram_1r1w`` (64 half lines of 256 bits),
                   per-ID order, beat cursor, R output with bypass
``axl_port_wr``    AW job queue (two entries), atomic read-response queue (two entries), W walk,
                   per-line gather with byte mask, line queue (two entries)
``axl_port_wtrk``  16 write trackers, response merge, per-ID B order, B output register
``axl_port_issue`` per-bank credit counters, read/write arbitration of the one request output
``axl_port_split`` combinational: beats of a line item, wrap mask, address of the next item
``axl_port_apdec`` combinational: scratchpad aperture and window decode, direct bank and way
================== =============================================================================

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
(ARCACHE[2] for reads, AWCACHE[3] for writes), ``port`` = ``PortIdx``, ``rob_slot`` (reads) or
``wtrk`` (writes). Exclusive accesses (AxLOCK) are performed as normal accesses (``excl`` = 0)
and answered OKAY.

Scratchpad aperture
-------------------

``axl_port_apdec`` decodes the aperture [``sp_base``, ``sp_base`` + capacity), with the base
aligned to the capacity. With k = ``cfg.sp_ways`` open ways the window is the first
k x (capacity / ways) bytes. For L = offset >> 6 the request carries ``scratch`` = 1, bank
L[b-1:0], ``sp_way`` = (ways-1) - (L >> (b+s)), and ``la`` the line address (its set bits are
L's, the base being aligned). Outside the window, and with k = 0 everywhere in the aperture, the
access gets DECERR and nothing is sent: reads return DECERR beats, writes take their W beats
and answer B DECERR. The window edges are multiples of 4 KiB, so a legal burst lies wholly on
one side; reads decode each item, writes decode the first beat and hold the decision for the
burst. Outside the aperture the bank comes from ``axl_bank_hash`` with ``cfg.hash_mask``.

Read path
---------

Pipeline, unloaded read hit (edges after the AR handshake, edge 0):

==== ============================================================================================
edge event
==== ============================================================================================
0    AR handshake: the burst is written into the AR job queue
1    the queue head gives the first line item combinationally; with a free slot and a credit
     of its bank the request is on ``req_valid_o`` in cycle 1 and written into the request
     crossbar queue at edge 1; the slot is allocated at the same edge
8    the response crossbar output register holds the first half (``rdata_valid_i``); the ROB
     shows the beat on R in the same cycle (bypass around the RAM)
9    first R handshake (with RREADY high); further beats at one per cycle
==== ============================================================================================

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
ID that has not yet handed out its last beat (a table of 64 IDs gives it). A slot may start only
when that predecessor has handed out its last beat (into the output register or straight onto
R). Slots of different IDs are independent, so R interleaves IDs at slot (line) boundaries,
which AXI4 allows; beats of one slot are never interleaved with others.

Cursor and output. The cursor holds the started slot and its next beat (offset, beats left).
When the cursor is idle a slot is chosen: a half arriving on ``rdata_i`` for a startable slot
whose first beat it holds is taken directly (so it can be bypassed), else a round-robin arbiter
(``axl_rr_arb``) picks among startable slots whose first half is stored (or that carry an error
code). While the cursor hands out a slot's last beat the arbiter picks the next slot, including
the successor of that slot, so consecutive lines of a burst follow without a bubble.

Each cycle the next beat comes from one of three sources:

* bypass: the output register is empty and the beat's half is arriving on ``rdata_i`` now: R
  shows the beat from ``rdata_i`` in the same cycle;
* RAM: the beat's half is stored; its RAM read is planned one cycle ahead (the read address is
  issued while the previous beat is on R), so stored beats flow at one per cycle;
* register: the beat's half is arriving now but the R output is busy this cycle, or the beat
  follows a bypassed beat in the same half (the RAM returns the old data for an address written
  in the same cycle): the beat is taken from ``rdata_i`` into the output register.

Up to two beats of the cursor's slot are consumed a cycle (a bypassed beat and the planned
one). A beat that is shown but not accepted (RREADY low) moves into the output register, so
RVALID and the payload stay stable until the handshake. Error beats carry zero data and the
slot's code; data beats carry the response of their half.

Write path
----------

AW bursts enter a two-entry job queue (held until ``init_done_i``). The W walk takes the head
burst's beats one per cycle: the first beat allocates a write tracker (``axl_port_wtrk``); each
beat's active lanes (from its address and size: a narrow or unaligned beat uses only part of the
bus word) under WSTRB are merged byte by byte into the line being gathered, and set its byte
mask. The line is complete at its last beat by the burst's beat count (the last beat of the
line, or of the burst; WLAST is checked against the count by an assertion). A complete line,
data outside the mask zeroed, moves with its command into a two-entry line queue; so the open
gather line and the queued lines give three buffers and W runs at one beat per cycle while the
lines issue. A write line request issues only from the line queue, that is with all its data.
W ready needs the burst's AW, a tracker for a new burst and room in the line queue.

Write trackers. 16, one per burst in flight. A tracker counts its lines queued minus the
completions received (``wack_i.wtrk``), notes the burst's last beat, and merges the responses:
SLVERR or DECERR win over OKAY (the first error is kept), EXOKAY only if every line answered
EXOKAY. Like the read slots it records the youngest earlier tracker of its ID; a tracker whose
burst is complete, whose lines are all acknowledged and whose predecessor has answered is
eligible, and a round-robin arbiter moves one a cycle into the B output register (the tracker is
then free). B is valid two cycles after the last completion.

Atomics (AWATOP not zero) are not performed yet: the burst takes its W beats and answers B
SLVERR. AtomicLoad, AtomicSwap and AtomicCompare also queue a read response with the AWID: as
many beats as the write data for Load and Swap (AWLEN+1), half the write data for Compare (one
beat, since its write data is at most two beats). The read side takes these into its job queue
ahead of AR (AR ready is low while one waits) and answers them with SLVERR beats through the
reorder buffer, in order with other reads of that ID.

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
atomic (any AWATOP)                          B SLVERR; Load, Swap, Compare also R beats SLVERR
bank answers SLVERR or DECERR for a half     R beats of that half carry it
a line of a write answers an error           B carries the first error of the burst
exclusive (AxLOCK)                           performed as normal, OKAY
============================================ ===================================================

Assertions
----------

Handshake stability of R and B, AR/AW only after ``init_done_i``, AR/AW/W valid held until
ready, no allocation of a used slot or tracker, read data only for an allocated data slot and
each half once, completions only for a tracker with lines outstanding, one source per planned
beat, cursor slot allocated and started, one-hot arbiter grants, read and write grants
exclusive, a request only with a credit of its bank, bank index in range, no unknown value on
any valid or on a payload while valid. The common cells carry their own FIFO and credit
assertions.

Verification
------------

``dv/unit/port/tb_axl_port_fe.sv`` (Gateway; with ``+define+AXL_CONTROLLER`` the Controller
point, 64-bit data, one bank, two partitions) drives the port with directed and random bursts
and answers line requests with a behavioural bank: per-bank queues bounded by the credits,
random service, and read halves and completions after random delays in random order across
requests (both halves of a line in either order). Expected data and responses come from the
test's own byte memory, updated from the AXI write rules; written pages are read back through
the port. The bank model checks every request's bank (its own hash, or the window mapping), way,
partition fold, hint, allocate and QoS, and that no request reaches a DECERR address. Directed
parts: AR and AW held before ``init_done``, 9-cycle read latency, 256-beat read and write at one
beat per cycle, whole aperture DECERR with no scratchpad way. Random part: INCR, WRAP and FIXED,
sizes 1 byte to the bus width, unaligned starts, 1 to 256 beats, exclusives, the four atomic
kinds, window and DECERR areas, RREADY and BREADY backpressure, gaps on AR, AW and W.

Not yet built: exclusive monitor (eight reservations), atomics performed in the bank.
