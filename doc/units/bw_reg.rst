Bandwidth regulation
====================

Per-partition bandwidth regulation limits and guarantees the memory bandwidth of each partition
in the manner of memory-system resource partitioning: software gives every partition a maximum
and a minimum number of memory lines per regulation window, a hard or soft limit and an MSHR
quota per bank. The regulation unit ``axl_bw_reg`` (``rtl/bw``) counts the lines charged to each
partition in the current window and sends the regulation state ``bw_state``
(``axl_bw_state_t``) to every bank and memory-side manager; the banks act on it in their miss
path (S0 and S2), the managers at their AR and AW issue. The links are those of the Interfaces
chapter (Next-release links); the registers are the group 0x300 to 0x3FF of the Registers
chapter. Regulation is off after reset: every limit reads as unlimited, and the state then
holds, demotes and boosts no partition, so the cache behaves exactly as without regulation.

Files (``rtl/bw``):

==========================  ====================================================================
module                      function
==========================  ====================================================================
``axl_bw_pkg``              package: configuration record ``axl_bw_cfg_t`` and status record
                            ``axl_bw_stat_t`` between the register block and the unit, field
                            widths and limits
``axl_bw_reg``              the unit: window counter, charge sum, per-partition line counts,
                            decisions, registered state
``axl_bw_sum``              per-partition sum of the banks' charges of one cycle (in
                            ``axl_bw_reg``)
