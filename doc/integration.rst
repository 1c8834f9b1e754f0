Integration
===========

This chapter tells a SoC integrator how to instantiate ``axl_l2c``. The port list is in the
Interfaces chapter, section "Top level".

Instantiation
-------------

.. code-block:: systemverilog

   axl_l2c #(
     .Preset("gateway")               // "gateway", "controller" or "midpoint"
   ) u_l2c (
     .clk_i      (core_clk),
     .rst_ni     (core_rst_n),
     .test_en_i  (scan_mode),
     .s_axi_awvalid_i (l2_awvalid),   // [NP-1:0], one element per requester port
     // ... every s_axi_*, m_axi_* and APB port, connected by name ...
     .pclk_i     (apb_clk),
     .presetn_i  (apb_rst_n),
     // ...
     .irq_err_o  (l2_irq_err),
     .irq_maint_o(l2_irq_maint)
   );

The AXI ports are packed arrays with one element per port, index 0 first: ``s_axi_*`` over
``NP = Cfg.num_ports`` requester ports of ``DW = Cfg.port_data_w`` bits, ``m_axi_*`` over
``NM = Cfg.num_mports`` manager ports of ``MW = Cfg.mem_data_w`` bits.

Parameters
----------

``Preset`` (string) selects a shipped configuration; ``Cfg`` (``axl_cfg_t`` from ``axl_pkg``)
defaults to ``axl_preset(Preset)`` and may be overridden with another legal record. Elaboration
stops on an unknown preset name or an illegal record (the checks are listed in the Architecture
chapter, section "Configurations"). The shipped presets are ``gateway`` (1 MiB, four ports,
two manager ports), ``controller`` (16 KiB, two 64-bit ports, one manager port) and
``midpoint`` (128 KiB, three ports, one manager port).

Clocks
------

* ``clk_i``: core clock, 500 MHz target on ASAP7. All AXI ports and the interrupts are
  synchronous to it.
* ``pclk_i``: APB clock, 100 MHz target, asynchronous to ``clk_i``. Only the APB port is
  synchronous to it.

Resets
------

``rst_ni`` (core) and ``presetn_i`` (APB) are active low and may be asserted asynchronously;
each is released inside the block through a reset synchronizer of its own domain, so they may
also be released asynchronously. Assert both together for a full reset. Either may also be
asserted alone, at any time, also during an APB transfer: the register block's clock-domain
crossing brings each reset into the other domain (Register block chapter), so a reset of
either domain clears both halves of the crossing and no answer of a transfer from before the
reset is given to a later one.

* A core reset alone returns every register to its reset value. An APB transfer whose request
  had been sent into the crossing and whose answer had not yet been taken completes in its
  access phase with ``PSLVERR`` and ``PRDATA`` 0, without waiting for the core reset's release;
  a write in it leaves its register at the reset value whether or not the core side had
  performed it. A transfer that starts while the core domain is in reset waits, with
  ``PREADY`` low, until the core reset has been released and has crossed into the APB domain
  (a few cycles of each clock), and is then performed.
* An APB reset alone ends the transfer in flight (the APB requester is reset with it); a write
  in it is performed if the core side took its request before the reset reached the core
  domain, else not, and its answer is dropped. The registers keep their values, and the next
  transfer after the release is answered with its own register's data.

