Test plan
=========

This chapter maps every item of the verification part of the requirements (Acceptance;
Verification and sign-off) to the part of the top-level environment or the test that
exercises it, and says plainly what is not covered yet and why. Unit testbenches of single
blocks are described in their unit chapters.

Environment
-----------

The top-level testbench (``dv/tb/axl_tb_top.sv``) instantiates ``axl_l2c`` with the preset
named by the ``AXL_PRESET`` define and builds one environment (``dv/env/axl_env.sv``) of plain
classes:

* one AXI requester agent per subordinate port (driver, monitor, R and B backpressure knobs,
  the port's 32 read and 16 write outstanding limits);
* one DRAM model per manager port (programmable latency, reordering across IDs, AR/AW/W
  backpressure, error injection by address range, poison capture);
* the APB agent;
* AXI protocol checkers (concurrent assertions) on every requester and manager port and an APB
  checker, instantiated in the testbench top; their X assertions, like every X check of the
  testbench and the RTL's ``AXL_ASSERT_KNOWN``, cannot fire under Verilator, which simulates
  two states (every bit 0 or 1, random at start): the four-state check is the netlist test of
  the layout flow (``make pnr``: the synthesized netlist, started from X in Icarus, leaves reset
  with every control output known);
* the transaction-level reference model (``dv/model/axl_ref_model.sv``), written from the
  specification: byte memory of the 40-bit address space, AXI burst addressing (INCR, WRAP,
  FIXED, narrow, unaligned, strobes), response codes, scratchpad aperture and window;
* one scoreboard per requester port (``dv/env/axl_scoreboard.sv``);
* functional coverage (``dv/env/axl_coverage.sv``).

Checking rules
~~~~~~~~~~~~~~

* Every completed transaction is checked: read data byte by byte, RRESP of every beat, BRESP.
  Hit or miss is never checked.
* When writes from different ports or IDs overlap in time on the same bytes, the legal values
  of a read byte are the value of the last write completed (B handshake) before the read's AR
  handshake, and the values of every write whose [AW handshake, B handshake] interval overlaps
  [AW handshake of that write, last R beat of the read]. A write is dropped from the set when a
  write of the same port accepted later to the same byte completed before the read's AR
  handshake (one port's accesses to a line are performed in acceptance order). The set is
  computed from the model's per-line write history; a read is checked once every write sent up
  to its completion has completed. Without overlap the set has one value: the exact value.
* Order within an ID: the monitor gives each R beat and each B to the oldest open request of
  its ID, as AXI defines, so a response that overtakes an older one of its ID shows as wrong
  data, a wrong beat count or a wrong response code; err_fixed and the random tests mix slow
  (miss) and fast (error, hit) responses on one ID for that. The protocol checker also checks
  RLAST against the oldest burst of the RID.
* At the end of every functional test every line written since reset is read back through
  the ports and checked (``axl_env::readback``).
* A test fails on any scoreboard error, any assertion of a checker, a missing completion, a
  watchdog time-out (``+MAX_CYCLES``, default per test), or when it checked nothing.

Tests
-----

All tests are listed in ``dv/tests/testlist.txt`` with fixed seeds; functional tests run on
Gateway, Controller and Midpoint (the third point of the smoke requirement), performance tests
on Gateway. Every run starts from random initial state (``+verilator+rand+reset+2``).

=================== ===================================================================
test                what it checks
=================== ===================================================================
smoke               per port, in parallel: read (never-written content), write, read of
                    every size up to the port width, INCR of 1, 2, 4, 16 beats aligned
                    and unaligned, WRAP of 2, 4, 8, 16 beats starting mid-block, full and
                    partial strobes, one 256-beat INCR over a 4 KiB page; then with
                    RREADY and BREADY held low every port must accept 32 line reads and
                    16 line writes (AR and AW handshakes) within a time-out; read-back
cov_rd_unaligned    per port: INCR reads whose first beat is unaligned, for every size up
                    to the port width and every byte offset inside the first transfer,
                    starting in the last transfer of a half line or of a line so that the
                    next beats (at the next size-aligned address) cross the half and the
                    line; from never-touched lines (refills), resident, and dirty; one at a
                    time, then three open (IDs 1, 2, 1), with and without RREADY
                    back-pressure; every beat's lanes against the reference model
rand_mixed          random legal traffic on every port (INCR/WRAP, narrow, unaligned,
                    partial strobes, up to 64 beats, random QoS, AxCACHE, AxUSER, IDs 0-7),
                    30% into a range shared by all ports (cross-port races on bytes),
                    RREADY/BREADY low 40% of the time, DRAM reordering and backpressure;
                    read-back. ``+PF_STREAM_PCT=n`` (seed 3 on every preset, n = 30):
                    n% of the transactions instead continue an ascending whole-line
                    stream per port (80% reads, random AxUSER hints and partitions) with
                    CTRL.PF_ENABLE at its reset value 1; fails if PF_ISSUED_COUNT is 0
                    at the end; ``+PF_ENABLE=0`` clears the enable and fails on any
                    prefetch issued
thrash              footprint four times the capacity of the sets it uses (two set
                    indices, 4 x ways x banks lines each): misses, dirty evictions and
                    write-backs dominate; each port owns its lines so data is exact;
                    read-back
reset_traffic       rst_ni asserted for a few cycles under random traffic; R/B valids and
                    manager AR/AW/W valids low in reset; design initializes again; the
                    DRAM model and the reference model restart from the never-written
                    content; random traffic afterwards and read-back all correct
rand_init           own seed, random initial state: for 64 cycles after bank
                    initialization, before any request, no RVALID or BVALID on a
                    requester port and no ARVALID, AWVALID or WVALID on a manager port
                    (the X part of the check only fires in a four-state simulator), then
                    write-heavy random traffic and read-back
err_fixed           FIXED reads and writes: SLVERR on every R beat and on B, no write
                    performed (later reads and read-back), same-ID ordering of error
                    responses among normal ones, and on several IDs a miss (read, partial
                    write) followed at once by a FIXED burst of the same ID and another
                    length, whose fast error response must not overtake the miss
err_aperture        scratchpad aperture at its reset base with no scratchpad ways: DECERR
                    on every beat and B at its first and last line and random offsets,
                    nothing written; the lines just outside are ordinary memory. Every
                    (bank, set) of an aperture line written, and of the lines just
                    outside, then gets 2 x ways read misses of new lines, one a set at a
                    time, so that a line wrongly kept in the cache is written back.
                    Fails on any manager-port AR or AW address inside the aperture during
                    the test, on a DRAM model byte written inside it, and when the
                    manager-port watchers saw no AR or no AW at all; read-back
err_dram            DRAM read errors (SLVERR, DECERR) on chosen lines reach every read
                    beat of that line (whole line, narrow, WRAP, two-line INCR across an
                    error line and a good one), twice (a failed fill does not allocate)
pf_err              (every preset) DRAM read errors (SLVERR, DECERR) on four lines inside
                    an ascending demand stream that skips them (a line every 40 cycles,
                    DRAM latency 100): each is prefetched and no demand meets its refill,
                    so PF_ERR_COUNT must equal 4 while ERR_STATUS, ERR_COUNT and
                    IRQ_STATUS.ERR stay clear and irq_err_o low (interrupt enabled); then
                    demand reads of those lines get the error (scoreboard), are logged
                    and raise the interrupt, and PF_ERR_COUNT does not move; a write
                    clears it
regs                APB: ID, VERSION, CONFIG0-2 against the preset, STATUS after bank
                    initialization, reset values; PSLVERR and no change on unmapped
                    offsets, read-only and not-yet-implemented registers, and a hash-mask
                    write while lines are valid; RW registers with PSTRB (QoS weights,
                    aging limit, way masks, control); hash masks changed while empty;
                    aperture base moved (DECERR at the new base, memory at the old);
                    traffic with the new weights; event counters count and clear;
                    read-back (the error log and interrupts are checked by err_log)
err_log             a dirty line whose write-back the DRAM answers SLVERR is evicted: the
                    error log holds a write-back error with its line address and count,
                    IRQ_STATUS.ERR and irq_err_o rise (enabled) and clear; then a fill
                    error is answered SLVERR and counted with OVERFLOW set; ERR_CLEAR
                    empties the log
ecc                 ERR_INJ with one flipped bit on two lines of every bank. Data: armed,
                    a write of another bank leaves it armed, then a full-line allocating
                    write of a new line. Tag: a full-line write hit on a clean resident
                    line (the tag write that sets dirty). The armed field reads back
                    until it returns to 0 (a time-out fails). The line reads back
                    correct with OKAY; the log holds one correctable error of that kind
                    with its bank and set, the line address (data only) and a nonzero
                    syndrome, ERR_COUNT 1 and 0, IRQ_STATUS.ERR and irq_err_o low; a
                    second read counts nothing (corrected in place); every line read
                    once more with the log cleared logs nothing; read-back. The tag
                    injection flips the entry's valid bit, so a failed correction loses
                    the dirty line (scoreboard). ``+ECC_UE=1`` (seed 2 lines of the test
                    list) adds two data bits on a dirty line:
                    SLVERR on every beat of two reads, an uncorrectable data error
                    logged with IRQ_STATUS.ERR and irq_err_o, a full-line write makes
                    the line good again
race                victim_wb rounds, each in a fresh set of one bank: a dirty line and
                    W-1 clean ones fill the W ways; the dirty line, then a clean one,
                    are read; W-1 misses to new lines of the set evict every way but
                    the clean one, and the dirty line is accessed again (line, WRAP or
                    narrow read, partial or whole-line write, same or another port)
                    while its write-back waits for the B (DRAM latency 240). write_fill
                    rounds: a read miss of a new line and, once its refill AR is out,
                    partial and whole-line writes to the line from the reading port and
                    another port, and reads, while the refill arrives (DRAM latency
                    200). fill_beat rounds: the same with twelve one-word writes of two
                    ports started 0 to 4 cycles after the first fill beat of the refill
                    shows on the manager port, with the DRAM model idling R three
                    cycles in four so that the beats of a fill spread out. Banks, sets
                    and ports vary. Fails on a manager AR of a line whose write-back
                    has no B, or an AW of a line whose refill is open (ordering rule
                    4), and when either race was seen fewer than 8 times by the
                    coverage collector or by the test's own timing (request handshake
                    before the write-back's B; write accepted after the refill AR, its
                    data complete before the last fill beat), or when the testbench's
                    cover block (counting only, at the bank boundary) saw fewer than 8
                    write line requests enter a bank after the first and before the
                    last fill beat of their line's refill (printed per number of beats
                    landed); read-back