``axl_bw_prio``             regulation priority of an arbiter's requests: the boosted ones
                            only while one competes, and a not-demoted bit for the arbiter's
                            priority key (in the request crossbar's bank arbiters and the
                            memory-side manager's AR and AW arbiters)
==========================  ====================================================================

The unit is instantiated in ``axl_l2c_mports`` beside the memory-side managers. The registers
are ``axl_regs_bw`` in ``rtl/regs`` (Register block chapter); the bank's part is
``axl_bank_bw`` in ``rtl/bank`` (charges, MSHRs held per partition, quota flags; in
``axl_bank_miss``) with the hold and quota decisions in S2, the partition waits in the replay
queue and the priority at S0.

Regulation window
-----------------

The window is a run of ``LEN`` consecutive core cycles, ``LEN`` from BW_WINDOW. The
specification's limits: at least 64 cycles, at most 65,535 cycles (the 16-bit field); a write
of a smaller value is refused with PSLVERR. Reset value 4,096 cycles (8.192 us at 500 MHz).
Windows follow each other without a gap. The first window begins in the first core cycle after
reset; an accepted write of BW_WINDOW ends the current window and begins a new one (with the
new length) in the cycle after the write takes effect. A window is counted with an up-counter
compared with ``LEN - 1`` (no divide or modulo); the cycle in which the counter is 0 is the
first cycle of a window.

Charging
--------

A line is charged when it is issued toward memory, at the handshake of the bank's link to its
memory-side manager:

* a refill read (``mem_rd`` handshake: the MSHR's AR is handed to the manager) charges one line
  to the partition the request carries, ``axl_mem_rd_t.part``, which is ARUSER;
* a write-back (``mem_wr`` handshake: an eviction buffer entry is handed to the manager)
  charges one line to ``axl_mem_wr_t.part``, which is AWUSER.

The partition a request carries is the one of the access that caused it, so: a demand miss's
refill and the write-back of its dirty victim are charged to the requesting partition; a
non-allocating write-back (write miss without allocation) and the partial write-back of bytes
merged into a failed or non-allocating refill to the partition of the request or MSHR; a
prefetch's refill and victim to the partition of the demand that trained it
(``axl_pf_req_t.part``); the write-back of a maintenance operation to the operation's partition
(MAINT_CMD.PART of the register command; a scratchpad split's cleaning walk carries partition
0). Hits, secondary accesses (merges into an MSHR, answers from its line buffer) and scrubs
issue nothing and are never charged. A test can therefore count the charges of a partition at
the memory model as the AR and AW handshakes whose AxUSER names it.

Each bank drives ``bw_charge`` (``axl_bw_charge_t``) every cycle, combinationally from its two
memory-link handshakes (the valid is a register of the bank, the ready a register-based grant of
the manager); the unit registers it on entry. At most two lines a bank a cycle; the unit sums
the charges of all banks for each partition every cycle (``axl_bw_sum``: up to eight one-line
charges of one partition in one cycle on Gateway), so no charge is lost. Partition IDs at or
above the configured count never appear (they fold to partition 0 at the port).

Line count and decisions
------------------------

For each partition ``p`` the unit keeps ``LINES[p]``, the lines charged in the current window:
16 bits, saturating at 0xFFFF, set to the charges of the window's first cycle at each window
start. From it and the partition's registers (BW_LIMITi: ``MAX``, ``MIN``; BW_PART_CFGi:
``HARD``, ``QUOTA``), every cycle:

* over its maximum: ``over[p] = (MAX != 0xFFFF) && (LINES[p] >= MAX)``. ``MAX`` 0xFFFF is
  unlimited (the reset value); ``MAX`` 0 acts as 1 (a held partition still gets a line each
  window, so its held misses are released at every window start);
* ``hold[p] = over[p] && HARD``: hard limit. The partition allocates no new MSHR (below);
* ``demote[p] = over[p] && !HARD``: soft limit. The partition only loses priority;
* ``boost[p] = (LINES[p] < MIN) && !over[p]``: under its minimum. The partition's demand takes
  priority at S0 and its memory requests at the manager's AR and AW issue. ``MIN`` 0 (reset)
  never boosts;
* ``mshr_quota[p]`` = ``QUOTA``, except 0, which is sent as 1: a partition can always allocate
  one MSHR a bank, so its misses always progress. A value at or above the bank's MSHR count
  (the reset value is that count) is no limit.

Partitions at or above the configured count have all bits 0 and the reset quota.

Timing
------

All outputs of ``axl_bw_reg`` come from registers. With a bank's handshake in cycle ``t``:

=========  ===================================================================================
cycle      what is visible
=========  ===================================================================================
``t``      ``charge_i`` (combinational in the bank from the handshake)
``t+1``    the registered charges, summed per partition over the banks
``t+2``    ``LINES[p]`` includes them (``stat_o.win_lines``, BW_WIN_LINESi);
           ``stat_o.charged[p]`` is the lines charged to ``p`` in cycle ``t`` (BW_CHARGEDi adds
           it at the end of this cycle)
``t+3``    ``state_o.hold``, ``demote``, ``boost`` follow from that count
=========  ===================================================================================

Window start: if cycle ``w`` is the first cycle of a window, ``LINES`` in cycle ``w+2`` holds
only the charges of cycle ``w``, and ``state_o.win_start`` is 1 in cycle ``w+3`` only, with
``hold``, ``demote`` and ``boost`` in that cycle already those of the new window. A register
write that the register block performs at the end of cycle ``r`` (new ``MAX``, ``MIN``,
``HARD``, ``QUOTA``) shows in ``state_o`` in cycle ``r+2``; a BW_WINDOW write at the end of
cycle ``r`` gives the ``restart`` pulse in cycle ``r+1`` and makes ``r+2`` the first cycle of a
window (``win_start`` in cycle ``r+5``).

Overshoot. The limit acts at MSHR allocation while charges are counted at memory issue, so a
hard-limited partition can exceed ``MAX`` in a window by the lines of the MSHRs it allocated
before its hold reached S2: in each bank at most its MSHRs not yet issued plus the allocations
decided in the three cycles of the state latency, one refill and at most one victim write-back
each; and by write-backs that are never held (non-allocating write-backs, maintenance). The
bound per window is ``2 x banks x min(QUOTA, MSHRs per bank)`` lines above ``MAX`` plus those
never-held write-backs.

Hard limit in the bank
----------------------

At S2, a demand access of partition ``p`` that needs a new MSHR (a read miss, allocating or not;
an allocating write miss, whole-line included; an atomic miss) while ``hold[p]`` is set
allocates nothing and replays, parked in the replay queue with the wait kind ``AXL_WAIT_WIN``.
It is woken by ``win_start``, or as soon as ``hold[p]`` is clear (software lifted the limit),
and re-enters S0 then; if its partition is held again it parks again. So it never spins: it
passes S0 at most once a window while the partition stays held. Hits, secondary accesses and
non-allocating write misses (they need an eviction entry, no MSHR) are not held. A prefetch of
a held partition is handled as a prefetch that finds no MSHR above the reserve.

MSHR quota
----------

Each bank counts the MSHRs that each partition holds (allocation in S3 to the free of its FILL).
At S2 a demand access of ``p`` that needs a new MSHR while that count, with an allocation of
``p`` in S3, is at or above ``mshr_quota[p]`` allocates nothing and parks with the wait kind
``AXL_WAIT_QUOTA``, woken when an MSHR of partition ``p`` is freed in this bank (the partition
holds at least one, so the event comes). A prefetch at its partition's quota is handled as one
that finds no MSHR above the reserve.

Oversubscription. The quotas are caps, not reservations: their sum may exceed the MSHRs of a
bank. The MSHRs stay one shared pool, taken first come at S2; a partition under its quota may
still find no free MSHR and then waits for any MSHR to be freed (``AXL_WAIT_MSHR``), as without
regulation. When the quotas of the partitions in use sum to at most the MSHRs per bank, each of
them can always reach its quota (the others cannot take more than theirs); when they sum to
more, none is guaranteed more than one MSHR.

Isolation: parked partition waits never block other partitions
-----------------------------------------------------------------

A miss held by its partition's limit or quota may wait up to a window, and a partition may have
many misses. So that such waits never take the replay queue room that other partitions' demand
needs (a new demand request enters S0 only while the replay queue can take it and every demand
operation in flight, Bank pipeline chapter):

* The replay queue has ``AXL_BW_HOLD_ROOM`` (6) entries more than its demand depth. Entries
  parked with ``AXL_WAIT_WIN`` or ``AXL_WAIT_QUOTA`` (partition waits) use them first: the room
  check of a new demand request counts only the entries beyond the first six partition waits, so
  up to six partition waits leave the other partitions' room exactly as without regulation.
* Each bank drives ``bw_stop`` (a register, one bit per partition) to the request crossbar:
  ``bw_stop[p]`` is set while the bank's replay queue holds two or more partition waits (a push
  of the current cycle counted) and partition ``p`` is held (``hold[p]``) or at its quota in this
  bank. The request crossbar then grants that bank no request of partition ``p``: each of its
  queues to the bank offers instead its oldest request of another partition whose line differs
  from every older request in the queue (Crossbars chapter, Passing), so requests of other
  partitions are granted as usual, from a port that mixes partitions too while its queue has
  room (below, "The cost is borne by the held partition only"). Requests already granted
  (at most the two input queue credits and the two operations in S0 and S1) may still park, so
  the six entries are enough for one partition that becomes held or reaches its quota; more
  partitions doing so in the same bank at once take room beyond the six, which narrows the
  others' room until their waits end but never overflows the queue (the room check counts
  every entry).