After the core reset releases, each bank initializes its tags (one set per cycle: 256 cycles on
Gateway); AR and AW are not accepted until then. With ``test_en_i`` high the reset
synchronizers (those of the register block's crossing too) are bypassed and the resets act
directly; keep ``test_en_i`` low in functional mode.

Keep PSEL low until the second rising edge of ``pclk_i`` after ``presetn_i`` rises.

Fuse interface
--------------

``fuse_valid_i`` (1 bit) and ``fuse_bank_dis_i`` (one bit per physical bank, bit ``p`` = 1:
physical bank ``p`` is defective; five bits on Gateway, three on Midpoint) come from the SoC's
fuse controller (Bank sparing chapter). The block samples them once after each core reset; the
contract toward the fuse controller:

* They may be asynchronous to ``clk_i`` (each bit passes a two-flop synchronizer). Drive them
  from flops or from the fuse array's static outputs, glitch free.
* Both must be stable from before the rising edge of ``rst_ni`` until at least 16 rising edges
  of ``clk_i`` after it. The block samples them in the sixth or seventh core cycle after that
  edge (reset synchronizer 2, fuse synchronizer 2, sample counter), so a fuse controller that
  loads the fuses before it releases the cache's reset, and holds them, meets the contract.
* ``fuse_valid_i`` = 0 at the sample means "not programmed": no bank is disabled, the spare is
  idle. With ``fuse_valid_i`` = 1 the mask is taken as is.
* Changes after the sampling window have no effect until the next core reset, which samples
  again. ``presetn_i`` does not sample.
* The banks leave reset two cycles after the sample and then run their tag walk; AR and AW are
  back-pressured until every bank in use has finished it (Resets, above). With every physical
  bank disabled the cache never accepts a request and SPARE_STATUS.NO_BANK reads 1.
* Software reads the outcome in the bank sparing registers (0x500 to 0x50C: map, spare in use,
  degraded operation, capacity in use) and must size the scratchpad aperture to SPARE_CAPACITY.
* Manager ports (two on Gateway): at full capacity, with or without a spare in use, each line
  uses the manager port of its logical bank as without sparing. In degraded operation the banks
  in use are spread over both ports (Bank sparing chapter, Memory-side manager assignment), so a
  line may use the other port than at full capacity: both manager ports must reach the same
  memory, as they do when the memory controller serves both from one address space. Within one
  reset a line always uses the same port.

On Controller (no spare) the fuse ports are one bit wide each and ignored: tie them to 0. In test
mode (``test_en_i`` high) every bank's clock gate is open and every bank's reset is the core
reset, so scan reaches the idle banks too; the map is still taken from the sample.

Interrupts
----------

``irq_err_o`` (errors logged: ECC, downstream errors) and ``irq_maint_o`` (maintenance command
or scratchpad resize completed, list end, every way at its requested power state) are
active-high levels from core-domain flops. Each is set by a
status bit, masked by its enable register and cleared by writing one to the status bit over
APB. Synchronize them if the interrupt controller runs on another clock.

Power interface
---------------

Per way ``w`` (``NW = Cfg.num_ways`` bits per port), two four-phase request and acknowledge
pairs connect the cache to the SoC power controller (Way power gating chapter):

=================== ===== ========================================================================
port                dir   meaning
=================== ===== ========================================================================
``pwr_ret_req_o``   out   way ``w``'s data RAMs, in every bank, may enter retention
``pwr_ret_ack_i``   in    the way's data RAMs are in retention (contents kept)
``pwr_off_req_o``   out   way ``w``'s data RAMs, in every bank, may be powered off
``pwr_off_ack_i``   in    the way's data RAMs are off (contents lost)
=================== ===== ========================================================================

Timing contract, per pair (``req``, ``ack``):

1. ``req`` comes from a core-domain flop. It rises only while ``ack`` is seen low and the
   other pair of the way is idle (its ``req`` and ``ack`` low): at most one pair of a way is
   away from idle.
2. Before ``req`` rises the cache has stopped every access to the way's data RAMs and will
   start none until the handshake has returned to idle. The same request flops drive the RAMs'
   retention (``pwr_ret_req_o``) and power-down (``pwr_off_req_o``) inputs (Common cells
   chapter, RAM wrappers), so a macro with such pins gets them from the cache.
3. The SoC raises ``ack`` only after it has seen ``req`` high and the way's RAMs are in the
   requested state (retention reached, or switched off with isolation applied), and holds it high
   while ``req`` is high.
4. ``req`` stays high until the cache has seen ``ack`` high, and for as long as the way stays in
   that state; then it falls (the way is to be powered again).
5. The SoC lowers ``ack`` only after it has seen ``req`` low and the way's RAMs are powered and
   usable again (retention left, or powered on with isolation removed; an OFF way's contents are
   unknown). The cache accesses the RAMs again only after it has seen ``ack`` low.
6. ``req`` stays low until the cache has seen ``ack`` low.

``pwr_ret_ack_i`` and ``pwr_off_ack_i`` go through two-flop synchronizers of the common cells, so
the SoC controller may run on another clock; the cache sees an ``ack`` edge two to three core
cycles after it. There is no time-out: the delays are the SoC's, and an ``ack`` that never comes
holds the way's sequence (software sees WAY_BUSY). After reset every ``req`` is low and every
way is ON: the SoC must present every ``ack`` low by the end of the reset (a way whose ``ack``
is high after reset violates rule 3, and an assertion flags it). A SoC without way power control
loops each ``req`` back to its ``ack`` (the testbench's default); the sequences then take a few
cycles each and the RAMs are never switched.

In a SoC flow, the power domains are the data RAMs of each way in every bank: the data array
is addressed ``{way, set}`` inside, so each way is a contiguous segment of every word column,
and the wrappers' retention and power-down inputs, per way, are the hook for the macros' pins (a
macro that holds several ways gets the AND of their inputs; the platform's fakeram macros have
no such pins, so they are left unconnected there; Common cells chapter, RAM wrappers). The tag
arrays and all logic stay in the cache's always-on domain. Idle clock gating needs nothing
from the integrator: the gates are inside the banks, opened by ``test_en_i``.

Manager-port ID scheme
----------------------

Manager port ``m`` serves banks ``m x BanksPerMport`` to ``(m + 1) x BanksPerMport - 1``
(``BanksPerMport = banks / manager ports``). Its 6-bit AXI ID is ``{bank within the port [1:0],
MSHR or eviction buffer index [3:0]}``; no two outstanding transactions share an ID, so the
memory controller may return R and B in any order across IDs. Refills are WRAP bursts starting
at the critical beat (INCR when that is beat 0) and write-backs INCR bursts, both of one line
(``AxLEN`` = beats a line minus one, ``AxSIZE`` = log2(MW/8)); ``AxCACHE`` = 4'b0011, ``AxPROT``
= 0, ``AxLOCK`` = 0, ``AxQOS`` = 0, ``AxUSER`` = partition ID, ``WUSER`` = poison bit of the beat.
``AWUSER`` is the partition of what caused the write-back (see Requester-port user bits).
The memory controller must accept ``AxUSER`` and ``WUSER`` or leave them unconnected, and must
return SLVERR for reads of data written with ``WUSER`` set if poison is to be kept in memory.

Requester-port user bits
------------------------

``AxUSER`` = {prefetch hint [1:0], partition ID [2:0]}. Hint 0 is the default, 1 means no
prefetch, 2 marks a stream, 3 acts as 0. Partition IDs at or above the configured count use
partition 0.

On the manager ports a write-back carries in ``AWUSER`` the partition of the request or
maintenance operation that caused it, not the partition the line was written with: the eviction
of a victim by a miss carries the missing request's partition; a clean by maintenance carries
the command's partition (MAINT_CMD.PART, as written, for every scope); an L1 write-back that
misses without allocating carries its request's partition. A memory controller that accounts
bandwidth per partition therefore charges a write-back to the partition whose access or command
made it.

File list
---------

``rtl/axl_l2c.f`` lists every design source in compilation order, with ``+incdir+rtl/common``
for the assertion macros; give it with ``-f``. Sources are plain SystemVerilog with no vendor
primitive. Defines:

* ``SYNTHESIS``: removes the concurrent assertions (set it for synthesis).
* ``AXL_ASAP7``: maps RAM wrappers above 4,096 bits onto the ASAP7 fakeram and fakeregfile
  macros; their behavioral models for simulation are in ``rtl/common/asap7`` and are not in the
  file list.

Constraints
-----------

``syn/axl_l2c.sdc`` holds the timing constraints:

* ``clk_i`` at 2.0 ns (500 MHz) and ``pclk_i`` at 10 ns (100 MHz).
* Maximum input and output delays (setup) on every port, 30% of the period of the port's
  domain (600 ps on the AXI ports, the core reset, ``test_en_i``, the interrupts, the way power
  handshakes and the fuse inputs; 3 ns on the APB port and ``presetn_i``). The budget gives the
  block on the other side of the port (interconnect, DRAM controller, APB bridge) 30% of the
  cycle for its clock-to-output and wire before an input, or its wire, logic and setup after an
  output, and leaves the cache 70% (1.4 ns at 500 MHz) for its logic between the port and its
  first or last register. An integrator whose interconnect has a different split changes the
  two figures at the top of the file. The file counts the ports it has given a delay and stops
  the timing run if any port other than the two clocks has none (a port added to the top level
  without a constraint).
* Minimum input and output delays (hold) of 0 on the same ports (``-min``; without them the
  timer takes the maximum delay for the hold check too, so an input could not change earlier
  than 600 ps after its clock edge and no path from or to a port could fail hold). An input's
  change may arrive at the clock edge: 0 is the earliest a neighbour launching from a flop can
  deliver it, whatever its clock-to-output, so the cache meets the hold of its first registers
  with no figure of the neighbour assumed. An output asks the same of the other side: it must
  not change before the clock edge, and the receiving block meets the hold of its own first
  register, by the same rule. Between two blocks that follow the rule every boundary path is
  hold-checked once, on the receiving side, in full.
* A driving cell on every input but the two clocks, the library's x2 buffer
  (``BUFx2_ASAP7_75t_R``, the input driver the platform's synthesis settings assume), so that
  an input's slew and the delay of its first gate are those of a real driver; a load of 4 fF
  on every output (four inputs of that buffer, 0.51 fF each, and about 12 um of signal wire at
  the platform's 0.17 fF/um). An integrator with a longer or heavier boundary changes the
  figures at the top of the file.
* ``test_en_i`` held low by case analysis (functional mode).
* The two clocks in asynchronous clock groups, declared with ``-allow_paths`` so that the
  exceptions below stay in force (without it the clock groups would override them), and:

  - false paths to the first flop of each synchronizer (register ``sync_q[0]`` of ``axl_sync``),
    which samples the other domain by design;
  - false paths to the asynchronous reset pins of the reset synchronizers of the register
    block's crossings (``u_rst_src`` and ``u_rst_dst`` of ``axl_cdc_hs``), which take the other
    domain's reset: its assertion is asynchronous by design and its release is resolved by the
    synchronizer's second stage (recovery and removal are timed after placement only);
  - a maximum delay on the data paths of the register block's two handshake crossings (register
    ``data_q`` of ``axl_cdc_hs``, which the synthesized netlist names after the net it drives,
    ``dst_data_o``, into the other domain): one destination period, 2.0 ns for
    the APB request into the core domain and 10 ns for the response into the APB domain. The
    word is held from before ``req`` is seen until ``ack`` returns, and the destination uses it
    no earlier than two destination edges after ``req`` reaches the first synchronizer stage,
    so one destination period bounds the skew with margin.

  Any other path between the domains stays timed as a synchronous path and appears in the
  timing report as a crossing outside the common cells; the ``make synth`` summary counts them
  and gives the worst slack of the crossing paths (the timer reports the maximum-delay paths in
  the path group of their endpoint's clock).

Synthesis and timing (make synth)
---------------------------------

``make synth`` runs the stock OpenROAD flow's synthesis step (Yosys with the slang front end,
``syn/config.mk``) on the Gateway preset (``SYN_PRESET`` selects another) with ``SYNTHESIS``
and ``AXL_ASAP7`` defined, so that the RAM wrappers above 4,096 bits map onto the ASAP7 fakeram
and fakeregfile macros, which the flow takes from the platform's LEF and Liberty files. It
then times the netlist with ``syn/axl_l2c.sdc`` (``syn/sta.tcl``, run by OpenROAD, whose timer
is OpenSTA), setup at the slow corner and hold at the slow and the fast corner, and prints,
through ``syn/synth_report.py``, the worst setup slack of each path group, the number of
violating endpoints, the 20 worst paths with their start and end points, the paths between the
clock domains, the worst hold slack, hold-violating endpoints and worst hold path of each
corner, and the cell and macro counts. The hold figures are before any hold repair (the layout
flow inserts hold buffers after its clock tree), with ideal clocks: they show the paths from a
port straight into a register that layout must delay. It fails when the flow or the timing run
fails or a report section is missing or cannot be parsed; timing violations are printed, not
turned into a failure. The work folder is
``build/synth/<preset>`` (``sta_paths.txt`` there has the full worst paths). ``make synth
SYN_TOP=<unit>`` synthesizes one unit on its own instead (for example ``axl_req_xbar``), with
the configuration of ``SYN_PRESET`` (Gateway by default; the unit's ``Cfg`` parameter is set to
the package constant of the preset, its index parameters stay 0) and ``syn/axl_unit.sdc``,
which gives the unit's ports the same 30% boundary budget on the core clock, the same minimum
delays of 0, driving cell and load (a path between two units is hold-checked in full at the
receiving unit's input), and holds a unit's ``test_en_i`` (the register block's) low by case
analysis, as the top level's constraints do. ``make
synth-timing`` (with the same variables) repeats only the timing run on the last netlist.

Before timing, the netlist gets the two steps the flow itself applies before placement: the
technology mapper's buffers are removed (it builds chains of buffers of ten loads each on nets
of many loads, and leaves nets into macro pins unbuffered, so that those nets rather than the
logic would set the slack), and slew, capacitance and fanout are repaired by buffering
(``remove_buffers``, ``repair_design -pre_placement``). No gate is resized for timing.

Before placement the clocks are ideal, the nets have no wire load and the reset nets are not
buffered, so only data pins are timed: recovery and removal checks of the asynchronous reset
pins are left to layout. The synthesis settings keep the flow's limit of 4,096 bits on
inferred flop arrays (``SYNTH_MEMORY_MAX_BITS``): every larger array is behind the RAM
wrappers. ``make synth`` is not part of CI (``make lint elab test``).

The bank synthesized on its own (``SYN_TOP=axl_bank``) keeps its submodules as modules of the
netlist (``SYNTH_KEEP_MODULES`` in ``syn/config.mk``, set to the slang front end's names of the
elaborated submodules, ``<module>$axl_bank.<instance path>``): the front end and its parts (S0
with the input queue, the replay queue, the landing buffer, the maintenance source, S1 and S2
with the tag check, the hazards, the maintenance check and the exclusive table), the arrays, the
miss handling (S3, the MSHR file, the eviction buffer) and the back end (S4 with the
correction and merge, the write merge buffer, the atomic unit and the response queues, and the
status). ``syn/synth_report.py`` then prints each submodule's cells (with its submodules and its
own), flops and macros. A kept boundary stops constant propagation and logic sharing across it,
so the total is an upper bound of the flattened netlist's; ``AXL_BANK_KEEP=`` (empty, in the
environment of ``make synth``) synthesizes the bank flat.

Synthesis results
-----------------

What was run: ``make synth SYN_TOP=<unit> SYN_CORES=2`` for each unit of Gateway, one at a time
(the unit's default configuration is Gateway; constraints ``syn/axl_unit.sdc``), slow corner,
before placement, with the timing step described above. Slack is in picoseconds against the
2,000 ps core period (10,000 ps for the APB clock); cells are the Yosys count after technology
mapping (the timed netlist differs by the buffers the repair removes and adds). A unit's
boundary paths get 70% of the period (the neighbour is given 30% on each side), so a path that
runs combinationally from an input to an output of a unit has 40% (800 ps) for its logic; the
technology mapper does not see these boundary delays (it maps against the bare period), so such
paths get no more mapping effort than any other.

First attempt (the units as merged, with the bank's MSHR secondary targets and atomic unit):

====================  =========  =========================  =============  ===================
unit                  cells      macros                     worst slack    violating endpoints
====================  =========  =========================  =============  ===================
``axl_bank``          268,077    32 fakeram7_2048x39,       -193.6         not counted (below)
                                 20 fakeregfile_128x64
``axl_port_fe``       36,406     4 fakeregfile_64x64        -228.6         467
``axl_req_xbar``      216,981    none                       -40.3          1,125
``axl_resp_xbar``     6,047      none                       +513.3         0
``axl_mem_mgr``       3,517      none                       +723.5         0
``axl_regs``          4,087      none                       clk +918.7,    0
                                                            pclk +3836.5
``axl_prefetcher``    20,600     none                       +118.4         0
====================  =========  =========================  =============  ===================

Worst paths of the first attempt:

* ``axl_bank``: ``wb_rd_idx_i`` to ``wb_rd_strb_o`` and ``wb_rd_data_o`` (the eviction
  buffer's combinational W beat read port, input to output), -193.6 ps; total negative slack
  -513 ns (that run reported the worst path and the total only, not the endpoint count).
  Timed without the repair step, the bank's worst path was -3,019.9 ps on 1,912
  endpoints: the S3 operation kind (``u_s2.s3_op_o``) through the FILL decision into the tag
  array write data (fakeregfile ``wdata_in``), with a 391 fF unbuffered net into 80 macro pins
  on it. Both run through priority chains of one multiplexer per entry: the MSHR file's entry
  read port (16 entries) and the eviction buffer's tracker, slot and beat selections.
* ``axl_port_fe``: ``rdata_i`` (reorder buffer slot of the arriving half) to ``s_rlast_o``,
  ``s_rid_o`` and ``s_rdata_o``: the reorder buffer's bypass onto R, input to output.
* ``axl_req_xbar``: ``cfg_i`` (the aging limit) to ``bank_req_wline_o``: aging compare, grant
  and the wide entry selection, input to output.
* ``axl_resp_xbar``: ``bank_wack_valid_i`` to ``bank_wack_ready_o`` (grant, input to output).
* ``axl_mem_mgr``: ``rd_valid_i`` to ``rd_ready_o`` (grant, input to output).
* ``axl_regs``: ``status_i`` event inputs to the event counters (core clock); ``psel_i`` to
  ``prdata_o`` (APB clock). Every path between the clocks starts at a handshake data register
  (33 core to APB, 512 APB to core, none outside the constraints); worst slack of the
  maximum-delay paths +6,873.8 ps into the APB domain and +1,373.5 ps into the core domain.
* ``axl_prefetcher``: ``cfg_i`` (the bank hash masks) through the bank hash of the prefetch
  line to the tail registers of the per-bank prefetch queues in ``u_issue``.

Fixes (each in the RTL, none by a constraint or the clock; cycle behaviour unchanged):

* MSHR file entry read port: an AND-OR selection by the decoded index instead of a chain of
  one multiplexer per entry (S3 index through the FILL decision into the tag and data writes).
* Bank arrays: the tag write entry and set are selected by the kind of the S3 operation; the
  FILL's late decision (entry read, retry checks) only enables the write, so the SECDED
  encoders no longer wait for it.
* Eviction buffer W beat read port: tracker slot, entry and beat selected AND-OR instead of
  three chains of one multiplexer per entry.
* Request crossbar: the granted queue head selected with AND-OR masks instead of one
  conditional per port.

Second attempt (after the fixes; the front end with the reorder buffer change that was then
taken back, below):

====================  =========  ===========  ===================  ==============================
unit                  cells      worst slack  violating endpoints  worst path
====================  =========  ===========  ===================  ==============================
``axl_evict_buf``     25,491     +183.5       0                    ``wb_rd_idx_i`` to
                                                                   ``wb_rd_data_o``
``axl_port_fe``       37,956     -258.2       468                  ``rdata_i`` (slot) to
                                                                   ``s_rlast_o``, ``s_rdata_o``
``axl_req_xbar``      217,768    -14.2        1,099                queue read pointer (register)
                                                                   to ``bank_req_wline_o``
``axl_mshr_file``     87,813     +437.3       0                    ``rd_idx_i`` to ``rd_data_o``,
                                                                   ``rd_merged_o``
====================  =========  ===========  ===================  ==============================

The MSHR file was synthesized on its own (``SYN_TOP=axl_mshr_file``) after its read port fix:
its S3 entry read port, from ``rd_idx_i`` to the entry outputs, has +437.3 ps under the unit
budget (800 ps of logic input to output); its consumers (the FILL decision and the tag array
write) are in the bank and were not re-timed.

The request crossbar's second attempt went from -40.3 ps to -14.2 ps: the aging-limit path
is no longer the worst; the worst path now starts at a queue's read pointer, reads the head's
QoS, finds the highest QoS, grants and selects the head into the bank's request (register to
output of the unit).

The front end's second attempt tried a change of the reorder buffer (the R fields of a
bypassed beat selected by the cursor's or the arriving half's slot instead of through the slot
decision ``direct_ok``): the path did not get shorter (-258.2 ps against -228.6 ps), so the
change was taken back and the first attempt's figure stands for the RTL as it is. The
remaining depth is the arriving half's slot selecting 32-entry slot state (startable, offset,
beat count, last flag), the bypass decision and the R output gating, all between an input and
an output of the unit.

The eviction buffer was synthesized on its own (``SYN_TOP=axl_evict_buf``) for the bank's
worst path of the first attempt: the bank's ``wb_rd_*`` ports are the eviction buffer's, under
the same boundary budget, and the path went from -193.6 ps to +183.5 ps.

Not run, and why: the bank was not synthesized again after its fixes (a bank synthesis took 35
minutes and its timing run 37 minutes on the shared machine; the second run was stopped to
leave room for the measurements above), so its figures are those of the first attempt and the
S3 tag write path is not re-measured. The whole Gateway (``make synth``) was stopped during
its technology mapping (still mapping after more than two hours on the shared machine), so no
whole-design figure is given and the summary has not been checked on whole-design reports.

The fixes change no cycle: with them, ``perf_latency`` measures 9 cycles (target 9 or fewer)
and ``perf_hit_bw`` 4.000 beats per cycle (target 3.40 or more) on Gateway.

Third attempt (registered outputs): every output of the block's AXI, APB and interrupt ports
now comes from a flop, and the read-hit path was re-timed. The cycle of the hit path that pays
for the R output register is the response crossbar's read data register: the crossbar now
passes the granted bank's response queue head (a register) to the port in the same cycle, and
the front end's R output register is the register of that cycle, so the unloaded read hit stays
at 9 cycles (``perf_latency``). The reorder buffer reads the slot fields of the next beat for
each of its three candidate slots (cursor, arriving half, arbiter) in parallel and selects last,
so the arriving half's slot decision no longer drives the 32-entry reads. Each unit was run with
``make synth SYN_TOP=<unit> SYN_CORES=2`` as above:

====================  =========  =========================  ===========  ============================
unit                  cells      worst slack                violating    worst path
                                                            endpoints
====================  =========  =========================  ===========  ============================
``axl_port_fe``       42,050     +34.6                      0            ``cfg_i`` (hash masks) to
                                                                         ``req_bank_o``
``axl_resp_xbar``     3,437      +408.3                     0            ``bank_rdata_i`` to
                                                                         ``port_rdata_o``
``axl_mem_mgr``       3,343      +699.1                     0            ``wr_valid_i`` to
                                                                         ``wr_ready_o``
``axl_regs``          9,077      clk +627.9, pclk +6783.2   0            ``status_i`` to the event
                                                                         counters
====================  =========  =========================  ===========  ============================

* ``axl_port_fe``: the front end as it stood before this attempt, synthesized again with the
  same flow for comparison, measured -151.5 ps (``rdata_i`` slot bits to ``s_rlast_o`` and
  ``s_rdata_o``, the bypass onto R, 393 endpoints) and 37,281 cells. A first run of this
  attempt, with a two-entry skid buffer on R, two-entry input buffers and the slot fields read
  through the slot decision, measured -60.8 ps (``rdata_i`` slot bits through the slot decision
  into the predecessor flags ``u_rob.pred_valid_q``, 317 endpoints) and 41,698 cells; the
  parallel slot reads, a one-entry R output register and one-entry input buffers gave the figure
  in the table. Its worst path is now the bank hash of the current item (input to output, logic
  this attempt did not change); the worst reorder buffer path has at least +40.5 ps. The cell
  count is over the front end's budget of 40,000 cells (architecture, Decisions for release
  1.0): the three parallel 32-entry reads of ten slot fields, the R output register and the
  AR, AW and W input buffers together add 4,769 cells to the 37,281.
* ``axl_resp_xbar``: read data is now combinational from the banks' response queue heads to the
  ports (the unit's read data registers are gone: 3,437 cells against 6,047); the path is the
  per-port arbiter and the AND-OR selection, input to output, under the 800 ps budget of such
  paths.
* ``axl_mem_mgr``: AR, AW and W leave from skid buffers (the grant no longer drives AR in its
  own cycle); the worst path is the write-back grant, input to output.
* ``axl_regs``: PREADY, PRDATA and PSLVERR come from registers of the APB domain; the
  ``psel_i`` to ``prdata_o`` path of the first attempt is gone. Paths between the clocks: 33
  core to APB and 1,249 APB to core, all starting at handshake data registers and inside the
  constraints, worst slack +9,837.9 ps into the APB domain and +1,107.9 ps into the core
  domain. The cell count against the first attempt (4,087) includes the registers and event
  counters added to the block since then.

Not run in this attempt: ``axl_bank``, ``axl_req_xbar`` and ``axl_prefetcher`` (not changed by
it), and the whole Gateway. The read data path from a bank's response queue through the
response crossbar into the front end's R output register is one cycle of the whole design that
the unit runs time in two parts (the crossbar's input-to-output budget and the front end's
input budget); it was not timed as one path.

Fourth attempt (write data stored once, line storage in RAMs; architecture, Decisions for
release 1.0): each write line is held once, in its port's write line buffer (a 16 x 576 RAM);
the request crossbar's queues carry commands only and a write-data path moves a granted line
from the port's buffer to the bank's landing buffer (a 16 x 576 RAM) two cycles behind its
command; the bank's input queue, replay queue and S1 to S3 registers carry the landing slot;
the MSHR line buffers (two 16 x 512 RAMs, byte masks in flops), the eviction buffer's data slots
(an 8 x 576 RAM with 9-bit columns) and the read data queue (a head register and an 8 x 523 RAM)
are RAMs behind the wrappers. ``syn/config.mk`` no longer raises the flow's 4,096-bit limit on
flop arrays. Runs with ``make synth SYN_TOP=<unit> SYN_CORES=2``, each on the unit's tree
before the units were merged (the prefetcher with its own rework):

====================  =========  =========================  ===========  ============================
unit                  cells      macros                     worst slack  budget (cells)
====================  =========  =========================  ===========  ============================
``axl_req_xbar``      44,712     none                       +203.5       40,000 (missed)
``axl_port_fe``       39,405     17                         -215.0       40,000
``axl_mshr_file``     36,530     24                         +95.9        (part of the bank)
``axl_bank_rspq``     6,648      12                         +690.9       (part of the bank)
``axl_prefetcher``    28,413     none                       +134.0       25,000 (missed)
====================  =========  =========================  ===========  ============================

* ``axl_req_xbar`` (217,768 cells before): the four earlier runs of this attempt measured
  45,888 cells and -108.1 ps (configuration straight into the grant), 44,667 and +43.3 ps
  (configuration registered, four landing slots), 45,388 and -129.3 ps (sixteen landing slots)
  and the figure above (queue head in a register, so arbitration and the bank's command start at
  a flop). Nearly all of the cells are command storage in the sixteen four-entry queues and the
  4 x 4 576-bit line multiplexer of the write-data path (about 14,000).
* ``axl_port_fe``: measured on the write-path change alone, before the registered outputs of the
  third attempt were merged into it; its worst path (-215.0 ps, ``rdata_i`` to ``s_rlast_o``) is
  the reorder buffer bypass that the third attempt removed (+34.6 ps, 42,050 cells there). The
  front end with both changes has not been synthesized.
* ``axl_prefetcher``: per-bank event queues, a 32-entry recent-miss filter of 16-bit folded
  lines and one prefetch per bank a cycle; with four-entry queues and 20-bit filter entries it
  measured 31,143 cells (+215 ps).

Not run in this attempt: the bank as a whole (its run, started on the miss path's tree, was
still mapping when the units were merged), and the front end with both changes.

Fifth attempt (the merged tree of this revision: write data stored once, line storage in RAMs,
registered outputs; the bank and register block split into submodules, logic unchanged). Runs
with ``make synth SYN_TOP=<unit> SYN_PRESET=gateway SYN_CORES=2``, one at a time, on the shared
machine:

====================  =========  =========================  ===========  ============================
unit                  cells      macros                     worst slack  budget (cells)
====================  =========  =========================  ===========  ============================
``axl_port_fe``       44,999     4 fakeregfile_64x64,       +72.5        40,000 (missed)
                                 13 fakeregfile_32x46
``axl_bank``          183,411    32 fakeram7_2048x39,       -22.8        120,000 (missed)
                                 20 fakeregfile_128x64,
                                 61 fakeregfile_32x46
====================  =========  =========================  ===========  ============================

* ``axl_port_fe`` (45,755 cells in the timed netlist): no violating endpoint; the worst path is
  the bank hash of the current item, ``cfg_i`` (hash masks) to ``req_o``, input to output of
  the unit. The count is 2,949 cells above the third attempt's 42,050 (measured before the
  write data change was merged into it) and 4,999 above the budget. Of the 44,999 cells, 7,381
  are flops; by register name in the netlist: the reorder buffer's slot state 2,191 (its per-ID
  table of the youngest slot 384 of them), the write side's line queue 1,456 (16 entries of a
  91-bit command), the write trackers 713 (their per-ID table of the youngest tracker 320), the
  write gather line 663, the hold registers of the RAM wrapper on the write line buffer and the
  reorder buffer RAMs 832 (576 and 256), the exclusive monitor 480, the AR and AW job queues
  330 and the AR, AW and W input buffers 293; the rest of the cells are the read and write
  multiplexers of these arrays (9,135 AO21 cells) and 3,807 buffers inserted by the mapping.
  A second attempt at the budget removes the two per-ID tables (a flag per slot and per tracker
  marks the youngest of its ID; the ID's youngest is found by comparing the IDs of the 32 slots
  or 16 trackers), the line queue fields that are the same for every line of the port, and the
  RAM wrapper's hold registers where the reader takes the data in the cycle after its read; it
  passed ``make lint`` but was neither synthesized nor run through the tests before this
  revision was closed, so it is not part of the RTL and has no figure.
