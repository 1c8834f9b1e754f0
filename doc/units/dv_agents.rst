Verification agents, DRAM model and protocol checkers
=====================================================

This chapter describes the stimulus and memory side of the verification environment: the AXI
requester agent, the APB agent, the DRAM model behind the manager ports and the AXI and APB
protocol checkers. All of them are plain SystemVerilog classes or modules. There is no
methodology library. The class files sit in the environment package; the interfaces and checker
modules are compiled on their own.

Common rules
------------

* Every class component samples its interface at the rising clock edge and drives
  ``axl_dv_skew`` (100 ps) after that edge. The design therefore always sees stable inputs, and
  the component reads the values from just before the edge. The time precision of the
  testbench must be 100 ps or finer.
* ``randomize()`` is used for headers at most, never for each beat. Payloads are filled with
  ``$urandom``.
* Utility functions (``axl_dv_util.sv``) have no state:

  ``axl_dv_init_byte(a)``
    The content of a DRAM byte that was never written: a fixed 64-bit mixing hash of the
    address. The DRAM model and the reference model share it.
  ``axl_dv_beat_addr(addr, len, size, burst, beat)``
    The address of a beat of a FIXED, INCR or WRAP burst, following the AXI rules. The first
    INCR beat keeps its unaligned start. WRAP beats wrap at the container of
    ``(len+1) << size`` bytes.
  ``axl_dv_lanes(a, size, dw)``
    The byte lanes a beat uses on a ``dw``-bit bus.

Transaction (``axl_axi_txn``)
-----------------------------

The header fields are ``kind`` (read or write), ``id``, ``addr``, ``len``, ``size``,
``burst``, ``lock``, ``cache``, ``prot``, ``qos``, ``user`` and ``atop``, all
randomizable. The ``c_legal`` constraint gives INCR or WRAP bursts, WRAP of 2, 4, 8 or 16 beats
from an aligned start, INCR bursts that stay within 4 KiB, legal AxCACHE encodings and
``size <= max_size``. The other fields are:

* ``data[$]`` and ``strb[$]``: the bus word and strobes of each beat, with bytes in their byte
  lanes. Only the low DW bits are used.
* ``lane_dw``: the bus width the lanes were laid out for. When this differs from the agent's
  width, ``send()`` moves the bytes to the agent's lanes. Zero means the agent's width.
* ``resp[$]``: RRESP of each read beat; for a write, ``resp[0]`` is BRESP.
* ``atomic_rdata[$]`` and ``atomic_rdata_resp``: the R beats of an atomic that returns a value,
  and the worst RRESP among them.
* Cycle stamps:

  - ``t_issue``: ``send()``
  - ``t_addr``: the AR or AW handshake
  - ``t_first``: the first R beat of a read, or the last W beat of a write
  - ``t_done``: the last R beat, or the B. For an atomic that returns a value, the later of B
    and its last R beat.

* ``r_beats()``: the number of R beats the transaction expects. Reads expect ``len+1``, and so
  do AtomicLoad and AtomicSwap. AtomicCompare expects half of its outbound data, one beat when
  the outbound data fits in one beat. AtomicStore expects none.