* A held entry may wait up to a window and more (released at a window start, it may meet the
  limit again): the demand age stamp (``AXL_BANK_AGE_W``) is 18 bits, so that half its range
  covers two of the longest windows at one stamp a cycle. The replay queue's guard (an entry
  whose stamp falls that far behind stops new requests from being stamped until it leaves)
  stands; it is not reached while each held miss is released within two windows.

The cost is borne by the held partition only: while its waits are parked in a bank, its further
requests to that bank (hits too) wait in the request crossbar's queues. Requests of other
partitions pass them, in the same queue when a port mixes partitions: a (port, bank) queue
offers the oldest request that is not of a stopped partition and whose line differs from every
older request it passes. Requests of one ID to different lines may thereby leave out of order;
the port's reorder buffer and write trackers return responses in ID order whatever the order of
the banks' responses (as for requests of one ID to different banks). What the rule keeps, and
what it costs:

* Accesses to one line keep their order in the queue: a request of another partition to the
  line of a stopped request waits behind it. At the bank, likewise, an access to the same line as
  a parked held miss, of any partition, replays behind it (accesses to one line are performed in
  the order they reach S2, Bank pipeline chapter, order hazard). Both wait for the held miss's
  window.
* A stopped request keeps its queue entry and its port credit until it leaves. A queue has
  ``AXL_VOQ_DEPTH`` (4) entries: while fewer than four of a port's requests to a bank are of
  stopped partitions, the port's other partitions keep at least one entry, and with the
  two-cycle credit loop up to one request every two cycles to that bank, more than one port's
  read data channel carries (a line every four cycles on Gateway's 128-bit ports, every eight on
  64-bit ports). When a port has four requests of stopped partitions waiting for one bank, its
  queue to that bank is full: its other partitions' requests to that bank wait for the window
  start, and since the port front end issues its line requests in order, a request for that
  bank also holds the port's later requests to other banks (README, Known issues).