* ``axl_bank``: ``make synth SYN_TOP=axl_bank SYN_PRESET=gateway SYN_CORES=2`` on the tree of
  the bank split (before the correctness fixes of this revision, which add a valid bit per set:
  256 flops) passed the flow's check on flop arrays (no array above 4,096 bits outside the RAM
  wrappers) and maps to 183,411 cells, 63,411 above the budget; 24,272 of them are flops (6,813
  with reset, 17,459 datapath). The timing run finds 125 violating endpoints, worst -22.8 ps,
  all from the unit input ``cfg_i`` (register block configuration) through the replay queue's
  entry update to its entry registers (``u_front.u_s0.u_rq``). This is the first figure of the
  bank since the storage change; no fix was attempted on it before this revision was closed.
  Not run: the whole Gateway (``make synth``) to its end.

Sixth attempt (the bank scaled with the configuration). What was run: ``make synth
SYN_TOP=axl_bank SYN_PRESET=<preset> SYN_CORES=2``, one run at a time, on the shared machine
(load 16 to 30), with the bank's submodules kept (``syn/config.mk``,
section above), Controller and Gateway, first on the tree of this revision's start (before),
then after the changes below (after). Cells are the Yosys count with the kept submodules (an
upper bound of the flat count: constants and shared logic do not cross a kept boundary); a row
gives a submodule with its kept submodules, except S0, S1 and S2 and S4, which are given
without the rows below them. Macros are RAM macros (fakeram7, fakeregfile), each one cell.

