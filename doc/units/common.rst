Common cells (``rtl/common``)
=============================

The common cells are the only place where the design stores data in RAM, crosses a clock or
reset domain, or gates a clock; every unit builds its queues, arbiters, credit counters and ECC
from them. Port lists are those of the Interfaces chapter (Common cells). Every cell takes the
assertion macros of ``axl_assert.svh``; parameters are checked at elaboration.

Queues and flow control
-----------------------

``axl_fifo`` (``T``, ``Depth``)
  Flop-based ring of ``Depth`` entries of any type, with read and write pointers and a fill
  counter (``count_o``, 0 to ``Depth``). ``data_o`` is the head and is valid while ``empty_o``
  is low. A push is visible at ``data_o`` the cycle after it, also into an empty FIFO (there is
  no bypass from ``data_i``); a pop shows the next entry the next cycle. ``push_i`` is legal
  only while ``full_o`` is low and ``pop_i`` only while ``empty_o`` is low, also when the other
  operation happens in the same cycle: a full FIFO cannot take a push together with a pop.
  Illegal operations are dropped and fire the assertions ``a_no_push_full`` and
  ``a_no_pop_empty``. ``Depth`` 1 is supported. Only control state (pointers, count) is reset.

``axl_fifo_ram`` (``Width``, ``Depth``)
  The same interface and rules as ``axl_fifo`` for logic vectors, with the words kept in an
  ``axl_ram_1r1w`` of ``Depth`` words and a two-register output stage. A push goes straight to
  the output stage while the RAM holds nothing and the stage has room; otherwise it is written
  to the RAM. The RAM is read ahead whenever the stage, counting a read in flight, has room.
  While the RAM holds words the stage holds two (one of which may be in flight), so the head is
  always in a register and a pop every cycle never meets a bubble. Latency: a push into an
  empty FIFO is visible the next cycle. ``Depth`` is at least 4; the RAM has ``Depth`` words,
  two more than it can ever hold, so that a power-of-two depth maps onto macros without waste.

``axl_skid`` (``T``)
  Two-entry skid buffer on a valid/ready link: an output register and a skid register.
  ``in_ready_o`` is registered (the skid register is empty), so there is no combinational path
  from ``out_ready_i`` to ``in_ready_o``. One cycle of latency, one transfer per cycle while
  the output is not stalled. ``out_valid_o`` and ``out_data_o`` stay stable until taken
  (assertion ``a_out_stable``).

``axl_credit_cnt`` (``Max``)
  Sender-side credit counter, reset to ``Max`` (the receiving queue is empty). ``take_i`` (a
  send) decrements, ``give_i`` (a returned credit) increments, both together keep the count.
  ``avail_o`` = count above zero, registered. Assertions: no take at zero, no give at ``Max``
  (a give at ``Max`` is illegal even with a take in the same cycle, as the receiver cannot have
  popped an entry of a queue that was empty), count within 0 to ``Max``.

Arbiters and encoders
---------------------

``axl_rr_arb`` (``N``)
  Round-robin arbiter. The grant is combinational from ``req_i`` and a registered mask of the
  requesters after the last taken grant: the first requester above the last one wins, else the
  lowest requester. The mask moves only with ``advance_i`` (the grant was taken this cycle), so
  a grant that is not taken stays with the same requester. ``gnt_o`` one-hot (zero without
  requests), ``gnt_idx_o`` its index, ``valid_o`` any request. Assertions: grant one-hot, only
  to a requester, present whenever there is a request.