* A stop of cycle ``t`` changes the queues' offers from cycle ``t+1`` (the offer is chosen a
  cycle ahead); in cycle ``t`` the arbiter does not grant an offer of a partition stopped then.
  So in the cycle a stop is lifted an offer chosen before may still pass the formerly stopped
  request (of another line, so no ordering rule is touched), and in the cycle it is set the
  queue offers nothing of that partition: one cycle of a bank's arbitration per change.

The queue-full case is the one a held partition reaches by itself: its misses arrive at the bank one
at a time (each after a completion of its port), the bank stops the partition once two of them are
parked, and the next four fill the port's queue to that bank. Measured (``bw_mixed`` seed 1 on
Controller, the simulator run directly): one port interleaving a hard-limited partition's misses
(six open, MAX 8 lines a window) with another partition's hits, all in one bank: the hits reach
0.024 R beats per cycle against 1.000 alone (Midpoint 0.039), the bound being 0.8 of the rate alone,
so the test fails (known failure). With three misses open (``bw_mixed`` seed 2, ``+BW_MISS_OPEN=3``,
``dv/run_tests.py`` on Controller and Midpoint) two park and one waits in the queue, and the hits
keep 0.996 of their rate alone (0.996 against 1.000 R beats per cycle). Isolation of a port that
mixes partitions therefore holds only while the port has at most three requests of held partitions
waiting in a queue beyond the two the bank parks before its stop; the fix belongs to the stop rule
(parking more held misses before stopping) or to the port front end.

Priority: boost and demote
--------------------------

Each partition is in one of three classes: boosted (``boost``), demoted (``demote``), normal.
The two kinds of priority are not symmetrical, because their purposes differ:

* A minimum is a guarantee. A boosted partition's requests have strict priority over the
  others at every arbitration point below. The priority ends by itself once the partition has
  its ``MIN`` lines in the window, so the other partitions lose at most ``MIN`` lines' worth of
  service a window to it; software keeps the minimums of the partitions in use within what the
  cache can carry (a minimum that cannot be reached boosts its partition for the whole window).
* A soft limit is a loss of priority, never a stop. A demoted partition's requests rank below
  every normal request, but they stay under each arbiter's aging (or its equivalent in the
  replay queue): a demoted request that has waited past the aging bound is served like any
  aged request. A demoted partition therefore gets the bandwidth that the normal partitions
  leave, and, beside partitions that leave none, still a share set by the aging bounds (one
  request an aging period at each arbitration point, see "Share of a demoted partition"). It
  never waits for the window's end, which only a hard limit does.

The rule at each point:

* Request crossbar, the arbiter of each bank (the demand that reaches S0): while a head of a boosted
  partition competes, only boosted heads compete. Otherwise every head competes, and the arbiter's
  priority key is ``{not demoted, AxQOS}``: a demoted head ranks below every normal head whatever
  the QoS, QoS and weighted round-robin order heads within a class, and a head whose port has waited
  at that bank more than the aging limit (``AGING_LIMIT``, Registers chapter; 64 cycles after reset)
  wins before the key, as any aged head does. The arbiter counts a port's wait at a bank in the
  cycles in which the port's head competes there without a taken grant; the count starts again after
  a taken grant and after every cycle in which the head does not compete (a cycle in which a boosted
  head competes and this one is not boosted is one; the Crossbars chapter lists the others). When
  the MSHRs are short the bank takes a new request only as a replay queue entry frees, so the share
  of a partition's misses is the share of its requests that the crossbar grants; without this, the
  priority at S0 alone could not raise a boosted partition above its ports' share. The crossbar
  applies ``bw_state`` and the banks' ``bw_stop`` in the cycle they arrive (it does not register
  them; Crossbars chapter, Arbitration timing), so the reaction times of the Timing section and the
  stop's count of requests on their way (Isolation) hold as stated.