Controller (``axl_bank``, Controller configuration):

==============================  ========  ========  =======  =======  ======  ======
submodule                       cells     cells     flops    flops    macros  macros
                                before    after     before   after    before  after
==============================  ========  ========  =======  =======  ======  ======
``axl_bank`` (total)             141,496   101,916   20,252   10,732      51      88
S0 and input queue                 1,333     1,398      206      206       0       0
replay queue                       9,668     9,426      711      711       0       0
landing buffer                     9,056     3,597    1,542      581      12      12
maintenance source                 3,057     2,517      555      439       0       0
S1, S2 registers, resources        3,379     3,367    1,123    1,123       0       0
tag check                          3,085     3,215        0        0       0       0
hazards                            1,214     1,213      140      140       0       0
maintenance check                  2,644     2,403        0        0       0       0
exclusive table                    3,642     3,590      576      576       0       0
arrays, ECC encoders, PLRU         8,258     5,821      956      199      27      27
S3                                 6,793     5,133    1,259      747       0       0
MSHR file                         36,526    13,894    7,314    2,146       0      24
eviction buffer                    8,279     2,667    1,987      259       0      13
S4                                 4,982     5,052        0        0       0       0
S4 correction, merge               5,038     4,994        0        0       0       0
write merge buffer                17,333    17,270    2,151    2,151       0       0
atomic unit                        8,788     9,004      285      285       0       0
response queues                    6,358     4,694    1,142      566      12      12
status                             1,326     1,326      297      297       0       0
initialization walk                   29        29        7        7       0       0
==============================  ========  ========  =======  =======  ======  ======