``axl_wrr_arb`` (``N``, ``QosW``, ``StrictTop``)
  The arbiter of the request crossbar and of the memory-side manager's AR and AW: aging first,
  then the priority key, then weighted round-robin. ``qos_i`` is a key of ``QosW`` bits
  (``AXL_QOS_W`` by default: AxQOS; a user may put a class above it). With ``StrictTop`` the
  key's top bit is a strict class: while a request has it, only such requests compete.

  * Waiting and competing: ``req_i`` are the requests that compete this cycle; ``pend_i``
    (which holds every bit of ``req_i``, asserted) adds the requesters that wait but are
    masked outside the arbiter this cycle (in the request crossbar: a write head without a
    landing slot or without its port's buffer read port). A masked requester is not granted,
    but its wait goes on. Users without such masks connect ``req_i`` to both.
  * Aging: a counter per requester counts the cycles it has waited (``pend_i``) without a
    taken grant (nine bits, saturating). The wait starts again the cycle after its grant is
    taken and after every cycle in which the requester does not wait (``pend_i`` low, or, with
    ``StrictTop``, a competing request of the top class while it has none). A requester is
    aged when its counter exceeds ``aging_limit_i``, that is after waiting
    ``aging_limit_i + 1`` cycles; ``old_o`` gives that per requester (from the registered
    counters and ``aging_limit_i``, whether or not it competes), for a user whose masks must
    make room for an aged requester. Of the aged requesters that compete the oldest, the one
    whose wait began first, wins (ties, waits begun in the same cycle: lowest index), from a
    registered order of the wait starts that holds past the counters' saturation; an aged
    requester that is masked blocks no other. An aged requester that competes is therefore
    granted within ``N - 1`` taken grants of others, at any limit; one that is masked keeps
    its place in the order until it competes again, so the user bounds its wait by lifting
    the mask. A limit of 255 still promotes, after 256 cycles.
  * Key: otherwise only the requesters of the highest ``qos_i`` among the requests compete.
  * Weighted round-robin among those: the last requester granted by this stage keeps the grant
    for up to ``weight_i`` grants in a row (weight 0 counts as 1); after that, or when it no
    longer competes, the pointer moves to the next competing requester above it (wrapping).
    Over many cycles with all requesting at one QoS level, requester ``i`` receives
    ``weight_i / sum(weight)`` of the grants, in runs of ``weight_i``.

  The grant is combinational from ``req_i``, ``qos_i``, ``weight_i`` and registered state
  (age counters, order of the wait starts, last winner, its run length); ``pend_i`` reaches
  only the next state, so it adds nothing to the grant path. The age counters and the order of
  the wait starts advance every cycle (a wait goes on, starts again or ends with a taken
  grant), whatever ``advance_i``; the round-robin state only with ``advance_i``, and a grant
  won by aging does not change it. Assertions as for ``axl_rr_arb``, and, against counters of
  the assertions' own: the oldest competing aged requester wins, the highest key otherwise,
  the weighted round-robin runs, every request waits, ``old_o`` is the wait past the limit.

``axl_onehot_enc``, ``axl_prio_enc``, ``axl_popcount`` (``N``)
  Combinational. ``axl_onehot_enc``: index of the set bit, an OR tree per index bit (the input
  must be one-hot or zero; the driver of the vector carries the one-hot assertion, as the cell
  has no clock). ``axl_prio_enc``: lowest set index (``req & -req``, then the one-hot encoder)
  and ``valid_o``. ``axl_popcount``: number of set bits, a balanced adder tree of ``log2 N``
  levels.

SECDED (``axl_secded_enc``, ``axl_secded_dec``)
-----------------------------------------------

Extended Hamming code over ``DataW`` data bits with ``axl_secded_check_w(DataW)`` check bits:
``R`` Hamming bits plus one overall parity bit (8 check bits for 64 data bits, 7 for the 32- to
57-bit tag entries). Data bit ``i`` takes Hamming position ``pos(i)``, the ``(i+1)``-th
position that is not a power of two; Hamming bit ``j`` (position ``2^j``) is the XOR of the data
bits whose position has bit ``j`` set; the parity bit makes the whole codeword's XOR zero.
``code = {parity, hamming[R-1:0], data}``, so the data field of a stored word is the data
itself.

The decoder recomputes the Hamming bits and the overall parity.
``syndrome_o = {parity error, recomputed Hamming bits XOR stored ones}``:

==========================================  =====  =====  ===============================
syndrome                                    ce_o   ue_o   data_o
==========================================  =====  =====  ===============================
zero                                        0      0      as stored
parity error, Hamming part names a          1      0      data bit at that position flipped
position                                                  (none if it names a check bit)
parity error, Hamming part above the last   0      1      as stored (three or more errors)
position in use
no parity error, Hamming part nonzero       0      1      as stored (two errors)
==========================================  =====  =====  ===============================

Both cells are combinational: each check bit is a balanced XOR tree over about ``DataW / 2``
inputs and the parity one over ``DataW + R`` (seven levels of two-input XOR for 64 bits); the
correction is a compare of the Hamming syndrome with each bit's constant position. The decoder
fits in a 2 ns stage; a stage that also reads the array before it should register the RAM output
first, as the bank pipeline does (S3 reads, S4 corrects).

RAM wrappers (``axl_ram_sp``, ``axl_ram_1r1w``)
-----------------------------------------------

Synchronous RAMs of ``Depth`` words of ``Width`` bits with one write enable per column of
``ColW`` bits (``Width`` a multiple of ``ColW`` and ``Depth`` at least 2, checked at
elaboration; ``Depth`` need not be a power of two, an assertion checks the addresses). Contents
are not reset and nothing initializes them; simulation starts them from random values
(``--x-initial unique``), so a unit that needs defined contents writes them itself. The
active-low ``rst_ni`` resets the wrappers' only control state: the read-valid flop of the
macro path, which tells whether the macro outputs carry this cycle's read or the hold register
must supply the word (the behavioral array has no control state and leaves ``rst_ni`` unused).

``axl_ram_sp``
  One port. ``en_i && we_i`` writes the columns selected by ``be_i``; ``en_i && !we_i`` reads.
  Read data appears at ``rdata_o`` the cycle after the read and is held until the next read.

Power inputs (both wrappers). ``PwrSegs`` (default 1) power segments of ``Depth / PwrSegs``
words each, by the upper address bits (``Depth`` a multiple of ``PwrSegs`` and the segment depth
a power of two, checked at elaboration), and per segment ``ret_i`` (retention) and ``pd_i``
(power-down), active high, with the default value 0 on the port: an instance that does not
connect them is always on. Retention keeps the contents; power-down loses them. The behavioural
model flags (assertion) any access to a segment whose ``ret_i`` or ``pd_i`` is high, and both
high at once; on the rising edge of a segment's ``pd_i`` (seen at a clock edge) it overwrites
every word of the segment with random data in simulation, so that reads after power-up return
unknown contents. In synthesis the behavioural array ignores the inputs (flops are not
switched). With ``AXL_ASAP7`` the macro choice is unchanged (least area), and each macro bank
gets the AND of the inputs of the segments whose words it holds (``mac_ret``, ``mac_pd``): a
macro enters retention or power-down only when every segment in it may. This is the hook for
a macro with retention and power-down pins; the fakeram macros of the platform have none, so
the pair is not connected to them. With macros of a way's depth or less (a custom macro, or a
deeper array than the shipped ones) each way is a domain of its own; with the shipped macros
a Gateway data column (4096 x 72 on two banks of ``fakeram7_2048x39``) holds eight ways per
macro bank, Controller's (256 x 72 on ``fakeram7_256x32``) all four ways in one, so the
retention of a way switches a macro only when all the ways it holds are in that state.
Limiting the choice to way-deep macros instead would cost, by the LEF areas, about 25% more
data array macro area on Gateway (48 ``fakeram7_256x32`` per column instead of 4
``fakeram7_2048x39``) and about six times on Controller (``fakeram7_64x256`` is the only macro
of 64 words), so it is not done.