merge               write merge buffer of one bank (chosen by the seed): hot and cold
                    lines made resident and dirty by whole-line writes; every port keeps
                    the bank's data array busy with read hits and whole-word writes of
                    the cold lines (no backpressure; reads in flight within the bank's
                    read data queue, so none waits for a slot at the bank's input).
                    Mixed phase: each port sends partial (sub-word strobe) writes to
                    three hot lines, each followed closely by reads and further partial
                    writes of the line from the same and the other ports, some reads
                    only after the write's B, and whole-word writes over words it wrote
                    partially. Strict phase, 24 rounds: a partial write, after its B a
                    partial write of another port to the same word, after its B (every
                    other round) a whole-word write over the first port's partial word,
                    after the last B a whole-line read with one legal value per byte.
                    Each byte has one writing port, so read data are exact where no
                    write of its owner is in flight. Fails unless the testbench's cover
                    block (counting only; it probes the bank's S4 stage and merge
                    buffer, which no port shows) counted in that bank, in the mixed
                    phase, at least 64 reads given merge buffer words, 64 partial writes
                    coalesced into an existing entry and 64 whole-word writes clearing
                    words of an entry, and in the strict phase the same events in at
                    least half of the rounds; read-back
rd_order            ordering rule 2 (Architecture chapter, Ordering rules: two requests
                    from one port to one line are performed in the order the port
                    accepted them; with one ID also AXI's same-ID read order). 164
                    attempts, each on a never-touched line (banks and sets in turn),
                    100-cycle memory without reordering, the prefetcher off: port 0
                    reads half a line from X+0x10 (INCR: the line's primary read,
                    critical half 0) and, one or two cycles later, the whole line as a
                    WRAP from X+0x20 (critical half 1), with another ID or the same one;
                    the highest port writes one beat at X+0x20 with a random strict
                    subset of its strobes and data that differs from the line's content
                    in every strobed byte, 85 to 125 cycles after the first read (one
                    attempt a cycle for each gap and ID choice), so that it lands before,
                    inside and after the refill. Every read against the reference model
                    (alone, each read may return either version of a byte the write
                    changes, the write being in flight on another port); for every
                    strobed byte both reads return, the read accepted later must not
                    return the old value where the earlier one returned the write's (the
                    versions told apart by value: a line with a write in the reference
                    model before its attempt, or a strobed byte whose old and new values
                    are equal, fails the test). Fails also when fewer than 4 attempts
                    saw the write in both reads, or in neither (the sweep must straddle
                    the refill). Widths follow the port (Controller: 8-byte beats, the
                    write one beat); ``+RD_ORDER_REPS=n`` repeats the sweep; read-back
xbar_aging          AGING_LIMIT (Registers chapter: the cycles a crossbar queue head may
                    wait before it wins its bank's arbitration regardless of QoS) beside
                    the weighted round-robin by AxQOS. 64 lines of bank 0 made resident,
                    the prefetcher off, AGING_LIMIT L written (``+AGING_LIMIT``, 1 by
                    default; Gateway seeds 2 to 4 with 0, 2 and 4). For 2,500 cycles
                    every port but the highest keeps 16 one-line reads of those lines
                    open at AxQOS 15, 14, 13 (port p at 15 - p), and the highest port
                    two at AxQOS 0; no backpressure. Fails when a read of the highest
                    port takes longer, AR handshake to last R beat, than the bound
                    B = 2 H + (2 + 8) G + 9 + 2 b - 1, with G = 2 cycles a grant (the
                    bank's response link carries a half line a cycle), the head wait
                    H = L + 1 + (N - 1) G (aged after L + 1 cycles of waiting, it then
                    wins within one grant to each of the N - 1 other ports, which may
                    have aged before it), 2 H for the port's other read, which may be
                    the head before it, the bank's input queue (2) and read data queue
                    (8 lines) ahead of it, the unloaded hit latency (9 cycles to the
                    first beat) and the b beats of its line and of its other read:
                    Gateway 52 cycles at L = 1 (50, 54 and 58 at 0, 2 and 4), Midpoint
                    48; or when that port completes fewer than 2 (2,500 / (B + 4) - 1)
                    reads in the window (two reads open, each within B, and 4 cycles
                    to send the next: 86 on Gateway at L = 1), or any port none. Data
                    by the scoreboards; read-back. Also on Controller (two ports: 52 at
                    L = 1)
xbar_wr_aging       AGING_LIMIT (Registers chapter) for writes whose port's write line
                    buffer read port is wanted by two banks (Crossbars chapter, Read
                    port conflicts). 16 lines per role made resident, one a set, the
                    prefetcher off, AGING_LIMIT L written (``+AGING_LIMIT``, 4 by
                    default; Gateway seeds 2 to 4 with 0, 1 and 8). For 3,000 cycles
                    every port but the highest keeps 16 one-line reads and whole-line
                    writes (half each) of its own lines of bank A (0) open at AxQOS
                    15 - p; the highest port, at AxQOS 0, keeps one whole-line write
                    open to bank A (ID 1) and four to bank B (1; IDs 2 to 5; on one
                    bank both are bank 0). No backpressure. Fails when a write of the
                    low port takes longer, AW handshake to B, than the bound of its
                    bank, or when fewer than 3,000 / (bound_A + 4) - 1 of its bank A
                    writes complete in the window. With b beats a line, N ports,
                    G = 2 cycles a grant at bank A (a line read takes two cycles of
                    the response link), 1 at bank B, n = 5 writes open on the low
                    port: bound_X = T0 + (n - 1)(b + 1) + (q_X + 1) H_X + G_X, with
                    the unloaded write T0 = b + 13 (first W beat a cycle after AW, b
                    beats, line queue push and issue 2, crossbar 1, S0 to S4 5,
                    response crossbar 1, B two cycles after the completion 2,
                    handshake 1), the port's other writes ahead on W and in the line
                    queue (n - 1)(b + 1), the head wait H_X = (L + 1) + 1 + V_X +
                    N_X G_X (aged after L + 1 cycles of waiting, counted also while
                    the owner register is elsewhere; the owner arrives the next
                    cycle, after the port's aged head at its other bank if that holds
                    the owner, V_A = G at the idle bank B, V_B = N G at the busy bank
                    A, 0 on one bank; then one grant of each other aged port and its
                    own, N_A = N, N_B = 1), q_X older writes of the port in the same
                    queue (A 0, B 3; 4 on one bank), and the bank input queue entry
                    ahead of it after the grant (G_X). Gateway at L = 4: bound_A 55,
                    bound_B 98 (51/82, 52/86 and 59/114 at 0, 1 and 8); Midpoint
                    53/90; Controller 109/109. Data by the scoreboards; read-back and
                    final clean
perf_latency        unloaded read hit, AR handshake to first R handshake with RREADY high:
                    prints the worst of 8 lines on every port, fails above 9 cycles
perf_hit_bw         512 resident lines, random 64-byte reads from every port, no
                    backpressure: total R beats per cycle over 1500 cycles after warm-up;
                    fails below 0.85 per port (3.4 on four ports)
perf_miss_bw        distinct never-touched lines from every port, DRAM latency 100, no
                    backpressure: R beats per cycle of each manager port over 1500 cycles
                    after warm-up; fails below 0.9
hammer              one_line rounds, four at once in different sets: every port sends
                    at the same time reads (line, WRAP, narrow) of one never-touched
                    line and, in every other round, partial writes to its own words of
                    it and a read after them; at least seven accesses a line (1 + 4
                    targets overflow, the rest replay). Each line must make exactly one
                    AR on the manager ports (the DRAM models count ARs per line). Hot
                    phase: every port sends random reads, partial and whole-line writes
                    and random bursts to ways + 4 lines of one set and six lines of
                    other sets, DRAM latency 100, reordering, backpressure. Fails on
                    any AR of a line while a write of it has no B (ordering rule 4), an
                    AW of a line while another write of it has no B (rule 5) or while a
                    read of it is open, as counted by the DRAM models, which perform
                    writes at the B so that a refill that overtook its write-back
                    returns stale data to the scoreboard; read-back
mshr_fill_err       DRAM read errors (SLVERR, DECERR) on 16 never-touched lines; per
                    line a primary miss (read, or a partial write in every third
                    round), then once the refill AR is out partial writes of every port
                    to its own words and reads, then one more write and read after the
                    failed refill. Every read beat of the line must answer the error,
                    every write OKAY. With the design and the DRAM models idle, every
                    byte of every error line in the DRAM model must equal the reference
                    model (the merged bytes written back with strobes, nothing else
                    changed); at least as many writes as lines must have been
                    accepted after their refill AR and answered within 100 cycles of
                    it (merged, not waiting for the fill). Then the error ranges are
                    removed and every port reads every line: the written bytes, OKAY;
                    read-back
perf_mixed_bw       Gateway. 512 lines made resident; ports 0 and 1 read random lines
                    of their own 64 MiB slices (misses), ports 2 and 3 random resident
                    lines, 32 reads outstanding each, DRAM latency 100, no
                    backpressure. Over 1500 cycles after warm-up: fails when a hitting
                    port is below 0.85 R beats per cycle or a manager port below 0.9;
                    the missing ports' figures are printed
perf_dirty_miss_bw  Gateway. Whole-line writes make every way of half the sets of every
                    bank dirty; then every port reads random never-touched lines of
                    those sets (every victim dirty), 32 reads outstanding, DRAM latency
                    100 for reads and B, no backpressure. Over 1500 cycles after
                    warm-up: fails when a manager port is below 0.9 R beats per cycle; W
                    beats per cycle are printed; fails when fewer than 0.8 write-backs
                    were issued per refill (victims not dirty, figure not measured);
                    with the design idle, every line written back must read in the DRAM
                    model as the reference model says
atomic_directed     per port, one fresh line per case, one atomic at a time: AtomicStore
                    and AtomicLoad with each of the eight operations, both endiannesses
                    and sizes 1, 2, 4, 8; AtomicSwap of each size; AtomicCompare of each
                    value size (16 bytes of data: two transfers on Controller's 64-bit
                    ports), matching and not, AWADDR in the lower and upper half; even
                    cases miss, odd ones hit a dirty line; operand at a random word and
                    lane; corner memory and operand values. The test checks the returned
                    original and the value read back after each atomic against the
                    model's ALU; the scoreboard checks every response; read-back
atomic_illegal      on dirty resident and on never-touched lines: misaligned Load, Store,
                    Swap and Compare; 32-byte and 1-byte Compare; 16-byte Load and Swap;
                    data in more (narrower) transfers than the size needs; a two-transfer
                    Compare with AWADDR in the upper half sent INCR; FIXED atomics: BRESP
                    SLVERR, SLVERR on every R beat (count by the AXI rule), the line reads
                    back unchanged, and a legal atomic of the same ID right after works.
                    Atomics of every type in the scratchpad aperture: DECERR, nothing
                    written; read-back
atomic_contend      phase 1: every port sends 24 AtomicLoad-ADDs of distinct operands to
                    one address (never-touched line), four IDs, reads among them, R and
                    B backpressure: the returned originals form one chain from the
                    initial value (init plus a permutation of prefix sums), each port's
                    atomics in its acceptance order, the final value is the sum. Phase
                    2: per-port 4-byte counters in one line (returns exact) while all
                    ports send AtomicStore-ADDs of one to a shared counter of that line
                    (ends at the count). Phase 3: AtomicLoad-ADD 0 then AtomicCompare
                    (old, old + 1) increment loops on every port, 16 wins each: the
                    values won are distinct and consecutive; read-back
atomic_rand         random legal traffic and 35% random legal atomics (every type,
                    operation, size, endianness, Compare half; Compare values often the
                    current value) on every port, 30% into 64 lines shared by all ports;
                    R and B backpressure, request gaps, DRAM reordering and backpressure;
                    seeds 1 and 2; read-back
atomic_deadlock     every port in parallel. Phase 1, RREADY and BREADY held low: 32 line
                    reads must be taken (AR handshakes) within a time-out, then atomics
                    queue behind them; R and B released, all complete; then eight
                    atomics with a return value first, and at least 24 reads must be
                    taken behind them (an atomic's R counts against the 32 reads).
                    Phase 2: one read ID (one- and four-line reads) and one atomic ID per
                    port, AtomicStores and plain writes on IDs of their own, RREADY and
                    BREADY low 70% of the time, up to 48 open. Phase 3: reads on IDs
                    0-31 and atomics on IDs 32-47, all ports on the same two lines,
                    backpressure 50%. AtomicLoad-ADD and AtomicStore-ADD of known
                    operands on eight counters, AtomicSwap and AtomicCompare (4- and
                    8-byte values, two transfers on a 64-bit port) on the next line:
                    each counter must read its initial value plus its operands; a hang
                    fails on the watchdog; read-back
excl                per port: exclusive write without reservation fails (OKAY, nothing
                    written); read then write succeeds (EXOKAY on both), a second write
                    without a new read fails; a plain write of another ID of the port in
                    between makes it fail, a write to another line does not; a 128-byte
                    exclusive (wider than a line) is a normal access with OKAY and takes
                    no reservation; eight reservations, one refreshed, a ninth replaces
                    the least recently used. Across ports: another port's plain write or
                    atomic in between makes it fail. Contention on one line: 12 rounds in
                    which every port reads exclusively, then all write at once: exactly
                    one EXOKAY a round; then exclusive increment loops on every port, 10
                    wins each: values won distinct and consecutive, counter ends at the
                    count; read-back
excl_clear          per port p, with q the next port, on fresh lines: p reads exclusively
                    (EXOKAY), q writes the line, p's exclusive write must fail (OKAY) and
                    the line keep q's bytes, for each kind of write: partial write hit,
                    non-allocating write to a line that is not resident (eviction buffer
                    write-back), whole-line write allocated without a refill, partial
                    write while the exclusive read's refill is outstanding, AtomicStore on
                    a resident line, AtomicLoad that fetches its line, q's successful
                    exclusive write; control: q writes the next line and reads the line,
                    p's write succeeds. DRAM latency 100; read-back
excl_window         the scratchpad window opened through SP_WAYS (ways/2); per port on its
                    own window lines: exclusive write without a reservation fails (OKAY,
                    not written); exclusive read (EXOKAY) then write succeeds (EXOKAY,
                    written), the same write again fails; a plain write of another ID of
                    the port in between makes it fail and its data is not written; a write
                    to another line in between does not. Across ports: another port's
                    plain write or AtomicStore in between makes it fail. Contention on one
                    window word: 8 rounds, every port reads exclusively then all write at
                    once: exactly one EXOKAY a round, the word ends at its start value plus
                    8. Window closed at the end. DRAM latency 40; read-back
excl_poison         in every bank a dirty line gets an uncorrectable word 0 through
                    ERR_INJ; an exclusive line read meets it (SLVERR on every beat, the
                    line poisoned) and the exclusive write of the same ID and shape must
                    fail (OKAY; the line still answers SLVERR: not written); again from
                    another port on the poisoned line; after a whole-line write an
                    exclusive pair succeeds. The model takes no reservation from an
                    exclusive read answered SLVERR
poison_events       every bank, a dirty line gets an uncorrectable word 5 through ERR_INJ
                    and a two-byte write drained from the merge buffer (the path of an
                    injection that reaches a live line); then: an exclusive read
                    (SLVERR, no reservation) and its write (OKAY), an AtomicLoad (SLVERR),
                    a partial write (OKAY, still poisoned), eviction by reads of its set
                    (every byte poisoned in the DRAM model), the poisoned refill
                    (SLVERR), a partial write miss and an atomic miss (SLVERR still), a
                    whole-line write (good: exclusive pair EXOKAY, AtomicLoad OKAY);
                    a poisoned line invalidated by maintenance reads memory's data
                    (OKAY); a poisoned line cleaned stays poisoned, memory poisoned, its
                    refill after an invalidate SLVERR, a whole-line write miss makes it
                    good. The model's read-error range of the line holds while it is
                    poisoned; every response checked against it (bank chapter, ECC
                    handling, events on a poisoned line)
wb_user             AWUSER of write-backs recorded by the DRAM models, per bank: eviction
                    of a dirty line (partition OWN) by a read miss of partition CAUSE, a
                    maintenance clean with PART = CAUSE, a non-allocating whole-line
                    write of CAUSE; every write-back carries CAUSE
atomic_poison       in every bank a dirty line gets an uncorrectable word 0 through
                    ERR_INJ; AtomicLoad, AtomicStore, AtomicSwap and AtomicCompare on that
                    word answer SLVERR on B and every R beat; ``+POISON_LINE=1`` (seed 2
                    lines) also on other words of the line (the poisoned line); a
                    whole-line write makes it good: an AtomicLoad then returns the
                    written value with OKAY. That nothing was written is not observable
                    (the line reads SLVERR until rewritten)
perf_atomic         Gateway, port 0: 64 AtomicLoad-ADDs to one address, IDs 0-15 in turn,
                    16 outstanding, no backpressure; round 1 on a resident line, round 2
                    with the first atomic missing (DRAM latency 100). Figure: cycles from
                    the first to the last completion (the later of B and R, when the
                    requester has both); R and B spans printed too; fails above
                    63 x 4 = 252 in either round and when a returned original is not the
                    initial value plus the operands accepted before it
perf_prefetch       eight ascending streams, two per port, each in its own never-touched
                    16 MiB region from a page boundary, one whole-line read every 24 cycles
                    for 256 lines (four pages), DRAM latency 100, stop boundary at reset
                    (4 KiB), AxUSER hint +PF_HINT, stream placement +PF_PLACE (0: each
                    stream at the start of its region; 1: each at a random page of the
                    first MiB of its region, from the seed). Seeds 1 (hint 0) and 2
                    (+PF_HINT=3, the streams may cross the boundary) at the start of the
                    regions; seeds 3 to 5 (hint 0) and 6 to 8 (hint 3) at random
                    placements, each run alone. Reads after each stream's
                    first four lines are hits when AR to first R takes at most 20 cycles
                    (9 unloaded plus 11 for queueing; a miss needs the DRAM's 100), late
                    from 21 to 99, misses above; prints the figure per stream with a trace
                    of every read, the lines not hit in the first half page after the
                    start and after each page crossing (the cost of each crossing, per
                    stream), and the prefetch counters; fails below 90% in total
pf_adapt            sixteen streams (the budget is used up), stream 0 one line every 12
                    cycles, the others every 48, all with the stream hint: the stream
                    table outputs of the prefetcher, copied by the testbench top, compared
                    cycle by cycle; fails unless at least D0 cycles move a line of depth
                    from another stream to entry 0 while the depths sum to the whole
                    budget before and after, entry 0 reaches twice the initial depth with
                    all streams valid with the growth taken from the other fifteen, and
                    the depths never exceed the budget
pf_throttle         PF_MSHR_RESERVE at reset (1); random never-touched line reads on all ports
                    but the last, two streams on the last port running past the end of
                    the random reads: manager R beats less the prefetch refill beats
                    (PF_ISSUED_COUNT over APB) per manager port over 2000 cycles inside
                    the random phase, fails below 0.9; each bank's free MSHR count and
                    prefetch MSHR allocations observed every cycle from warm-up to the end
                    of the streams, fails if a prefetch allocates with the free count at
                    or below the reserve, if no prefetch was seen waiting then, or if
                    none allocated within 1000 cycles after such a wait
maint_cmds          background random traffic on every port (partition 0) while directed
                    lines are written and maintained, one command at a time: clean,
                    clean-and-invalidate and invalidate of short ranges (fewer lines than
                    sets per bank, first and last byte inside a line); clean of a long
                    range over the shared background range; every way of one set by set and
                    way, once per kind (the bank changes with the kind); partition 1 lines cleaned, invalidated,
                    cleaned and invalidated; whole-cache clean; traffic stopped: four cleans
                    queued behind a long one (dirty lines, DRAM latency 400) and a fifth
                    push refused with PSLVERR (MAINT_STATUS queued 4, busy), whole-cache
                    invalidate, then clean-and-invalidate, STATUS.VALID_ANY 0 and a
                    hash-mask write accepted; a clean with the interrupt masked. Each
                    command: engine idle before the push, irq_maint_o, MAINT_STATUS idle
                    and DONE_COUNT one up, IRQ_STATUS.MAINT set and cleared. After each clean the DRAM image of the written lines
                    of the scope holds every write whose B preceded the push; after each
                    invalidate the directed lines read exactly the DRAM image (discarded
                    dirty lines counted, at least one required)
maint_race          rounds on their own ranges (short and long, clean and
                    clean-and-invalidate in turn): every line made dirty, then every port
                    writes into the range without a pause while the command runs; the
                    writers stop after the interrupt; DRAM image of the range against the
                    writes whose B preceded the push; every line read back newest through
                    the ports; writes with their AW handshake between the push and the
                    interrupt counted: at least 32 a round and 512 in total
maint_smoke         the MAINT registers through the APB agent, one command at a time on
                    written lines: whole-cache clean (every line in the DRAM image), short
                    range clean (line walk, from inside the first line to inside the last;
                    the lines around it stay out of memory), long range clean-and-invalidate
                    (set walk), partition 0 clean-and-invalidate, clean by set and way of
                    every way of one set (pushes refused while the queue is full repeated),
                    the split's clean, invalidate and zero of the top half of the ways
                    (SP_WAYS = ways/2, then 0), four queued cleans and a fifth push refused
                    with PSLVERR (MAINT_STATUS.QUEUED 4, BUSY), a clean beside random
                    traffic, whole-cache invalidate before the read-back; each command:
                    MAINT_STATUS empty and idle, DONE_COUNT advanced, WB_ERR clear
sp_shrink           liveness of the scratchpad-to-cache change: window of ways - 1 ways,
                    every line of its footprint written; per round every port reads and
                    writes the part that stays, the part that leaves and a cached region
                    without a pause, with R, B and W backpressure, while SP_WAYS is written
                    with each smaller count in turn (0 among them); the change must
                    complete (SP_STATUS, IRQ_STATUS.MAINT) within 4 x sets per bank x ways
                    + 4,000 cycles of the write; responses from the model: DECERR for an
                    access of the leaving part with its address handshake after the write,
                    a window access for one decoded before it, either for one whose decode
                    may fall on both sides (the same for the whole burst); requires DECERR
                    after the shrink, window accesses in flight across it, remaining-window
                    answers during the change; the window is grown back with the ports idle
                    between rounds (returned ways read zero)
sp_split            prefetcher off. A dirty line in every way of every set; SP_WAYS = ways/2
                    under background traffic: a second SP_WAYS write while busy answers
                    PSLVERR, DECERR above the window during and after the change, SP_STATUS
                    and IRQ_STATUS.MAINT at completion; per set at most ways - ways/2 of the
                    dirty lines still differ in the DRAM image; the window reads zero, then
                    directed whole-line and 8-byte writes read back, then random reads,
                    writes and atomics in it (model); SP_WAYS = ways/4 while the rest of
                    the window is accessed: DECERR above, content kept; a whole-cache
                    clean-and-invalidate leaves no valid line (STATUS.VALID_ANY) and the
                    window intact; ways - ways/4 new lines
                    of one set per bank, written one at a time, all stay in the cache (the
                    ways came back); SP_WAYS = ways and 31 refused; grow again while the open window
                    is accessed (added ways zero, open ones kept); SP_WAYS = 0: DECERR over
                    the aperture; no manager-port request in the aperture at any time
scrub               SCRUB_PASS_COUNT 0 with the scrubber off, advancing with SCRUB_INTERVAL
                    2 and stopped again at 0; ERR_INJ cases, each checked two passes after
                    the injection with no port access in between: one data bit of a dirty
                    line in every bank (correctable, corrected in place: one more pass
                    counts nothing), two data bits of a clean line (uncorrectable,
                    invalidated: refilled on the next read), two data bits of a dirty line
                    (poisoned: SLVERR until a whole-line write), one tag bit (correctable),
                    two tag bits of a clean line (uncorrectable, way invalidated, refilled);
                    two uncorrectable lines, clean and dirty, in neighbouring ways of one
                    set, injected with the scrubber stopped: both handled in the pass that
                    finds them (the clean one's read logs nothing more, the dirty one's
                    clean writes all 64 bytes back poisoned); one data bit in a word of an
                    open scratchpad way: ERR_LA is the window line address that the
                    specification's mapping gives its bank, set and way, ERR_LOC way and
                    word; log kind, bank, set, line address, counts and the error interrupt
scrub_ue            last bank: a dirty line poisoned by the scrubber counts one
                    uncorrectable error; with the log cleared, two reads (SLVERR) and two
                    more passes over it count nothing; clean lines with two flipped data
                    bits in the last two ways of a set and the first ways of the next set
                    (more than the two follow-up entries, in consecutive scrub steps at
                    SCRUB_INTERVAL 1): after three passes ERR_COUNT holds exactly one
                    uncorrectable error per line, and reading the lines refills them
                    (scoreboard) and counts nothing
valid_any           every bank, each case from an empty cache (STATUS.VALID_ANY 0): an
                    invalid entry written by an invalidate with valid and dirty inverted,
                    found by a clean of its line, beside a valid line: VALID_ANY 1 and a
                    HASH_MASK0 write answers PSLVERR; a valid entry written by a clean with
                    both bits inverted, found by a second clean: VALID_ANY 0 and a
                    HASH_MASK0 write is accepted
valid_tag_ue        every bank, from an empty cache, one line in every way of a set
                    (clean); way by way two tag bits injected by a whole-line write and
                    the next read meets the uncorrectable entry (SLVERR, counted, the
                    written data lost: memory image entered in the model); VALID_ANY 1
                    while a way holds its line, 0 after the last (HASH_MASK0 write
                    accepted); the lines refilled (OKAY, VALID_ANY 1) and the cache
                    emptied again (VALID_ANY 0): the sets with a valid line neither drift
                    up nor down across the uncorrectable entries
excl_fill_err       every bank, lines whose refill the DRAM model answers SLVERR or DECERR:
                    an exclusive read (every beat the error) and its exclusive write (OKAY,
                    nothing written); two ports' exclusive reads of one such line, the second
                    a target of the first one's refill: both writes fail; with the error
                    removed an exclusive pair succeeds (EXOKAY); reference model
sp_lock             window line of every bank: AtomicLoad-ADDs from port 0 and one-beat
                    writes of another word of the line from another port, sent 0 to 11
                    cycles after each atomic, then both as streams; requires a write that
                    waited for the line unlocked event (replay queue wait events);
                    scoreboards against the reference model
stress              integrated random stress, three phases on every port at once:
                    reads and writes (INCR, WRAP, every size, narrow, unaligned, partial
                    strobes, random QoS, AxCACHE, AxUSER partition and hint), atomics
                    of every type, operation, size and endianness (partition 0),
                    exclusive pairs (some with a long gap in which another port writes
                    or atomically updates the line, so the exclusive write must fail;
                    plain writes and atomics into the exclusive lines, every beat with
                    at least one strobe: the model counts a write that writes no byte
                    as no write of the line, the bank as one), ascending line
                    streams (prefetcher on), a conflict
                    region (few sets, more tags than ways: dirty victims met again),
                    fill chases (a read miss of a fresh line, then, at the first beat
                    of its refill on the manager port, a one-beat write to it from the
                    port with the least write data queued, in phases where the DRAM
                    model idles R 40 to 70% of the cycles so that the beats spread
                    out), reads of a read-only
                    region, the scratchpad aperture (DECERR), and
                    fresh lines whose refills the DRAM model answers SLVERR or DECERR
                    (reads and partial writes only, never allocated). Under traffic:
                    partition way masks rewritten over APB, single-bit tag or data
                    errors injected in random banks (ERR_INJ); backpressure, request
                    gaps, DRAM latency (20 to 150), reordering and backpressure chosen
                    per phase. Phase end, design idle: error log kind only data CE,
                    tag CE or fill error; uncorrectable count nonzero exactly when a
                    refill failed; IRQ_STATUS.ERR with it. Fails on a stall (no R or B
                    for 20000 cycles with requests open) and below the required counts
                    of victim_wb_then_miss (4) and write_into_fill (2), secondary
                    targets, fill replays, a prefetch stream, an exclusive success, a
                    found correctable error, a failed refill, an atomic. Hot-line events:
                    one port sends atomics of a line 4 to 10 cycles apart; with each,
                    every other port sends a one-beat read of another set of the line's
                    bank and a one-beat write of the line (every second round the write
                    alone, 0 to 3 cycles later): a write of the line two cycles behind
                    an atomic meets the hazard of a write behind an access that S4 may
                    retry (a cached line never makes an operation wait for the line
                    unlocked event: bank chapter, Line unlocked event; sp_lock reaches
                    that wait in the scratchpad window).
                    Phases repeat until the run has covered 50,000 cycles per bank
                    (200,000 on Gateway, 100,000 on Midpoint, 50,000 on Controller;
                    ``+STRESS_CYCLES``), at least three. Plusargs:
                    ``+STRESS_MAINT=1`` maintenance commands under traffic (clean and
                    clean-and-invalidate by range, set and way, partition, whole cache;
                    the first maintenance event of every phase runs an aimed range
                    clean before its drawn command;
                    range cleans aimed at shared lines being written, with writes into
                    the first two lines of the range (the walk's first operations, one
                    line a cycle) from random ports, a write every 2 to 6 cycles, from
                    before the MAINT_CMD write, which waits until the first of them has
                    completed, until the command completes (at most 96); invalidate
                    of the read-only region, of a partition and of the whole cache,
                    entered in the model by the maintenance driver; after a range clean
                    every written byte of the range in the DRAM model must be legal at
                    the command's queueing; at least 4 clean_over_writes races),
                    ``+STRESS_SPLIT=1`` scratchpad splits both ways with window traffic
                    (model: opened ways zero; both directions completed, a dirty line
                    written back by a split), ``+STRESS_SCRUB=1`` the patrol scrubber
                    (interval 8 to 64 per phase) and once a run a single-bit data error
                    left to it: one bank kept free of random traffic and prefetches
                    until idle, a fresh line of it written whole, one data bit armed
                    and word 0 written whole, then the scrubber at interval 1 with the
                    bank quiet until it has found the error, which it must within two
                    passes (an injection armed under traffic lands in a line the
                    traffic uses and is usually met by an access first);
                    seed 2 of the test list runs maintenance and scrubber, seed 3 the
                    splits; ``+STRESS_FUSE=1`` a fuse setting chosen by the seed (bank
                    sparing, below; seeds 17 to 22 and 27 of the test list); read-back
stress_err          stress plus, in its last phase, atomics on the DRAM error lines and
                    on the poisoned lines (the refill's error code, or SLVERR,
                    expected) and, at random times in every phase, an uncorrectable
                    data word:
                    one bank kept free of random traffic and prefetches until idle, a
                    line of a conflict set (out of random traffic) written whole, two
                    data bits armed, one whole word written; the line then answers
                    SLVERR on reads of the word (and on an atomic), is evicted by reads of
                    other tags of its set (uncorrectable word on a dirty victim at
                    eviction: written back with poison), answers SLVERR again from the
                    poisoned refill, and a whole-line write makes it good (read back
                    after the phase). Once a run, from its second phase, the dirty line's
                    uncorrectable word is left to the patrol scrubber (on, interval 1,
                    for two passes with the bank quiet) before the reads. Two tag bits:
                    in a quiet bank a line of a conflict set is read (clean), two tag
                    bits armed and the line written whole (the tag write that sets
                    dirty; ``+STRESS_TAG_UE=1``, seed 4 of the test list); the next read
                    of the line answers SLVERR, the uncorrectable
                    count rises, the DRAM image must be the clean line (the written data
                    lost, reference model) and the next read returns it. Log kinds data
                    UE and, in a phase with a tag case, tag UE allowed. Atomics on the
                    DRAM error lines in phases 2, 4, ... ``+STRESS_POISON_LINE=1``
                    also reads the other words (poisoned line), ``+STRESS_UE_CLEAN=1``
                    injects into a clean line's fill and expects OKAY (refetched); both
                    on in seed 3 of the test list. Requires one uncorrectable word found
                    at an eviction, one found by the scrubber, and one uncorrectable tag
                    met by an access
stress_reset        stress with rst_ni asserted once under traffic in the second phase
                    (events stopped, transactions open on every port): requester R/B
                    and manager AR/AW/W valids low in reset; the DRAM model, the
                    reference model and the test's state restart from reset values;
                    the phase resumes with new error lines and way masks; later phases
                    and the read-back correct
lpf_record          List prefetcher, record. Every access to a never-touched line, one
                    line per 4 KiB page, so each is a demand miss by construction and no
                    stream prefetch reaches another. Port 0 sends 100 serial accesses
                    (whole-line and narrow reads, partial writes; a fifth in a partition
                    the filter excludes) while the other ports miss on their own lines;
                    RECORD to REPLAY and a REC_POS write while running are refused; after
                    the stop REC_BUSY falls, LPF_DONE and irq_maint_o rise, REC_POS is the
                    filtered count, nothing is dropped or matched. The expected list (V
                    set, zero padding, an all-zero line at a line end) is entered into the
                    reference model and all 32 list lines are read back (written lines
                    and untouched lines checked by the scoreboard). A 2-line list fills
                    after 16 entries (REC_END, LPF_DONE, no marker); REC_LEN 0 ends at the
                    start. The final clean compares the lists' DRAM image
lpf_replay          List prefetcher figure (Gateway, 100-cycle memory, CTRL.PF_ENABLE 0):
                    512 distinct never-touched lines read by port 0, partition 1, one
                    whole-line read at a time, 16 idle cycles after each last R beat.
                    Pass 1 records (REC_POS 512; the list of 64 lines and its marker line
                    entered into the model), whole-cache clean and invalidate, pass 2
                    replays (DEPTH 8, first demand 400 cycles after the start). Figure:
                    PART_HIT_COUNT1 / (HIT + MISS) over pass 2 and the share of reads of
                    at most 20 cycles AR to first R, both at least 80% on Gateway,
                    reported elsewhere. MATCH + NOMATCH equals the events; the exact
                    replay matches 512, ends at entry 512 (PLAY_END, LPF_DONE). Counters
                    against the sequence model of the window are printed
lpf_perturb         lpf_replay with pass 2 on the sequence with 5% of the addresses
                    removed (never two adjacent, never the last) and 5% new lines
                    inserted; target at least 60% on Gateway
lpf_rd_err          lists placed in the DRAM models, SLVERR on one list line. REPLAY with
                    the error on line 1: the context ends (RD_ERR, PLAY_BUSY 0),
                    IRQ_STATUS.LPF_ERR and irq_err_o (its enable alone) rise and clear
                    with IRQ_CLEAR, no entry of lines 1 to 3 is fetched, later events are
                    not counted. RECORD_REPLAY with the error on line 3: 16 matched reads
                    recorded, the record flushes after the error (REC_POS 16; the list of
                    16 entries and an all-zero line read back through the model)
lpf_counters        a list of 40 lines written by software through port 0 with a marker
                    (V = 0 and an address) and a valid entry after it; a changed sequence
                    (two adjacent and one single removal, two insertions, a repeat, an
                    entry twelve ahead, an entry four ahead out of order), 200 idle cycles
                    apart, on the last port alone. MATCH, NOMATCH, SKIP and PLAY_POS
                    against the sequence model of the window; ISSUE = entries the model's
                    pointer issues (DEPTH 4) + 6 list-line prefetches; every entry issued
                    or read fetched from memory once, the others and those at and after
                    the marker never; PLAY_END and LPF_DONE at entry 40, events after the
                    end not counted. Pause (PAUSED, events not taken) and continue; stop,
                    PLAY_POS write and a start with RESUME to the end, each against the
                    model
lpf_swap            RECORD of 96 lines into list A; clean and invalidate; RECORD_REPLAY
                    playing A and recording B on the sequence with 10% removed and 10%
                    inserted (every event a miss or a match by construction, so B must
                    equal the changed sequence: REC_POS and B read back through the
                    model); lists swapped (play B, record A), clean and invalidate,
                    RECORD_REPLAY again: A equals the sequence, the replay of B ends. Hit
                    figures of both passes reported
lpf_drop            RECORD with every port sending 150 single-beat misses, 32 open, no
                    think time: REC_POS + DROP_COUNT equals the misses; the list cleaned to
                    memory holds REC_POS distinct valid entries of lines sent, then zeros.
                    The number of drops is reported
rand_mixed +LPF_CTX seed 6 on every preset: list context 0 in RECORD_REPLAY (every port,
                    random DEPTH) playing a list of random lines of the ports' ranges
                    placed in memory before, so its prefetches race with the writes;
                    halfway stopped, flushed, lists swapped and restarted; context 1
                    (Gateway) records port 1. The scoreboards check data only; every
                    context must end its flush without a list error and context 0 must
                    have matched events
bw_limit            regulation window of the test (4,096 cycles on Gateway, 8,192 on
                    Midpoint, 16,384 on Controller), 100-cycle memory. Port 0 (partition
                    1) and port 1 (partition 0) read random never-touched lines, 32 open
                    each; partition 1 has MAX a quarter of one manager port's miss share
                    per window, hard limit; port 2, where there is one, reads resident
                    lines of partition 2. Lines per window counted at the manager ports
                    (AR and AW by AxUSER; windows located by the regulation state's
                    win_start). Every measured window of partition 1 within 5% of MAX
                    and within MAX plus the chapter's overshoot bound; partition 0 at
                    least 0.8 of a manager port's share (or of what the limit leaves);
                    the hitting port at least 0.85 beats a cycle; BW_STATUS shows HOLD
                    and never DEMOTE; BW_CHARGED of every partition equals the lines the
                    manager ports carried; BW_THROTTLED; BW_WIN_COUNT against the
                    elapsed windows; BW_WINDOW 63 refused. ``+BW_SOFT=1`` (seed 2): the
                    soft limit, partition 1 above MAX by more than 5% (demoted only),
                    DEMOTE and never HOLD
bw_min              ports 1 and up (partition 0, unregulated) and port 0 (partition 1)
                    read random never-touched lines; three windows without regulation
                    (partition 1's share must stay below 95% of MIN, else the test could
                    not tell), then partition 1 gets MIN above its share among the ports
                    and within what one port can take: every measured window at least
                    95% of MIN; BW_STATUS shows BOOST and never
                    HOLD or DEMOTE; BW_CHARGED against the manager ports
bw_quota            partition 1 on the first half of the ports, partition 2 (0 on
                    Controller) on the others, random never-touched lines (a quarter
                    whole-line writes, allocating without a fill). Phases: quota 0
                    (acts as 1) beside an unlimited partition; quotas that fit the
                    bank's MSHRs (a quarter and the rest: each must reach its quota in
                    every bank); quotas that oversubscribe them (three quarters each);
                    partition 1 alone with one below the MSHR count (reached, not
                    passed) and with 31 (no limit: every MSHR). The testbench top
                    asserts every cycle that no bank holds more MSHRs of a partition
                    than its quota (probe of the MSHR entries); the test checks the
                    probe's maxima and the refills in flight per bank and partition on
                    the manager ports (ARID, ARUSER); BW_CHARGED against the manager
                    ports
bw_mixed            one port mixing partitions, every line in bank 0, 100-cycle memory:
                    64 resident lines of partition 0 written, then read (hits, 16 open)
                    alone for a window (the baseline); then partition 1 gets a hard limit
                    of 8 lines a window and the same port interleaves reads of
                    never-touched lines of partition 1 (misses, 6 open, ``+BW_MISS_OPEN``)
                    with the same hits. The hits must keep at least 0.8 of their baseline
                    rate (R beats of completed hits per cycle) over four windows after one
                    of warm-up; BW_STATUS shows HOLD of partition 1; its misses complete;
                    its lines per window within MAX plus the overshoot bound; BW_CHARGED
                    against the manager ports; BW_THROTTLED of partition 1 above 0
rand_mixed          with ``+BW_RAND=1`` (seeds 4 and 5; 5 with ``+PF_STREAM_PCT=30``): random
                    regulation beside the random traffic: random BW_WINDOW, and per
                    configured partition random MAX (unlimited or an eighth to all of
                    the cache's miss lines per window), MIN, hard or soft limit and
                    quota (0 to 31), one changed every 300 to 3,000 cycles; now and then
                    MAX 0 (acts as 1) with the hard limit, lifted within 2,000 cycles.
                    Scoreboards check data only; the watchdog (four times the test's)
                    finds a hang; the BW_CHARGED sum equals the DRAM models' AR and AW
                    handshakes
spare_iso           bank sparing (fuse setting of the line, physical bank 1 disabled
                    without one), patrol scrubber at interval 4: random traffic from every
                    port over twice the capacity in use, an ascending stream per port,
                    clean of the whole cache, clean-and-invalidate of a range, clean of a
                    partition, clean by set and way in every logical bank in use, random
                    traffic again. The testbench's assertions at every physical bank's
                    links fail the run at the first request, write data, refill beat,
                    prefetch, maintenance operation, scrub or write-back response at an
                    idle bank, or an idle bank out of reset; the test checks from the link
                    counters that idle banks saw nothing, never left reset and had no clock
                    edge, and that every running bank saw requests, refills, prefetches,
                    maintenance, scrubs and write-back responses; read-back, final image
spare_map           per logical bank in use: every way of one set filled with a dirty line,
                    then a clean by set and way of each way (MAINT_SET_WAY names the
                    logical bank): every maintenance operation of those commands enters the
                    physical bank of that logical bank (the n-th good one) only, as a by-way
                    operation of that set and way, and the DRAM image of the set's lines is
                    the written data. Scratchpad split to ways/2: its walk enters running
                    banks only, at least ways/2 x sets operations each; per logical bank,
                    window lines of every open way (offset to bank, set and way with the
                    bank bits in use) written and read with exact data, each request at the
                    expected physical bank and no other; the first line past the window
                    DECERR; split back to 0
spare_status        SPARE_CONFIG, SPARE_STATUS (sampled, fuse valid, spare used, degraded,
                    no bank, banks used, good banks, disabled mask, running banks),
                    SPARE_MAP and SPARE_CAPACITY against the values computed from the fuse
                    setting by the Bank sparing chapter's rules, STATUS BANK_INIT_DONE and
                    INIT_DONE; writes to the group and reads of 0x510 to 0x53C answer
                    PSLVERR; SP_BASE aligned to the capacity in use. Other fuse pins after
                    the sample change nothing (registers, traffic). With a spare: a core
                    reset samples again (last physical bank disabled; on Gateway physical
                    banks 1 and 4, degraded), registers, traffic and read-back under each;
                    every physical bank disabled keeps AR and AW low for 3,000 cycles with
                    NO_BANK and capacity 0; the first setting again at the end
spare_degraded      degraded operation (without a plus-arg: Gateway physical banks 1 and 3
                    disabled, two banks, 512 KiB; Midpoint 0 and 2, one bank, 64 KiB):
                    DEGRADED and SPARE_CAPACITY; with the prefetcher off, every way of 24
                    sets of every bank in use filled with one line, half of them differing
                    from the others' bank index only in the dropped bank bits: read again
                    with no memory read (all resident); one line more per set: every set
                    misses again; 32 pairs of lines differing only in the dropped bits keep
                    their own data; the aperture's last line DECERR, the next line an
                    ordinary access; with ways-1 scratchpad ways the window's last line
                    exact and the next DECERR; random traffic over twice the capacity;
                    read-back, final image
pwr_dirty           way power gating (section below): dirty lines of partition 1 in one
                    way and in another (one-way masks, one line per set and bank),
                    background traffic of partition 0 on every port in the other ways;
                    the first way to RET and the second to OFF, each with a burst of
                    reads of its own lines in flight at the request (a RET entry that a
                    read wakes during its drain is accepted when it ends ON with the
                    wake counted, and is asked again); at the power-off acknowledge
                    every line of the OFF way is in the DRAM image with its data; both
                    back to ON by software, all lines read with the data last written;
                    one power-off handshake; a second round with a 200-cycle
                    acknowledge delay; seed 2 with a random acknowledge jitter
pwr_wake            a demand hit on a line of a RET way: whole-line read, one-word
                    read, partial write, AtomicLoad; each completes with the data last
                    written (its DRAM image stale), no sooner than the acknowledge
                    delay, with one retention exit on the SoC side, WAKE_COUNT + 1,
                    REQ and STATE ON, PWR_DONE, ON for 2,000 cycles after; with the
                    retention acknowledge held the read does not complete (WAY_PWR ON,
                    WAY_STATE RET, BUSY) until it is released; two reads of two lines
                    of the way together take one wake
pwr_reuse           three rounds of a way with dirty lines to OFF (its lines in the DRAM
                    image at the power-off acknowledge; read from memory while OFF),
                    3,000 cycles OFF (the RAM model has overwritten the way's data),
                    OFF to ON (PWR_STATUS.WALK of the way seen), lines read with the
                    data last written (a stale valid tag would return random words),
                    rewritten into the way and read back; WAY_OFF_CYCLES against the
                    time the SoC side saw it off, the three state-cycle counters summing
                    to the cycles since their clear; then OFF to RET and RET to OFF
                    (through ON: one power-off exit and one retention entry, one
                    retention exit and one power-off entry)
pwr_sp              two scratchpad ways: WAY_PWR asking a window way RET, OFF or the
                    reserved code, a window way with an outside way in one write, the
                    reserved code outside the window: PSLVERR, WAY_PWR, WAY_STATE,
                    WAY_BUSY and IRQ_STATUS.PWR_DONE unchanged, no handshake; the way
                    below the window RET, OFF, and powering on with its acknowledge
                    held: SP_WAYS = 3 PSLVERR, SP_STATUS unchanged, the aperture above
                    two ways DECERR; settled ON: SP_WAYS = 3 completes and the way is
                    then protected
pwr_idle            IDLE_LIMIT 1,500 on an untouched way: the retention request rises
                    between LIMIT - 2 and LIMIT + 40 cycles after the way's last data
                    array access (probe), PWR_DONE, REQ and STATE RET; a read wakes it
                    (REQ ON) and it returns to RET after LIMIT idle cycles; a way read
                    every LIMIT / 4 cycles and a way with LIMIT 0 stay ON; a LIMIT
                    rewritten every LIMIT / 2 cycles never expires; a scratchpad way with
                    LIMIT 200 stays ON
pwr_cg              idle clock gating enabled (reset) and disabled (PWR_CTRL.CG_DIS),
                    on lines of their own: CG_GATED_CYCLES over a 2,000-cycle quiet
                    window (at least 2,000 - 64 enabled, 0 disabled); unloaded read
                    misses and hits one at a time after a quiet spell (the gate closed
                    when the AR arrives): each latency the same enabled and disabled,
                    hits at most 9 cycles on Gateway; a burst of 48 whole-line hits per
                    port: duration within 2% enabled against disabled
stress              with ``+STRESS_PWR=1`` (seeds 4, 5 and 6; 5 also with splits and a
                    40-cycle acknowledge jitter, 6 with maintenance and the scrubber):
                    random way power events beside the traffic (below)
perf_latency,       seed 2 with ``+CG_DIS=1`` (idle clock gating disabled); seed 1 runs
perf_hit_bw         with gating enabled, its reset value
=================== ===================================================================

End-of-test image compare
~~~~~~~~~~~~~~~~~~~~~~~~~

Every test ends, after its read-back, with a whole-cache clean through the registers
(``final_clean``; ``+FINAL_CLEAN=0`` turns it off); once the engine is idle and no DRAM model
has a request in flight, every byte of every line written since reset (outside the scratchpad
aperture) in the DRAM model of its manager port, under the hash masks the test left, must be
the model's value, and no other DRAM model may hold a byte of it. Bytes written with poison and
bytes in a range whose writes the DRAM model answers with an error are not compared (their
image is not the cache's data), and a DRAM model with random errors skips the compare.

One-domain resets, prefetch boundary changes, misses beside a clean
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``apb_reset`` (every preset; ``+APB_RESET_DOMAIN=core`` seed 1, ``=apb`` seed 2). Rule:
Integration chapter, Resets: ``rst_ni`` and ``presetn_i`` may be asserted asynchronously, each
released through a synchronizer of its own domain, so a reset of one domain alone is a use of
the block; a transfer whose request was sent and whose answer was not yet taken when a core reset
came completes with PSLVERR and PRDATA 0, a write in it leaves its register at the reset value,
a transfer that starts while the core domain is in reset is performed after the release; an APB
reset alone ends the transfer, whose write is performed or not, and the registers keep their
values; Registers chapter: a read returns the register's value, and all register storage is in
the core domain. Input: for each k of a sweep two trials on AGING_LIMIT, a read of a value just
written (0x10 plus k) and a write of a new value (0x80 plus k) over it, each cut k core cycles
after PSEL rose (the setup phase) by a reset of one domain alone: the core domain for 6 core
cycles with ``presetn_i`` high (k from 3 to 40; the requester keeps its transfer), or the APB
domain for 2 APB cycles (k from 4 to 24; the requester, reset with it, cuts its transfer and
restarts, keeping PSEL low until the second rising edge of ``pclk_i`` after the release). Both
resets are asserted and released between the edges of both clocks. Checks, core reset: a
transfer that completed before the reset was asserted has its own answer (the read its value,
the write OKAY); one still open at the reset completes with PSLVERR and PRDATA 0, or with OKAY
(answered just before the reset, or held and performed after it: a read then returns the old
value or the reset value 0x40); AGING_LIMIT then reads its reset value, or the new value only
after a write that was open at the reset and answered OKAY; at least one read and one write
must have been answered PSLVERR. APB reset: a transfer not cut has its own answer; AGING_LIMIT
reads the value written before a cut write or the cut write's value, and the value just written
after a read. Every trial then reads ID 0x41584C32 and VERSION 0x00010000, and QOS_WEIGHT reads
back the value just written (a different one each trial); every access must see PREADY within
64 APB cycles (an access takes a few cycles of each clock; a hang fails the run at once); the
design's assertions and the APB checker stay on; at least one read and one write must have been
in flight at the reset.

``pf_boundary`` (Gateway seeds 1 to 3). Rule: Registers chapter, PF_BOUNDARY: the register holds a
new value from the core cycle after the write is performed; the prefetcher chooses no prefetch in
the cycle the value reaches its issue choice and chooses under it from the cycle after, the third
core cycle after the write; a prefetch chosen before stays in its bank's request slot until the bank
takes it, so it may still reach memory under the old value; the value may be changed at any time.
Registers chapter, PF_MSHR_RESERVE and CTRL: a reserve change takes effect for the prefetches
offered after it, and while PF_ENABLE is 0 no prefetch is chosen, one already presented staying
until taken (Stream prefetcher chapter, Issue). Input: eight ascending streams of whole-line reads
(two a port; as many as the prefetcher has streams when it has fewer), one line every 24 cycles,
each from a random page boundary of the first MiB of its own 16 MiB region, with AxUSER hint 0 (hint
3 on every fourth stream); a 100-cycle memory and no backpressure. Every 100 to 300 cycles one
register is written: PF_ENABLE 0, PF_MSHR_RESERVE 0, PF_ENABLE 1, PF_MSHR_RESERVE 3, PF_BOUNDARY 1
and 6, PF_MSHR_RESERVE 5 and 0, PF_BOUNDARY 3, and PF_MSHR_RESERVE back to its reset value. Then
PF_BOUNDARY 9 (2 MiB) is in force for 3,000 cycles, so that the streams prefetch across their 4 KiB
page ends, and then 300 boundary writes 50 to 150 cycles apart alternate 0 (4 KiB) and 9 (2 MiB). A
change to 4 KiB that arrives while a stream's next prefetch line is already in the next page makes
that line unwanted from the cycle the new value governs the choice; with eight streams prefetching
steadily, many changes land so. The streams then stop and the cache drains.
Checks: data against the reference model (scoreboards, read-back, final image); the design's
assertions, among them the prefetcher's own that its issue stage chooses nothing in the cycle a new
value arrives and that every prefetch it chooses is wanted under the boundary in force; and an
independent check at the manager ports, which carry no prefetch mark (Interfaces chapter, manager
port fixed fields): an AR of a line of a stream's region beyond the newest line that stream's demand
has sent is a prefetch, and it must lie in a stop block (4 KiB shifted by the boundary; 2 MiB for a
hint-3 stream) that holds the newest demand line. The boundary used is the largest in force within
2,000 cycles before the AR, counting a value from the start of its write: a request chosen before a
change may wait in its bank's slot until the bank has an MSHR above the reserve (Stream prefetcher
chapter, Issue), and 2,000 cycles (twenty memory latencies) covers that wait under this load. So the
test's own check bounds the steady state after a change (in the toggle phase, where changes come
faster than 2,000 cycles, it allows 2 MiB throughout); the choices of the first cycles after a
change are checked by the design's assertions only. At least 100 prefetch ARs must be seen in the
stream regions.

``maint_miss`` (Gateway seed 1, and seed 2 with ``+MAINT_MISS_WR_PCT=20``; Controller and
Midpoint the same). Rule: requirements, Maintenance engine: it runs beside live traffic;
Architecture, Flow control and deadlock freedom: no request waits on a resource held by a
younger one; Bank chapter, Maintenance operations: maintenance has a guaranteed share, not
strict priority. Input: PART_WAY_MASK0 gives partition 0 the lower half of the ways
(0x00FF on Gateway); full-line writes of partition 0 to distinct lines, 5% more than those ways
hold (8,601 on Gateway), leave them all dirty; hint 1 everywhere (no prefetch); a 100-cycle
memory with B delays up to 24 cycles. Port 1 then keeps four one-beat reads of random lines
never touched outstanding (misses whose victims are dirty), first 48 alone (their worst latency
printed), then beside a MAINT_CMD CLEAN of the whole cache. The window runs from the push to
the maintenance interrupt; with ``+MAINT_MISS_WR_PCT=20`` the memory's AW and W channels are
ready 20% of the cycles from the push for 12,000 cycles, the window, and then at full rate
again so that the clean ends. Checks: data (scoreboards and final image); the clean completes
within its budget (twice the dirty lines' write beats over the manager ports, plus 8,000
cycles) with the interrupt, IRQ_STATUS.MAINT set, MAINT_STATUS idle and DONE_COUNT advanced by
one; every read issued in the window completes within the bound below of its issue (a read
still open at the end of the window counts with its age); and at least 4 x (window / bound) - 4
reads complete in the window (what four reads in flight give when each meets the bound).

The bound is the worst case that the specification allows a read whose victim is dirty, with
R = 4 reads outstanding and the fair order below; no term depends on the clean's length, so a
miss that the clean makes wait longer than the share allows fails. It is the sum of:

* the unloaded miss, memory latency + 20 (Architecture chapter, decision Fill bypass, a
  Gateway figure, whose critical half is two 128-bit beats), plus M/2 - 2 for a longer
  critical half, where M is the manager beats of a line (Controller: eight 64-bit beats, two
  more cycles); the miss's first and last passes through S2 are in it;
* (R - 1) x M: the refill bursts of the port's other reads ahead of its own on R, which the
  memory sends whole, one at a time, in AR order (Verification agents chapter, DRAM model,
  Service);
* the wait at S2 for an eviction entry, from the cycle the miss parks to the cycle it is
  granted one. A read miss with a dirty victim needs an MSHR and an eviction entry (Bank
  chapter, Operations); with R no larger than the MSHRs of a bank the MSHRs never run short, and
  without an entry the miss parks until one is released (Hazards and replay). While the clean
  wants entries too, the last free entry goes to the two classes in turns, at most one
  maintenance grant between two demand grants (Maintenance operations, Share of the eviction
  entries), and each of the port's R - 1 other reads takes at most one entry before the miss (a
  fair order within the demand class, below). So the miss is served by the 2R-th grant after its
  park at the latest: eight grants.

The time of the 2R-th grant is that of a worst-case schedule of the bank's entries (Eviction
buffer chapter). An entry holds a data slot (E = write-back entries a bank) from its allocation
to its last W beat and a tracker entry (2E, at most 16) to its B. At the park every tracker
entry is held, the E newest still with all their W beats to send. Grant j comes when the tracker
entry of grant j - 2E has its release event and the data slot of grant j - E is free (one cycle
after its last W beat), plus 3 + (2R - 1) cycles: the woken operation enters S0 the cycle after
the event and reaches S2 two cycles later, behind at most the other R - 1 woken demand replays
and an operation of each of the R MSHRs (Bank chapter, S0 arbitrate). The last W beat of grant
j is at most 5 + L cycles after the grant (S3; S4 writes the entry; its request from registers
is taken; the first beat is read two cycles after that: Eviction buffer chapter, W beat read
port; Memory-side manager chapter, Write path), and at most L after the previous entry's, with
L = B x M x 100 / w the W cycles of a line at the write channel's share w, with one line of each
other bank of the manager port between two of the bank's (round-robin). Its release event is at
most memory latency + largest B delay + 1 after that beat (DRAM model, Service; the B is
registered and steered to the bank). B responses come in order (the model does not reorder), so
tracker entries free in allocation order and data slots in W order. Below 100% the channel is
ready at random, and L is the mean.

Gateway: 266 cycles at full rate, 468 at 20%; Controller 460 and 580; Midpoint 314 and 468.
Controller's eight grants need two rounds of its four tracker entries (two B round trips),
Gateway's and Midpoint's one; at 20% the W beats of the data slots set the pace on Gateway and
Midpoint. Two unloaded misses and one drain of the entries (memory latency, largest B delay
and E x B x M / w) would cover the one B round trip that a single miss beside the clean needs,
but not the second round that four misses beside it need on Controller.

The fair order is an assumption the Bank chapter does not pin: it offers woken replays to S0
round-robin, every woken replay passes S0 after a release and the first to reach S2 takes the
entry, and the Architecture chapter (Flow control and deadlock freedom) lets a younger operation
take an entry that an older replay waits for. If each of up to replay-queue-depth - 1 other
operations may pass the miss once, the grants are twice the replay queue's depth and the bound
is 616 and 766 cycles on Controller (with the S0 wait of those operations). So that a miss
over the bound can be told apart, the test prints for the slowest read of the window the
write-backs issued while it waited (one per eviction entry granted) and the younger reads that
completed before it, and of them those slower than the bound's first two terms.

Maintenance and scratchpad in the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the architecture (Decisions: Maintenance semantics; Address map; Ordering rule 6),
the Interfaces chapter (Maintenance engine, partition control and scrubber), the Registers
chapter and the Partition control chapter (Split sequence).

* Clean queued at cycle tq (the start of the MAINT_CMD write): at completion, each memory byte
  of a line of the scope is the value of the last write completed before tq, or of a write
  racing with it or later (the legal values of a read with its AR at tq). The image is taken
  and compared once every write open at that moment has completed, since a write can reach
  memory by an eviction before its B.
* Invalidate: from tq on, reads are held unchecked until the command has completed and the
  model has an invalidation record for every written line of the scope (for set and way, every
  line of that bank and set, whose earlier values stay legal too, since the way of a line is
  not known; for a partition, the lines the test gave that partition): each byte may then read
  memory's data as it was when the operation acted on the line, or the value of any write not
  completed before tq (the Maintenance engine chapter, Semantics: a racing write or AtomicStore
  is kept if it reaches the bank after the operation, discarded with the line if before).
  Memory's data at the operation is the DRAM image at the queueing (the maintenance driver
  takes it when it pushes the command), the line's value at tq (dirty data written back between
  the queueing and the operation) or the DRAM image at the record (write-backs after the
  operation carry data written since tq). An AtomicStore that may have met the invalidation is
  entered after the record, from original values that include it. A memory byte at the record
  that no write, no AtomicStore still held (from its possible results) or write still in flight,
  and no never-written content explains is an error. A later write covers the record as any
  write does. An invalidation is no write for the exclusive monitor (only a write of the line
  at the bank clears its reservations, architecture, Exclusive accesses): an exclusive write
  after it may succeed.
* Scratchpad window: its size over time; an access decodes against the window at its address
  handshake, and so do the never-written bytes a read returns (zero in the window). A growing
  window adds ways that read zero (a zero record for each of their lines written before) and
  keeps the open ones; a shrinking one answers DECERR above it. The tests keep accesses away from
  the ways that change while a change runs, except sp_shrink: there the window shrinks at an
  unknown cycle of the SP_WAYS write, and an access of the leaving part whose decode (between its
  address handshake and its first R beat or last W beat) may fall on either side may be a window
  access or DECERR, the same for its whole burst; one surely decoded before is a window access,
  one with its address handshake after the write DECERR.
* Uncorrectable tag entry (architecture, ECC, scrubber, error log; Registers chapter,
  ERR_STATUS): the test keeps every other access out of the set and tells the model the line
  and the cycle from which its entry is uncorrectable; the next access of the line answers
  SLVERR (a write or atomic is not performed), the way is invalidated, and the line's data
  written since it was last clean is lost: the model enters the DRAM image of the line as its
  content, which must be the line's value when it was last clean (the model's legal values at
  that cycle), and later reads return it.

Atomics and exclusives in the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the requirements (Interfaces; Port front end; Atomic unit per bank), the
architecture (Atomic unit; Exclusive accesses; Ordering rules) and the AMBA AXI Protocol
Specification (sections on atomic transactions and on exclusive accesses).

* Legal atomics: AtomicStore, AtomicLoad and AtomicSwap of 1, 2, 4 or 8 bytes, aligned to
  their size; AtomicCompare of 2, 4, 8 or 16 bytes of data (compare value at AWADDR, swap
  value in the other half), aligned to one value. Data that fits the bus is one transfer of
  that AWSIZE and INCR; wider data (only a 16-byte Compare on a 64-bit port) uses full-width
  transfers, INCR when AWADDR is the lower half and WRAP when it is the upper half. Anything
  else, and reserved AWATOP encodings, is answered SLVERR on B and on every R beat, and
  nothing is written. R beats: as many as the W beats for Load and Swap, half of them (at
  least one) for Compare, with the AWID.
* ALU: ADD, CLR (memory AND NOT operand), EOR, SET, SMAX, SMIN, UMAX, UMIN on the operand's
  size; AWATOP[3] = 1 makes the byte at the lowest address the most significant for the
  arithmetic (AtomicLoad and AtomicStore). Swap writes the operand; Compare writes the swap
  value only when the compare value equals memory.
* Serialization: an atomic with a return value is entered into the write history with the
  result computed from the original it returned; that original is checked later, once every
  write that could precede it has completed, against the legal values of its bytes, where
  a write of the same port accepted after the atomic is excluded and one accepted before it
  hides earlier writes of that port (one port's accesses to a line are performed in the
  order the port accepted them). An AtomicStore is entered when every write that could
  precede it has completed: its possible results from each byte's legal values (up to 16),
  or any value when it raced another AtomicStore or has more possible results; reads of such
  bytes accept any value until a later write covers them.
* Exclusives: a served exclusive (AXI4 exclusive rules and not wider than a line) read
  answers EXOKAY and takes a reservation (port, ID, line) among eight per port, least
  recently used replaced. An exclusive write is an error when it answers EXOKAY without a
  reservation, when a performed write of its line lies certainly between its reservation's
  read and it, or when it and another successful exclusive write of the line each had their
  read before the other's write; and when it fails although no write of its line (performed,
  in flight, or a Compare that did not match) lies near its read and write. Exclusives that
  break the AXI4 rules other than by width are requester protocol violations that the
  protocol checker flags; only the wider-than-a-line case is sent.

Per-partition bandwidth regulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from the Bandwidth regulation chapter and the Registers chapter, not from the RTL.

* Unit testbench ``dv/unit/bw/tb_axl_bw_reg`` (Gateway, Controller, Midpoint): ``axl_bw_reg``
  against ``axl_bw_model``, a cycle model of the chapter's window counter, charge sum, line
  count and decisions. Every output of every partition is compared every cycle. Phases: the
  reset state (two windows of the reset length, nothing held, demoted or boosted, quota the
  MSHR count); roll-over with short windows and restarts at random points and aimed at the
  first and the last cycle of a window; every bank charging one partition with a refill and a
  write-back in one cycle; exact charges up to MAX and past it, with the limit switched between
  hard and soft within the window; MAX 0 (acts as 1), 0xFFFE, 0xFFFF, MIN equal to the count
  and above MAX; every QUOTA value 0 to 31 on every partition; saturation of the count at
  0xFFFF in a 65,535-cycle window. Configuration of the partitions at or above the configured
  count is driven too (their state must stay 0). The run fails if a rule of the model was never
  exercised.
* Unit testbench ``dv/unit/bw/tb_axl_bw_xbar`` (Gateway, Controller, Midpoint): the request
  crossbar with port models, bank models whose input queue pops at a set rate (a bank short of
  MSHRs), and a regulation state and bank stops driven by the test, against its own model of
  the queues and of the chapter's priority rule (each queue offers its oldest entry not of a
  partition stopped in the previous cycle and of a line no older entry has; an offer of a
  partition stopped in its cycle never competes; boosted offers strict; an aged one first; else
  the highest key, a demoted one below every normal one whatever its QoS). Every grant and
  every request's payload and order are checked every cycle, and a bank must get a request
  exactly when an offer competes and it has room. Phases: regulation off; a demoted port of the
  highest QoS beside saturating normal ports (it must get fewer grants than a normal port and
  more than none, some of them won by aging, each of its heads within the aging limit plus the
  pop interval), at aging limits 64, 20 and 255; a boosted port; a stopped partition; every
  port mixing partitions 0 and 1 on four lines while the banks' stop of partition 1 switches
  on and off every 20 to 120 cycles (grants that pass a stopped entry of another partition and
  entries kept back by an older stopped entry of their line must both occur); 16,000 cycles of
  random state, stops, partitions (mixed per request in two of three intervals), lines (six
  lines in every other interval), QoS, aging limits and pop rates on random banks; drains.