* S0, among demand (Bank pipeline chapter): the replay queue offers its woken entries of the
  highest class first (round-robin within a class). A demoted entry that ``AXL_BW_DEMOTE_AGE``
  (16) younger demand requests of the bank have passed (the distance of their age stamps) is
  offered as a normal one, so that a demoted miss waiting for an MSHR is not passed at every
  MSHR free by the normal misses woken with it. The input queue head goes ahead of the offered
  replay when its class is higher, else the replay goes first, as without regulation (an aged
  demoted replay counts as normal there too). Other S0 sources keep their places. A new request
  that passes an older replay of its own line still replays behind it at S2 (order hazard), so
  the ordering rules stand.
* Memory-side manager: the AR arbiter grants the banks' refill requests of boosted partitions
  first; among the others it is a round-robin with normal requests ranked above demoted ones
  and an aging limit of ``AXL_BW_ISSUE_AGE`` (64) cycles above the rank (an aged request is
  granted first, the longest waiting first). The AW arbiter does the same with write-backs.
  The class is that of the partition the request carries.

With regulation off every partition is normal: the crossbar's key is AxQOS alone and the
replay queue offers its woken entries round-robin, as before. The managers' arbiters are then
round-robins whose aging matters only when their AR or AW channel has not taken a request for
64 cycles (equal requests; once aged, the bank waiting longest first).

Share of a demoted partition. Beside a normal partition that always has a request waiting,
a demoted partition is served about once an aging period at the arbitration point that limits
the cache: at the request crossbar, one grant per ``AGING_LIMIT`` cycles of waiting at each
bank it sends to, plus the time to the bank's next free input queue entry; in the replay
queue, an MSHR once 16 younger requests have passed its miss. Measured on Controller, whose
four MSHRs limit the miss bandwidth (``make test``, ``bw_limit`` seed 2, soft limit, MAX 118
lines per 16,384-cycle window, reset ``AGING_LIMIT``): the demoted partition got 197.1 lines
per window, against 276 when both partitions are normal (``bw_min``, phase without MIN): about
one line in four once it is over its maximum, the rest going to the normal partition. Raising
``AGING_LIMIT`` narrows the share (at most 255 cycles); the limit also bounds the waits of
low-QoS requests, for which it was made. A boosted partition's strict priority ends at its
minimum, so it does not starve the others beyond a window's ``MIN`` lines.

Counters
--------

Per partition, in the register block: BW_CHARGEDi, lines charged (``stat_o.charged``, 32 bits,
wrapping); BW_THROTTLEDi, cycles in which ``state_o.hold[i]`` or ``state_o.demote[i]`` is
set (32 bits, wrapping); both cleared by any write. BW_WIN_LINESi shows ``LINES[i]``;
BW_STATUS the current ``hold``, ``demote`` and ``boost`` bits; BW_WIN_COUNT the windows started
since reset.

Unit port list
--------------