``axl_ram_1r1w``
  One read port and one write port in the same clock. ``re_i`` reads ``raddr_i`` (data the next
  cycle, held until the next read); ``we_i`` writes the columns selected by ``wbe_i``. A read of
  the address written in the same cycle returns the old word (read before write); a unit that
  needs the new word forwards it itself.

Technology mapping
~~~~~~~~~~~~~~~~~~

Without ``AXL_ASAP7`` both wrappers are behavioral arrays, one per column, which Yosys keeps as
memories. With ``AXL_ASAP7`` defined (layout flow and netlist test):

* Arrays of 4,096 bits or fewer stay behavioral and are synthesized into flops (the flow's
  memory limit).
* Larger single-port arrays are tiled onto the ASAP7 ``fakeram7`` macros. The macros have no
  write mask, so each column is tiled on its own: ``ceil(ColW / macro width)`` slices side by
  side and ``ceil(Depth / macro depth)`` banks selected by the upper address bits. For each
  array the wrapper picks, at elaboration, the macro of least total area (LEF size) among
  ``fakeram7_256x256``, ``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_128x64`` and
  ``fakeram7_64x256``. A macro is enabled (``ce_in``) on a read of its bank, or on a write of
  its bank whose column enable is set.
* Larger one-read one-write arrays are tiled onto the ``fakeregfile`` macros
  (``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``, least area again). These
  have a bit write mask (``wmask_in``), which the wrapper drives from the column enables, so the
  whole word is cut into slices of the macro width regardless of columns. Both macro clocks are
  ``clk_i``.