* Top level: lines are counted where the chapter says a test can count them, at the manager
  ports' AR and AW handshakes by AxUSER. Windows are located by the ``win_start`` pulse of the
  regulation state link at the banks (a window's first cycle is three cycles before it). MSHRs
  held per bank and partition come from a probe of the banks' MSHR entries in the testbench
  top, which also holds the quota assertion; the quota test also counts refills in flight per
  bank and partition at the manager ports (ARID names the bank within the port).
* Limits are sized from the configuration, not from results: a manager port's miss share is
  the smaller of 0.9 beats a cycle (the miss bandwidth figure) and its banks' MSHRs over the
  miss time (memory latency plus 40 cycles); one port's share is its 32 reads over the miss
  time.
* Run after the soft limit became a loss of priority under aging (``dv/run_tests.py`` with
  partial test lists, as ``make test`` runs them): ``bw_limit`` seeds 1 and 2, ``bw_min``,
  ``bw_quota``, ``rand_mixed`` seeds 4 and 5 (``+BW_RAND=1``) and ``smoke`` on all three
  presets, and Gateway's ``perf_latency``, ``perf_hit_bw``, ``perf_miss_bw`` seeds 1 and 3 and
  ``perf_mixed_bw``: all pass but ``perf_mixed_bw``, a known failure with unchanged figures;
  ``controller/bw_limit/2`` passes (it failed while the demotion was strict). Figures: README.
* Run before that change: the unit
  testbench on all three presets, passing; ``bw_limit`` seeds 1 and 2, ``bw_quota`` and
  ``rand_mixed`` seed 4 on all three presets and seed 5 on Controller and Midpoint, passing
  (Midpoint's ``bw_limit`` seed 1 failed only on the hitting-port figure before that figure was
  limited to Gateway), all before the request crossbar's class priority was merged; ``bw_min``
  failed then on all three. After it, ``bw_min`` and ``bw_limit`` seed 1 were rerun on Gateway
  and Controller and pass; the rest was not rerun. The figures are in the test logs (``PERF``
  lines) and the README.
* Run with the request crossbar's passing (a port mixing partitions passes a stopped request):
  ``tb_axl_bw_xbar`` on all three presets, passing (Gateway: 245 grants passed an older entry,
  378 stopped entries of another partition were passed, 18,725 entry-cycles kept back by an
  older entry of their line); ``tb_axl_req_xbar`` and ``tb_axl_req_xbar_wdata`` (Gateway),
  passing. Top level on Controller and Midpoint (``dv/run_tests.py`` with partial lists):
  ``bw_mixed`` seed 1 fails (hits at 0.024 and 0.039 of their rate alone: the queue-full case of
  the Bandwidth regulation chapter, listed as a known failure), seed 2 (``+BW_MISS_OPEN=3``)
  passes at 0.996 on both; ``bw_limit`` seed 1 and ``bw_quota`` pass on both, ``bw_min`` on
  Controller, with the figures of before (Controller 118.0 lines per window against MAX 118, 453.1
  with MIN 352; Midpoint 235.1 against MAX 235). Not run: every top-level test on Gateway
  (``perf_latency``, ``perf_hit_bw``, ``perf_miss_bw``, the ``bw_*`` tests), ``bw_limit`` seed 2,
  Midpoint's ``bw_min`` and ``rand_mixed`` with ``+BW_RAND=1`` anywhere; the read-hit latency
  with passing is argued (a push into an empty queue is offered the next cycle, as before), not
  measured.
* Not covered: the priority of boosted and demoted partitions at S0 and at the managers is
  measured only through its effect on lines per window (the crossbar's is checked by its unit
  testbench);
  maintenance and non-allocating write-backs charged to a held partition (never held) are
  counted by the BW_CHARGED check of the random test but not aimed at; reset under traffic with
  regulation on is not run.

Bank sparing
~~~~~~~~~~~~

Written from the Bank sparing chapter, the Registers chapter (group 0x500 to 0x53F, ERR_LOC,
ERR_INJ, MAINT_SET_WAY, SP_BASE, SP_WAYS) and the Integration chapter (Fuse interface), not from
the RTL.

* Fuse setting (``dv/env/axl_fuse_cfg.sv``): every top-level test runs under one.
  ``+FUSE_DIS=<hex mask of physical banks>`` (with ``+FUSE_VALID=<0|1>``, 1 by default) or a
  test's own choice made before reset release (the sparing tests; the stress test with
  ``+STRESS_FUSE=1``) drives ``fuse_valid_i`` and ``fuse_bank_dis_i`` from time zero, through
  reset; the setting in force is the pins in the third cycle after each reset release (inside the
  window in which the pins must be stable). From it, by the chapter's rules and never from the
  design: good banks, banks in use (all while the good banks suffice, else the largest power of
  two of them, none with no good bank), logical bank n on the n-th good physical bank, idle
  banks, the manager port of a logical bank (slot n x B/U), the capacity in use. The
  environment takes the scratchpad aperture size from it (reference model), the address
  helpers the bank of a line (the configured hash, low bits of the banks in use kept; the set
  field does not move) and the window decode (bank bits in use), the maintenance driver the
  manager port of a line; ERR_LOC is expected to name the physical bank, ERR_INJ and
  MAINT_SET_WAY take the logical one. On Controller the fuse ports are ignored: every setting is
  "none".