AXI requester agent (``axl_axi_agent #(DW)``)
---------------------------------------------

``new(name, vif, port)``, ``start()``, ``send(t)`` (queues the transaction and returns at once),
``wait_idle()``, ``done_mbx`` (completed transactions, in completion order), ``reset_state()``,
``cycle()``.

Driver
  Reads and writes have their own queues, each kept in ``send()`` order. At full rate the
  driver issues one AR, one AW and one W beat per cycle.

  * An AR goes out only while fewer than ``max_rd_outstanding`` reads are open (default 32).
  * An AW goes out only while fewer than ``max_wr_outstanding`` writes are open (default 16).
  * The W beats of a burst start with its AW or after it. Bursts follow AW order and are never
    interleaved.
  * A read and an atomic that returns a value never share an ID while either is open, so every
    R beat can be matched to its request.
  * All valids are low while the port is in reset.

Monitor
  * An address handshake takes the request the driver showed first, and puts it in a per-ID
    queue of outstanding requests.
  * An R beat goes to the oldest open request of its RID: an atomic that returns a value if one
    is open for that ID, otherwise a read. R beats of different IDs may interleave and may come
    in any order across IDs.
  * A B goes to the oldest open write of its BID.
  * The monitor reports an error for a wrong WLAST or RLAST, for a response to an ID with
    nothing open, and for a B that comes before the last W beat.
  * A reset drops every open transaction.

.. list-table:: Agent knobs
   :header-rows: 1

   * - Knob
     - Default
     - Effect
   * - ``rready_pct``, ``bready_pct``
     - 100
     - The chance, each cycle, that RREADY or BREADY is high.
   * - ``valid_gap_pct``
     - 0
     - The chance of an idle cycle before each new request or W beat. A valid is never
       dropped before its ready.
   * - ``max_rd_outstanding``, ``max_wr_outstanding``
     - 32, 16
     - The port limits of the specification.

Sequence library (``axl_axi_seq_lib``)
--------------------------------------

Static functions that build transactions:

``make_read(port, id, addr, len, size, burst)``
  A read.

``make_write(port, id, addr, len, size, burst, bytes[$], dw = 128)``
  A write. The payload bytes are taken in beat order, lanes ascending, and every lane is
  enabled. Bytes the list does not supply are random. Bytes outside the lanes are random and
  their strobes are off.

``make_atomic(port, id, addr, size, atop, op, cmp = 0, dw = 128)``
  An atomic with an operand of ``2**size`` bytes. AtomicCompare puts the compare value at
  ``addr`` and the swap value in the other half of its container. When the container takes two
  beats and ``addr`` is its upper half, the burst is WRAP.

``rand_txn(port, lo, hi, dw, wr_pct, max_len, wrap_pct, narrow_pct, ...)``
  A legal random transaction. The knobs and their defaults: ``dw`` = 128, ``wr_pct`` = 50,
  ``max_len`` = 15, ``wrap_pct`` = 20, ``narrow_pct`` = 25, ``unaligned_pct`` = 15,
  ``strb_hole_pct`` = 10, ``excl_pct`` = 0, ``max_id`` = 63. Every byte it touches lies in
  ``[lo, hi]``, both ends included. The size is up to the bus width. INCR bursts stay within
  4 KiB. WRAP bursts have 2, 4, 8 or 16 beats from an aligned start. Starts may be narrow or
  unaligned. ID, QoS, AxCACHE, AxPROT and AxUSER are random. Write strobes may have holes.
  Exclusives are optional.

``fill_payload(t, dw, strb_hole_pct)``
  Fills the payload after ``randomize()``.

``payload_bytes(...)``
  The number of bytes a burst carries on the bus.

``get_bytes(t, dw, addrs, bytes)``
  Lists the bytes a completed transaction carried, with their addresses: read data in the lanes
  of each beat, or write data under its strobes.

APB agent (``axl_apb_agent``)
-----------------------------

``write(a, d, strb, slverr)`` and ``read(a, d, slverr)`` each run one APB4 transfer: a setup
phase, then an access phase until PREADY. PSTRB is low on reads. Callers from several threads
are served one at a time.

If PREADY does not come within ``timeout_cycles`` (default 2000), or a reset cuts the transfer,
the transfer ends with ``slverr`` set and is counted in ``n_errors``. A timeout is also reported
as an error.

DRAM model (``axl_dram_model #(DW)``)
-------------------------------------

An AXI4 subordinate on a manager-port interface, started with ``start()``.

Memory
  ``mem`` is a sparse byte array. A byte that was never written reads
  ``axl_dv_init_byte(a)``; ``peek(a)`` returns the current content and ``poke(a, v)`` sets it.

When reads and writes take effect
  * A read takes the data and poison marks of all its beats at its AR handshake.
  * A write changes memory at its B handshake, not when its W beats arrive. Its W beats are
    checked (strobes within the lanes, WLAST) as they arrive and kept with the write until then.
  * So a read whose AR handshake comes before the B of a write to the same bytes returns the old
    data, even when its R beats leave after that B; a read accepted at the same edge as the B
    also gets the old data. AXI orders neither case across IDs, so this is legal subordinate
    behaviour. It is what makes a refill that overtakes the write-back of its line (ordering
    rule 4) return stale data, which the scoreboard then sees. A read whose AR comes after the B
    sees the write.

Bursts
  INCR, WRAP and FIXED, with addresses from ``axl_dv_beat_addr``. W beats are taken in AW order
  and may come before their AW.

Service
  * A read is served ``latency`` cycles after its AR handshake. A write is answered
    ``latency`` plus a random ``0..b_delay_max`` cycles after both its AW and its last W beat
    have arrived. ``latency`` is counted in edges between the two handshakes and defaults to
    100; ``b_delay_max`` defaults to 24 (0: every B exactly ``latency`` after the last W).
  * With ``reorder`` set, any request whose time has come may go next, picked at random, but
    requests of one ID stay in order. Without ``reorder``, requests are served strictly in
    arrival order (a B then also waits for the B of every older write).
  * One R beat and one B per cycle; bursts are not interleaved on R. There is no limit on
    outstanding requests and no per-request serialization, so the model sustains a beat per
    cycle on R and W whenever enough requests are outstanding.

Backpressure
  ``ready_pct`` sets the chance of AR, AW and W ready each cycle. ``resp_gap_pct`` inserts idle
  cycles on R and B.

Errors
  * ``add_error(lo, hi, resp, on_read, on_write)`` adds an error range (``hi`` included). A read
    beat that touches the range returns ``resp``. A write burst that touches the range is
    answered with ``resp`` in B. ``clear_errors()`` removes every range.
  * ``rand_err_pct`` gives a whole burst SLVERR or DECERR, picked at random.
  * A write answered with an error is not performed.

Poison
  Bytes written in a beat with WUSER=1 are recorded in ``poison`` (at the write's B, like the
  data); a clean write of a byte clears its mark. A read beat that covered a marked byte at the
  read's AR handshake returns SLVERR.

Counters
  ``rd_beats``, ``wr_beats``, ``rd_bursts``, ``wr_bursts``, ``n_ar``, ``n_aw``,
  ``rd_err_beats`` and ``wr_err_bursts`` count traffic and errors. ``ar_per_line[la]`` and
  ``aw_per_line[la]`` count the AR and AW handshakes per line address (address bits 39:6 of the
  burst's first byte). Requests to one line that overlap are counted too: ``n_rd_over_wr`` (an
  AR of a line while a write of it has no B: ordering rule 4), ``n_wr_over_wr`` (an AW while
  another write of the line has no B: rule 5) and ``n_wr_over_rd`` (an AW while a read of the
  line has not sent its last beat). ``first_cycle`` and ``last_cycle`` mark the busy window of
  R and W beats; ``rd_first_cycle`` and ``rd_last_cycle`` mark that of R beats alone.
  ``clear_counters()`` restarts them all. The read bandwidth is
  ``rd_beats / (rd_last_cycle - rd_first_cycle + 1)``. ``n_in_flight()`` gives the requests
  accepted and not yet answered (tests wait for it to reach zero before they look at ``mem``).

Reset
  ``reset_state()`` drops every request in flight, writes without their B included (they are
  not performed), and keeps the memory contents. A reset seen on the interface does the same by
  itself.

AXI protocol checker (``axl_axi_checker``)
------------------------------------------

A module with the parameters ``DW``, ``IDW``, ``UW``, ``MAX_RD`` (32), ``MAX_WR`` (16) and
``IS_MANAGER_SIDE``. Its ports are plain inputs named like the signals of ``axl_axi_if``. The
same module serves the subordinate ports and the manager ports.

The concurrent assertions use only ``|->``, ``|=>`` and ``disable iff``. They check, on every
channel, that:

* valid stays high and the payload stays stable until ready;
* there is no X on valids and readies out of reset, and no X on the control payload while
  valid (these checks only fire in a four-state simulator; Verilator starts every bit at 0 or
  1);
* bursts are legal: no reserved burst type, no size wider than the bus, FIXED of at most 16
  beats, WRAP of 2, 4, 8 or 16 beats from an aligned start, INCR within 4 KiB, and an exclusive
  of a power-of-two size of at most 128 bytes, aligned to that size;
* the outstanding requests stay within ``MAX_RD`` and ``MAX_WR``.

A clocked bookkeeping block keeps per-ID queues of expected R bursts, counts the W beats of each
burst, and uses immediate checks for the rules SVA cannot express:

* WLAST comes on the last beat of its burst (W bursts may come before their AW);
* RLAST comes on the last beat of the oldest outstanding burst of its RID, so a burst that
  overtakes an older one of its ID is flagged when their lengths differ;
* R and B come only for an outstanding ID, and a B only after the last W beat of its own write
  (the oldest open write of its BID; W bursts follow AW order).

Atomics that return a value (per AWATOP) expect R beats with the AWID. With
``IS_MANAGER_SIDE`` set, the checker also requires one outstanding request per ID on each
channel, and no atomics or exclusives. The order of data within an ID is checked by the
scoreboard: the monitor gives every R beat and B to the oldest open request of its ID, so a
response that overtakes an older one of its ID shows as wrong data, a wrong beat count or a
wrong response code.

Each failure adds one to ``err_cnt[check]`` and ``err_total``, and calls ``$error``. A test that
plants violations on purpose sets ``quiet``, and failures are then only printed.

APB checker (``axl_apb_checker``)
---------------------------------

Ports are named like the signals of ``axl_apb_if``. The checker requires that:

* a setup phase is followed by an access phase;
* PENABLE is high only with PSEL;
* address, direction, write data, strobes and protection stay stable from setup to the end of
  the transfer;
* the access phase holds until PREADY, and PENABLE falls after a completed transfer;
* PSTRB is low on reads;
* there is no X on the control signals.

Counters and ``quiet`` work as in the AXI checker; ``n_transfers`` counts completed transfers.

Self-test
---------

``dv/unit/dv_selftest`` (top ``tb_axl_dv_selftest``, file list ``files.f``) tests these
components with no design present. It runs the following parts at the same time.

Loopback test, at 128 and 64 bits
  The agent drives an interface that is wired straight to the DRAM model, with a checker on
  each side. The test covers:

  * directed INCR, WRAP, narrow and unaligned round trips, and the programmed latency measured
    exactly;
  * 300 random writes and 300 random reads with backpressure on every channel and reordering.
    Data is checked against a local byte model, which takes each write at its B (the order in
    which the DRAM model performs them), order within each ID is checked, and some reordering
    must be seen;
  * concurrent reads and writes to separate regions;
  * error ranges on single beats, random errors, and a write answered with an error that must
    not be performed;
  * poison marked and then cleared;
  * read bandwidth of at least 0.9 beats per cycle at 100-cycle latency, with exactly 32 reads
    outstanding (1.0 measured);
  * write bandwidth with exactly 16 writes outstanding;
  * reset under traffic.

Atomic test
  A hand-written subordinate checks:

  * the outbound data of ``make_atomic``;
  * the R beats collected for AtomicLoad, AtomicSwap and AtomicCompare, and none for
    AtomicStore;
  * the ID interlock between reads and atomics;
  * the utility functions, against values worked out by hand.

Planted AXI violations
  A legal sequence must raise nothing. A legal atomic must raise only the manager-side check.
  A second legal sequence must raise nothing: a FIXED write and a FIXED read of 16 beats, the
  write's B right after its last W beat, and two writes of different IDs whose B come in
  reverse order, the younger one's right after its own last W beat. After that, each of 18
  violation steps must raise exactly its check, on both checkers unless noted:

  * ARVALID dropped before ARREADY, and an AR address changed while waiting;
  * a WRAP of three beats, an INCR across a 4 KiB boundary and a FIXED of 17 beats;
  * WLAST on the second of four beats, and RLAST on the first of two;
  * an R of an ID with nothing outstanding, and a B with no write outstanding;
  * a B before the last W beat of its write;
  * a B of the younger of two writes of different IDs before its last W beat, while the older
    write has all its W beats (a count of finished W bursts across IDs would miss it);
  * the same read ID twice outstanding (manager side only);
  * five reads and three writes outstanding against limits of four and two (subordinate side
    only);
  * RVALID dropped before RREADY;
  * W data, B ID and AW payload changed while waiting, each with its valid then dropped (the
    hold check fires too).

APB test
  The agent runs against a completer with random wait states, from two threads at once. Three
  violations are planted on a second bus.

Build and run from the repository root::

  verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique -O1 \
    -j 2 --top-module tb_axl_dv_selftest -f dv/unit/dv_selftest/files.f -o Vtb
  obj_dir/Vtb +verilator+rand+reset+2

The run prints one final ``TEST PASSED dv_selftest`` or ``TEST FAILED dv_selftest: ...``
line. It takes about two seconds.