* Unused macro bits (the last slice's padding) are written with zero and not read.
* The macro outputs are only defined the cycle after a read (the platform's models drive them
  undefined otherwise), so the wrappers keep a hold register behind the macros and select the
  macro output only in the cycle after a read: read data stays valid until the next read, as in
  the behavioral model. The select register and the bank-select register of the read are the
  only logic after the macro output (one 2:1 multiplexer level, plus the bank multiplexer).

The resulting mapping for the arrays of the architecture (data array column: one line per
word, 72 bits; tag array: all ways of a set with their check bits; reorder buffer: a line per
slot, written a half at a time):

=========================  ===============  ================================  ========
array                      shape            macros                            count
=========================  ===============  ================================  ========
data column, Gateway       4096 x 72        fakeram7_2048x39, 2 x 2           4
data column, midpoint      1024 x 72        fakeram7_256x32, 3 x 4            12
data column, Controller    256 x 72         fakeram7_256x32, 3 x 1            3
tag array, Gateway         256 x 624 (39)   fakeregfile_128x64, 10 x 2        20
tag array, midpoint        128 x 328 (41)   fakeregfile_128x64, 6 x 1         6
tag array, Controller      64 x 172 (43)    fakeregfile_64x64, 3 x 1          3
reorder buffer             32 x 512 (256)   fakeregfile_32x46, 12 x 1         12
=========================  ===============  ================================  ========

(shape: depth x width, column width in brackets; macros: slices x banks per column.) The
data-array rows are per column; the bank has eight.

Behavioral models of these eight macros, named as the macros and with the pins of the
platform's Liberty files, are in ``rtl/common/asap7`` for simulation of the mapped wrappers and
of the netlist. They write with ``we_in``/``wen_in`` (the register files under ``wmask_in``),
read into a registered output that is undefined in cycles without a read, and start with random
contents (from an ``initial`` block outside Verilator; Verilator randomizes them itself).

Clocks, resets and crossings
----------------------------

``axl_clk_gate``
  Clock gate: a latch, transparent while ``clk_i`` is low, holds ``en_i || test_en_i``, and
  ``clk_o = clk_i && latch``. An enable changed in cycle ``n`` takes effect at the rising edge
  that ends cycle ``n``; ``test_en_i`` opens the gate. With ``AXL_ASAP7`` the cell is the ASAP7
  integrated clock gate ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA`` = ``en_i``, ``SE`` =
  ``test_en_i``, ``GCLK``); its simulation model is the platform's standard-cell model. The
  behavioral latch is the design's only intended latch.

``axl_sync`` (``Stages`` at least 2, ``ResetVal``)
  ``Stages`` flops in series, asynchronously reset to ``ResetVal``. Output follows the input
  after ``Stages`` to ``Stages + 1`` edges. The input must come from a register of its own
  domain; a multi-bit value never crosses through parallel synchronizers (use
  ``axl_cdc_hs``).

``axl_reset_sync``
  Asynchronous assertion, synchronous release: an ``axl_sync`` of two stages with input one and
  reset value zero, reset by ``rst_ni``; ``rst_no`` falls with ``rst_ni`` without a clock and
  rises on the second ``clk_i`` edge after ``rst_ni`` rises. With ``test_en_i`` high ``rst_no``
  is ``rst_ni``.