Controller timing: before +52.8 ps (``cfg_i`` partition way masks through the tag check into the
replay queue's predecessor flags); after +73.0 ps, the configuration input on no worst path
(worst: the S3 operation register to ``scrub_ready_o``, register to output; the worst
register-to-register path, +281.3 ps, is the S2 decision from the tag codewords into the replay
queue's predecessor flags).

Gateway (``axl_bank``, Gateway configuration):

==============================  ========  ========  =======  =======  ======  ======
submodule                       cells     cells     flops    flops    macros  macros
                                before    after     before   after    before  after
==============================  ========  ========  =======  =======  ======  ======
``axl_bank`` (total)             208,189   164,619   25,598   17,746     113     115
S0 and input queue                 1,353     1,310      206      206       0       0
replay queue                      16,664    16,392    1,224    1,224       0       0
landing buffer                     9,056     6,396    1,542    1,093      12      12
maintenance source                 3,091     3,050      555      555       0       0
S1, S2 registers, resources        6,494     6,521    1,971    1,971       0       0
tag check                         10,735    10,467        0        0       0       0
hazards                            4,294     4,289      560      560       0       0
maintenance check                  8,315     8,592        0        0       0       0
exclusive table                    7,294     7,272    1,152    1,152       0       0
arrays, ECC encoders, PLRU        42,345     9,936    5,077       14      52      54
S3                                 6,795     5,135    1,259      747       0       0
MSHR file                         36,247    32,264    6,213    5,188      24      24
eviction buffer                    9,823     7,960    1,732    1,155      13      13
S4                                 5,134     5,128        0        0       0       0
S4 correction, merge               5,038     4,994        0        0       0       0
write merge buffer                16,941    16,941    2,167    2,167       0       0
atomic unit                        8,974     9,032      289      289       0       0
response queues                    6,358     4,955    1,142      618      12      12
status                             2,477     2,627      499      499       0       0
initialization walk                   40        40        9        9       0       0
==============================  ========  ========  =======  =======  ======  ======

Gateway timing: before -566.8 ps with the submodules kept (2,939 violating endpoints, all from
``cfg_i`` scratchpad and partition way masks through the tag check into the replay queue's
predecessor flags; the flat run of the fifth attempt, -22.8 ps on 125 endpoints, has the same
path); after -442.3 ps with the submodules kept (3,405 endpoints): the configuration input is
on no worst path; the worst is the S2 decision, from the registered tag codewords
(``u_s2.s2_tag_q``) through the tag check's SECDED check and compare, the decision and the
replay queue's line match into its predecessor flags (``u_rq.pred_q``), a register-to-register
path across four kept boundaries that the flat synthesis optimizes as one. The flat bank was not
synthesized again after the changes (a Gateway bank run took 55 minutes on the loaded machine),
so its flat slack is not measured.

The changes keep Gateway's cycle figures (``make test`` runs of the tree with every change but
the last two depth corrections, which do not change Gateway's depths): ``perf_latency`` 9
cycles, ``perf_hit_bw`` and ``perf_write_bw`` 4.000 beats per cycle, ``perf_miss_bw`` 1.000
and 0.979, ``perf_miss_latency`` 114.0 mean and 115 worst, ``perf_atomic`` 190 cycles,
``perf_dirty_miss_bw`` 0.991 and 1.000, all as before; ``stress`` seed 1 passes on the three
presets. On the final tree Controller's ``merge`` (257 reads served from the merge buffer, goal
64) and ``smoke`` pass.

Changes (each in the RTL; the cycle behaviour of the read-hit path is unchanged):

* Depths follow the configuration (bank chapter, section Depths): landing slots (16, 14, 8 on
  Gateway, Midpoint, Controller), replay queue (10, 8, 6), maintenance replay queue (4, 4, 3),
  each checked at elaboration. The write merge buffer keeps four entries and the read data and
  ack queues eight in every configuration: with two merge buffer entries, and then with three
  read data queue lines on Controller, Controller's ``merge`` test missed its goal of reads
  served from the merge buffer (bank chapter, section Depths). A Controller run with two merge
  buffer entries and three read data queue lines measured 93,731 cells (7,955 in the merge
  buffer); the table gives the run with four entries and three lines, whose read data queue
  depth the last change raised to eight (its entries are in a RAM; that tree was not
  synthesized again). The request crossbar counts the bank's landing slots from the same
  function.
* Line storage on RAM macros from 1,024 bits on (``FlopMaxBits`` of the RAM wrappers): the MSHR
  line buffers and the eviction data slots of Controller, which were flop arrays of 2,048 and
  1,152 bits, and the pseudo-LRU bits of Gateway (256 sets x 15 bits, flops with two read ports
  before; now a RAM written under a bit mask, cleared by the initialization walk).
* No hold register behind the macros where the reader takes the word in the cycle after the
  read (``Hold`` of the RAM wrappers): tag and data arrays, landing buffer, MSHR line buffers,
  eviction data slots, pseudo-LRU bits; the read data queue copies the RAM's head word into its
  head register instead.
* One S4 line register for the write line and the MSHR line buffer response; the landing
  buffer's byte mask moves with the operation from S2 to S3 instead of being selected twice;
  one line compare per replay queue entry for the S2 operation's older and younger entries; the
  MSHR refill compares a new miss with the configuration's eviction tracker entries only.
* Timing: ``cfg_i`` is registered once in the bank (``cfg_q``, bank chapter, section Depths,
  Configuration) and every part but the MSHR file's prefetch reserve reads the register; the
  configuration is quasi-static and partition control changes the scratchpad ways with steps of
  several cycles around each change, so one more cycle changes no outcome. No cycle is added to
  the read-hit path.

Seventh attempt (the port front end and the request crossbar at their budgets). What was run:
``make synth SYN_TOP=axl_port_fe SYN_PRESET=gateway SYN_CORES=2`` and ``make synth
SYN_TOP=axl_req_xbar SYN_PRESET=gateway SYN_CORES=2``, one run at a time, on the shared machine,
flat (the flow's default), on this revision's tree before and after the changes below. The
worst paths by kind (register
to register, to an output, from an input) come from OpenSTA on the same netlists with the same
buffer removal and repair as ``syn/sta.tcl``.

====================  ======  =========  =========  ======================  ================
unit                  state   cells      flops      macros                  worst slack (ps)
====================  ======  =========  =========  ======================  ================
``axl_port_fe``       before  44,996     7,398      4 fakeregfile_64x64,    +32.8
                                                    13 fakeregfile_32x46
``axl_port_fe``       after   30,936     4,425      4 fakeregfile_64x64,    +85.4
                                                    15 fakeregfile_32x46
``axl_req_xbar``      before  59,125     7,203      none                    -648.4
``axl_req_xbar``      after   24,076     2,678      40 fakeregfile_32x46    -749.4
====================  ======  =========  =========  ======================  ================

Front end (budget 40,000 cells: met). Before, the worst path was the reorder buffer's
``rdata_i`` slot bits into the per-ID youngest table (``u_rob.youngest_valid_q``), +32.8 ps
(the fifth attempt's run of the same front end: 44,999 cells, +72.5 ps); area 8,152 um2 before,
6,249 after. Changes, each without a change of cycle behaviour:

* The write line queue (16 commands, 1,456 flops before) is an ``axl_ram_1r1w`` of 16 x 81
  bits on two register file macros (``axl_port_lq``): it stores only the fields that differ
  between lines (not the port, the landing slot or a reorder buffer slot), is read every cycle
  at the next head's address, and takes a head pushed in the previous cycle from the gather
  registers, so it holds no entry in flops.
* The two per-ID tables of the youngest slot and tracker (64 x 6 and 64 x 5 flops with their
  64-way selections) are a flag per reorder slot and per write tracker; the allocating ID is
  compared with the IDs of the 32 slots or 16 trackers.
* No hold register behind the macros of the reorder buffer and the write line buffer
  (``Hold`` of the wrapper, 832 flops and their multiplexers): the reorder buffer uses its RAM
  word only in the cycle after the read and copies a stalled beat into its output register;
  the request crossbar passes a buffer line to its bank in the cycle after the read.
* Timing of the reorder buffer's bypass (the arriving half's slot, an input, through the slot
  decision, 32-entry slot reads and the plan of the next beat): the output register's data is
  loaded whenever a beat can be planned or shown (its word is used only in the cycle after a
  load), so the plan decision no longer selects it; the round-robin arbiter's advance with the
  cursor idle is written from the arbiter's request condition (the first beat of its slot is
  stored by that condition), not from the plan.

The front end's runs of this attempt: 31,497 cells, -16.7 ps (``rdata_i`` slot bits into the
predecessor flags, through the finishing slot and the youngest-flag allocation term); with that
term in the form of one compare with the encoded youngest slot, 31,518 cells, -22.6 ps
(``rdata_i`` slot bits into the output register's data ``u_rob.out_data_q``, 128 endpoints, and
into the slot arbiter's mask); with the two changes of the last item above, 31,180 cells and
+3.7 ps (worst: ``rdata_i`` slot bits into the predecessor flags ``u_rob.pred_valid_q``). The
run of the final tree (the line queue entry's fields regrouped, the same logic) gave the figure
in the table: 30,936 cells (933 flops with reset, 3,492 without), +85.4 ps, worst the bank hash
of the current item, ``cfg_i`` (hash masks) to ``req_o``, input to output, as in the fifth
attempt; the worst reorder buffer path has +118.8 ps (``rdata_i`` slot bits into the slot
arbiter's mask) and the worst register to register path +262.1 ps. The reorder buffer logic is
the same in the last two runs: its worst path moved from +3.7 to +118.8 ps with the mapping
alone, so its margin is of the order of the spread between runs.

Request crossbar (budget 40,000 cells: met; timing: missed). On this revision's tree the
crossbar had grown from the fourth attempt's 44,712 cells to 59,125: five requesters (the list
prefetcher's internal requester) make 20 queues and a five-way line selection per bank. A run
with the queue, its tail FIFO, the write-data path and one bank's arbiters kept as modules gave
1,815 cells per queue (505 for the head register and its selection, 1,310 for the three-entry
flop FIFO behind it), about 36,300 for the 20 queues, and 18,047 for the write-data path
(4 x 576 bits of five-way multiplexer over a port index). Changes, each without a change of
cycle behaviour:

* The three entries behind each queue's head are an ``axl_ram_1r1w`` of 3 x 83 bits on a pair
  of 32 x 46 register file macros (Crossbars chapter, Queue storage): the RAM is read every
  cycle at the next first entry's address, and an entry pushed in the previous cycle comes from
  one register per port of the port's last request. Flops fall from 7,203 to 2,678; the area
  reported by Yosys falls from 7,208 to 6,675 um2, 3,297 of it the 40 macros.
* The write-data path selects a line with a one-hot port register and an AND-OR of the ports'
  buffer outputs.
* Whether a bank has a free landing slot is a register loaded from the next free mask.

The crossbar's runs of this attempt: 23,823 cells and -713.6 ps without the landing-slot
register (register to output -340.8 ps, from the landing slots' free mask through the
arbitration to ``bank_req_o``), then the figure in the table. Its worst paths all run through
the arbitration: from the regulation inputs ``bank_bw_stop_i`` and ``bw_state_i`` (an input
to output path of 800 ps of logic under the unit constraints) through the regulation class
(``axl_bw_prio``), the QoS, weight and aging arbiter (``axl_wrr_arb``) and the granted head's
selection into ``bank_req_o``, -749.4 ps, 2,626 endpoints; from a queue's head register over
the same arbitration to ``bank_req_o``, -311.5 ps; register to register +101.4 ps; input to
output without the regulation inputs (the line from a port's buffer to its bank) +697.8 ps.
The arbitration is not changed by this attempt (the storage work only); the fourth attempt,
before the regulation classes and the fifth requester, measured +203.5 ps on the same kind of
path. A diagnostic synthesis of the crossbar with the regulation class selection and the stops
taken out (not a design point, not kept) gave 22,678 cells and -54.8 ps from a queue head
register through the five-requester arbiter to ``bank_req_o``: the arbitration of five
requesters alone is slightly over its 800 ps, and the regulation terms add the rest. Fixing it
needs the arbitration itself shortened or the regulation inputs registered in the crossbar.

Cycle behaviour. The unit testbenches of the front end (Gateway and Controller) and of the
crossbar (``tb_axl_req_xbar`` on Gateway, and by hand with ``-GPreset`` on Controller and
Midpoint; ``tb_axl_req_xbar_wdata``) and the top-level ``smoke``, ``rand_mixed`` seeds 1 and 2
and ``stress`` seed 1 on Controller and Midpoint print the same logs, cycle counts and cover
counts included, as the tree before the changes (both trees run with ``dv/run_tests.py``, the
crossbar's Controller and Midpoint points with the same Verilator options by hand). On
Gateway: ``perf_latency`` 9 cycles, ``perf_hit_bw`` and ``perf_write_bw`` 4.000 beats per
cycle, ``perf_miss_bw`` 1.000 and 0.979 (seed 1), 1.000 and 0.961 (seed 3),
``perf_miss_latency`` 114.0 mean and 115 worst, ``perf_atomic`` 190 cycles on a resident line
(192 on a missing line), ``smoke`` passes: the figures of ``make test`` before, and these
eight Gateway logs are also the same as the tree's before the changes.

Eighth attempt (the request crossbar's arbitration). What was run: ``make synth
SYN_TOP=axl_req_xbar SYN_PRESET=gateway SYN_CORES=2`` on the shared machine, flat, after the
change below; the worst paths by kind from OpenSTA on the same netlist with the same buffer
removal and repair as ``syn/sta.tcl``. The before figure is the seventh attempt's.

====================  ======  =========  ======================  ================
unit                  state   cells      macros                  worst slack (ps)
====================  ======  =========  ======================  ================
``axl_req_xbar``      before  24,076     40 fakeregfile_32x46    -749.4
``axl_req_xbar``      after   24,551     40 fakeregfile_32x46    +79.0
====================  ======  =========  ======================  ================

Change, without a change of cycle behaviour (Crossbars chapter, Arbitration timing): the
arbiter compares its requests pairwise (key, then round-robin order from registers) instead of
searching for the highest key; the boosted class is its strict top key bit instead of a mask in
front of it; the stop and class bits of each head are AND-ORs of a one-hot decode of the head's
partition. Worst paths after: ``bank_bw_stop_i`` to ``bank_req_o`` +79.0 ps (input to output,
no violating endpoint); register to output +417.4 ps (the arbiter's last winner to
``bank_req_o``; before -311.5 ps from a queue head register); register to register +876.1 ps
(before +101.4 ps). The timed netlist has 23,732 cells.

Cycle behaviour. The unit testbenches ``tb_axl_req_xbar`` (Gateway through ``dv/run_tests.py``,
Controller and Midpoint by hand with ``-GPreset`` and the same Verilator options),
``tb_axl_req_xbar_wdata``, ``tb_axl_bw_xbar`` (three points), ``tb_axl_wrr_arb``,
``tb_axl_wrr_arb_age`` and ``tb_axl_formal``, and the top-level ``smoke``, ``rand_mixed`` seed 1,
``bw_limit`` seeds 1 and 2, ``bw_min`` and ``bw_quota`` on Controller and Midpoint print the same
logs as the tree before the change (simulator speed lines aside); so do ``perf_latency`` (9
cycles), ``perf_hit_bw`` (4.000), ``perf_miss_bw`` seed 1 (1.000 and 0.974) and ``bw_limit``
seeds 1 and 2 on Gateway. ``make formal`` proves the arbiter as before.

Remaining violations and misses (best figure measured for each):

* ``axl_port_fe``: within its budget (seventh attempt, ``make synth SYN_TOP=axl_port_fe
  SYN_PRESET=gateway``): 30,936 cells against 40,000, +85.4 ps.
* ``axl_req_xbar``: within its budget (eighth attempt, ``make synth SYN_TOP=axl_req_xbar
  SYN_PRESET=gateway``): 24,551 cells against 40,000, +79.0 ps, worst the arbitration from the
  bandwidth regulation stops to the bank's command.
* ``axl_prefetcher``: 28,413 cells against the budget of 25,000 (+134.0 ps).
* ``axl_bank``: Controller 101,916 cells against 60,000 (+73.0 ps) and Gateway 164,619
  against 120,000 (-442.3 ps), with the submodules kept (sixth attempt); flat, Gateway
  measured 183,411 cells and -22.8 ps before it. The largest parts left on Controller are the
  write merge buffer (17,270 cells), the MSHR file (13,894: its target records, read port and
  line buffer merge), the replay queue (9,426: six entries with six line and five age compares
  each), the atomic unit (9,004) and the mapping's buffers (11,046 BUFx2 over the bank); on
  Gateway the MSHR file (32,264), the write merge buffer (16,941), the replay queue (16,392),
  the tag check (10,467), the arrays (9,936) and 17,720 BUFx2. Next
  steps that the breakdown points to: the maintenance operation and the request overlaid in the
  S1 to S3 records (about 300 flops), the replay queue's in-flight atomic hold taken from the
  predecessor flags at the pop instead of two compares per entry, the MSHR merged byte masks
  in the write line RAM as a ninth bit per byte (as the eviction buffer does), and the write
  merge buffer's words in a RAM read one stage early (its key is known at S2).
* The whole Gateway: see the section below.

Whole Gateway (``make synth``)
------------------------------

What was run: ``make synth`` (Gateway, ``SYN_CORES=2``) on the tree before the storage change
stopped after 29 minutes at the flow's check on flop arrays (``SYNTH_MEMORY_MAX_BITS``, then
raised to 8,192 in ``syn/config.mk``): a 9,216-bit flop array was left in the flattened
design. On this revision, with the flow's default limit of 4,096 bits, the
same run passed that check (every larger array is behind the RAM wrappers) and was still in
technology mapping (ABC) after 40 minutes. A further run on the tree after the storage change
was stopped by the machine's out-of-memory killer after 59 minutes (its Yosys process at 3.8 GB,
the machine shared with simulator builds), and the run started after it had not finished when
this revision was closed. No whole-design cell count or slack is given.

Two further runs on the tree at the start of the latest revision (before its prefetch
admission, bank depth, list prefetcher and bandwidth regulation work was merged), Gateway,
``SYN_CORES=2``, on the shared machine at a load of 15 to 40 (many other simulations, a
layout and this synthesis): the flat synthesis (the flow's default) reached ABC's technology
mapping of the flattened design after about 44 minutes, with Yosys at 3.5 GB and ABC at 1.2 GB,
and was still in it 45 minutes later, when it was stopped; a hierarchical synthesis
(``SYNTH_HIERARCHICAL=1`` in the environment, the flow's keep threshold of 1,000 gate
equivalents on ASAP7) then ran to its end: ABC mapped the 267 kept modules one by one in
3,890 s, and the synthesis took 1 hour 59 minutes in all (3,221 CPU seconds, peak 2.7 GB). The
netlist has 1,138,052 cells, with an area of 629,303 um2 RAM macros included
(``reports/.../synth_stat.txt`` of the flow). The timing run on it (``syn/sta.tcl``, OpenSTA at
the slow corner after the flow's buffer removal, 116,085 buffers removed and 150,919 inserted by
the electrical repair) gives a worst setup slack of -350.2 ps on the core clock with 11,890
violating endpoints, all on the bank's S2 decision path: from the registered tag codewords of
S2 (``u_front.u_s2.s2_tag_q``) through the SECDED check, the compare and the decision into the
replay queue's predecessor matrix (``u_front.u_s0.u_rq.pred_q``) and the exclusive table's line
registers; the APB clock has +6,785.2 ps. The netlist is of the tree before the revision's RTL
changes were merged; the bank's own synthesis on the merged tree shows the same path at -442.3
ps with its submodules kept. Midpoint, the fallback whole-design figure, was not synthesized.

A third run (hierarchical, as above) on the tree at the start of this revision, which has the
prefetch admission, bank depth, list prefetcher and bandwidth regulation work but not this
revision's request crossbar and front end storage, soft limit, way power gating and bank
sparing: 2 hours 38 minutes on the shared machine (4,017 CPU seconds, Yosys at 2.9 GB), 1,142,366
cells in the timed netlist (1,119,122 in the Yosys statistics, area 625,718 um2 with the 528 RAM
macros; each bank 185,207 cells with its kept submodules). Worst setup slack -678.0 ps on the
core clock, 19,281 violating endpoints; the APB clock +6,785.2 ps, the clock-domain crossings
+260.9 ps (APB to core) and +9,837.9 ps. The worst paths: from the bank's S2 operation register
(``u_front.u_s2.s2_op_o``) through the scrub answer into the patrol scrubber's pass counter
(-678.0 ps) and into the response queue's reservations (-497.5 ps), and from the list
prefetcher's context registers of the register block into the list packer's entry registers
(-438.8 ps). None of these paths is fixed on this revision.

The run of this revision (the tree of the layout and netlist test results below), ``make synth
SYN_PRESET=gateway SYN_CORES=2`` as written, so flat (the flow's default: ``SYNTH_HIERARCHICAL`` was
not set, where the runs above that ended were hierarchical), on the shared machine beside up to
three layouts, the netlist test and simulation builds: Yosys reached ABC's technology mapping of the
flattened design after 67 minutes (5.1 GB) and was still in it, with ABC at 1.7 GB, 3 hours 5
minutes after the start, when it was stopped by hand to free memory for the test runs. It gives
no cell count, slack or path figure. The flat mapping is again the step that does not end in the time, as in the flat run of
the revision before (stopped after 45 minutes in it); the hierarchical synthesis maps the kept
modules one at a time.

Timing paths of the whole Gateway and the bank's parts
------------------------------------------------------

Whole Gateway of this revision's starting tree (``SYNTH_HIERARCHICAL=1 make synth
SYN_CORES=2``, on the shared machine, 3 h 20 min; the tree before the changes below, with the
way power gating and bank sparing, five physical banks): 1,275,912 cells (133,962 flops, 701
RAM macros), each bank about 189,000 cells (the replay queue 33,926, the front end 84,806), worst
setup slack -833.8 ps, 23,409 violating endpoints; APB clock +6,783.2 ps. Worst path families:
from the bank's S2 record into the scrubber's pass counter and walk position (-833.8 ps, the
first family below, changed since), and, new with the way power gating, from the bank's S1 and
S2 records into the enable of its idle clock gate (``axl_bank_pwr``, ``u_cg.u_icg/ENA``,
-723.3 ps) and its quiet counter (-678.5 ps): the gate is opened in the cycle a request arrives,
from the occupancy of the pipeline stages. Not fixed on this revision: the enable needs the
occupancy as registered flags (a stage's valid bit, not its decoded record).

The three worst path families of the whole Gateway synthesis of the revision before, and what
was changed in the RTL (no constraint or timing exception changed):

* From the bank's S2 record to the scrubber's pass counter (-678.0 ps) and to the response
  queue's reservations (-497.5 ps): the S2 record's age stamp fed the replay queue's in-flight
  atomic hold (two line and age compares per entry against the S1 and S2 records), which
  gated the offered entry, the S0 grant, the scrub grant (``scrub_ready``) and the response
  slot taken at S0 (``rd_take``). The hold is now two registered flags per entry, set from the
  pop of an atomic and the line match of a push (Bank pipeline chapter, replay queue), so the
  offer depends on registers only. The scrubber registers the step's completion before its walk
  position and pass counter advance (Partition control chapter, scrubber), so the banks' ready
  reaches only its pending flags.
* From the list prefetcher's register fields to the packer's entries (-438.8 ps): the list
  length fed the window's end, the window's match and the packer's acceptance in one cycle.
  The window's end is now a register and the packer's capacity comes from its registers
  (List prefetcher chapter, Timing).

Measured (``make synth SYN_TOP=axl_bank SYN_PRESET=controller SYN_CORES=2``, submodules kept,
``syn/axl_unit.sdc``, slow corner, before placement), before and after the replay queue and
bank record changes:

=============================  ===========  ===========
figure                         before       after
=============================  ===========  ===========
bank cells (Yosys)             121,259      116,671
replay queue cells (12 entry)  25,668       21,618
worst setup slack (ps)         -389.8       -93.0
violating endpoints            1,254        3
=============================  ===========  ===========

Before, the worst path ran from the S2 record's age stamp (``u_front/u_s2/s2_op_o``) through
the replay queue's hold compare, offer and the S0 grant to ``scrub_ready_o`` (-389.8 ps) and
into the response queue's reservation count; after, the three violating endpoints are the
bank's grant outputs ``scrub_ready_o`` (-93.0 ps), ``mnt_ready_o`` (-86.6) and
``pf_req_ready_o`` (-85.4), from a replay entry's age stamp through the range guard (``old_o``,
the age distance compare), the demand room and the S0 grant, against the 30% output budget;
the response queue's reservation count has +114.2 ps. In the whole design the scrub ready now
ends at the scrubber's completion flag. Not measured on this revision: the whole Gateway again
(another run was in progress on the machine), the Gateway bank, and the list prefetcher before
its change (its synthesis after the change was running when this revision was closed).

The replay queue's hold room (``AXL_BW_HOLD_ROOM``, six entries beyond the demand depth,
Bandwidth regulation chapter) is unchanged in depth; each of its entries is cheaper with the
in-flight atomic compares gone and the age distance shared: the queue has 21,618 cells against
25,668 (12 entries, Controller), about 340 cells less an entry. Its entries are still whole
entries (command in flops, line and age compares); parking partition waits in a RAM behind the
wrappers was not built.

Bank parts as layout units. The bank's parts elaborate alone with the preset's configuration
(their records come from ``axl_bank_rec#(Cfg)`` in the bank package, their depths default from
``Cfg``), so ``make pnr`` lays out a bank above the layout capacity (``PNR_LAYOUT_MAX``, 60,000
cells) as ``PNR_PARTS_axl_bank``: the arrays, the back end, the miss side and the front end.
Controller, with the cells of each part in the bank's synthesis above (after; submodules kept)
and, for the arrays, the part synthesized alone by the layout flow:

=====================  ===========  =========  ====================================
part                   cells        flops      macros
=====================  ===========  =========  ====================================
``axl_bank_arrays``    5,731        199        27 (6,381 cells synthesized alone)
``axl_bank_miss``      21,498       3,229      37
``axl_bank_back``      43,154       3,366      12
``axl_bank_front``     44,290       4,916      12
glue of ``axl_bank``   1,998        399        0 (clock gate, power report, init walk)
=====================  ===========  =========  ====================================

Each part is within the 60,000-cell capacity. No part has a layout figure yet (Layout results
below), and ``make pnr`` has not run as one command with the split.

Layout (make pnr)
-----------------

``make pnr`` takes the smallest shipped configuration, Controller (``PNR_PRESET``), through
the stock OpenROAD flow on ASAP7, from synthesis to the final report, with the flow's own
scripts and ``syn/config.mk``; it is not part of CI. Steps:

1. The flow synthesizes the whole top level (``build/pnr/controller/axl_l2c``).
2. If the synthesized netlist has no more than 40,000 cells (the specification's limit,
   ``PNR_MAX_CELLS``), the top level is laid out whole with ``syn/axl_l2c.sdc``. Otherwise each
   unit of ``PNR_UNITS`` (every unit the top level instantiates) is synthesized and laid out on
   its own, with the preset's configuration (``Cfg`` set to the package constant of the preset)
   and ``syn/axl_unit.sdc``; a unit instantiated more than once (the front end, once per port)
   is laid out once, with index 0. The glue logic of the top level itself (reset
   synchronizers, wiring) is then not laid out.
3. ``syn/pnr_report.py`` reads the flow's reports of each layout (the metrics of the final
   report and of the detailed router, the router's log and violation list, and the final
   timing report, and the per-corner timing report) and prints the figures below; it fails on
   a router DRC violation, an unrouted net, negative setup or hold slack or a violating
   endpoint at the slow (WC) or the fast (BC) corner, or a report, section or figure that is
   missing or does not parse. Any failing flow step fails ``make pnr``. ``make pnr-report``
   prints the figures of the last run again.
4. ``make gls`` (below) on the synthesized top level.

Flow settings (``syn/config.mk``): slang front end, ``-noabc`` for Yosys's own synthesis
script (the flow's ABC mapping still runs), the slow corner (WC) for synthesis and placement
and both corners (``CORNERS = WC BC``, NLDM Liberty, the RAM macros' Liberty in each) for
timing, so the repair steps after placement, clock tree and global routing see setup at the
slow corner and hold at the fast one; 40% core utilization, placement density 0.60, RAM macros
placed by the flow's macro placer with a halo of 2 um on each side (``MACRO_PLACE_HALO``).
Constraints: the core clock at 2.0 ns, the APB clock at 10 ns, and maximum and minimum input
and output delays, a driving cell and a load on every port (``Constraints`` above; the unit
constraints give a unit's ports the same budget, minimum delays of 0, driving cell and load, so
that every path between two units laid out one by one is hold-checked at the receiving unit's
input). The flow repairs hold with ``repair_timing`` after the clock tree and after global
routing (setup and hold, hold margin 0), with two settings of ``syn/config.mk``: before those
two steps ``syn/pnr_hold_cells.tcl`` (``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``) takes the
library's hold buffers ``HB1xp67`` to ``HB4xp67`` off the platform's list of cells not to use
(which names every ``*xp*`` cell), so that the delay in front of a register behind an input
port, up to the clock tree's insertion delay at that register plus its hold time, is built
from a few hold buffers instead of many x2 buffers of about 11 ps, and raises the repair's
limit on added buffers from 20% to 100% of the unit's cells (a register input fed straight by
a port, as a skid buffer's data bit, needs a chain of its own). A hold failure at a port is
fixed by that repair or in the RTL, never by the constraints. Three placement and routing
settings of ``syn/config.mk`` (flow hooks, each with its reason there): the clock pin keep-out
of every unit laid out at one track between pins (``syn/pnr_pins.tcl``,
``PRE_IO_PLACEMENT_TCL``: ``clk_i`` placed first, no pin on the two tracks beside it, since the
clock net's routing rule asks twice the minimum spacing), the request crossbar's global
routing reserve of 12% of the tracks instead of 25% (``syn/pnr_pre_grt.tcl``,
``PRE_GLOBAL_ROUTE_TCL``, which also applies the hold settings above) and the bank arrays'
macro fence 5 um inside the core (``syn/pnr_macro_fence.tcl``, ``PRE_MACRO_PLACE_TCL``). After
the flow's final report,
``syn/pnr_corners.tcl`` (the flow's ``POST_FINAL_REPORT_TCL``) writes the worst setup and
hold slack, the violating endpoints and
the worst path of each corner (``6_corners.rpt``); ``syn/pnr_report.py`` prints them and fails
on a negative slack or a violating endpoint of either check at either corner, besides the
flow's own figures (the worst over both corners).

Variables: ``PNR_PRESET``, ``PNR_CORES`` (flow threads), ``PNR_UNITS``, ``PNR_MAX_CELLS``,
``PNR_SPLIT`` (units laid out as their parts when above ``PNR_LAYOUT_MAX``, 60,000 cells, the
layout capacity of this flow: the bank) and ``PNR_PARTS_<unit>`` (the parts, each synthesized
and laid out alone with the preset's configuration and ``syn/axl_unit.sdc``; the logic above
them is timed after synthesis only).
The work folders are ``build/pnr/<preset>/<top or unit>``; each layout's flow log is
``flow.log`` there, and ``build/pnr/<preset>/times.txt`` has the run time and peak memory of
each layout.

Netlist test (make gls)
-----------------------

``make gls`` (run by ``make pnr``, or on its own; ``GLS_PRESET``, default Controller) takes the
flow's synthesized netlist of the whole top level (it runs the flow's synthesis step first if
the netlist is missing) and:

* models the standard cells from their Liberty functions: Yosys's ``read_liberty`` (without
  ``-lib``) reads the slow-corner standard cell libraries and writes behavioural Verilog of
  every cell into the build folder; a cell without a function (the clock gate
  ``ICGx1_ASAP7_75t_R``, a state table in the library) gets no model there, and takes the
  behavioural model of ``dv/gls/cells`` instead; the RAM macros use the behavioural models of
  ``rtl/common/asap7``. No netlist or generated model is kept in the repository.
* runs ``dv/gls/axl_gls_xcheck.sv`` first (below), then builds the top-level testbench
  (Verilator, two-state, random initial state) with the netlist
  in place of the RTL (``AXL_NETLIST``: ``dv/gls/axl_l2c.sv`` gives the netlist the top level's
  parameters and packed ports; the testbench's probe and cover blocks, which reach into the RTL
  hierarchy, are left out) and runs ``GLS_TEST`` (``smoke``, the main-path read and write test
  of the test plan) with its data checked by the scoreboard against the reference model.
* the X check, ``dv/gls/axl_gls_xcheck.sv`` in Icarus Verilog (four-state): every flop starts
  at X, the inputs are held idle, both resets are asserted at time zero and released after 20 core
  cycles, and from 4 cycles after the assertion to 2,000 cycles after the release every control
  output is sampled at each falling core clock edge: ``s_axi_awready_o``, ``s_axi_wready_o``,
  ``s_axi_bvalid_o``, ``s_axi_arready_o``, ``s_axi_rvalid_o``, ``s_axi_rlast_o`` (every
  requester port), ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
  ``m_axi_bready_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o`` (every manager port),
  ``pready_o``, ``pslverr_o``, ``irq_err_o``, ``irq_maint_o``, and the way power requests
  ``pwr_ret_req_o`` and ``pwr_off_req_o`` (every way; their acknowledges ``pwr_ret_ack_i`` and
  ``pwr_off_ack_i`` are wired back from them, as a power controller that answers at once): 15
  groups. The check prints each output and fails on any X or Z bit.

Layout results
--------------

This revision (the tree at the revision's start, with the layout flow settings below; this
revision's RTL changes, in the bank's front end and miss side, the weighted arbiter, the
request crossbar and the memory-side manager's paths, touch none of the three units that
passed), under the constraints with hold at the ports (``syn/axl_unit.sdc``: maximum input and
output delays of 30% of the period, minimum delays of 0, the x2 buffer driving every input,
4 fF on every output; ``Constraints`` above), Controller, each unit with ``make pnr-one
PNR_ONE=<unit> PNR_PRESET=controller PNR_CORES=2``, at most four long jobs at a time (layouts,
the whole Gateway synthesis and the netlist test) beside simulation builds on the shared
machine (load 8 to 18 on 8 cores); figures printed by ``syn/pnr_report.py`` with the
arguments that ``make pnr-report`` gives it, for each layout alone. Slack in ps; setup at the
slow corner, hold at the slow (WC) and the fast (BC) corner; time and peak memory from
GNU ``time`` around ``make pnr-one``:

========================  ======  =======  =====  ======  =====  =======  ======  ======  ========
unit                      cells   area     util.  nets    DRC    setup    hold    hold    time,
                                  um2             routed  viol.  WC       WC      BC      memory
========================  ======  =======  =====  ======  =====  =======  ======  ======  ========
``axl_prefetcher``        5,005   640.8    43.5%  4,967   0      +590.4   +44.5   +17.9   25 min,
                                                                                          3.5 GB
``axl_resp_xbar``         2,171   180.8    68.4%  2,329   0      +246.1   +9.1    +0.9    15 min,
                                                                                          1.3 GB
``axl_part_ctrl_track``   6,612   810.3    43.3%  6,953   0      +307.4   +43.3   +9.7    32 min,
                                                                                          4.4 GB
========================  ======  =======  =====  ======  =====  =======  ======  ======  ========

Each passes: every net routed, no router DRC violation, no setup or hold violating endpoint at
either corner, no slew, capacitance or fanout violation. Worst paths: ``axl_prefetcher`` setup
``evt_valid_i`` to ``evt_drop_o[0]`` (input to output), hold ``cfg_i[287]`` into
``hash_mask_q[48]`` (BC); ``axl_resp_xbar`` setup ``bank_rdata_i[266]`` to ``port_rdata_o[44]``,
hold ``bank_wack_i[7]`` into ``port_wack_valid_o[1]`` (BC); ``axl_part_ctrl_track`` setup
``fe_sp_pend_ways_i[22]`` to ``sp_busy_ways_o[6]``, hold ``port_req_i[187]`` into
``gen_port[1].wr_way_q[44]`` (BC). The hold repair after the clock tree inserted 230, 9 and 120
buffers (for 265, 24 and 721 endpoints with hold violations); after global routing it found
none. ``axl_resp_xbar`` is its second attempt (below), run from pin placement on, with the
synthesis and floorplan of the first (under a minute); the 15 minutes are both together.

Layout flow settings of this revision (``syn/config.mk``; no constraint, clock, delay, load or
driving cell changed):

* The clock pin keep-out (``syn/pnr_pins.tcl``, the flow's ``PRE_IO_PLACEMENT_TCL``). The first
  attempt of ``axl_resp_xbar`` (1,120 pins on a die of 18.4 um: 1,412 pin positions at one track
  between pins, 706 at two) passed every step to detailed routing (hold met with 9 buffers);
  the detailed router had 530 violations after its first iteration and 2 after its fourth, and
  kept those 2 to its twelfth, where the run was stopped (17 minutes, 2.1 GB): ``Metal Spacing`` on
  M5 at the top edge, between the clock pin ``clk_i`` and the pins on the tracks on either side
  of it (``port_wack_o[8]`` and ``port_wack_o[0]``, 0.024 um away). The routed design shows why:
  the clock tree step routes the clock nets, the one from ``clk_i`` included, under a
  non-default rule of twice the minimum spacing (``CTS_NDR_0``, 0.048 um on M5), and pins do not
  move. The register block's earlier layout had the same two violations next to its clock pin
  (it keeps two tracks between all pins). Now every layout at one track places ``clk_i`` first,
  on the M5 track nearest the middle of the top edge, and keeps the pin placer off the two tracks
  on each side (``AXL_CLK_PIN_KEEPOUT``); every other pin keeps one track and the placer's own
  position. The second attempt routed with 0 violations after its fourth iteration. The
  prefetcher and the partition tracker were laid out before the setting; their clock pins (on M4,
  the left edge) had no pin within 0.2 um, so the rule was met there without it.
* The request crossbar's global routing (``syn/pnr_pre_grt.tcl``, the flow's
  ``PRE_GLOBAL_ROUTE_TCL``, which also applies the hold cells of ``syn/pnr_hold_cells.tcl``): the
  first attempt of ``axl_req_xbar`` (6,540 cells synthesized; 3,097 pins, 1,317 of them on the
  bottom edge and 1,200 on the right one, a pin on every track there) met hold after the clock
  tree (116 buffers for 1,355 endpoints) and then stopped in global routing after 30 extra
  iterations (18 minutes, 0.6 GB): 10 tracks of overflow, one in each of ten routing cells
  along the right edge (7 on M6), among the port write line data inputs
  (``port_wlb_rdata_i``) and the bank write data outputs (``bank_wdata_o``), with the platform's
  25% of each layer's tracks held back. The router suggested 12%; ``AXL_GRT_LAYER_ADJUSTMENT``
  sets it for this unit only, before global routing (placement is unchanged by it). The
  second attempt (from global routing on) routed globally with no overflow; its detailed router
  went from 4,493 violations to 3 in nine iterations and kept 3 to its twelfth (62 minutes,
  4.8 GB), where it was stopped:
  two of the three were the clock pin spacing above (``clk_i`` on the bottom edge, between
  ``cfg_i[260]`` and ``port_req_i[17]``), the third a short of a signal to a VSS via on M3. The
  keep-out was then made the rule for every unit at one track, and the third attempt started
  from pin placement.

Runs of this revision that did not pass or did not end:

* ``axl_regs`` (19,913 cells synthesized, 2,296 pins at two tracks on a die of 85.0 um): the
  hold repair after the clock tree inserted 434 buffers for 2,791 endpoints, and global routing
  ended with no overflow (18.6% of the tracks used); the machine's out-of-memory handler then
  stopped it (signal 9) in the detailed router's first iteration, after 48 minutes there and 89
  minutes in all, at 6.7 GB of its own, with the whole Gateway synthesis (about 5 GB and ABC at
  1.4 GB), the netlist test's Verilator build (2.2 GB) and simulation builds of other work
  (about 7.4 GB) on the machine's 23 GB. Not run again: its detailed routing needs that memory for
  more than an hour. The layout would not have passed on these constraints in any case: after
  global routing the repair left 38 endpoints with setup violations, worst -908.2 ps (a
  recovery check, at BC, from ``presetn_i`` to the reset of the core-side request synchronizer
  ``u_cdc_req.u_sync_req.sync_q[0]``), and 8 with hold violations, worst -173.7 ps (a removal
  check from ``presetn_i`` to ``u_cdc_rsp.u_sync_ack.sync_q[1]``). The path runs through the
  reset synchronizer's test mode bypass (``axl_reset_sync``: in test mode the raw reset passes),
  from the APB reset into flops of the core clock: the top-level constraints hold ``test_en_i``
  at 0 (functional mode), the unit constraints ``syn/axl_unit.sdc`` do not, so the register
  block, the one layout unit with a ``test_en_i`` port, was timed with the bypass open. The
  unit constraints now hold ``test_en_i`` at 0 as the top-level ones do (read back on this
  unit's synthesized netlist: the worst ``presetn_i`` path then ends at the APB side's own
  register, +6,740.6 ps); the unit has not been laid out again under them.
* ``axl_req_xbar``: first and second attempt above. The third attempt (from pin placement, with the
  clock pin keep-out and the global routing setting) was in detailed routing when this revision was
  closed (its first iteration ended with 4,365 violations): hold met after the clock tree (157
  buffers for 1,267 endpoints) and after global routing (3 for 5), global routing with no overflow,
  worst setup slack after global routing +0.1 ps (``bank_bw_stop_i[2]`` to ``bank_req_o[5]``,
  input to output, the arbitration path of the synthesis results).
* ``axl_port_fe`` (29,740 cells synthesized, 1,608 pins on a die of 128.5 um): its first attempt was
  stopped by hand in the clock tree step (43 minutes) when the keep-out became the rule: its clock
  pin (M5, bottom edge) had pins 0.048 um away on both sides, the failure above. The second attempt
  (from pin placement on) was in detailed routing when this revision was closed. After the clock
  tree its hold repair stopped short (``Unable to repair all hold violations``): 3,255 endpoints
  violated hold, the worst -301.5 ps, and it left -151.7 ps (total -489 ps), at the write data and
  address inputs of the reorder buffer's RAM macros (``u_rob``); the repair after global routing
  then met hold (7 buffers for 4 endpoints, worst +0.4 ps), but left a setup violation of -66.1 ps
  at the slow corner, from ``rdata_i[262]`` into ``u_rob.started_q[26]`` (an input into a register,
  behind the 30% input delay), which detailed routing does not repair: this layout is expected to
  fail setup there.
* ``axl_bank_arrays`` (6,381 cells synthesized with 27 RAM macros, 2,582 pins, die 159.0 um):
  the first attempt stopped in detailed placement (15 minutes, 0.6 GB): 11 output buffers of
  the read code pins (``da_rcode_o``), placed by the flow next to their pins on the bottom edge
  in the 4.8 um between two RAM macros that the macro placer had put along that edge (each
  with its 2 um halo), could not be legalized. The macro placer's fence is now the core less
  5 um on every side for this unit (``syn/pnr_macro_fence.tcl``, the flow's
  ``PRE_MACRO_PLACE_TCL``; ``AXL_MACRO_EDGE_MARGIN``). The second attempt (from macro
  placement on) passed detailed placement with no violation and stopped in the clock tree step
  (18 minutes, 0.6 GB): its hold repair (1,315 endpoints, the worst -245.5 ps, a removal check
  into ``inj_tag_done_o``, most of the rest at RAM macro inputs) resized 349 cells and added
  hold buffers until -4.5 ps was left (at a data array macro's ``wd_in[1]``), and the
  placement of 8 of its hold buffers could not be legalized (``Detailed placement failed in
  CTS``). Not run again (no time left); where the hold buffers were placed was not analysed.
* ``axl_bank_miss``, ``axl_bank_back`` and ``axl_bank_front`` (21,000 to 44,000 cells; at the
  register block's 6.7 GB for 20,000 cells, the two largest need 10 GB or more in detailed
  routing) were not started: no slot of the four was free for them before this revision was
  closed, and none of them could have ended by then.

The revision before, under the same constraints, Controller, each unit with ``make pnr-one
PNR_ONE=<unit> PNR_PRESET=controller PNR_CORES=2``, up to three at a time beside the netlist
test and simulation builds on the shared machine (load about 19 on 8 cores: ``axl_part_ctrl``
took 14 minutes against 3 on an earlier revision, ``axl_err_log`` 67 against 26); figures
printed by ``syn/pnr_report.py`` through ``make pnr-report`` (the tree of each below the
table). Slack in ps; setup at the slow corner, hold at the slow (WC) and the fast (BC)
corner:

========================  ======  =======  =====  ======  =====  =======  ======  ======  ========
unit                      cells   area     util.  nets    DRC    setup    hold    hold    time,
                                  um2             routed  viol.  WC       WC      BC      memory
========================  ======  =======  =====  ======  =====  =======  ======  ======  ========
``axl_part_ctrl``         542     51.1     45.4%  487     0      +943.7   +7.3    +1.1    14 min,
                                                                                          1.1 GB
``axl_scrubber``          508     53.6     47.9%  733     0      +849.0   +10.0   +2.0    33 min,
                                                                                          1.1 GB
``axl_err_log``           2,262   222.5    49.9%  2,725   0      +602.9   +15.3   +5.1    67 min,
                                                                                          1.3 GB
``axl_maint_engine``      5,669   728.7    47.4%  5,920   0      +306.2   +26.4   +9.1    69 min,
                                                                                          5.2 GB
``axl_mem_mgr``           3,222   394.3    53.8%  3,262   0      +451.2   +19.4   +6.7    19 min,
                                                                                          1.7 GB
========================  ======  =======  =====  ======  =====  =======  ======  ======  ========

Each passes: every net routed, no router DRC violation, no setup or hold violating endpoint at
either corner, no slew, capacitance or fanout violation. Setup at the fast corner is larger
than at the slow one in every layout. The worst hold paths now start at a port (an input into
its first register, or ``rst_ni`` into a register's asynchronous reset, a removal check): the
flow's hold repair after the clock tree inserted 35, 9, 135, 639 and 543 hold buffers for
them (found 48, 22, 101, 596 and 433 endpoints with hold violations). Under the constraints
before, the worst hold path of each layout was between two registers, +37.1 to +51.3 ps. The
first three
were laid out on the tree at that revision's start with the repair's x2 buffers only;
``axl_maint_engine`` (its second attempt, below) on the tree with that revision's RTL changes
merged (none in the unit) and the library's hold buffers allowed: 638 ``HB4xp67`` and 469
``BUFx2`` in its final netlist; its worst setup path, ``split_cmd_valid_i`` to
``pwr_cmd_ready_o`` (input to output), has +306.2 ps against +482.2 ps before, the input now
driven by a buffer and the output loaded. ``axl_mem_mgr`` (its second attempt, below) on the
tree with that revision's arbiter change (the memory-side manager's AR and AW order), with the
hold buffers allowed and the repair's limit at 100% of the cells: 543 ``HB4xp67`` and 522
``BUFx2`` in its final netlist, utilization 53.8% (46.6% before), worst hold path from
``wb_rd_data_i`` into the W skid buffer's data.

Runs of that revision that did not pass or did not end:

* ``axl_maint_engine``, first attempt (before the hold buffers were allowed): after the clock
  tree 596 endpoints violated hold, the worst -131.2 ps at the slow corner (``rst_ni`` into the
  reset of a command queue counter, a removal check; the register inputs behind the command
  and walk ports next), the clock tree's insertion delay at those registers being the most of
  it. The repair inserted 1,008 x2 buffers, reached its limit of 20% of the unit's cells at
  -87.8 ps and stopped the flow in the clock tree step. The second attempt, with the hold
  buffers allowed, passes (table above): the repair met hold with 639 buffers.
* ``axl_resp_xbar``: every step to detailed routing passed (the hold repair met hold with 13
  buffers at the clock tree and found no violation after global routing); the detailed router
  kept 2 metal spacing violations on M5 through 20 iterations (about 65 minutes) and the run
  was stopped by hand to free memory after the out-of-memory kill below. Under the constraints
  before, the same unit routed with no violation (table below). Not run again (no time left).
* ``axl_part_ctrl_track``: hold met after the clock tree (273 buffers for 721 endpoints, the
  worst -110.3 ps, ``rst_ni`` into the reset of a pending-request register); the run was
  stopped by the machine's out-of-memory handler (signal 9) in detailed routing after 93
  minutes (2.4 GB of its own, with the machine's 23 GB taken by simulation builds, this netlist
  test's Icarus build and the other layouts). Not run again (no time left).
* ``axl_mem_mgr`` (on the tree with that revision's arbiter change), first attempt, with the
  hold buffers allowed: after the clock tree 433 endpoints violated hold, the worst -109.0 ps
  (``rst_ni`` into the AR skid buffer's valid), most of them data bits of the W and AR skid
  buffers fed straight from input ports, each needing a delay chain of its own; the repair
  inserted 536 buffers, reached its limit of 20% of the cells at -75.0 ps and stopped the flow.
  The limit is now 100% (``syn/pnr_hold_cells.tcl``); the second attempt passes (table above).

Not run on that revision, and why: ``axl_req_xbar`` (weighted round-robin arbiter),
``axl_prefetcher`` (prefetch issue) and ``axl_regs`` (register port crossings) were to be laid
out after their RTL changes of that revision had been merged; the changes were merged at once,
about two hours before that revision was closed, with three layouts of the unchanged units
running, and at this machine's load none of them could end in the time left (the register
block's last layout needed 174 minutes and 6.2 GB alone). The bank's parts (21,000 to 44,000
cells, hours each) could not end in time either. ``axl_port_fe`` was not in
that revision's runs.

Not laid out again on that revision (their figures, as of the revision before it, under the
constraints of then: each port's delay one 30% figure for setup and hold, so that no path from
or to a port was hold-checked, and no driving cell or load; each on an earlier tree, before
that revision's RTL changes):

========================  ======  =========  =====  ==========  ========  ======  ======  ========
unit                      cells   area um2   util.  nets        DRC       setup   hold    time,
                                                    routed      viol.     WNS     WNS     memory
========================  ======  =========  =====  ==========  ========  ======  ======  ========
``axl_resp_xbar``         1,540   123.7      70.4%  1,719       0         +338.7  +51.3   51 min,
                                                                                          2.0 GB
``axl_part_ctrl_track``   6,488   796.8      42.5%  6,814       0         +332.2  +45.0   59 min,
                                                                                          4.6 GB
``axl_prefetcher``        4,656   604.2      42.0%  4,621       0         +709.0  +35.5   103 min,
                                                                                          4.5 GB
``axl_regs``              20,524  2,547.8    45.4%  20,028      2         +413.7  +22.1   174 min,
                                                                                          6.2 GB
========================  ======  =========  =====  ==========  ========  ======  ======  ========

Setup and hold there are the worst over both corners. ``axl_regs`` failed (2 router DRC
violations at one track between pins; laid out again with two tracks, ``syn/config.mk``, it was
stopped by the machine's out-of-memory handler in detailed routing after 111 minutes at 6.2
GB). ``axl_req_xbar`` and ``axl_port_fe`` have no layout that ended, and the bank's parts
(``axl_bank_arrays``, ``axl_bank_back``, ``axl_bank_miss``, ``axl_bank_front``) none that was
finished. The list prefetcher ``axl_list_pf``, the bandwidth regulation unit ``axl_bw_reg``,
the way power controller ``axl_pwr_ctrl`` and the bank map are not yet layout units of
``PNR_UNITS``.

Netlist test results of this revision (Controller, the tree at the revision's start, on the
shared machine beside the layouts and the whole Gateway synthesis): ``make gls
GLS_PRESET=controller`` passed, in 1 hour 49 minutes. The flow's synthesis of the whole top
level took 43 minutes (1.3 GB; 208,563 cells in its statistics, area 46,657 um2 with the RAM
macros; 208,431 standard cells in the netlist). The X check (Icarus: build 22 minutes, run 4
minutes) passes: all 15 control output groups known from 4 cycles after the reset assertion to
2,000 core cycles after the release. ``smoke`` passes on the netlist (Verilator: 1,649 s front
end, 594 s C++, 2,076 CPU seconds; 229 reads and 65 writes on each port checked by the
scoreboard against the reference model, 0 errors, and the final image of 198 lines compared
with 0 bad). With 208,563 cells the synthesized Controller is above the 40,000-cell limit, so
``make pnr`` lays it out unit by unit (Layout results above).

Netlist test results of the revision before (Controller, on the shared machine): ``make gls
GLS_PRESET=controller`` ran the flow's synthesis of the tree at that revision's start (the
register, arbiter, prefetcher and bank changes of that revision not in it; 2 h 12 min under
the machine's load, 206,690 cells); the flow's next step, which loads the netlist with the
constraints, then stopped: the constraints had been updated meanwhile with the false paths to
the register block's new reset synchronizers, which that netlist does not have (the
constraints stop on a pattern that matches nothing, by design). The two test steps were then
run by hand on that netlist with the commands of ``make gls``: the X check (Icarus: build 529
s and 2.8 GB, run 200 s) passes, every one of the 15 control output groups, the way power
requests ``pwr_ret_req_o`` and ``pwr_off_req_o`` among them, known from 4 cycles after the
reset assertion to 2,000 core cycles after the release. ``smoke`` then passes on the netlist
(Verilator: 1,355 s front end, 860 s C++, 2,763 CPU seconds; 229 reads and 65 writes on each
port checked by the scoreboard against the reference model, 0 errors). ``make gls`` has not run on the tree with this
revision's RTL changes (its synthesis alone takes more than two hours at this load).

The revision before that (``make gls``, Controller, the flow's synthesis of the tree at its start,
209,579 cells): the X check of the 13 groups of then passed once the clock gate cell had its
model (``dv/gls/cells``), and ``smoke`` passed on the netlist (Verilator: 727 s front end, 420
s C++; 229 reads and 65 writes on each port checked by the scoreboard against the reference
model, 0 errors): ``make gls`` passed.

Netlist test results of an earlier revision (``make gls``, Controller, the netlist of the
synthesis above):

* X check (Icarus): 13 of the 14 output groups were known from 4 cycles after the reset
  assertion to 2,000 cycles after the release; ``m_axi_wlast_o`` was X throughout, during reset
  and after it. Cause: the memory-side manager drove WLAST straight from the head of its W beat
  queue, whose storage is not reset. The outputs toward memory are now registered (the W beat
  leaves from a skid buffer's output register, a datapath register without reset), so WLAST is
  again defined only while WVALID is high, as AXI reads it; gating it with WVALID would put a
  gate on a registered output. WLAST is therefore no longer one of the checked groups (the
  control outputs are the valid, ready and interrupt outputs; RLAST of the requester ports,
  from a reset register, stays in). The netlist has not been synthesized again since, so the X
  check has not been rerun on the current RTL. The Icarus build of the 273,449-cell
  netlist took 34 minutes and 2.7 GB, the 2,040 simulated cycles 5 minutes.
* ``smoke`` on the netlist (Verilator): not run; ``make gls`` stops at the failed X check, and
  a build of the testbench with the whole netlist did not fit in the time and memory left on
  the shared machine.

Not run, and why: the layouts of every unit but the response crossbar and the memory-side
manager (about an hour each for a few thousand cells on the shared machine, one at a time),
and the bank's layout (above); ``make pnr`` as one command on this tree (its steps were run one
by one: the top-level synthesis by ``make synth SYN_PRESET=controller``, whose results the
layout work folder reused, and each unit by ``make pnr-one PNR_ONE=<unit>``); the whole
Controller's timing before placement.