.. code-block:: systemverilog

   // axl_bw_pkg
   localparam int unsigned AXL_BW_WIN_W   = 16;  // window length field
   localparam int unsigned AXL_BW_WIN_MIN = 64;  // the specification's shortest window
   localparam int unsigned AXL_BW_LINES_W = 16;  // MAX, MIN and the line count
   localparam int unsigned AXL_BW_CHG_W   = 4;   // lines of one partition in one cycle

   typedef struct packed {
     logic [AXL_BW_WIN_W-1:0]                         win_len;  // 64 to 65,535
     logic                                            restart;  // pulse: new window next cycle
     logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0]    max_lines; // 0xFFFF: unlimited
     logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0]    min_lines;
     logic [AXL_MAX_PARTS-1:0]                        hard;
     logic [AXL_MAX_PARTS-1:0][AXL_MSHR_IDX_W:0]      quota;
   } axl_bw_cfg_t;

   typedef struct packed {
     logic [AXL_MAX_PARTS-1:0][AXL_BW_CHG_W-1:0]      charged;    // lines charged a cycle ago
     logic [AXL_MAX_PARTS-1:0][AXL_BW_LINES_W-1:0]    win_lines;  // LINES of the window
     logic [AXL_MAX_PARTS-1:0]                        throttled;  // hold or demote of state_o
   } axl_bw_stat_t;

   module axl_bw_reg #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic                                 clk_i,
     input  logic                                 rst_ni,
     // configuration from the register block (axl_regs_bw)
     input  axl_bw_cfg_t                          cfg_i,
     // charges of the banks, every cycle
     input  axl_bw_charge_t [Cfg.num_banks-1:0]   charge_i,
     // regulation state to the banks and the memory-side managers (registered)
     output axl_bw_state_t                        state_o,
     // status and counter events to the register block (registered)
     output axl_bw_stat_t                         stat_o
   );

``cfg_i.restart`` is the one-cycle pulse of an accepted BW_WINDOW write, in the cycle after the
write (the cycle in which the new ``win_len`` is visible); the cycle after the pulse is the first
cycle of a window. ``stat_o.charged`` in cycle ``t+2`` is the sum of cycle ``t``; the register
block adds it into BW_CHARGED and adds ``throttled`` into BW_THROTTLED each cycle.

Bank and manager links
----------------------

Added to ``axl_bank``: ``bw_charge_o`` (``axl_bw_charge_t``), ``bw_state_i``
(``axl_bw_state_t``), ``bw_stop_o`` (``[AXL_MAX_PARTS-1:0]``, a register). Added to
``axl_req_xbar``: ``bank_bw_stop_i`` (``[num_banks-1:0][AXL_MAX_PARTS-1:0]``) and
``bw_state_i``. Added to ``axl_mem_mgr``: ``bw_state_i``. ``axl_bw_pkg::axl_bw_state_off``
gives the state with regulation off (the state after reset), for testbenches of these units.

Assertions
----------

In ``axl_bw_reg``: the window counter below ``LEN``; ``win_start`` exactly once per window
(``LEN`` cycles apart unless restarted); the line count never decreases within a window and
never wraps; the state bits of partitions above the configured count zero; ``hold`` and
``demote`` never both set; charges of unconfigured partitions never arrive. In the bank: no
MSHR allocated for a held partition by a decision made while ``hold`` was set; the partition
MSHR counts within the MSHR count and summing to the MSHRs in use; partition waits within the
queue; ``bw_stop`` only for held or at-quota partitions. In the request crossbar and the
managers: one-hot grants, a request of a partition that is not boosted granted only while no
boosted one competes; their arbiter (``axl_wrr_arb``) asserts that without an aged request the
winner has the highest priority key (a demoted request ahead of a normal one only when aged).

Verification
------------

The test plan's bandwidth regulation tests: a unit testbench of ``axl_bw_reg`` against an
independent model of the window, the count and the decisions (charges from random banks and
partitions, several in one cycle, random register changes and restarts); a unit testbench of
the request crossbar's arbitration under a driven regulation state and bank stops
(``tb_axl_bw_xbar``: stopped requests never granted and passed by other partitions' requests of
other lines, boosted heads strict, demoted heads below
normal ones but granted once aged, within the aging limit plus the bank's pop interval beside
saturating normal ports); top-level tests
``bw_limit`` (a hard and a soft limit: lines per window within the bound above, no stall of
other partitions' hits), ``bw_min`` (a boosted partition beside a saturating one) and
``bw_quota`` (quotas that fit and that oversubscribe the MSHRs) and ``bw_mixed`` (a port mixing a
held partition's misses with another partition's hits to one bank: the hits keep at least 0.8 of
their rate alone); the unit testbench also checks the passing rule (a stopped request passed by
other partitions' requests, never by one of its line, the order kept otherwise). Figures: those
the tests report (README).