``axl_cdc_hs`` (``Width``)
  Word transfer between two asynchronous domains by a four-phase request/acknowledge
  handshake. Source: ``src_ready_o`` is high when the source half is out of reset and idle
  (request low and acknowledge seen low); on ``src_valid_i && src_ready_o`` the word is captured
  in a source register and the request rises. The request crosses through an ``axl_sync``; the
  destination presents the held word on ``dst_valid_o``/``dst_data_o`` until ``dst_ready_i``,
  then raises the acknowledge, which crosses back through an ``axl_sync``; the source drops the
  request, the destination drops the acknowledge when it sees the request low, and the source
  is idle again when it sees the acknowledge low. The data register does not change from
  capture until the acknowledge returns, and the destination samples it only after the request
  has passed two of its flops, so the data path needs no synchronizer; its timing constraint is
  a maximum delay of one destination clock period (a set_max_delay, not a false path;
  Integration chapter, section "Constraints"). The word reaches the destination two to three
  destination edges after its capture; the next word can be accepted after the four phases,
  about three edges of each clock for each direction twice (about 70 ns between a 100 MHz and a
  500 MHz clock).

  Resets: ``src_rst_ni`` and ``dst_rst_ni`` may be asserted at any time, each alone, and are
  released on an edge of their own clock (a reset synchronizer's output). The cell brings each
  into the other domain through an ``axl_reset_sync`` (instances ``u_rst_src`` in the source
  domain and ``u_rst_dst`` in the destination domain, bypassed with ``test_en_i`` high), so
  either reset clears both halves at once (request, acknowledge and both synchronizers) and
  each half leaves reset on its own clock: the destination half two destination edges after a
  source reset is released, the source half two source edges after a destination reset is
  released. ``src_ready_o`` stays low until the first source edge out of reset, so no word is
  taken while the source half is in reset. A word taken and not yet delivered when a reset
  comes is dropped; no word is presented after a reset that was not taken after it; every word
  taken after it is delivered once. ``src_rst_no`` and ``dst_rst_no`` are the halves' resets,
  for the logic beside each half whose state belongs to the words in flight (in the register
  block, Register block chapter). Assertions: source register stable while the request is
  high, destination valid and data held until taken, one word in flight.

Verification
------------

Unit testbenches in ``dv/unit/common`` (one top module each; files in ``files.f``, the macro
models in ``files_asap7.f``; each is also run with ``AXL_ASAP7`` defined, which maps the larger
arrays of ``tb_axl_fifo`` and ``tb_axl_ram`` onto the macro models):

``tb_axl_fifo``
  ``axl_fifo`` at depths 1, 2, 3, 8 and 16 with a struct payload and ``axl_fifo_ram`` at depths
  4 and 64 (72 bits, onto ``fakeregfile_32x46`` with ``AXL_ASAP7``): 20,000 cycles of random
  legal pushes and pops, in phases biased towards full and towards empty and (for
  ``axl_fifo_ram``) a phase of push and pop every cycle; every cycle compares empty, full, count
  and head with a queue model; each instance must have been full and empty at least ten times.

``tb_axl_wrr_arb``
  ``N`` = 4. Random requests, QoS, weights, aging limits and advances for 20,000 cycles, checked
  every cycle against the test's own wait counters: grant one-hot, only to a requester, index
  consistent, the aged requester that has waited longest (ties: lowest index) when one has
  waited past the limit, else a requester of the highest QoS; requesters are also masked at
  random (``pend_i`` without ``req_i``: their waits go on, they do not win), ``old_o`` is
  compared with every wait past the limit, and aged masked requesters must occur at least 50
  times. Then three weight sets (including
  weight 0) with all requesting: shares over 10,000 grants within one percentage point of
  ``weight / sum``, every run exactly the weight,
  the pointer moving to the next requester. Then QoS starvation without aging (the low-QoS
  requesters never win in 200 cycles) and aging promotion with a limit of 10 (each low-QoS grant
  after exactly 11 cycles of waiting). Then limits 0, 1, 2 and 4 with all four requesting at QoS
  15, 14, 13 and 0, 2,000 cycles each with every grant taken (no wait above the limit plus
  ``N``) and with grants taken at random (no aged request passed by more than ``N - 1`` taken
  grants); every requester granted.

``tb_axl_secded``
  ``DataW`` 64, 32 and 36. For all-zero, all-one and 104 random words: the code's data field is
  the word; the clean code decodes with zero syndrome, no ``ce``, no ``ue``; every single-bit
  flip of the codeword, data and check bits, is corrected with ``ce``. For the all-zero, all-one
  and four random words every double flip gives ``ue`` and not ``ce``. Random triple flips,
  with positions computed by the test from the code definition, give ``ue`` when the syndrome
  names no position.

``tb_axl_cdc_hs``
  Two instances at once: 2.0 ns source to 10.3 ns destination and the reverse, 600 words taken
  each, with random source gaps and random destination ready. Besides the reset at the start,
  each instance gets a reset of its source side alone or of its destination side alone every
  150 to 600 ns, 0.5 to 30 ns long, asserted between clock edges and released through an
  ``axl_reset_sync`` of that side's clock; at least 10 of each side must come during a
  handshake (a run has about 100 resets an instance). The model, from the cell's
  specification: a queue of the words taken and not yet delivered, emptied at each reset; every
  delivered word is the head of the queue (once, in order, unchanged; none that was not taken
  since the last reset), every word taken is delivered or dropped by a reset, ``src_ready_o``
  and ``dst_valid_o`` are low while either reset is low, valid and data hold while not ready
  between resets, nothing arrives afterwards.

``tb_axl_ram``
  ``axl_ram_sp`` at 4096 x 72, 256 x 72, 64 x 128 (columns of 32), 512 x 256 (columns of 64)
  and 16 x 8, ``axl_ram_1r1w`` at 256 x 624 (39), 32 x 512 (256), 64 x 172 (43) and 16 x 64
  (16): every word written, then 6,000 random reads and column-masked writes against an array
  model; read data checked the cycle after each read and in every later cycle until the next
  read; for the 1R1W RAM one access in eight reads the word written in the same cycle and must
  see the old word.

``tb_axl_ram_pwr``
  The power inputs: ``axl_ram_sp`` 256 x 72 and ``axl_ram_1r1w`` 128 x 64, four segments each.
  Every word written; then each segment in turn held in retention while random reads and
  writes of the other segments run against an array model, and read back unchanged; held in
  power-down likewise, and read back with at least 90% of its words changed (not checked with
  ``AXL_ASAP7``: the macro models have no power pins and keep their words); written again and
  the whole array compared. A copy of the wrapper without the power-down corruption fails it.

``tb_axl_cfg_legal``
  The configuration legality function of the package (``axl_cfg_legal``): the three presets
  legal; the smallest way of 4 KiB at the limit (Partition control chapter, Way partitioning:
  16 KiB with 4 ways and 64 KiB with 16 ways legal, 16 KiB with 8 or 16 ways and 32 KiB with 16
  ways not); three banks, 32 ways, 8 KiB and 2 MiB not. Verdicts typed from the specification.

``tb_axl_rr_arb``
  ``N`` = 5. 20,000 cycles of random requests (sparse, dense, and held until granted) and random
  advances; every cycle the grant is compared with the test's round-robin model (first
  requester after the last taken grant), index and valid checked, and no requester may see
  ``N`` grants of others while it waits; every requester must be granted at least 100 times.