* Probes (``dv/tb/axl_tb_top.sv``, bank fuse block): every per-bank probe of the testbench top
  runs over the physical banks through ```AXL_TB_BANK(b)`` and counts a bank's events under the
  logical bank it serves. At every physical bank's links, concurrent assertions in every test:
  an idle bank gets no demand request, write data, refill beat, prefetch, maintenance
  operation, scrub step or write-back response, and is held in reset. Counters per physical
  bank of each of those inputs, cycles out of reset and bank clock edges (from the 16th cycle
  after reset release), and, while a test asks, the line addresses of its demand requests and
  its maintenance operations.
* Stress: ``+STRESS_FUSE=1`` chooses the setting from the seed, index = seed modulo the number
  of settings: none, each single physical bank, and on Gateway each pair of physical banks
  (degraded, two banks in use). Data checks unchanged. Test-list seeds: Midpoint 17, 18, 19
  (physical bank 0, 1, 2 disabled), Controller 17 (fuses ignored), Gateway 17 to 21 (physical
  bank 0 to 4), 22 (banks 0 and 1: degraded, logical banks on physical 2 and 3) and 27 (banks 1
  and 3: degraded, on 0 and 2); seeds 18 and 22 add maintenance and scrubber, 19 and 27 splits.
* Cover points (``spare.<setting>.run``, ``.req``, ``.remap``; setting ``none``,
  ``single_p0`` to ``single_p4``, ``degraded``): the run's setting, demand requests entering
  running banks under it, and those on a physical bank other than their logical bank's index.
  Goals: stress under every setting kind with remapped requests where the map moves a bank,
  spare_iso and spare_map with physical bank 0 disabled, spare_degraded on two presets.
* Not covered: a fuse change inside the sampling window (the Integration chapter forbids it);
  the sample timing itself (the registers read 0 before the sample, a few core cycles, shorter
  than an APB read); test mode (``test_en_i``) with idle banks.

Measured figures (Gateway; ``dv/run_tests.py`` with the test-list lines named, as ``make
test`` runs them; cycles of the core clock):

=============================== ============== ================== ================ =================
figure (test)                   no fuse        one spare in use   degraded         requirement
                                (seed 1)       (seed 11, mask     (seed 12, mask
                                               0x01)              0x0A)
=============================== ============== ================== ================ =================
read-hit latency, worst of 32   9              9                  9                at most 9
(perf_latency)
hit bandwidth, four ports, R    4.000          4.000              3.381            at least 3.4
beats a cycle (perf_hit_bw)
miss bandwidth per manager      1.000, 0.979   1.000, 0.995       0.549, 0.549     at least 0.9 each
port, R beats a cycle
(perf_miss_bw)
=============================== ============== ================== ================ =================

With one spare in use (physical bank 0 disabled, so that every logical bank moves to the next
physical bank) the figures are those of the configuration without a disabled bank. Degraded
Gateway (physical banks 1 and 3 disabled: logical banks 0 and 1 on physical banks 0 and 2,
512 KiB) keeps the read-hit latency; its hit bandwidth is 3.381 (two banks carry the four ports'
reads) and its miss bandwidth 0.549 per manager port (each port has one bank's 16 MSHRs); both
are below the requirement's figures, which are stated for Gateway's four banks, and are listed
as known failures (``gateway/perf_hit_bw/12``, ``gateway/perf_miss_bw/12``).

Runs of this revision (one call of ``dv/run_tests.py --presets "controller midpoint gateway"
--jobs 2 --vjobs 2`` with every bank sparing line of the test list and, under a fuse setting,
smoke, ecc, sp_split, maint_cmds, race_ue_victim, scrub and regs; 51 runs): every line passed
but the two degraded figures above; the 11 sparing cover goals were met. Stress under a fuse
setting (cycles, setting): Midpoint seeds 17, 18, 19: 102,426, 101,798, 104,100 (physical bank
0, 1, 2 disabled); Controller seed 17: 53,638 (fuses ignored); Gateway seeds 17 to 21: 202,553,
201,600, 200,956, 201,796, 202,125 (physical bank 0 to 4 disabled), seed 22: 200,266 (banks 0
and 1 disabled, logical banks on physical 2 and 3, 512 KiB), seed 27: 201,822 (banks 1 and 3,
on physical 0 and 2). spare_degraded on Gateway: 768 lines filling 24 sets of both banks in use
read again with no memory read. Every Midpoint line of the test list before the bank sparing
lines (70 runs) was run once more with ``+FUSE_DIS=1`` (physical bank 0 disabled: every logical
bank on another physical bank): all passed (the cover goals are not evaluated on that partial
list). The rest of ``make test`` (Gateway and Controller lines without a fuse setting) was not
run on this revision.

Way power gating
~~~~~~~~~~~~~~~~

Written from the Way power gating chapter, the Registers chapter (way power group) and the
Integration chapter (Power interface), not from the RTL.

* SoC power controller model (``dv/tb/axl_pwr_model.sv``, state in ``dv/env/axl_pwr_soc.sv``),
  in the testbench top in place of the loop-back: per way the retention and power-off
  handshakes, each acknowledge edge ``+PWR_ACK_DELAY=<n>`` cycles (default 12) plus a random
  0 to ``+PWR_ACK_JITTER=<n>`` after the request edge it answers; a test can hold a way's
  acknowledges. Its concurrent assertions: a request stays high until its acknowledge rises and
  low until it falls (Integration chapter, rules 4 and 6); a request rises only while the
  way's other pair is idle (rule 1); requests known out of reset; no data array access of a way
  (probed per bank at the data array's access port) from the cycle its request rises until its
  acknowledge has fallen (rules 2 and 5). The testbench top also asserts that every bank's data
  RAM retention and power-down inputs equal the request ports (rule 2). The model resets with
  the cache. Contents of an OFF way are corrupted by the design's RAM model (Common cells
  chapter), so a line that was not written back or a tag left valid reads random data.
* Reference model: power states never change the data a read must return (RET keeps it, OFF is
  preceded by the write-back walk), so the scoreboards check every access against the same
  memory. The model knows the way states only through the registers: the REQ of accepted
  WAY_PWR writes and WAY_PWR, WAY_STATE and WAY_BUSY as last read, from which it predicts the
  refusals: a protected (scratchpad) way asked anything but ON, the reserved code, an SP_WAYS
  write over a way not settled ON.
* Register driver (``dv/env/axl_pwr_ctl.sv``): WAY_PWR changed one way at a time by a read and
  a byte-strobed write; PSLVERR required exactly when the model refuses.
* The tests confine lines to one way through a one-way partition mask (a partition with no
  allowed way is non-allocating, Bank pipeline chapter), so that "the lines of the way" is
  known without probing the tags; "in memory before OFF" is checked on the DRAM image at the
  cycle the power-off acknowledge rises.
* Stress (``+STRESS_PWR=1``): 40% of the events are way power events: a random way other than
  way 0 (partition 0 keeps way 0 for the test's own lines) asked RET (35%), OFF (25%) or ON
  (25%), or an idle timer set (200 to 3,000 cycles) or cleared (15%); every second request is
  waited for (PWR_STATUS.SETTLED), the others keep running beside the traffic and the next
  events; a waited-for RET entry is followed by reads of every line of the conflict region
  (more tags than ways in each of its sets, so the way holds some of them) and of eight random
  lines of the shared region: a demand hit wakes the way; with splits on, a grow mostly asks
  the new window's ways ON first, and an SP_WAYS grow is required to be accepted when the
  registers show the new window's ways settled ON and refused when one is OFF (either when one
  may finish a wake in between). A way power event is a wake case when none has completed in the
  last 25,000 cycles (the run's first, then about one a period; and one at the end of a run that
  had none): a way other than way 0 outside the window (a window of every other way is shrunk
  first) is asked ON (the run's first case asks it OFF and settled before: power-off entry and
  exit, the way reused after its initialization) and every way settled; one bank is kept free of
  random traffic and prefetches until idle; a partition whose way mask is that way alone writes
  a fresh line whole, so the line is in that way; the way is asked RET and settled, and the line
  is read. Events run one at a time and the way's idle timer is off, so nothing evicts or
  invalidates the line before the read, which must park on the wake wait (or a hit of other
  traffic in that way of another bank parks first). Per case: a demand access parked on the wake
  wait between the RET request and the read's completion, the way ON (REQ and STATE) afterwards,
  WAKE_COUNT moved. Every way back ON, timers off, before the read-back.
  The run requires retention and power-off entries and exits on the SoC side, a demand access
  parked on the wake wait (replay cause ``wake``) and no access of a way not ON.
* Cover points (``pwr`` group): handshakes seen by the model (``ret_enter``, ``ret_exit``,
  ``off_enter``, ``off_exit``), ``wake`` (a retention exit while software still asks RET), the
  tests' ``wake_access``, ``idle_ret``, ``refuse_sp``, ``refuse_split``, ``ack_held``,
  ``ret_to_off``, ``off_to_ret``, ``cg_closed``; ``replay.wake`` (a bank's replay push with the
  wait kind of way power).
* Run (``dv/run_tests.py`` with partial test lists): every ``pwr_*`` line of the test list on
  Controller, Midpoint and Gateway, passing; ``perf_latency`` and ``perf_hit_bw`` on Gateway
  with gating enabled (seed 1) and disabled (seed 2, ``+CG_DIS=1``), passing with the same
  figures: read-hit latency 9 cycles, hit bandwidth 4.000 R beats per cycle; ``pwr_cg``: read-hit
  latency 9 cycles and read-miss latency equal with gating enabled and disabled on every preset
  (63 cycles on Gateway, 65 on Controller with the 50-cycle memory model), hit burst 3.783 R
  beats per cycle on Gateway and 1.949 on Controller, the same both ways. Stress seeds 4, 5 and
  6 with ``+STRESS_PWR=1`` on Controller, Midpoint and Gateway, as the stress stands: passing,
  with 1 to 34 demand accesses parked on the wake wait per run (Gateway: 201,812 to 202,281
  cycles, 20 to 39 way power requests a run); the reads after a RET entry were added when
  Controller seeds 5 and 6 had met no demand wake. Stress seeds 1 to 3, stress_err 1 and 3,
  stress_reset 1,
  sp_split, maint_cmds and regs on Controller or Midpoint after the stress change: passing.
* Not covered: the wake of a maintenance clean on a RET way (the stress runs maintenance beside
  RET ways but no test aims a clean at one); a way powered off while a list prefetcher context
  runs; reset under traffic with ways in RET or OFF; the cycle-for-cycle equality of outputs
  with gating on and off (the chapter's claim) is checked only through latencies and a burst's
  duration.

Requirements map
----------------

================================================ ==========================================
requirement item                                 covered by
================================================ ==========================================
layered class-based environment                  ``axl_env`` and the classes above
AXI requester agents, constrained-random         agents; random headers in every random
sequences, backpressure                          test; backpressure in rand_mixed, thrash,
                                                 reset_traffic
DRAM model: programmable latency                 all tests (30 to 240 cycles)
DRAM model: reordering                           rand_mixed, thrash, err_dram, perf_hit_bw
DRAM model: error injection                      err_dram (read errors), mshr_fill_err
                                                 (refill errors with writes merged into the
                                                 MSHR), err_log (write-back and fill errors
                                                 in the error log and interrupt); poison:
                                                 race_ue_victim, stress_err (WUSER poison
                                                 recorded on the evicted line's beats)
DRAM model: writes performed at the B            every test; a refill that overtakes the
                                                 write-back of its line returns stale data
                                                 (hammer, race, thrash, rand_mixed), and
                                                 the model counts overlapping requests to
                                                 one line
AXI protocol checkers on every port              testbench top, all tests
32 reads and 16 writes outstanding per port      smoke (R and B held, every port must
                                                 accept 32 reads and 16 writes); the
                                                 protocol checker's outstanding limits;
                                                 atomic_deadlock (atomics' R among the 32
                                                 reads, R and B of atomics and reads
                                                 interleaved under backpressure)
covergroups                                      ``axl_coverage``: request mix (kind, burst,
                                                 length bucket, size, alignment, port, QoS,
                                                 AxCACHE allocate, AxUSER hint, exclusive),
                                                 response codes, races; ``axl_cov_points``:
                                                 every feature of the section "Feature
                                                 cover points" below, counted in every run
                                                 and summed into the coverage summary
end-to-end scoreboard on every port against      all tests
the reference model of memory
reference model: atomics                         atomic_directed, atomic_illegal,
                                                 atomic_contend, atomic_rand,
                                                 atomic_deadlock, perf_atomic; unit
                                                 testbench of the ALU (``dv/unit/atomic``)
reference model: exclusives                      excl, excl_clear, excl_window
reference model: scratchpad mapping              err_aperture (empty window: DECERR);
                                                 sp_split (window zero after a split, then
                                                 written data, atomics, DECERR outside at
                                                 every step); sp_shrink (DECERR from the
                                                 shrink on, accesses decoded before it
                                                 served)
scratchpad split at run time with a drain step   sp_split, excl_window; sp_shrink (each
                                                 scratchpad-to-cache change completes
                                                 within its bound under continuous traffic
                                                 to the aperture, accesses in flight
                                                 drain); stress seed 3 (``+STRESS_SPLIT=1``,
                                                 both directions under random traffic)
interfaces: up to four AXI4 subordinate ports,   smoke (every size, INCR and WRAP lengths,
INCR and WRAP bursts                             unaligned, 256 beats), rand_mixed; unit
                                                 testbench of the port front end
                                                 (dv/unit/port)
interfaces: exclusive accesses, eight            excl, excl_clear, excl_window; cover
reservations per port                            points excl.*
interfaces: AtomicStore, AtomicLoad, AtomicSwap, atomic_directed, atomic_rand,
AtomicCompare                                    atomic_illegal, atomic_contend,
                                                 atomic_poison, atomic_fill_err; cover
                                                 points atomic.*
interfaces: 6-bit IDs, responses in order within protocol checkers and scoreboards on every
an ID, reordered across IDs                      port (all tests); rand_mixed (IDs 0-7),
                                                 err_fixed (same-ID error responses behind
                                                 misses)
interfaces: SLVERR on uncorrectable data, DECERR ecc (+ECC_UE=1), race_ue_victim,
outside the scratchpad window                    stress_err; err_aperture, sp_split
interfaces: one or two AXI4 manager ports toward every test on every preset (Gateway two
the DRAM model                                   ports, Controller and Midpoint one);
                                                 perf_miss_bw per manager port
interfaces: AxUSER partition ID and prefetch     rand_mixed (random AxUSER), stress (way
hint                                             masks per partition); cover points user.*,
                                                 part.*
interfaces: APB4 register port in its own clock  regs, err_log (irq_err_o), maint_cmds
domain, level interrupts                         (irq_maint_o); unit testbenches of the
                                                 register block (dv/unit/regs) and of the
                                                 handshake crossing (tb_axl_cdc_hs, formal
                                                 proof axl_cdc_hs)
port front end: burst split into line requests,  smoke, rand_mixed, err_fixed; unit
per-ID ordering, 32-entry read reorder buffer,   testbench dv/unit/port
write data buffering
request crossbar: programmable XOR hash, credit- regs (hash masks, weights), perf_hit_bw;
based weighted round-robin with QoS              unit testbench dv/unit/xbar; unit tests
                                                 tb_axl_wrr_arb, tb_axl_credit_cnt; formal
                                                 proofs axl_wrr_arb, axl_credit_cnt
bank pipeline: five stages, same-set hazard      merge, hammer, race, thrash, rand_mixed;
replay, merge buffer forwarding, arbitration of  unit testbenches dv/unit/bank; cover
fills, write-backs and requests                  points replay.*
MSHR file: 16 entries per bank, four secondary   hammer, race, mshr_fill_err, perf_miss_bw;
targets, critical word first, full-line write    unit testbench dv/unit/miss; cover points
without a fill                                   mshr.*
replacement and partition control: tree pseudo-  thrash, stress (way masks changed under
LRU within per-partition way masks, scratchpad   traffic), sp_split, stress seed 3; cover
move with drain                                  points split.*
eviction and write-back buffer: eight victims    race, thrash, hammer, perf_dirty_miss_bw;
per bank, address match against new misses,      cover point race.victim_wb_then_miss
write-backs of lines not held
stream prefetcher: ascending streams from demand pf_adapt, pf_throttle, perf_prefetch,
misses, adaptive depth under a global budget,    rand_mixed seed 3, pf_err (PF_ERR_COUNT);
throttle on MSHR shortage                        unit testbench dv/unit/pf (refusal, credit,
                                                 urgency order); cover points pf.*
atomic unit per bank: 8-byte ALU, line locked    atomic_contend, perf_atomic, atomic_rand;
during read-modify-write                         unit testbenches tb_axl_atomic_alu and
                                                 tb_axl_bank_atomic; sp_lock (cover
                                                 point replay.lock)
memory-side manager: downstream IDs, write-back  race, hammer (ordering rules 4 and 5),
before refill of the same line, error mapping    err_dram, mshr_fill_err, err_log; unit
                                                 testbench dv/unit/miss
maintenance engine: every kind and scope, four-  maint_cmds, maint_race, maint_smoke,
command queue, beside live traffic, completion   stress seed 2; unit testbench
interrupt                                        tb_axl_bank_mnt; cover points maint.*
ECC and scrubber: SECDED on data and tags, in-   ecc, scrub, err_log, race_ue_victim,
place correction, patrol scrubber, error log,    stress_err; unit tests tb_axl_secded,
poisoned lines                                   tb_axl_bank_ecc; cover points ecc.*
register block: APB4 with clock-domain crossing, regs, err_log, ecc, maint_cmds; unit
partition masks, hash control, error log,        testbench dv/unit/regs
interrupts
configurations: Gateway and Controller, third    the test list runs every functional test
point (two banks, eight ways, three ports)       on all three presets; regs checks
                                                 CONFIG0-2 against the preset
elaboration-time assertions reject illegal       make lint and make elab elaborate the
parameter combinations                           shipped presets; tb_axl_cfg_legal checks
                                                 the legality function that the checks
                                                 call, on legal and illegal shapes typed
                                                 from the specification; the checks
                                                 themselves (AXL_ELAB_CHECK) are not
                                                 exercised with an illegal set by any test
clocks: 500 MHz cache clock, 100 MHz APB clock   testbench core clock 500 MHz, APB clock
(ASAP7)                                          about 97 MHz, unrelated to the core; timing
                                                 by make synth (not a test of this plan)
house style and coding standard                  make lint (Verilator -Wall, slang,
                                                 Verible); not a test of this plan
concurrent assertions on handshakes, FIFOs,      the assertion macros of
credits and one-hot selects; tests with          rtl/common/axl_assert.svh in every module;
assertions on                                    every simulator is built with ``--assert``
                                                 (make test, make coverage, make mutants)
                                                 and a failed assertion fails its run
clock and reset crossings through the common     tb_axl_cdc_hs, tb_axl_sync (dv/unit/common),
cells                                            formal proof axl_cdc_hs and its concurrent
                                                 form in tb_axl_formal; regs (APB clock
                                                 unrelated to the core clock); that no other
                                                 crossing exists is not checked by a tool
next release: list prefetcher, snoop filter,     not built (README, Known issues); no test
per-partition bandwidth regulation, way power
gating, bank sparing
data checked, never hit or miss                  scoreboard (by construction)
race: dirty victim in the write-back buffer      race (directed, at least 8 a run, ordering
while a new miss to the line issues              rule 4 checked on the manager ports);
                                                 cover point victim_wb_then_miss (manager
                                                 AR of a line whose write-back is open or
                                                 just finished); thrash, rand_mixed
race: write merging into an MSHR whose fill is   race (directed, at least 8 a run;
arriving                                         fill_beat rounds: at least 8 writes
                                                 entering a bank between the first and last
                                                 fill beat of their line, counted by the
                                                 testbench cover block); cover point
                                                 write_into_fill (a requester write in
                                                 flight while a refill of its line is in
                                                 flight); hammer, mshr_fill_err, thrash,
                                                 rand_mixed
MSHR secondary targets: several ports on one     hammer (one_line rounds, seven or more
missing line make one AR; a fifth target replays accesses a line, ARs counted per line by
and completes                                    the DRAM models; data by the scoreboards)
secondary writes merged, acknowledged at once,   hammer, race (scoreboard and read-back),
fill never overwrites merged bytes, later reads  mshr_fill_err (writes answered within 100
return them                                      cycles of the refill AR)
refill error: SLVERR or DECERR to every read     mshr_fill_err (read responses, DRAM image
target, line not allocated, merged bytes written of every error line, reads after the error
back with strobes                                ranges are removed)
ordering rules 4 and 5 (refill never overtakes a race (manager-port watch), hammer (DRAM
write-back of its line; write-backs of one line  model overlap counters), and every test
in order)                                        through the DRAM model performing writes
                                                 at the B
race: range clean overlapping live writes        maint_race (writes into the range between
                                                 push and completion counted, at least 32
                                                 a round and 512 a run; DRAM image and
                                                 newest data checked)
race: ways moved to scratchpad while dirty       sp_split (a dirty line in every way, split
                                                 under traffic, per-set count of lines not in
                                                 memory, read-back)
maintenance engine: every kind and scope, queue  maint_cmds (DRAM image after each clean,
of four, interrupt and status                    reads after each invalidate, fifth push
                                                 PSLVERR, irq_maint_o, MAINT_STATUS);
                                                 maint_smoke (the same registers, lines in
                                                 memory after each clean); stress seed 2
                                                 (every kind and scope under random
                                                 traffic); end of
                                                 every test: whole-cache clean and DRAM
                                                 image compare
race: uncorrectable error on a dirty victim      race_ue_victim (DRAM poison on the word's
during eviction                                  beat, error log, SLVERR after, OKAY after a
                                                 whole-line rewrite)
race: range clean overlapping live writes, in    stress seed 2 (``+STRESS_MAINT=1``), cover
random traffic                                   point race.clean_over_writes (a write line
                                                 request entering a bank within 16 cycles
                                                 of a clean operation of its set); range
                                                 cleans aimed at shared lines being written,
                                                 writes into the range while each runs;
                                                 at least 4 a run required
race: ways moved to scratchpad while dirty, in   stress seed 3 (``+STRESS_SPLIT=1``), cover
random traffic                                   point race.sp_move_dirty (a victim written
                                                 into the eviction buffer right after a
                                                 clean of one way while a split runs);
                                                 changes in both directions required
race: uncorrectable error on a dirty victim      stress_err (directed eviction of a line
during eviction                                  with an injected uncorrectable word, under
                                                 random traffic); cover point
                                                 race.ue_dirty_victim (S4 finds an
                                                 uncorrectable word on a dirty victim),
                                                 required at least once by stress_err
races: the five above, in random traffic         stress, stress_err, stress_reset on every
                                                 preset; race.victim_wb_then_miss and
                                                 race.write_into_fill counted in the design
                                                 (bank S2 and request link), required by the
                                                 stress tests and by the suite goals
performance: read-hit latency <= 9               perf_latency
performance: hit bandwidth >= 3.4 beats/cycle    perf_hit_bw
performance: miss bandwidth >= 0.9 beats/cycle   perf_miss_bw (seeds 1 and 3)
per manager port
performance: hits beside misses (replay with     perf_mixed_bw
wake-up): 0.85 beats/cycle per hitting port, 0.9
per manager port
performance: dirty victims, 0.9 read beats/cycle perf_dirty_miss_bw (W beats per cycle
per manager port with write-backs streaming      printed)
performance: prefetch, 90% hits after four       perf_prefetch
lines of eight streams
stream prefetcher: adaptive depth under the      pf_adapt; unit testbench tb_axl_prefetcher
budget, throttle on MSHR shortage                (below); pf_throttle
next release: list prefetcher records and        lpf_record, lpf_drop, lpf_replay,
replays miss sequences (record, replay, window   lpf_perturb, lpf_counters, lpf_swap,
tolerance, swap, list end, errors, counters,     lpf_rd_err, rand_mixed +LPF_CTX; unit
interrupts)                                      testbench tb_axl_list_pf_window (below)
List prefetcher chapter figures: replay 80%,     lpf_replay, lpf_perturb (Gateway)
perturbed replay 60%
performance: 64 AtomicLoad-adds, one per four    perf_atomic
cycles
errors: FIXED, aperture, downstream              err_fixed, err_aperture, err_dram
ECC: SECDED on data words and tag entries,       ecc: one-bit data and tag errors in
correction in place, error log, injection        every bank (corrected data, log kind,
                                                 bank, set, line address, syndrome,
                                                 counters, no interrupt, no second count,
                                                 injection only in the armed bank); not
                                                 checked: ERR_LOC way and word, the line
                                                 address of a tag error (the
                                                 specification does not fix them); patrol
                                                 scrubber: scrub (errors found without an
                                                 access within two passes, pass count)
errors: uncorrectable data, poisoned lines       ecc with ``+ECC_UE=1`` (SLVERR on reads
                                                 of the word, log, interrupt, rewrite);
                                                 the uncorrectable handling of the
                                                 architecture (clean line invalidated and
                                                 re-fetched, dirty line poisoned) is a
                                                 later feature and not covered;
                                                 two-bit tag errors: stress_err (SLVERR to
                                                 the access that meets the entry, way
                                                 invalidated, the dirty data lost: the
                                                 DRAM image is the clean line, later reads
                                                 return it; reference model); scrub
                                                 (two tag bits of a clean line)
next release: per-partition bandwidth            bw_limit (hard and soft maximum, other
regulation (maximum and minimum lines per        partitions' misses and hits beside it),
window, hard or soft limit, MSHR quota per       bw_min, bw_quota, rand_mixed with
bank, throttled-cycle counters)                  ``+BW_RAND=1``; unit testbench of the
                                                 regulation unit (``dv/unit/bw``); cover
                                                 points bw.*, replay.win, replay.quota
next release: fuse-selected bank sparing (map    spare_iso, spare_map, spare_status,
onto the good physical banks, idle banks in      spare_degraded; stress with
reset and gated, degraded operation on fewer     ``+STRESS_FUSE=1`` (a setting per seed);
banks, status registers)                         every test under ``+FUSE_DIS``; link
                                                 assertions at idle banks (testbench top);
                                                 performance tests with one spare in use
                                                 and degraded; cover points spare.*
reset under traffic                              reset_traffic; stress_reset (with every
                                                 feature of the stress mix, errors and way
                                                 masks, and the test's state restarted)
backpressure, errors, random valid/ready and     stress family: R/B backpressure, request
DRAM latency and reordering in one run           gaps, DRAM latency, reordering, AR/AW/W
                                                 backpressure and R/B gaps per phase, DRAM
                                                 read errors and single-bit injections at
                                                 random times, way masks changed under
                                                 traffic
random initial state                             every run; rand_init with its own seed
directed and random tests on fixed seeds         the test list
coverage: 90% of RTL lines and branches, every   make coverage: Verilator line and branch
exclusion with a reason                          coverage of rtl/ merged over make test and
                                                 dv/tests/testlist_long.txt, per unit and
                                                 in total (section "Coverage collection");
                                                 exclusions in dv/coverage/exclusions.txt
coverage: the test plan's cover points           make test and make coverage write
                                                 build/coverage/summary.txt (every point of
                                                 axl_cov_points summed over the runs) and
                                                 check the goals of
                                                 dv/tests/cover_goals.txt (run
                                                 coverage/goals); goals not met are listed
                                                 in the known failures with their reasons
formal: SymbiYosys proofs of small control       make formal: k-induction proofs of
blocks, each property also concurrent SVA run in axl_rr_arb, axl_wrr_arb (and its
Verilator                                        liveness task), axl_fifo, axl_fifo_ram,
                                                 axl_credit_cnt, axl_skid, axl_cdc_hs
                                                 (Common cells chapter, section "Formal
                                                 proofs"); each harness of dv/formal states
                                                 every property twice, as an immediate
                                                 assertion for the proof (read with
                                                 FORMAL) and as a concurrent assertion; the
                                                 unit testbench tb_axl_formal
                                                 (dv/unit/formal, make test) runs all eight
                                                 harness configurations with the concurrent
                                                 form in Verilator under random stimulus
                                                 that keeps the proofs' assumptions, and
                                                 requires each corner (full, empty, aged
                                                 grant, stall, crossing transfer) at least
                                                 20 times; the cells' own assertions run
                                                 in dv/unit/common and every test
mutants: 30 one-line faults drawn with shuf,     make mutants (dv/mutants/mutants.txt;
half in control logic, each run in the smallest  section "Planted-fault checks", table of
configuration that has the line                  drawn faults)
lint: Verilator -Wall and slang per shipped      ``make lint`` (lint target); not a test
configuration, waivers with reasons, Verible     of this plan
format check
elab: Yosys, no latch, loop, undriven or         ``make elab``; not a test of this plan
multiply driven net
CI aims at ten minutes, then half an hour with   measured on full runs of ``.ci/run``
coverage, formal and mutants                     (README, section "Build and test"); the
                                                 stress family's cycles and seconds are
                                                 printed
make pnr, netlist test from X in Icarus,         not run by ``make test``; the four-state
                                                 check of the design is that netlist test
                                                 (started from X, every control output
                                                 known after reset). The testbench's X
                                                 checks (the protocol checkers' X
                                                 assertions, rand_init's known-output
                                                 check, ``AXL_ASSERT_KNOWN``) cannot fire
                                                 in Verilator's two-state simulation
make synth
a check that cannot run fails                    runner: a run without TEST PASSED fails; a
                                                 passing run that printed no cover points
                                                 fails coverage/collect
a test that has passed keeps passing; a new      known failures list
failing test stays, with its reason              (``dv/tests/known_fail.txt``)
================================================ ==========================================

List prefetcher match window unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/lpf/tb_axl_list_pf_window.sv`` drives ``axl_list_pf_window`` as its context does
and compares it every cycle with ``dv/unit/lpf/axl_lpf_win_model.sv``, a cycle model written
from the List prefetcher chapter (Replay; Match window module): ring of two halves loaded half
line by half line, head, prefetch pointer, end index, counter pulses one cycle late. Checked:
the match of every event (lowest window entry of equal line), head, match, unmatched and skip
pulses, the prefetch shown (valid and line under the issue rule), line requests only where the
model allows them and for the line it names (and within six cycles where it does), ``end_o``
at the model's end or one cycle after. The reader answers each taken line request after a
random latency with its two half lines in random order; the prefetch sink offers ready at
random, only with valid (the window's own assertion). Directed scenarios: exact replay,
insertions, deletions, list end by marker and by length, events rejected by a filter (valid
low with window addresses), several events a cycle, pause (``run_i`` low), a start inside a
line, depth 0; then 40 random scenarios with random list, length, depth, event mix and
back-pressure; minimum counts of matches, skips, unmatched events, multi-match cycles, ends
and prefetches. Fixed seed, cycle watchdog; Gateway (four events a cycle), Controller (one)
and Midpoint (two) through ``files_controller.f`` and ``files_midpoint.f``.

Coverage collection
-------------------

Code coverage (``make coverage``). ``make test`` builds every simulator (top level and unit
testbenches) with Verilator line coverage (``--coverage-line``: one point per statement block
and one per branch arm of every ``if``, ``case`` and ``?:``) and the covergroups
(``--coverage-user``), and every run writes its own data file (``build/coverage/dat``).
``make coverage`` then runs the longer stress seeds of ``dv/tests/testlist_long.txt`` with the
same simulators, takes the runs of ``make test`` from their logs and data files (from a clean
tree it runs the test list itself), merges every data file with ``verilator_coverage``
(``build/coverage/merged.dat``, ``merged.info``, annotated sources in
``build/coverage/annotated``) and ``dv/coverage/report.py`` tabulates the RTL per unit (folder of
``rtl/``) and in total: a line counts when a statement block covering it ran in any instance
of any run, a branch arm (Verilator's branch points) when it was taken in any instance. The
testbenches are not counted; neither are the behavioral models of the ASAP7 macros
(``rtl/common/asap7``), which stand in for the technology macros. The target is 90% of lines
and 90% of branches, per unit and in total; a unit under it fails the target with its figures.

Runs that end early. Every simulator runs the testbench's own simulation loop
(``dv/tb/axl_sim_main.cpp``, in place of Verilator's generated one), which writes the coverage
data however the run ends: at ``$finish``, after a failed assertion or ``$fatal`` (Verilator's
fatal path runs the loop's exit callback before the simulator exits with status 1), and on the
SIGTERM that the runner sends a run past its time-out (the loop stops at the next time step,
runs the final blocks and exits with status 1; SIGKILL follows 60 s later). A run that stops
early still fails as before; its data holds the code it ran, and it is merged like any other
run. This is how a known failure is treated: it is merged, and the report names it with its
verdict. A known failure that left no data file (a crash of the simulator) is not merged and is
named in the report under "runs not merged"; any other run without its data file, a line of the
merged data that cannot be parsed, or a failed merge fails the target.

Exclusions sit in ``dv/coverage/exclusions.txt``, one source line each with its reason; the
reason starts with its kind, ``unreachable:`` (no run of any shipped configuration can execute
the code), ``assertion-only:`` or ``defensive default:`` (proved unreachable: the proof or the
invariant named). An entry that names a function's header line stands for the whole function.
An exclusion whose line is missing or not unique, or that covers no coverage point, fails the
target, and so does code excluded as unreachable or as a defensive default that a run executed.
The exclusions of this revision are the 15 constant functions of the common cells that compute
localparams at elaboration (the SECDED position and check-bit masks, the one-hot encoder's index
masks, the RAM wrappers' macro choice under ``AXL_ASAP7``): Verilator keeps their bodies as
code with coverage points, but no simulation calls them, so they read as never run in every
configuration. No other code is excluded; the wrappers' macro paths are run by the ``AXL_ASAP7``
variants of the common cells' unit testbenches. Code that was reachable but not run got a test:
the age counter saturation of ``axl_wrr_arb`` (``tb_axl_wrr_arb_age``); the encoders and the
synchronizers have unit testbenches of their own (``tb_axl_enc``, ``tb_axl_sync``; Common cells
chapter, section "Verification").

The report (``build/coverage/report.txt``) has the table, the number of runs merged by verdict
(passed, failed, known failure), every run merged with its verdict, the runs not merged, the
exclusions with their reasons, and every point not hit. The cover goals of
``dv/tests/cover_goals.txt`` are checked in the same call over both test lists (run
``coverage/goals``).

The target picks up every line of both test lists and every unit testbench folder of
``dv/unit`` without edits (a new test is a new line or a new ``tb_*.sv``); with ``make test``
before it (as in ``.ci/run``) it reuses those runs and only runs the longer seeds. A failed run
or an unmet cover goal fails the target after the merge and the table, so that the figures of
the other runs are still written.

Runs of this revision: ``.ci/run`` on a clean clone (``make test`` built with code coverage,
then ``make coverage``): of the 395 runs of ``make test``, 384 passed and 11 were known
failures; ``make coverage`` took them from their logs and data files, ran the longer seeds of
``dv/tests/testlist_long.txt``, met 211 of 211 cover goals and merged 428 runs with
``verilator_coverage``, tabulated with the 15 exclusions:

======== ============= ====== ============= ========
unit     lines         line % branches      branch %
======== ============= ====== ============= ========
bank     1,223 / 1,248 98.0   537 / 540     99.4
bw       26 / 26       100.0  18 / 18       100.0
common   198 / 198     100.0  153 / 154     99.4
ecc      62 / 62       100.0  37 / 38       97.4
maint    167 / 171     97.7   128 / 132     97.0
mem      54 / 54       100.0  32 / 32       100.0
pf       356 / 356     100.0  230 / 234     98.3
port     303 / 303     100.0  282 / 282     100.0
pwr      92 / 94       97.9   40 / 40       100.0
regs     539 / 544     99.1   144 / 146     98.6
spare    55 / 58       94.8   18 / 18       100.0
top      142 / 142     100.0  13 / 14       92.9
xbar     212 / 214     99.1   66 / 66       100.0
total    3,429 / 3,470 98.8   1,698 / 1,714 99.1
======== ============= ====== ============= ========

Every unit and the total are above the 90% of lines and of branches, the way power (``pwr``) and bank sparing (``spare``) units included; no hole was closed and no exclusion added. The points not hit are listed in ``build/coverage/report.txt`` and were not analysed on this revision.
Times: README, section "Build and test".

Verilator builds covergroups with ``--coverage-user``; ``get_coverage()`` returns 0 there, so
no test asserts on covergroup coverage: it is read from the coverage data file. Each test
prints the number of race events it saw (``coverage: races seen``, counted by
``axl_coverage`` from the ports) and the scoreboard counts of checked reads, bytes, raced bytes
and writes. Two tests require their condition to have happened: race requires a minimum of
both race counts, and merge requires minimum counts from a cover block in the testbench top
that counts, per bank, merge buffer forwards, coalescing inserts and cleared words (it probes
the bank hierarchy for counting only and drives nothing).

Feature cover points
--------------------

``dv/env/axl_cov_points.sv`` keeps one counter per cover bin, with a covergroup of the same
bins beside it, for every feature. Port-side points come from its own passive watchers of the
requester ports; design-side points from cover blocks of the testbench top that probe the
design and only count; a few from the tests that know them. Every run prints every counter as
``COVER <point> <count>`` when it ends; ``dv/run_tests.py`` sums them over the runs into
``build/coverage/summary.txt`` (point, total, runs that hit it, goal, state) and checks the
goals of ``dv/tests/cover_goals.txt`` (a minimum over the runs of the named tests, checked
when every named test ran in that call, as in ``make test``): the run ``coverage/goals`` fails
on an unmet goal unless ``known_fail.txt`` names ``coverage/<point>``; goals of a partial test
list are "not evaluated". A passing run that printed no cover points fails
``coverage/collect``.

======================== ==================================================================
group                    points (where they are counted)
======================== ==================================================================
atomic                   type (Store, Load, Swap, Compare) x data size; operation x size x
                         endianness (Store and Load); responses (port watcher: AW with
                         AWATOP, its B)
excl                     exclusive read EXOKAY and OKAY, write EXOKAY, write OKAY (failed),
                         not exclusive by rule (wider than a line) (port watcher)
resp, user, part         R and B response codes; AxUSER partition and hint; way-mask phase
                         changes (port watcher, stress tests)
replay                   operations pushed into a bank's replay queue by the event they
                         wait for: none (set hazard), order, mshr, slot, fill, wb, wmb,
                         lock, win and quota (partition waits of the bandwidth regulation),
                         wake (way power) (bank replay queue push)
mshr                     secondary targets (reads and merged writes) an MSHR held when freed,
                         0 to 4 (MSHR file allocation, target add and merge, free)
pf                       stream allocations and depth raised and lowered (the prefetcher's
                         stream table outputs)
ecc                      kind (data CE and UE, tag CE and UE, write-back error, fill error,
                         lost dirty line) x found by demand access, eviction or scrubber
                         (bank S4 for data words, the bank's error links for the rest);
                         injected errors by line state, clean or dirty (stress_err)
maint                    commands written by kind and scope (stress ``+STRESS_MAINT=1``);
                         operations entering a bank by kind and selection (bank link)
split                    split changes requested and completed, both directions (stress
                         ``+STRESS_SPLIT=1``; partition control status)
pwr                      way power gating: retention and power-off handshakes entered and
                         left (power controller model), wake-ups (a retention exit while
                         software asks RET), idle-timer entries, refusals of WAY_PWR and
                         SP_WAYS, RET to OFF and OFF to RET requests, an acknowledge held,
                         a bank's clock gate closed (tests); ``replay.wake``: the wake wait
bw                       bandwidth regulation: a partition's hold, demote and boost rising
                         and window starts (regulation state link at the banks); cycles
                         with two or more lines charged to one partition over the banks
                         (the banks' charge outputs); a bank's stop output rising; a bank
                         reaching a partition's MSHR quota (bw_quota, from the MSHR probe)
race                     the five races of the requirements, real occurrences in the
                         design: victim_wb_then_miss (a demand operation at S2 to a line
                         that the eviction buffer holds), write_into_fill (a write line
                         request entering a bank between the first and the last fill beat
                         of its line's refill, the race test's cover block),
                         clean_over_writes, sp_move_dirty, ue_dirty_victim (see the map)
reset                    resets under traffic (stress_reset)
======================== ==================================================================

Runs that reach the goals (``dv/tests/cover_goals.txt``; test and seed of the test list, with
the presets G, M, C where the count was nonzero; counted in a ``make test`` run of the stress
family, sp_shrink, maint_smoke, sp_split, scrub, ecc, maint_cmds, excl_window and err_aperture
on the three presets; goals named by other tests were not re-run there):

======================== ==================================================================
goals                    reached by
======================== ==================================================================
atomic (every type,      stress 1, 2, 3, stress_err 1 to 3, stress_reset 1 (C, M, G);
operation, size,         resp.slverr and resp.decerr: stress_err 1 to 3 (the atomics on the
endianness, response)    DRAM error lines of phases 2, 4, ...)
excl (EXOKAY read and    stress 1, 2, 3, stress_err, stress_reset (every preset);
write, failed write)     excl.not_exclusive_by_rule: excl 1
resp (R and B codes)     stress 1 (every code but B SLVERR), stress_err 1 (all eight);
                         B SLVERR also err_fixed 1
user, part               stress 1, 2, 3, stress_err, stress_reset (every partition and hint,
                         way-mask changes)
replay none, order,      stress 1 and every other stress run (C, M, G); wmb: stress 1 (M),
mshr, fill, wb, wmb      stress_reset 1 (C, M); slot: hammer 1
replay lock              sp_lock (writes of a window line behind scratchpad atomics; 4 on
                         Controller seed 1), one of the goal's tests: no cache access can wait
                         for the line unlocked event (bank chapter, Line unlocked event), so
                         the wait is reached in the scratchpad window only
mshr secondary 0 to 4    stress 1, 2, 3, stress_err 1 (C, M, G)
pf                       stress 1 and every other stress run
ecc CE by access         ecc 1 and 2, stress 1, stress_err 1 to 3
ecc data UE by access,   stress_err 1 to 3 (poisoned lines, evictions), ecc 2
by eviction
ecc data UE by scrubber  stress_err 1 to 3 (the word left to the scrubber once a run)
ecc data and tag CE by   stress 2 (M: scrubber on)
scrubber
ecc tag UE by access     stress_err 4 (``+STRESS_TAG_UE=1``)
ecc fill error           stress 1 and every other stress run
ecc write-back error     err_log 1
injected UE by line      stress_err 1 to 3 (dirty), stress_err 3 (clean, ``+STRESS_UE_CLEAN``)
state
maint commands and       stress 2 (every kind and scope; invalidate by partition and whole
operations               cache: by_part and by_set operations), stress 3 (the split's by_way
                         operations)
split both directions    stress 3 (C, M, G)
race victim_wb, fill     stress 1 and every other stress run (hundreds a run)
race clean_over_writes   stress 2 (at least 4 a run) and stress 3 (the split's way cleans)
race sp_move_dirty       stress 3
race ue_dirty_victim     stress_err 1 to 3
reset under traffic      stress_reset 1
======================== ==================================================================

Stress length. Every stress run repeats phases until it has covered its cycle target: 50,000
cycles per bank, 200,000 on Gateway, 100,000 on Midpoint (two banks) and 50,000 on Controller
(one bank), the scale of the smaller presets following their bank count; every data check,
race counter and the end-of-test DRAM image compare stay on. Measured by ``make test`` (the
stress lines of the test list; simulated core cycles from the start of the test's traffic, CPU
seconds of the run on one core as Verilator reports them; the machine was shared, load 30 to
50 on 8 cores, so wall time was three to four times the CPU time):

============ ====================== ==================== ========================
preset       configuration          cycles (phases)      CPU seconds (one core)
============ ====================== ==================== ========================
Gateway      stress 1               202,884 (74)         83
Gateway      stress 2 (maint.)      201,597 (59)         80
Gateway      stress 3 (split)       204,234 (41)         71
Gateway      stress_err 1           200,438 (67)         80
Gateway      stress_err 2           202,153 (65)         74
Gateway      stress_err 3           200,783 (66)         73
Gateway      stress_err 4 (tag UE)  201,720 (67)         72
Gateway      stress_reset 1         202,338 (73)         77
Midpoint     stress 1, 2, 3         100,095 to 103,092   20 to 25
Midpoint     stress_err 1, 2, 3     100,970 to 102,247   20 to 22
Midpoint     stress_reset 1         100,960 (29)         23
Controller   every configuration    50,940 to 54,494     5 to 7
============ ====================== ==================== ========================

The 24 stress lines (8 per preset) together take about 860 CPU seconds (Gateway about 620,
Midpoint 180, Controller 50), under 2 minutes of a suite run at 8 jobs; one Gateway stress run
(70 to 85 s) is the longest single run. Further seeds of every stress configuration are in ``dv/tests/testlist_long.txt``
(same format, 36 runs, about 1,300 CPU seconds, not run here); the coverage target runs that
list, ``make test`` does not.

Which stress features are on: seed 1 runs every feature but maintenance, splits and scrubbing;
seed 2 adds ``+STRESS_MAINT=1 +STRESS_SCRUB=1``, seed 3 ``+STRESS_SPLIT=1``; stress_err seed
3 ``+STRESS_UE_CLEAN=1 +STRESS_POISON_LINE=1`` and seed 4 ``+STRESS_TAG_UE=1`` (test list).
stress_err seed 4 is a known failure on Controller and Midpoint (the bank's valid-line count
after an uncorrectable tag entry, see the known failures); on Gateway it meets 14 uncorrectable
tag entries and passes. stress seed 2 is a known failure on Gateway and Midpoint (the reference
model enters the records of an invalidate of a partition or of the whole cache before the
AtomicStores that raced it) and on Controller (its scrubber requirement).

Planted-fault checks
--------------------

Drawn one-line faults (``make mutants``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Thirty one-line faults of the RTL, each a deliberate test bug applied to a copy of ``rtl/`` and
``dv/`` under ``build/mutants/<id>`` (never to the product) and run against the test named in
the table, in the smallest shipped configuration that has the line (Controller), or against the
unit testbench that holds the line's module (its Controller variant where there is one). A kill
is a TEST FAILED line, a failed concurrent assertion or the testbench's cycle watchdog; a build
error or a wall-clock time-out is no kill and fails the target. Each fault is located by its
file, its line in this tree and its exact old text, and applied on that line only: when the old
text is not on its recorded line, or not unique in its file, the target fails before any build,
naming the file, the line, the expected text and what stands there. When the text moved (lines
added or removed above it), its line field is set to where it stands now, after checking that it
is the same statement (``dv/mutants/draw.sh check`` lists every fault as on its line, moved or
gone); when it left the file, the line is redrawn by the rule below (``dv/mutants/draw.sh
next``). A survivor gets a new or stronger test, or an equivalence proof by eqy; at most two may
be waived, each with its reason in the table. The list that the target reads is
``dv/mutants/mutants.txt`` (the same data).

The lines were drawn once, on the tree of the first table, by ``dv/mutants/draw.sh`` with seed
20261219::

  find rtl -name '*.sv' -not -path 'rtl/pkg/*' -not -path 'rtl/common/asap7/*' | sort \
    | xargs grep -nE '(<=|[^=!<>]=[^=]|\bif \(|\?)' \
    | grep -vE '^[^:]+:[0-9]+:\s*(//|`|localparam|parameter|input|output|logic|typedef|\.|for )' \
    | grep -vE 'begin : g_|unused' \
    | shuf --random-source=<(yes 20261219)

