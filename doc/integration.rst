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
also be released asynchronously. Assert both together for a full reset. After the core reset
releases, each bank initializes its tags (one set per cycle: 256 cycles on Gateway); AR and AW
are not accepted until then. With ``test_en_i`` high the reset synchronizers are bypassed and
the resets act directly; keep ``test_en_i`` low in functional mode.

Interrupts
----------

``irq_err_o`` (errors logged: ECC, downstream errors) and ``irq_maint_o`` (maintenance command
or scratchpad resize completed; nothing raises it yet, see the Architecture chapter, section
"Implementation status") are active-high levels from core-domain flops. Each is set by a
status bit, masked by its enable register and cleared by writing one to the status bit over
APB. Synchronize them if the interrupt controller runs on another clock.

Manager-port ID scheme
----------------------

Manager port ``m`` serves banks ``m x BanksPerMport`` to ``(m + 1) x BanksPerMport - 1``
(``BanksPerMport = banks / manager ports``). Its 6-bit AXI ID is ``{bank within the port [1:0],
MSHR or eviction buffer index [3:0]}``; no two outstanding transactions share an ID, so the
memory controller may return R and B in any order across IDs. Refills are WRAP bursts starting
at the critical beat (INCR when that is beat 0) and write-backs INCR bursts, both of one line
(``AxLEN`` = beats a line minus one, ``AxSIZE`` = log2(MW/8)); ``AxCACHE`` = 4'b0011, ``AxPROT``
= 0, ``AxLOCK`` = 0, ``AxQOS`` = 0, ``AxUSER`` = partition ID, ``WUSER`` = poison bit of the beat.
The memory controller must accept ``AxUSER`` and ``WUSER`` or leave them unconnected, and must
return SLVERR for reads of data written with ``WUSER`` set if poison is to be kept in memory.

Requester-port user bits
------------------------

``AxUSER`` = {prefetch hint [1:0], partition ID [2:0]}. Hint 0 is the default, 1 means no
prefetch, 2 marks a stream, 3 acts as 0. Partition IDs at or above the configured count use
partition 0.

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
* Input and output delays on every port, 30% of the period of the port's domain (600 ps on the
  AXI ports, the core reset, ``test_en_i`` and the interrupts; 3 ns on the APB port and
  ``presetn_i``). The budget gives the block on the other side of the port (interconnect, DRAM
  controller, APB bridge) 30% of the cycle for its clock-to-output and wire before an input, or
  its wire, logic and setup after an output, and leaves the cache 70% (1.4 ns at 500 MHz) for
  its logic between the port and its first or last register. An integrator whose interconnect
  has a different split changes the two figures at the top of the file.
* ``test_en_i`` held low by case analysis (functional mode).
* The two clocks in asynchronous clock groups, declared with ``-allow_paths`` so that the
  exceptions below stay in force (without it the clock groups would override them), and:

  - false paths to the first flop of each synchronizer (register ``sync_q[0]`` of ``axl_sync``),
    which samples the other domain by design;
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
then times the netlist at the slow corner with ``syn/axl_l2c.sdc`` (``syn/sta.tcl``, run by
OpenROAD, whose timer is OpenSTA) and prints, through ``syn/synth_report.py``, the worst setup
slack of each path group, the number of violating endpoints, the 20 worst paths with their
start and end points, the paths between the clock domains and the cell and macro counts. It
fails when the flow or the timing run fails or a report section is missing or cannot be
parsed; timing violations are printed, not turned into a failure. The work folder is
``build/synth/<preset>`` (``sta_paths.txt`` there has the full worst paths). ``make synth
SYN_TOP=<unit>`` synthesizes one unit on its own instead (for example ``axl_req_xbar``), with
the unit's default configuration (Gateway) and ``syn/axl_unit.sdc``, which gives the unit's
ports the same 30% boundary budget on the core clock. ``make synth-timing`` (with the same
variables) repeats only the timing run on the last netlist.

Before timing, the netlist gets the two steps the flow itself applies before placement: the
technology mapper's buffers are removed (it builds chains of buffers of ten loads each on nets
of many loads, and leaves nets into macro pins unbuffered, so that those nets rather than the
logic would set the slack), and slew, capacitance and fanout are repaired by buffering
(``remove_buffers``, ``repair_design -pre_placement``). No gate is resized for timing.

Before placement the clocks are ideal, the nets have no wire load and the reset nets are not
buffered, so only data pins are timed: recovery and removal checks of the asynchronous reset
pins are left to layout. The synthesis settings raise the flow's limit on inferred flop
arrays (``SYNTH_MEMORY_MAX_BITS``) from 4,096 to 8,192 bits, as the bank's read-response queue
(eight entries of 523 bits, flops by design) is just above the default. ``make synth`` is not
part of CI (``make lint elab test``).