``tb_axl_credit_cnt``
  ``Max`` 1, 3 and 6. Random sends while a credit is available and returns of credits by a
  receiver model (phases towards a full and towards an empty receiver, take and give in one
  cycle): every cycle the count equals ``Max`` minus the receiver's entries, ``avail_o`` is
  the count above zero; each counter reaches zero and ``Max`` at least ten times.

``tb_axl_skid``
  16-bit words, 20,000 cycles of random input valid and output ready (fast consumer, slow
  consumer, both every cycle): each output word is the oldest word of a queue model, a stalled
  output holds, ``in_ready_o`` is high while fewer than two words are held, every word comes
  out, and a run of at least 500 cycles at full rate occurs.

``tb_axl_wrr_arb_age``
  ``N`` = 3, aging limits 255, 0 and 200. Two requesters of different QoS wait 1,500 cycles with
  no grant taken, past the nine-bit range of the age counters: the higher QoS wins until both are
  aged, then the lower index in every later cycle (a counter that wrapped would hand the grant
  back); after one taken grant the other requester, aged and waiting longer, wins in each of the
  next 1,500 cycles, also once the first one's counter has saturated again. Every cycle is
  compared with the test's own wait counts.

``tb_axl_enc``
  ``axl_onehot_enc``, ``axl_prio_enc`` and ``axl_popcount`` at ``N`` = 1, 5 and 16 (the
  population count also at 33): every value of the narrow instances, every one-hot position,
  then 20,000 random values, sparse and dense, against the test's own loops (index of the set
  bit, lowest set index and ``valid_o``, number of set bits); the one-hot encoder gets one-hot or
  zero inputs only.