that is, every line of the units' RTL (without the package constants and the macro models) that
holds an assignment, a condition or a selection, less comments, declarations, port connections,
loop headers, generate conditions and lint sinks: 3,477 candidate lines. They were taken in drawn
order with three rules: at most two lines of one file (so that the faults spread over the
units), an old text unique in its file, and the first 15 lines of control logic (state,
handshakes, counters, arbitration, hazard and decision logic) and the first 15 of data logic.
The whole drawn order, with what became of each line up to the last one taken (draw 109), is
kept as the generator notes of this table in ``dv/mutants/drawn.txt``; when a line disappears in
a redesign, the next drawn line of the same class that passes the rules replaces it.
``dv/mutants/draw.sh next`` lists, in drawn order, the lines after the last one with a note that
pass the rules in the current tree (old text unique in its file, fewer than two faults of the
table in the file, no assertion), with their line now; the first of the class of the line that
left is taken, and its note is added to ``dv/mutants/drawn.txt``. The new text
of each line is the fault chosen for it.

.. list-table:: Drawn one-line faults: deliberate test bugs of ``make mutants``
   :header-rows: 1
   :widths: 5 8 22 22 22 14 17

   * - id
     - class
     - file and line (this tree; at the draw)
     - old text
     - new text
     - test and configuration
     - result
   * - m01
     - data
     - ``rtl/pf/axl_pf_table.sv`` line 179 (line 159 at draw 1)
     - ``up_diff_q   <= m_diff;``
     - ``up_diff_q   <= '0;``
     - unit testbench tb_axl_prefetcher_controller
     - killed: tb_axl_prefetcher (Controller), 37,495 errors
   * - m02
     - control
     - ``rtl/bank/axl_bank_tag_check.sv`` line 241 (line 240 at draw 2)
     - ``assign hit_st   = st[hit_way];``
     - ``assign hit_st   = st[victim];``
     - unit testbench tb_axl_bank_controller
     - killed: tb_axl_bank (Controller), 228 errors (read data mismatches)
   * - m03
     - control
     - ``rtl/xbar/axl_resp_xbar.sv`` line 77 (line 72 at draw 3)
     - ``rd_req[b] = bank_rdata_valid_i[b] &&``
     - ``rd_req[b] = 1'b1 &&``
     - rand_mixed seed 1, Controller
     - killed: rand_mixed, assertion ``a_plan_one_src`` (``axl_port_rob``)
   * - m04
     - data
     - ``rtl/bank/axl_bank_tag_check.sv`` line 243 (line 242 at draw 4)
     - ``assign err_way_o  = ue_any ? ue_way : ce_way;``
     - ``assign err_way_o  = ce_way;``
     - unit testbench tb_axl_bank_ecc_controller
     - killed: tb_axl_bank_ecc (Controller), scenario 12 (added for this fault): uncorrectable tag error logged in way 0, expected 3
   * - m05
     - data
     - ``rtl/bank/axl_bank_status.sv`` line 189 (line 149 at draw 6)
     - ``evt_pf_useful_q <= dem_i && dem_pf_hit_i;``
     - ``evt_pf_useful_q <= dem_i;``
     - pf_counters seed 1, Midpoint
     - killed: pf_counters, PF_USEFUL 263 and PF_LATE 42 above PF_ISSUED 153
   * - m06
     - control
     - ``rtl/pf/axl_pf_table.sv`` line 269 (line 249 at draw 7)
     - ``alloc_depth = alloc_steal ? OneC : ((alloc_free < D0C) ? alloc_free : D0C);``
     - ``alloc_depth = alloc_steal ? OneC : D0C;``
     - unit testbench tb_axl_prefetcher_controller
     - killed: tb_axl_prefetcher (Controller), assertion ``a_sum_in_budget`` (``axl_pf_table``)
   * - m07
     - control
     - ``rtl/xbar/axl_resp_xbar.sv`` line 167 (line 170 at draw 9)
     - ``assign port_wack_o        = wk_data_q;``
     - ``assign port_wack_o        = '0;``
     - rand_mixed seed 1, Controller
     - killed: rand_mixed, assertion ``a_wack_port`` (``axl_port_wtrk``)
   * - m08
     - control
     - ``rtl/maint/axl_part_ctrl_track.sv`` line 109 (line 109 at draw 11)
     - ``rd_pend_q <= '0;``
     - ``rd_pend_q <= '1;``
     - sp_split seed 1, Controller
     - killed: sp_split, assertion ``a_rd_slot_free`` (``axl_part_ctrl_track``)
   * - m09
     - data
     - ``rtl/bank/axl_bank_status.sv`` line 202 (line 162 at draw 12)
     - ``dem_miss_i ? AXL_PF_EVT_MISS : AXL_PF_EVT_HIT_PF;``
     - ``dem_miss_i ? AXL_PF_EVT_HIT_PF : AXL_PF_EVT_MISS;``
     - pf_counters seed 1, Midpoint
     - killed: pf_counters, no prefetch issued for ascending demand miss streams
   * - m10
     - control
     - ``rtl/bank/axl_atomic_unit.sv`` line 99 (line 99 at draw 15)
     - ``if (!rst_ni) begin``
     - ``if (rst_ni) begin``
     - unit testbench tb_axl_bank_atomic_controller
     - killed: tb_axl_bank_atomic (Controller), 1,828 errors (read data mismatches); also killed by atomic_directed seed 1, Controller (wrong result of a Store.ADD, size 1)
   * - m11
     - control
     - ``rtl/bank/axl_evict_buf.sv`` line 302 (line 269 at draw 16)
     - ``wait_q <= wait_d;``
     - ``wait_q <= '0;``
     - unit testbench tb_axl_miss_controller
     - killed: tb_axl_miss (Controller), write-back issued before the B of an older entry of its line, then assertion ``a_issue_line_free`` (``axl_evict_buf``); also killed by thrash seed 1, Controller (the same assertion)
   * - m12
     - data
     - ``rtl/mem/axl_mem_rd_path.sv`` line 165 (line 131 at draw 17)
     - ``ar_in.id    = {AXL_BANK_IDX_W'(gnt_idx), gnt_rd.mshr};``
     - ``ar_in.id    = {AXL_BANK_IDX_W'(gnt_idx), ~gnt_rd.mshr};``
     - unit testbench tb_axl_miss_controller
     - killed: tb_axl_miss (Controller), cycle watchdog: phase random does not drain (hang) at cycle 128,001
   * - m13
     - control
     - ``rtl/bank/axl_atomic_unit.sv`` line 170 (line 170 at draw 21)
     - ``ins_o       = s5_perform_q && alu_write;``
     - ``ins_o       = alu_write;``
     - unit testbench tb_axl_bank_atomic_controller
     - killed: tb_axl_bank_atomic (Controller), assertion in ``axl_wmb`` after read data mismatches
   * - m14
     - data
     - ``rtl/bank/axl_evict_buf.sv`` line 377 (line 286 at draw 22)
     - ``mem_wr_o      = '0;``
     - ``mem_wr_o      = '1;``
     - none (equivalence proof)
     - proved equivalent by eqy (``make mutants``): every field of ``axl_mem_wr_t`` (wb, la, part) is assigned after this default in the same block, so the default never reaches ``mem_wr_o``; 4,506 partitions of ``axl_evict_buf`` (default parameters) proved by the SAT strategy
   * - m15
     - data
     - ``rtl/mem/axl_mem_rd_path.sv`` line 224 (line 191 at draw 23)
     - ``r_hdr_q.resp  <= axl_resp_e'(m_rresp_i);``
     - ``r_hdr_q.resp  <= AXL_RESP_OKAY;``
     - unit testbench tb_axl_miss_controller
     - killed: tb_axl_miss (Controller), 119 errors
   * - m16
     - control
     - ``rtl/port/axl_port_apdec.sv`` line 53 (line 46 at draw 25)
     - ``assign scratch_o     = in_aperture && (AXL_WAY_CNT_W'(way_from_base) < sp_ways_i);``
     - ``assign scratch_o     = in_aperture && (AXL_WAY_CNT_W'(way_from_base) <= sp_ways_i);``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 10,990 errors
   * - m17
     - data
     - ``rtl/bank/axl_bank_arrays.sv`` line 146 (line 141 at draw 27)
     - ``tag_wset = fill_set_i;``
     - ``tag_wset = '0;``
     - unit testbench tb_axl_bank_controller
     - killed: tb_axl_bank (Controller), assertion ``a_hit_onehot0`` (``axl_bank_s2``)
   * - m18
     - data
     - ``rtl/mem/axl_mem_wr_path.sv`` line 249 (line 186 at draw 29)
     - ``assign m_awprot_o  = '0;``
     - ``assign m_awprot_o  = '1;``
     - unit testbench tb_axl_miss_controller
     - killed: tb_axl_miss (Controller), 1,696 errors; also killed by mgr_fields seed 1, Controller (manager 0 AW prot 111)
   * - m19
     - control
     - ``rtl/port/axl_port_atop.sv`` line 87 (line 87 at draw 31)
     - ``assign total_aligned = ((low_addr & total_mask) == '0);``
     - ``assign total_aligned = 1'b1;``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 6,066 errors
   * - m20
     - control
     - ``rtl/bank/axl_bank_mnt_check.sv`` line 158 (line 141 at draw 75, in place of draw 35, whose line
       left the design)
     - ``assign ch_st       = st[chosen];``
     - ``assign ch_st       = st[0];``
     - unit testbench tb_axl_bank_mnt_controller
     - killed: tb_axl_bank_mnt (Controller), 37 errors
   * - m21
     - control
     - ``rtl/port/axl_port_excl.sv`` line 163 (line 163 at draw 37)
     - ``valid_d = valid_d & ~wr_own;``
     - ``valid_d = valid_d;``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 12 errors
   * - m22
     - control
     - ``rtl/pf/axl_pf_filter.sv`` line 58 (line 54 at draw 41)
     - ``wr_ptr_q          <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;``
     - ``wr_ptr_q          <= wr_ptr_q;``
     - unit testbench tb_axl_prefetcher_controller
     - killed: tb_axl_prefetcher (Controller), 44,013 errors
   * - m23
     - data
     - ``rtl/bank/axl_atomic_alu.sv`` line 80 (line 80 at draw 42)
     - ``assign is_arith = (axl_atop_type(atop_i) == AXL_ATOP_STORE)``
     - ``assign is_arith = (axl_atop_type(atop_i) == AXL_ATOP_SWAP)``
     - unit testbench tb_axl_atomic_alu
     - killed: tb_axl_atomic_alu: 25,200 mismatches
   * - m24
     - data
     - ``rtl/port/axl_port_excl_rule.sv`` line 41 (line 41 at draw 43)
     - ``AXL_LEN_W'(1):  beats_log2 = BeatsLog2W'(1);``
     - ``AXL_LEN_W'(1):  beats_log2 = BeatsLog2W'(0);``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 21 errors
   * - m25
     - control
     - ``rtl/bank/axl_bank_hazard.sv`` line 98 (line 98 at draw 45)
     - ``mshr_valid_q[m] <= 1'b1;``
     - ``mshr_valid_q[m] <= 1'b0;``
     - unit testbench tb_axl_bank_controller
     - killed: tb_axl_bank (Controller), assertion ``a_free_used_entry`` (``axl_bank_hazard``)
   * - m26
     - data
     - ``rtl/port/axl_port_rob.sv`` line 257 (line 253 at draw 73, in place of draw 47, whose line left the
       design)
     - ``plan_off  = step_off(next_off, next_size, next_wrap_mask);``
     - ``plan_off  = next_off;``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 143 errors
   * - m27
     - data
     - ``rtl/bank/axl_atomic_alu.sv`` line 90 (line 90 at draw 48)
     - ``opd_mask[8*b+:8] = {8{opd_bytes[b]}};``
     - ``opd_mask[8*b+:8] = {8{1'b1}};``
     - unit testbench tb_axl_atomic_alu
     - killed: tb_axl_atomic_alu: 42,489 mismatches
   * - m28
     - control
     - ``rtl/bank/axl_bank_arrays.sv`` line 279 (line 274 at draw 39)
     - ``data_injected_q <= data_inj || (data_injected_q && (inj_data_bits_i != '0));``
     - ``data_injected_q <= data_inj;``
     - unit testbench tb_axl_bank_ecc_controller (scenario 3: one injection per arming while the field stays armed)
     - killed: tb_axl_bank_ecc (Controller), scenario 3: 2 data injections for one arming, expected 1
   * - m29
     - data
     - ``rtl/port/axl_port_split.sv`` line 79 (line 79 at draw 109, in place of draw 59, ``rtl/pf/axl_pf_queue.sv``, which left the design)
     - ``next_addr_o = {line_base[AXL_PA_W-1:WrapLoW], next_lo};``
     - ``next_addr_o = line_base + AXL_PA_W'(AXL_LINE_BYTES);``
     - unit testbench tb_axl_port_fe_controller
     - killed: tb_axl_port_fe (Controller), 264 errors (a WRAP container larger than a line walked on past its end)
   * - m30
     - data
     - ``rtl/port/axl_port_rob.sv`` line 76 (line 75 at draw 67)
     - ``inc  = (off & ~(step - 1'b1)) + step;``
     - ``inc  = off + step;``
     - cov_rd_unaligned seed 1, Controller
     - survived cov_rd_unaligned (Controller) and tb_axl_port_fe (Controller): equivalent for every legal transfer, not proved by eqy (below); waived with that reason (the one waiver of the table)

Runs of this revision: the list checks of the target pass (30 faults, 15 in control logic, every old
text unique in its file, one waiver, m30; m20, m26 and m29 replaced, as above). ``make mutants``
(``nice -n 10 make mutants JOBS=2 TIMEOUT=3000``: one fault at a time on two CPU slots) ran as one
command to its end on the tree of this table, on the shared eight-core machine at a load of 16 to
27: 2,495 s wall, 2,016 CPU seconds (1,699 user, 317 system, GNU time). 28 faults killed, each by
the test of the table (results above: a TEST FAILED line, or a failed concurrent assertion of the
design, named in the run's log); m14 proved equivalent by ``eqy`` (685 s); m30 survived; the
target failed on m30, which then got its waiver (reason below; the target accepts at most two). Of the copies, a unit testbench builds and runs in 3 to 80 s wall, a
Controller top-level copy in 95 to 152 s, a Midpoint one in 148 to 188 s.

A second run of ``make mutants`` (``nice -n 5 make mutants JOBS=2 TIMEOUT=3000``) with the
waiver of m30 in the table, on the tree that merged the way power gating, bank sparing, the
soft limit of bandwidth regulation and the front end and crossbar storage (before the top
level's split into ``axl_l2c_ctrl`` and the crossbar's pairwise arbitration), passed as one
command: 28 faults killed by the tests of the table, m14 proved equivalent by ``eqy``, m30
survived as its waiver expects; 2,460 s wall, 1,915 CPU seconds (1,636 user, 279 system).

On the tree of this table (the line field added): the list checks pass, every old text on its
recorded line and unique in its file. ``make mutants JOBS=2 TIMEOUT=3000`` was started once and
stopped unfinished on the shared machine (load 30 to 40, memory full): m01 (74 CPU s), m02
(55), m03 (146, a Controller copy) and m04 (86) were killed by the tests of the table; m23 alone
(23 CPU s) was killed too. The whole target then ran in ``.ci/run`` on a clean clone of the
merged tree of this revision (beside ``make coverage``, on half of the eight cores): passed, 28
faults killed by the tests of the table, m14 proved equivalent by ``eqy`` (351 s), m30 survived
as its waiver expects; 806 s wall, 1,949 CPU seconds in the faults' builds, runs and proofs.

m30 cannot be killed by a legal test. The fault changes the step from a beat's offset to the next
beat's: the product aligns the offset down to the transfer size before adding the size, the
fault adds the size to the unaligned offset, so every later offset of the burst keeps the first
beat's low bits below the transfer size (and the wrap inside a WRAP container is unchanged: WRAP
bursts are aligned). The reorder buffer uses only the offset bits at and above the bus width:
the half line (bit 5) and the beat within it (bits 4 to 3 on a 64-bit port, bit 4 on a 128-bit
one); it returns the whole bus word, and the requester takes the byte lanes of the transfer. The
two offsets differ only below the transfer size, which is never larger than the bus width (AXI4:
ARSIZE at most the data bus width; the front end asserts it, ``a_size_legal``), so every R beat is
the same. ``cov_rd_unaligned`` (every size and every first-beat byte offset, crossing the half
line and the line, refills, hits and dirty lines, one and three bursts open, R back-pressure)
confirms it: it passes with the fault and kills m26 (the planned offset not stepped: 1,824
scoreboard errors, one run outside the target on a copy). ``eqy`` cannot prove the module
equivalent: the cursor's offset register of the copy holds the different low bits, so no
partition of matched signals is equivalent on its own, and the relation that hides them (equal
above the transfer size of the slot under the cursor) is not one the engine finds. The fault is
therefore equivalent by the argument above, not by a tool; under the specification's rule it
needs a waiver (a reason is ready: the argument above) or a proof of that relation, and the
waiver is not written here.

Verdicts of the list: ``kill`` (the test must fail); ``equivalent: <reason>`` (the fault is not
simulated; ``eqy`` must prove the module of its file, as changed, equivalent to the product's at
the module's default parameters, else the target fails: m14); ``waived:
<reason>`` (at most two; the test must still pass, so a stale waiver fails the target). The
copies are built without C++ optimization, only the one simulator of the fault's test (its preset,
or its one unit testbench variant) and without code coverage, through one compiler cache; the
simulation is the same. The generated C++ files are grouped as in ``make test`` (one group per
build job): compiled one by one, a Controller copy took 751 s wall where the grouped build takes
95 s. The cache serves the Verilator run-time library of every copy, not the model: Verilator
flattens the design into the model's root class, whose header every file of the model includes,
and a fault changes that header. Measured on m02 (tb_axl_bank_controller, the copy built after
the product's build of the same testbench into the same cache): 6 of 17 C++ compiles came from
the cache, all of them the run-time library; the header lost one variable (the victim state that
the fault no longer reads) and the variables after it moved, so the model's 11 files compiled
again. The mutated module's files alone would recompile only with the module verilated as a
block of its own (Verilator's hierarchical verilation), which the testbench's probes into the
bank hierarchy rule out.

``.ci/run`` runs the target after ``make test``, beside ``make coverage``, each on half of the
cores (two CPU slots a fault); a fault expected to be killed that survives, a stale waiver, a
failed proof or a fault whose old text is not on its line fails the CI run.

Hand-planted faults
~~~~~~~~~~~~~~~~~~~

Every test was shown once to be able to fail: a deliberate test bug, a one-line change of the
RTL (or, for the DV self-test, of the DV component it checks), was applied to a copy of the
repository, never to the product, and only that test was built and run on seed 1. A kill is a
TEST FAILED line, a concurrent assertion or the cycle watchdog; a build error or a wall-clock
time-out would not count. The faults are described by file and expression (line numbers move).

============== ========== =============================================== ====================
test           preset     deliberate fault (file: old -> new)             result
============== ========== =============================================== ====================
smoke          Controller axl_port_split: WRAP container ``len + 1`` ->   killed (scoreboard,
                          ``len``                                         WRAP read bytes)
smoke          Controller axl_port_wr: W byte lane gated by ``wstrb``     killed (scoreboard)
                          -> strobe ignored
rand_mixed     Controller axl_port_rob: same-ID predecessor check ->      killed (monitor:
                          always true                                     RLAST on wrong beat)
rand_mixed     Controller axl_mshr_file: refill skips merged bytes ->     killed (scoreboard)
                          refill overwrites them
rand_mixed     Controller axl_wmb: insert into the entry draining that    survived: no random
                          cycle allowed                                   test keeps an entry
merge          Controller axl_wmb: insert into the entry draining that    killed (scoreboard)
                          cycle allowed
rand_mixed     Controller axl_bank_merge: merge buffer forwarding -> none survived (merge test
                                                                          added for it)
merge          Controller axl_bank_merge: merge buffer forwarding -> none killed (scoreboard)
merge          Controller merge buffer forwarding off for reads only      killed (scoreboard)
merge          Controller axl_wmb: coalescing replaces the word mask      killed (scoreboard,
                                                                          clear count)
merge          Controller axl_wmb: whole-word writes do not clear words   killed (scoreboard)
thrash         Controller axl_bank_tag_check: write hit sets dirty ->     killed (scoreboard)
                          never sets dirty
thrash         Controller axl_evict_buf: write-back beat ``k`` -> ``k-1`` killed (scoreboard)
reset_traffic  Controller axl_bank_init: done flag reset -> kept          killed (scoreboard,
                                                                          after the reset)
rand_init      Controller axl_bank_init: walk starts at set 0 -> at its   killed (scoreboard)
                          random initial set
err_fixed      Controller axl_port_rd: FIXED answer SLVERR -> DECERR      killed (scoreboard)
err_fixed      Controller axl_port_wr: FIXED decode -> reserved burst     killed (scoreboard)
err_aperture   Controller axl_port_apdec: window ``< sp_ways`` ->         killed (scoreboard)
                          ``<= sp_ways``
err_aperture   Controller axl_port_apdec: aperture compare one bit        killed (scoreboard)
                          short (twice the size)
err_aperture   Controller axl_port_wr: DECERR write not performed ->      survived; killed
                          performed (B still DECERR)                      after the test was
                                                                          extended (manager
                                                                          port watch)
err_dram       Controller axl_mem_rd_path: DECERR mapped to SLVERR        killed (scoreboard)
err_dram       Controller axl_bank: failed SLVERR fill does not allocate  killed (scoreboard)
                          -> allocates
regs           Controller axl_regs_core: PSTRB byte enables -> all bytes  killed (read value)
regs           Controller axl_regs_core: way-mask decode ``<`` -> ``<=``  killed (PSLVERR)
err_log        Controller axl_err_log: first error kept -> overwritten    killed (ERR_STATUS)
err_log        Controller axl_err_log: overflow on a second error -> lost killed (ERR_STATUS)
ecc            Controller axl_secded_dec: correction on odd parity ->     killed (scoreboard)
                          on even parity
ecc            Controller axl_bank_s4: in-place data fix -> none          killed (ERR_STATUS
                                                                          after a second read)
ecc            Controller axl_bank_arrays: tag injection -> none          killed (ERR_STATUS)
ecc            Controller axl_secded_dec: tag-width decoder corrects      survived (injected
                          nothing                                         bits were partition
                                                                          bits; see below)
perf_latency   Gateway    axl_port_rob: first-beat bypass -> off          killed (10 cycles)
perf_hit_bw    Gateway    axl_resp_xbar: grant every other cycle          killed (2.566)
perf_miss_bw   Gateway    axl_bank: 4 of 16 MSHRs held back               killed (0.812)
perf_miss_bw   Gateway    axl_mem_rd_path: AR queue 2 -> 1 deep           survived: equivalent
                                                                          for the target (0.225
                                                                          AR a cycle needed)
ecc (after)    Controller axl_secded_dec: tag-width decoder corrects      killed (scoreboard:
                          nothing, with the valid/dirty injection         the dirty line lost)
race           Controller axl_mshr_file: refill held behind a write-back  killed (ordering
                          of its line -> not held                         check, manager port)
unit: cdc_hs   default    axl_cdc_hs: destination acknowledge condition   killed (testbench
                          inverted                                        and assertion)
unit: fifo     default    axl_fifo: count on push only                    killed (model, assertion)
unit: ram      default    axl_ram_sp: column write enable ignores ``be``  killed (mismatches)
unit: secded   default    axl_secded_dec: last position ``<=`` -> ``<``   killed (mismatches)
unit: wrr_arb  default    axl_wrr_arb: aging ``>`` -> ``>=``              killed (mismatches)
unit: wrr_age  default    axl_wrr_arb: age counter wraps instead of       killed (grant after
                          saturating                                      512 cycles, assertion)
unit: enc      default    axl_popcount: node sum ``+`` -> ``|``           killed (mismatches)
unit: sync     default    axl_reset_sync: test enable ignored             killed (test mode)
unit: bank_ecc Controller axl_bank_tag_check: logged way of an            killed (logged way)
                          uncorrectable tag entry -> the correctable      (m04 below)
                          one's
unit: port_fe  Controller axl_port_wr: W strobe dropped                   killed (errors)
unit: miss     Controller axl_mem_rd_path: critical beat test inverted    killed (errors)
unit: bank     Controller axl_bank_hazard: S4 tag-write set term removed  killed (read data)
unit: bank_ecc Controller axl_bank_s4: in-place data fix -> none          killed (errors)
unit: xbar     Gateway    axl_req_xbar: weight of port ``p`` -> of bank   killed (grant counts)
unit: regs     Gateway    axl_regs_core: UE count ``>`` -> ``>=``         killed (IRQ_STATUS)
unit: dv self  default    axl_axi_checker: read limit 32 -> 33            killed (planted step)
unit: dv self  default    axl_dram_model: W strobes ignored               killed (loopback)
unit: atomic   default    axl_atomic_alu: ``mem_ar + opd_ar`` ->          killed (mismatches)
                          ``mem_ar | opd_ar``
unit: atomic   default    axl_atomic_alu: big-endian byte reversal ->      killed (mismatches)
                          none
unit: atomic   default    axl_atomic_alu: sign bit lane ``- 1`` ->         killed (mismatches)
                          ``- 2``
unit: atomic   default    axl_atomic_alu: ``mem_cmp < opd_cmp`` -> ``>``   killed (mismatches)
unit: atomic   default    axl_atomic_alu: Compare equality on the first    killed (mismatches)
                          byte only
unit: atomic   default    axl_atomic_alu: bytes outside the operand        killed (mismatches)
                          ``mem_i & ~opd_mask`` -> ``mem_i & opd_mask``
unit: atomic   default    axl_atomic_alu: operand mask ``<`` -> ``<=``     killed (mismatches)
                          (one byte too wide)
unit: atomic   default    axl_atomic_alu: signed compare without the sign  killed (mismatches)
                          bit inversion
unit: atomic   default    axl_atomic_alu: CLR ``mem & ~opd`` ->            killed (mismatches)
                          ``~mem & opd``
unit: atomic   default    axl_atomic_alu: SMIN/UMIN picks swapped          killed (mismatches)
maint_race     Controller axl_maint_engine: no tracker entries recorded   killed (DRAM image at
                          at the end of the walk, so completion does      the interrupt of the
                          not wait for the write-back B                   first round)
maint_cmds     Controller axl_maint_engine_walk: end of the line walk     killed (DRAM image of
                          ``line_q == last_q`` ->                         the first clean)
                          ``line_q + 1 == last_q`` (last line skipped)
stress         Controller axl_bank_s2: a performed write clears the       survived; killed
                          line's exclusive reservations -> only an        after the stress test
                          atomic does                                     put another port's
                                                                          write in the gap of
                                                                          some exclusive pairs
                                                                          (scoreboard)
spare_status,  Midpoint   axl_bank_map: logical bank n on the good bank   killed (testbench
spare_map,                of rank ``n`` -> ``n + 1`` (in the request      assertion: physical
smoke                     select and the manager slot select; a           bank 2 idle by the
(fuse none)               consistent wrong map, the spare running in      fuse setting and not
                          place of bank 0)                                held in reset, cycle
                                                                          27 ns, every run)
============== ========== =============================================== ====================
