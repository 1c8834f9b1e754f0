Stream prefetcher (``axl_prefetcher``)
======================================

One central unit. It detects ascending streams from the demand misses of every bank, gives each
stream an adaptive depth under a global line budget, and presents prefetches to the banks' S0
through one request register per bank, nearest line first. A stream's next line advances only
when a bank takes it, and a bank takes a prefetch only when it has an MSHR for it above the
reserve, so no prefetch is lost to a resource shortage. Prefetches stop at a programmable
boundary (4 KiB to 2 MiB) and continue into the next region when the demand does.

Requirements: "Stream prefetcher: a central unit that detects ascending streams from demand
misses across all banks. Each stream has an adaptive depth: a demand hit on a line still in
flight raises that stream's depth, taken from the least recently hit stream, under a global line
budget. Prefetches throttle when MSHRs run short." Performance: with eight concurrent ascending
streams, at least 90% of demand reads hit after each stream's first four lines (measured by the
Test plan's ``perf_prefetch``, section Tests: one whole-line read every 24 cycles a stream; a
hit is a read answered at most 20 cycles after its AR; at the default boundary with hint 0,
and once more with hint 3). AxUSER = ``{hint[1:0], partition[2:0]}``; hint 0 default, 1 no
prefetch, 2 stream (a miss allocates at once), 3 as 0 and the stream may cross the stop
boundary (``AXL_HINT_CROSS``).

Specification
-------------

Module and ports
~~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module axl_prefetcher import axl_pkg::*; #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic                                   clk_i,
     input  logic                                   rst_ni,
     input  axl_reg_cfg_t                           cfg_i,  // pf_enable, pf_boundary, hash_mask
     // events from the banks (valid pulses, never back-pressured; dropped at a full queue)
     input  logic        [Cfg.num_banks-1:0]        evt_valid_i,
     input  axl_pf_evt_t [Cfg.num_banks-1:0]        evt_i,
     // prefetch requests to the banks' S0 (valid/ready; valid and payload held until ready;
     // ready means the bank took the line, and only then does the stream's next line advance)
     output logic        [Cfg.num_banks-1:0]        req_valid_o,
     output axl_pf_req_t [Cfg.num_banks-1:0]        req_o,
     input  logic        [Cfg.num_banks-1:0]        req_ready_i,
     input  logic        [Cfg.num_banks-1:0]        pause_i,      // bank free MSHRs <= reserve
     // status
     output logic [AXL_BANK_IDX_W:0]                evt_drop_o,   // events dropped
     output logic [AXL_MAX_STREAMS-1:0]             stream_valid_o,
     output logic [AXL_MAX_STREAMS-1:0][AXL_PF_DEPTH_W-1:0] stream_depth_o
   );

``axl_pkg`` fixes ``AXL_MAX_STREAMS`` = 16, ``AXL_PF_DEPTH_W`` = 7 (a depth or line count, 0 to
64), ``AXL_PF_MAX_DEPTH`` = 32, ``AXL_PF_EVQ_DEPTH`` = 2 (event queue entries per bank),
``AXL_PF_FILTER_TAG_W`` = 16,
``AXL_PF_BOUND_MAX`` = 9 and ``AXL_PF_REGION_W`` = 15 (2 MiB of lines);
``axl_pf_filter_depth(Cfg)`` = max(8, 2 x ``Cfg.num_streams``) (32 on Gateway, 8 on Controller
and Midpoint).
Entries of ``stream_valid_o`` and ``stream_depth_o`` at or above ``Cfg.num_streams`` read 0; both
are registered state, for coverage, tests and a future status register. ``evt_drop_o`` is the
number of events the intake drops in the same cycle (events whose bank's queue is full, not
registered).

Definitions
~~~~~~~~~~~

* LA: the 34-bit line address. With k = ``PF_BOUNDARY`` (0 to 9, stop boundary 4 KiB << k),
  region(LA) = LA >> (6 + k); region2M(LA) = LA >> 15 (2 MiB). The stop region of a stream is
  region(last), or region2M(last) when the stream may cross (below).
* Stream s: valid, last (the line of its newest demand access), next (the next line it will
  prefetch), depth d (1 to ``AXL_PF_MAX_DEPTH`` = 32 lines), part (partition of the demand
  that allocated it), cross (the newest event that allocated or trained it carried hint 3),
  and a recency order for "least recently hit".