``tb_axl_sync``
  ``axl_sync`` with two and three stages and reset values 0 and 1, its input a level of a
  3.7 ns clock toggling at random: every destination edge the output is the input as sampled
  ``Stages`` edges before, and a reset between edges gives the reset value at once.
  ``axl_reset_sync``: ten resets of random phase and length; ``rst_no`` falls with ``rst_ni``
  without a clock, is still low at the first edge after ``rst_ni`` rises and high at the second;
  with ``test_en_i`` high it follows ``rst_ni`` directly.

Each of these testbenches runs with the cells' concurrent assertions on (below), as do the unit
and top-level tests of every unit that uses the cells. ``axl_clk_gate`` has no testbench of its
own: each bank gates its pipeline clock through it (Way power gating chapter), so every
top-level and bank test runs through it.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses of ``dv/formal`` (one task each in
``dv/formal/axl_common.sby``, solver Yices through ``yosys-smtbmc``). Each harness instantiates
one cell with small parameters, leaves every input free except for the cell's handshake rules
where the specification states them, starts in reset, and states the properties below as
immediate assertions (Yosys takes immediate or single-expression assertions only). Data
ordering is shown with sequence numbers as data: the cells never look at the data they carry,
so numbering the words is enough to show that any data arrives once and in order. Each proof
is by k-induction (mode ``prove``): the base case covers every trace of the stated depth from
reset, the induction step every trace of that depth that satisfies all assertions. To make
the properties inductive, the harnesses also assert invariants over the cells' registers
(named in each harness); they are proved with the properties. A failure, an undecided
induction, a time-out or a missing solver fails the target. Measured (``make formal``): all
eight proved, in 7 s on a lightly loaded machine and 58 s within a CI run on the shared
machine.

================== ======================= ===== ==================================================
harness            configuration           depth properties proved
================== ======================= ===== ==================================================
``axl_rr_arb``     ``N`` = 4               4     grant one-hot, only to a requester, present with
                                                 any request, index of the grant; no starvation:
                                                 fewer than ``N`` taken grants of others while a
                                                 request waits
``axl_wrr_arb``    ``N`` = 3, weights      6     grant one-hot, only to a requester, present,
                   fixed after reset,            index; waits count masked cycles, ``old_o`` is
                   masked waits free             the wait past the limit; of the competing
                                                 requesters that waited more than the aging
                                                 limit the one whose wait began first
                                                 wins (same cycle: lowest index); else one of
                                                 the highest QoS; the last round-robin winner keeps
                                                 the grant while under its weight, wins again
                                                 beside a competitor only under its weight, else
                                                 the next competing requester above it wins
``axl_wrr_arb``    as above, every grant   6     no request waits more than the aging limit plus
(live)             taken, any fixed limit,       ``N`` cycles (the starvation bound that aging
                   no masked waits               gives)
``axl_fifo``       ``Depth`` = 3, 4-bit    4     count within 0 to ``Depth``, full and empty from
                   words, illegal                the count (no overflow, no underflow), count =
                   operations allowed            accepted pushes - accepted pops, the head is the
                                                 oldest word not popped (order, no loss, no
                                                 duplicate)
``axl_fifo_ram``   ``Depth`` = 4, 4-bit    6     as ``axl_fifo``, through the RAM ring, the read
                   words, flop RAM               in flight and the output stage
``axl_credit_cnt`` ``Max`` = 5, take       4     count never above ``Max`` and never wrapped below
                   only with a credit,           zero, ``avail_o`` = count above zero, each take
                   give only for one             and give moves the count by one, count = ``Max``
                   outstanding                   minus (takes minus gives)
``axl_skid``       4-bit words             4     each output word is the next in order (no loss,
                                                 no duplicate), at most two words held, stalled
                                                 output held, ``in_ready_o`` high while fewer
                                                 than two are held
``axl_cdc_hs``     4-bit words, two free   12    either reset holds both halves in reset and no
                   clocks (multiclock),          word is taken in reset; each destination word is
                   two free resets, each         the next taken since the last reset of either
                   asserted and released         domain (none presented that was not taken after
                   at any time                   it, no loss, no duplicate), at most one word in
                                                 flight, the source ready again only once its word
                                                 was taken (one acknowledge a word); a word taken
                                                 is presented by the second destination edge out
                                                 of reset, and once taken the source is ready
                                                 again within 3 source, 3 destination and 2
                                                 source edges (each phase of the handshake counted
                                                 in edges of the clock that ends it); source word
                                                 stable from capture to acknowledge, destination
                                                 valid and data held until taken
================== ======================= ===== ==================================================

The same properties are concurrent assertions in the cells, through the assertion macros, and
run in Verilator in every simulation that contains the cell: ``a_gnt_onehot``,
``a_gnt_to_req``, ``a_gnt_if_req``, ``a_gnt_idx``, ``a_no_starve`` (``axl_rr_arb``, with a
wait counter of the assertion's own); ``a_aged_first``, ``a_qos_top``, ``a_keep_last``,
``a_run_weight``, ``a_req_pend``, ``a_old`` (``axl_wrr_arb``, with wait and run counters of
the assertions' own);
``a_no_push_full``, ``a_no_pop_empty``, ``a_count_range``, ``a_flags``, ``a_count_push``,
``a_count_pop``, ``a_count_keep``, ``a_head_held``, ``a_head_first`` (both FIFOs);
``a_no_take_empty``, ``a_no_give_full``, ``a_count_range``, ``a_avail``, ``a_count_take``,
``a_count_give``, ``a_count_keep`` (``axl_credit_cnt``); ``a_out_stable``, ``a_skid_behind``,
``a_in_to_out``, ``a_skid_next``, ``a_held``, ``a_ready_room`` (``axl_skid``);
``a_src_data_stable``, ``a_dst_hold``, ``a_src_one``, ``a_dst_once``, ``a_src_hold``
(``axl_cdc_hs``). The assertion-only counters sit under ``ifndef SYNTHESIS``. The live bound of
the weighted arbiter is proved only in the harness (it needs every grant taken, which the
crossbar does not guarantee); in simulation the unit testbench measures the aging promotion.

The harnesses' own properties run in simulation too. Each harness of ``dv/formal`` states its
properties twice: as immediate assertions under ``FORMAL`` (the form SymbiYosys takes), and
otherwise as concurrent assertions through the assertion macros (``AXL_ASSERT``), with the same
expressions, the same invariants over the cell's registers and the same bookkeeping (sequence
numbers, wait counters). The unit testbench ``tb_axl_formal`` (``dv/unit/formal``, run by
``make test`` at its one point) instantiates every harness, built without ``FORMAL``: the
round-robin arbiter, the weighted arbiter with and without ``Live``, both FIFOs, the credit
counter,
the skid buffer, and the handshake crossing twice (destination clock slower and faster than the
source's). It drives them with random stimulus that keeps each harness's assumptions (grants
all taken with ``Live``, weights and the limit changed only in reset, credits taken only while
available and given back only when outstanding, pushes only while not full and pops only while
not empty), in phases biased towards full and towards empty, with a reset under traffic every
5,000 cycles, for 40,000 cycles; each crossing also gets resets of its source side alone and
of its destination side alone, one every 150 to 1,500 ns, asserted at any time and released
just after an edge of that side's clock. A failed concurrent assertion stops the simulator
without a ``TEST PASSED`` line; the run also fails unless each of its corners (full, empty,
aged grants, stalls, transfers, a reset of each side of a crossing alone during a handshake)
was reached at least 20 times, so that no property passes vacuously. The cells' own concurrent
assertions (the names above) run in the same simulation.