* Budget B = ``Cfg.pf_budget``; D0 = B / ``Cfg.num_streams`` (a constant: 4 on all three
  presets). Invariant: the sum of the depths of valid streams is at most B (an assertion checks
  it). pool = B - sum.
* Recent-miss filter: the last F = ``axl_pf_filter_depth(Cfg)`` demand misses (FIFO),
  excluding hint 1; each entry holds fold(line + 1), where fold(x) = x[15:0] XOR x[31:16] XOR x[33:32]
  (``axl_pf_fold``). "L - 1 missed recently" means fold(L) equals an entry. Two lines with the
  same fold are rare; a false match only allocates a stream.

Event intake
~~~~~~~~~~~~

* Each bank's events enter that bank's event queue of 2 entries. Each cycle the head of one
  non-empty queue is taken, round-robin over the banks (the bank after the one taken last
  first, bank 0 first after reset), into a registered stage, so the match below runs on
  registered inputs. An event that finds its queue full (2 entries before this cycle's take)
  is dropped and counted on ``evt_drop_o``; no event is dropped while its queue has room.
  The stream table takes one event a cycle, as many as the banks can send on average; the
  queues absorb the cycles in which several banks report at once.
* Events with hint ``AXL_HINT_NOPF`` are ignored (taken, no effect). With ``pf_enable`` = 0
  events still train the streams, but no request is chosen; a request already in a slot stays
  until its bank takes it (Issue).
* The event line is compared in parallel with every stream (registered match, the next cycle
  acts). "L is in stream s's window" means s.valid and s.last < L <= s.last + s.d + 1 (line
  address arithmetic; the window may cross into the next page only by this rule).

Event semantics
~~~~~~~~~~~~~~~

MISS(L) (demand miss), HIT_PF(L) (first demand hit on a prefetched line), HIT_INFL(L) (demand
access met an in-flight prefetch):

1. If L is in the window of some stream s (the lowest index if several): s.last = L (when L is
   past the stream's stop region, the stream follows the demand into the next region: page
   continuation, below); s.cross = (hint = 3); s.next = max(s.next, L + 1); s becomes the most
   recently hit stream. If the event
   is HIT_INFL, s.d increases by one (up to ``AXL_PF_MAX_DEPTH``): from the pool if pool > 0,
   else taken from the least recently hit other valid stream whose depth exceeds 1 (its depth
   decreases by one); if there is none, no change.
2. Else if the event is MISS and ((L - 1) is in the recent-miss filter or the hint is
   ``AXL_HINT_STREAM``): a stream is allocated: an invalid entry (lowest index) if any, else the
   least recently hit stream is replaced (its depth returns to the pool first). New stream:
   last = L, next = L + 1, part = the event's partition, cross = (hint = 3), most recently hit,
   d = min(D0, pool); if that is 0, d = 1 taken from the least recently hit stream whose depth
   exceeds 1 (one always exists, since B >= the stream count).
3. Else nothing (HIT_PF and HIT_INFL outside every window change nothing).

A MISS is always pushed into the recent-miss filter (after the step above). Only ascending
streams are detected.

Issue
~~~~~

* Stream s wants to issue when s.valid, s.next <= s.last + s.d and s.next is in the stream's
  stop region: region(s.next) = region(s.last), or, with s.cross, region2M(s.next) =
  region2M(s.last). Prefetches stop at the stop boundary (``PF_BOUNDARY``, 4 KiB at reset); a
  stream whose demand carries hint 3 is not stopped by it, but like every stream it waits at a
  2 MiB boundary (the largest the register allows) for its demand to cross, since the bank
  hash of its region is kept per 2 MiB region.
* Each bank has one request register (its slot) toward its S0. A stream is busy while a request
  of its own is in a slot or was taken and its take is not yet applied (below). Whether a stream
  wants to issue, and the bank of its next line (hash(s.next), ``axl_bank_hash`` with
  ``cfg_i.hash_mask``), are registered each cycle (the stream's candidate); a stream whose state
  changed at the last edge (training, allocation, a take applied, a depth change, a flush)
  waits one cycle for its new candidate, and so does every stream in the cycle a new
  ``PF_BOUNDARY`` value reaches the issue choice (its candidates were computed with the old
  value: the choice compares the boundary with the one the candidates were computed with).
  Each cycle, if ``pf_enable`` is set, one stream is chosen per pair of banks (banks b with the
  same b mod 2; per bank on Midpoint, one for the single bank of Controller) among the
  candidates of those banks that are not busy and whose bank has a free slot and is not paused:
  the most urgent, that is the stream whose next line is nearest its last demand line (the
  smallest s.next - s.last), round-robin among equals (the stream after the one chosen last
  first). Its request
  ``axl_pf_req_t'{la: s.next, part: s.part}`` is loaded into that bank's slot and presented to
  the bank from the next cycle, valid and payload held until the bank takes it (ready). So per
  bank the streams that want the bank are served nearest line first, a bank is given at most one
  new request every second cycle, up to two requests are chosen a cycle, and each stream has at
  most one request in the slots.
* Admission before the pointer moves: s.next does not change when the request is loaded. It
  advances by one when the bank takes the request (the handshake), applied to the stream table
  the cycle after the handshake; the stream is busy until then and its candidate is renewed the
  cycle after, so its following line is chosen at the earliest then and presented the cycle
  after (a stream issues at most one line every four cycles). A bank takes a prefetch only when it will allocate an MSHR for it or drop it
  because the line is resident or already in flight (Bank side): so no prefetch is lost between
  the stream and the bank, and a bank that has no MSHR for it leaves the line with its stream,
  which issues nothing behind it in the meantime.
* A request is live while its line is still its stream's next line. A training that moves
  s.next to L + 1 (the demand reached or passed the line), an allocation of the stream's entry
  and a flush of the table make it stale; a stale request is still presented until taken (the
  handshake rule) and its take changes nothing, and its stream is not busy, so it issues from
  its new next line at once (into another bank; the bank of the stale request is served when
  that request is taken).
* Page continuation: a stream that stopped at the end of its stop region keeps its entry and
  its depth. The first demand event (miss, first hit on a prefetched line, or hit in flight) on
  one of the first lines of the next region (within the window: L <= s.last + s.d + 1) trains
  it like any other: last moves into the new region, the stream's candidate is renewed in the
  next cycle and it is chosen from the cycle after (L + 1 first, being the nearest line of every
  stream), presented to its bank the cycle after its choice.
* A bank with ``pause_i`` high is given no new request (a request already in its slot stays):
  ``pf_pause`` is the bank's MSHR reserve (free MSHRs at or below ``PF_MSHR_RESERVE``), a hint
  that keeps requests the bank would not take from occupying its slot; the bank's own admission
  is what guarantees the rule above.
* With ``pf_enable`` = 0 nothing new is chosen; a request already in a slot stays until the bank
  takes it, and its take is applied.
* A prefetch whose refill fails downstream (SLVERR or DECERR) and that no demand access met is
  dropped silently: the line is not allocated, nothing is logged and no interrupt is raised;
  the bank pulses ``evt_pf_err_o`` and ``PF_ERR_COUNT`` counts it. A refill error of a
  prefetch that a demand access met is an ordinary refill error (logged, answered to the
  demand with the error).

Bank side
~~~~~~~~~

The bank reports MISS on a demand miss, HIT_PF on the first demand hit of a line filled by a
prefetch, and HIT_INFL when a demand access meets an MSHR allocated by a prefetch. Prefetched
lines allocate into the partition given in the request.

Prefetch admission (``axl_bank_pf_adm``, in the bank's S0): the prefetch input is a valid/ready
handshake per bank carrying ``axl_pf_req_t``, and ready means the bank has taken the line: it
will allocate an MSHR for it, or drop it only because the line is resident or already has an
MSHR (or its partition has no cache way at all, so that no way can ever hold it). The admission
depends on the bank's state only, not on the stream table, so several prefetch sources may
share a bank's input through a merge. The bank offers a prefetch to its S0 arbiter only while

* free MSHRs - (an allocation decided in S3) - (each demand or prefetch operation in S1 and S2,
  counted as an allocation) > ``PF_MSHR_RESERVE``: every allocation that can be made ahead of
  the prefetch is counted, so the prefetch finds its MSHR above the reserve in S2 (an
  assertion checks it);
* no older operation in S1 or S2 may write the tags of its set by the time it reaches S2 (a
  demand, prefetch or maintenance operation of that set, or a FILL, whose line S0 does not
  see), and S3 does not write them: without this hold, streams that walk the same sets of a
  bank (regions a large power of two apart) meet set hazards at S2;
* the again queue (two entries) has room for it and for every prefetch in S1 and S2.

S2 allocates the prefetch, or drops it when its line is resident or has an MSHR (or its
partition has no cache way), and in every other case gives it back: a set hazard, a tag error
(corrected or invalidated in that pass), an order, line or lock hazard, every allowed way of the
set fill-pending, no eviction entry for a dirty victim, no MSHR above the reserve. A prefetch
given back enters the bank's again queue, whose head is offered to S0 before the input, under
the same MSHR and set tests. So no prefetch is lost to a resource shortage or a hazard; an
assertion checks that every prefetch leaving S2 is allocated, dropped for one of those reasons
or given back, and one that the again queue never overflows.

Registers
~~~~~~~~~

``CTRL.PF_ENABLE`` (reset 1), ``PF_MSHR_RESERVE`` (0x084, [4:0], reset 1 on every
configuration, chosen below, Measured),
``PF_BOUNDARY`` (0x094, [3:0], stop boundary 4 KiB << value, reset 0, values above 9 refused),
and the counters ``PF_ISSUED_COUNT`` (0x14C), ``PF_USEFUL_COUNT`` (0x150), ``PF_LATE_COUNT``
(0x154), ``PF_DROP_COUNT`` (0x158) and ``PF_ERR_COUNT`` (0x160), each cleared by a write and
summed over the banks; they count the ``axl_unit_status_t`` pulses ``evt_pf_issued``,
``evt_pf_useful``, ``evt_pf_late`` and ``evt_pf_err`` of the banks and the prefetcher's
``pf_evt_drop`` (Registers chapter). The register block keeps PF_MSHR_RESERVE and PF_BOUNDARY
in ``axl_regs_pf``.

Microarchitecture
-----------------

Submodules under ``rtl/pf``:

================= ================================================================================
module            function
================= ================================================================================
``axl_pf_intake`` event queue per bank (``axl_fifo``, 2 entries), round-robin take of one
                  event a cycle, drop count, intake register
``axl_pf_table``  stream table: match stage, update stage, depth budget
``axl_pf_filter`` recent-miss filter, ``axl_pf_filter_depth(Cfg)`` folded entries
``axl_pf_lru``    least-recently-hit order (age matrix) and its three picks
``axl_pf_issue``  stop test and bank of each stream's next line (registered candidates), the
                  urgency choice of one stream a cycle per pair of banks (nearest next line,
                  round-robin among equals), pause register, slots
``axl_pf_slot``   request register toward one bank, with its stream, liveness and the take
                  applied to the stream table the cycle after the handshake
================= ================================================================================

Stream state
~~~~~~~~~~~~

Each stream keeps ``last`` (34 bits), ``ahead`` = next - last, its depth, its partition, its
cross flag and the bank hash of the 2 MiB region of last. A stream only prefetches within the
stop region of its last line, which lies inside the 2 MiB region of last (boundaries are at most
2 MiB), and next = last + ahead with 1 <= ahead <= d + 1 (at most ``AXL_PF_MAX_DEPTH`` + 1; a
donor's ahead may exceed its reduced depth by one until its demand moves on). Storing ahead
instead of next keeps every issue and training calculation narrow:

* off = last[14:0] + ahead (16 bits: the line's offset in the 2 MiB region, with carry);
* wants to issue: ahead <= d, no carry out of bit 14, and, unless the stream may cross, no
  change of off's bits at and above 6 + ``PF_BOUNDARY`` against last[14:0] (a mask of the
  registered boundary value);
* the issued line: {last[33:15], off[14:0]};
* training by L: ahead becomes max(ahead + issued - (L - last), 1), where issued is 1 if the
  stream issues in the same cycle, so a same-cycle issue and training merge without a lost
  update.

The bank of the next line is the 2 MiB-region part of the hash XOR the hash of the 15 offset
bits. The hash is linear, so the region part (computed once per event in the match stage) is
stored per stream and a hash over 13 or 14 bits is evaluated per stream per cycle. When the
hash masks change the stored region hashes are stale, so the prefetcher invalidates every
stream (and issues nothing that cycle). ``cfg_i.pf_enable``, ``cfg_i.pf_boundary`` and
``cfg_i.hash_mask`` are registered on entry, so that none reaches the issue choice or the stream
table from the register block in the same cycle: an enable or boundary change takes effect one
cycle later, and a mask change invalidates the streams the cycle after it (the issue and region
hashes then use the new masks). The register block allows a mask write only while no line is
valid; software should also clear ``CTRL.PF_ENABLE`` first, so that no prefetch is presented
across the change.

Pipeline
~~~~~~~~

=========== ===========================================================================
cycle       work
=========== ===========================================================================
queue       the bank's event enters its event queue (or is dropped, counted, when full)
intake      round-robin take of one queue head; event registered
match       L - last for every stream in parallel (34-bit subtracts), kept as "distance
            1 to 127" and its low 7 bits; the same against the line of the event now in
            the update stage (bypass); recent-miss filter test (folds); hash of the 2 MiB
            region of L; registered
update      window test (distance <= d + 1) against the registered depths, lowest match,
            training or allocation, depth raise or steal, running depth total, LRU touch,
            filter push; the stream written is remembered for the next event's bypass
=========== ===========================================================================

Back-to-back events: the event in the match stage is one cycle behind the one in the update
stage and so does not see its update in the table registers. The update changes the last line
of at most one stream (the trained or allocated one); for that stream the next update uses the
bypass distance (against the older event's line) instead of the stored one. Depths, validity,
the LRU order and the pool are read from registers in the update stage itself, so they are
always current. For the filter, the entry that the older event's push overwrites is left out of
the test and the older event's entry, fold(line + 1), is compared with fold(L) directly. The table
therefore behaves exactly as if the events were applied one at a time, at one event a cycle.

Least recently hit
~~~~~~~~~~~~~~~~~~

``axl_pf_lru`` holds one flop per pair of streams (i < j: i was hit before j), index order after
reset; a touch makes a stream more recent than all others, which keeps a total order (an
assertion checks that every non-empty set has exactly one least recently hit member). From the
registered order it picks: the LRU valid stream (replacement); the LRU donor (valid, depth > 1);
and the LRU donor without that first pick. A raise takes from the first donor, or from the
second when the first is the stream being raised; so no pick waits on the window result.

Depth budget
~~~~~~~~~~~~

The sum of the depths is a registered running total, updated by the delta of each event: +1 for
a raise from the pool, d_new - d_old for an allocation (0 when the new stream's line is stolen);
steals move a line between streams and leave it unchanged. pool = B - total. Assertions check
that the total equals the sum of the depths (a sum computed only in the assertion) and never
exceeds B, that a valid stream's depth is 1 to 32 and an invalid one's 0.

Slots
~~~~~

``axl_pf_slot`` holds the request presented to one bank and the index of its stream. It is
loaded only while empty; the bank's take frees it at the next edge, and in that cycle the take
is applied to the stream table (``grant``: ahead + 1, merged with a training of the same cycle:
ahead becomes max(ahead + 1 - (L - last), 1)) and the slot can be loaded again. A stream is busy
from its choice to the cycle its take is applied, so the table's ahead always includes every
take before the stream is chosen again. The live bit: set on loading (clear if the stream is
skipped in that very cycle, having been chosen with its old next line), cleared when the table
skips the stream (a training that sets next to L + 1, an allocation of the entry, a flush); a
take of a request that is not live is not applied, and a stream whose request is not live is
not busy. ``pause_i`` is registered before the choice.

Urgency: the key is ahead (1 to 33, six bits), from registers; the smallest key among the
eligible streams is found two bits a step from the top (of the remaining streams only those with
the lowest value of the pair stay), then the round-robin arbiter picks among those left. The busy
vector is registered in the slots, so the choice starts from flops only.

Timing
~~~~~~

Match stage: one 34-bit subtract and a zero test per stream (about 1.4 ns), in parallel, and the
filter's fold compares. Update stage: a 7-bit compare per stream, a 16-way lowest-index pick and
the depth, ahead and total updates (7-bit adds, multiplexers); the LRU picks and the allocation
depth come from registers in parallel. Candidate stage: a 16-bit offset add and the boundary
mask test, a 13- or 14-bit hash per stream, registered. Choice: the eligible test from flops
(candidate, change, busy, slot and pause registers), two urgency steps of two key bits, a 16-way
round-robin pick per chooser, the request multiplexer into the slots. The urgency key is ahead
compared up to 15 lines (``KeyW`` = 4 in ``axl_pf_issue``): a third step for the exact
comparison up to 33 lines costs about 300 ps, and a stream 15 lines ahead of its demand has 15
demand periods before it needs its next line. No path starts at a configuration input: the
enable, the boundary and the hash masks are registered on entry; the take reaches the stream
table from the slot's register, not from the bank's ready.

Measured (``nice -n 10 make synth SYN_TOP=axl_prefetcher SYN_CORES=1``, Gateway, slow corner
before placement, unit constraints with 30% of the period outside each boundary): 24,203 cells
after mapping (24,672 in the timed netlist; budget 25,000), worst setup slack +339.5 ps of the
2,000 ps period, from the boundary-change flop through the choice into a round-robin pointer.
On the way: the first form of this issue (one choice a cycle, the want test and the bank hash in
the choice's cycle) had 22,608 cells and -508 ps; with registered candidates 22,465 cells and
-150 ps (through the slots' busy decode); with a choice per pair of banks, registered busy and
an exact six-bit key 24,675 cells and -66 ps. The unit before this work, with a two-entry queue
and a round-robin choice per bank, had 28,413 cells and +134 ps. Not yet timed after placement,
where wire delays lower these margins. These Gateway figures are of an earlier tree, whose
worst path started at a boundary-change flop that the choice no longer has (it compares the
boundary with the one its candidates were computed with); they were not measured again.
Controller on this tree (``make synth SYN_TOP=axl_prefetcher SYN_PRESET=controller
SYN_CORES=2``): 4,319 cells in the timed netlist, worst setup slack +772.9 ps (the intake's
drop count output).

Assertions
~~~~~~~~~~

Request valid and payload held until ready (slots, and the bank's admission), a slot loaded only
while empty, at most one choice per pair of banks a cycle and a stream chosen by at most one
chooser, a stream in at most one slot, the chosen stream wanted, not busy, not changed since its
candidate, computed under the boundary in effect, as urgent as every eligible stream of its
banks, and of the candidate's bank; load only when enabled, into a free slot of a bank that is not paused; the registered busy vector
equal to the slots' live requests and takes; boundary in range, event pushed only with queue
room, budget invariant, depth and ahead ranges, one-hot hit, grant, donor and allocation
selects, round-robin grants one-hot (``axl_rr_arb``). In the bank: every prefetch leaving S2 is
allocated, dropped for a resident line or one in flight (or a partition without cache ways),
or given back to the admission (no prefetch lost to a resource shortage); the MSHR above the
reserve that the admission counted is there in S2; the again queue never overflows.

Verification
------------

The unit testbench with its independent model and the top-level prefetch hit-rate and
adaptive-depth tests are written from this specification by someone other than the designer
(Test plan chapter). The unit testbench's refusal, credit and urgency cases, the issue-rate
bounds and the PF_ERR_COUNT test (``pf_err``) were added by the designer of the admission from
this chapter (the Issue and Bank side sections), not from the RTL; the model was not changed,
since what a bank takes is still what the model issues with that bank's room.

Measured (Gateway, ``perf_prefetch`` through ``make test`` or ``dv/run_tests.py`` with its
test-list lines: eight ascending streams, two per port, one line every 24 cycles each, four
4 KiB pages per stream, 100-cycle memory, ``PF_BOUNDARY`` of 4 KiB; ``+PF_RESERVE=n`` sets the
reserve for a measurement beside the figure; the reserves of 2 and 4 were measured on an
earlier tree, the reset reserve on this one):

=========================== ===================== ===================== =====================
``PF_MSHR_RESERVE``         1 (reset)             2                     4
=========================== ===================== ===================== =====================
hint 0 (seed 1)             78.5% (1582 of 2016;  73.6% (1484; 459      57.8% (1165; 751
                            363 late, 71 misses)  late, 73 misses)      late, 100 misses)
hint 3 (seed 2,             96.0% (1936; 77 late, 83.9% (1691; 302      77.4% (1560; 420
``+PF_HINT=3``)             3 misses)             late, 23 misses)      late, 36 misses)
=========================== ===================== ===================== =====================

At the reset reserve with hint 0, the lines not hit in the first half page after the start are
8 to 12 a stream (lines 4 to 31), after each crossing 11 to 16 (lines 64k to 64k + 31); no
event dropped; counters: 1489 hits, 45 misses, 2003 prefetches issued, 1489 useful, 514 late.
With hint 3 no line is lost after a crossing and the start costs 8 to 12. Before this work:
60.6% and 81.0% at the reserve of 4.

The requirement's figure is for any eight streams, so ``perf_prefetch`` also places them at
random (``+PF_PLACE=1``: each stream at a random page of the first MiB of its own 16 MiB region,
drawn from the seed; the streams still start at page boundaries, 3 cycles apart, and with hint
3 none crosses a 2 MiB boundary). At the reset reserve, in the test list (each run about 7,000
cycles, 3 to 8 CPU seconds):

=============================== ============================== ==============================
placement                       hint 0                         hint 3 (``+PF_HINT=3``)
=============================== ============================== ==============================
start of each region            78.5% (seed 1)                 96.0% (seed 2)
random pages                    76.7%, 66.5%, 67.5%            96.1%, 76.7%, 95.8%
                                (seeds 3, 4, 5)                (seeds 6, 7, 8)
=============================== ============================== ==============================

Eight more random placements beside the test list (seeds 11 to 15 with hint 0, 21 to 25 with
hint 3) gave 71.0%, 77.9%, 73.7%, 68.8% and 67.8%, and 76.9%, 77.3%, 96.4%, 76.3% and 96.2%.
Every run with hint 0 and one hint 3 run of the test list miss the 90% (known failures). With
hint 3 the figure is bimodal: about 96% (only the start costs, 8 to 14 lines a stream) or about
77% (late hits 546 to 557 instead of 108 to 114).

What bounds the figure with hint 3 at the failing placements (no boundary is crossed there, so
it is not the crossing cost): the traces show, for each stream in turn, a run of up to two
misses and 6 to 18 late lines in the middle of a page, and the run passes from stream s to stream s + 1
about every 190 cycles (stream 0 near its line 39, stream 1 near 47, ... stream 7 near 92, then
stream 0 again near 100) to the end of the test. The depth adaptation causes it: the start
costs every stream 8 to 14 late lines, each a demand hit on an in-flight prefetch that raises
the stream's depth; the pool (64 lines less the initial 32) is soon empty, and every further
raise takes a line from the least recently hit donor. That donor stays least recently hit until
its own next event, up to a demand period (24 cycles) later, so the raises of the other streams
in that period all take from the same stream: its depth drops by several lines at once, its next
lines miss and come late, and each of them raises its depth again by taking from the stream
that is then least recently hit, the next one in the demand order. At the passing placements
the start settles before a donor is drained (a stream needs a depth of about five lines, at 24
cycles a line and about 128 cycles from a demand to its next prefetch's data, and the budget
gives eight on average); which property of a placement decides whether it settles was not
found (not the number of streams whose lines meet the same bank sequence: five of eight do at
both a passing and a failing placement).

Two rules that change the depths were tried on a copy of this design (``perf_prefetch``, the
eight placements of the test list and ten more, seeds 11 to 15 and 21 to 25) and not adopted:

* A donor not taken again until its own next event: it does not end the cascade, because the
  streams are trained in a fixed order 3 cycles apart, so the least recently hit other stream
  of a raising stream is always the one trained after it, whose own event clears the mark 3
  cycles later; the engine is overshoot (a stream that fell behind raises on every late line
  until the lines issued after its first raise land, and ends near 11 lines where about 6
  suffice). Hint 3 at the region starts fell from 96.0% to 86.9%, one random placement rose
  from 76.7% to 95.6%; hint 0 73.0% to 77.7%.
* A late hit raising the depth only if its line was issued after the stream's last raise or
  allocation: every hint 3 run at 95.7% to 96.4%, hint 0 at 80.0% to 81.6% (below the
  MSHR ceiling of the page crossings, next). It is not the requirements' rule ("a demand hit
  on a line still in flight raises that stream's depth, taken from the least recently hit
  stream"), which it narrows, so the design keeps that rule.

What bounds the figure with hint 0 (the per-stream traces and crossing costs printed by the
test):

* Each crossing costs its first line by construction: the stream may not prefetch into the
  next page before its demand does, so the first line of the page is a miss. The next lines
  are late while their refill cannot land before their demand: the prefetch of L0 + k reaches
  the bank about 12 cycles after the demand of L0 (bank S2, event, table, candidate, choice,
  slot) and its MSHR is busy about 116 cycles to its FILL, while the demand of L0 + k comes
  24k cycles after that of L0 and is a hit if the data lands at most about 11 cycles after it
  (20 cycles of hit latency). So L0 + 1 to L0 + 4 are late: a crossing costs five lines at the
  least (memory latency over demand period, 116 / 24, and the first line).
* The MSHRs add to that, because the eight streams start within 21 cycles of each other and
  so cross every page end together. For L0 + 5 to L0 + 9 to hit, each must be allocated before
  the crossing's first MSHRs are freed (about 130 cycles after it), so a stream holds L0 (its
  demand miss) and L0 + 1 to L0 + 9 at once: ten MSHRs a stream, 80 in all, against 64 (16 a
  bank; a bank serves the lines of two streams, 20 against 16, of which the prefetches may
  take those above the reserve). About two lines a stream cannot be allocated in time and are
  issued only when the first MSHRs free, landing about 250 cycles after the crossing, after
  the demand of L0 + 8 to L0 + 10: the ceiling is about eight lines a crossing, and the start
  costs about as much (lines 4 to 11). With three crossings a stream loses about 32 of its 252
  counted lines: a ceiling of about 87% with hint 0 at the reset reserve of 1, about 89% with
  the reserve at 0. The design reaches 11 to 16 lines a crossing with each stream at the
  start of its region (78.5%) and 8 to 30 at random pages (66.5% to 77.9%), against the first
  line and the lines whose refill cannot land before their demand (about five) that the
  Architecture chapter's prefetch admission allows. The figure of 90% with hint 0 is therefore
  not reachable with 16 MSHRs a bank when all eight streams cross at once.
* Measured costs above the ceiling come from the depth steals of the crossings: every stream
  meets its late lines at the same time and raises its depth from the empty pool by taking
  lines from the least recently hit stream, which gives a line to every raise until its own
  next demand; a stream left with a small depth falls behind again in the middle of a page
  (runs of late lines there in the traces), as with hint 3 at its failing placements (above).

Choices that the measurements decided:

* The stream's next line advances only when the bank takes it, and the bank takes it only with
  an MSHR for it: before this, prefetches were dropped at S2 by the reserve after the stream
  had passed their lines (single misses inside runs of hits), 60.6% and 81.0%.
* A choice per pair of banks instead of one a cycle: a crossing of all eight streams wants
  about 64 prefetches within some 40 cycles. With one choice a cycle (and the want test in the
  choice's cycle, which missed timing) the figures at the reserve of 1 were 77.1% and 96.3%, at
  2 76.4% and 95.7%, at 4 62.9% and 92.7%.
* The reset reserve of 1: of the values that keep a free MSHR for demand it gives the most
  MSHRs to the prefetches, and ``pf_throttle`` holds at it (below).

``pf_adapt`` (Gateway): 18 cycles moved a line of depth from another stream to the fast stream
with all sixteen streams valid and no free budget; the fast stream reached depth 32.
``pf_throttle`` (Gateway, reset reserve 1): demand miss bandwidth 0.942 beats per cycle per
manager port (target 0.9; 0.957 at the reserve of 4 before this work); 10,593 bank cycles at
or below the reserve, 8,298 of them with a prefetch waiting at the bank, no prefetch allocation
in them; 352 prefetch allocations above it, 137 within 1000 cycles after such a wait.
``pf_err`` (Gateway): PF_ERR_COUNT 4 for the four error lines, nothing logged. All these were
measured with ``nice -n 10 python3 dv/run_tests.py`` on the test-list lines named (the same runs
as ``make test``).
