Register block
==============

``axl_regs`` (rtl/regs) is the APB4 register port of the cache. The register map is in the
Registers chapter; this chapter describes the structure and timing.

Structure
---------

* ``axl_regs_apb`` (APB clock domain): in the setup phase it loads a request register
  {write, address, write data, strobes} (strobes zero on reads) and raises the request valid,
  or, while the crossing is in reset, once it is out of reset. The access phase waits until the
  response comes back, takes it into the output registers and drives ``PREADY`` high for the
  next cycle with ``PRDATA`` and ``PSLVERR`` (zero in every other cycle). ``PREADY``,
  ``PRDATA`` and ``PSLVERR`` come straight from those registers, so no APB output is
  combinational from an input or from the response synchronizer; this costs one APB cycle an
  access.
* ``axl_cdc_hs`` (request, APB to core) and ``axl_cdc_hs`` (response, core to APB): four-phase
  request/acknowledge synchronizers from the common cells. The request register stays stable
  from the setup phase to the end of the transfer, so each crossing word comes from flops of
  its source domain.
* ``axl_regs_core`` (core clock domain): takes a request only while its response register is
  empty, decodes the word offset into a register select and an access type, performs the write
  (byte-strobed merge) or the side effect in that cycle, and loads the response register with
  the read data (0 for writes) and the error flag.

Resets of one domain alone. Each ``axl_cdc_hs`` brings each reset into the other domain
through a reset synchronizer (Common cells chapter), so a reset of either domain clears both
halves of both crossings at once. The request crossing's half resets (``src_rst_no`` in the APB
domain, ``dst_rst_no`` in the core domain: low while either reset is, released on the domain's
own clock) also clear the state that belongs to the transfer beside the crossing: in
``axl_regs_apb`` the request valid and a flag that the current transfer's request was sent, in
``axl_regs_core`` the response register. No request or response of a transfer from before the
reset is left anywhere, so none is taken for a later transfer:

* Core reset alone: if the current transfer's request was sent and its response not yet taken,
  the flag is cleared with the crossing, and the transfer completes in its access phase with
  ``PSLVERR`` and ``PRDATA`` 0, also while the core reset is still asserted. Its write, if the
  core side performed it, is undone by the reset with every other register. A transfer set up
  while the crossing is in reset keeps its request until the APB half of the crossing is out of
  reset (the core reset's release passes the top level's reset synchronizer, two core edges,
  and the crossing's, two APB edges) and issues it one APB cycle later.
* APB reset alone: the APB side is reset with its requester; the core side's response register
  and the crossings' core halves are cleared too, so a response to the cut transfer is never
  sent, and the next transfer after the release is performed normally. A write of the cut
  transfer is performed if the core side took its request before the reset reached it, else
  not; the registers keep their values.

``PREADY`` therefore never waits for a response that cannot come: a transfer waits only for its
own answer or, while the core domain is in reset, for the release of that reset.

``axl_regs_core`` holds the configuration registers, the interrupt status and enables and the
error injection fields, performs the error check and the write, and selects the read data; it
instantiates the other parts of the core side:

* ``axl_regs_dec``: the decode of the word offset into the register select and access kind
  (``axl_regs_pkg``), the event counter index, the word selects of the register groups below
  and the read data of the read-only registers (ID, VERSION, CONFIG0 to CONFIG2, STATUS, the
  error log, SP_STATUS, MAINT_STATUS, SCRUB_PASS_COUNT). The register map's offsets are
  written there once.
* ``axl_regs_cnt``: the event counters (HIT_COUNT to PF_DROP_COUNT, PART_HIT_COUNTi,
  PART_MISS_COUNTi) with their clear-by-write.
* ``axl_regs_mnt``: MAINT_CMD, MAINT_START_LO/HI, MAINT_END_LO/HI, MAINT_SET_WAY, the command
  push toward the maintenance engine (``mnt_cmd``) and the SP_WAYS request toward partition
  control (``sp_req``), with their refusal rules.
* ``axl_regs_pf``: PF_MSHR_RESERVE and PF_BOUNDARY, with the refusal of a boundary above
  2 MiB.
* ``axl_regs_lpf``: the list prefetcher group, 0x200 to 0x2FF (``axl_lpf_ctl_t`` toward the
  list contexts, their status and counters, the LPF_DONE and LPF_ERR interrupt pulses; List
  prefetcher chapter).
* ``axl_regs_bw``: the bandwidth regulation group, 0x300 to 0x3FF: BW_WINDOW, the
  per-partition limits and quotas (``axl_bw_cfg_t`` toward the regulation unit, Bandwidth
  regulation chapter), the per-partition counters of throttled cycles and charged lines, and
  the read-only state.
* ``axl_regs_pwr``: the way power group, 0x400 to 0x4FF (``axl_pwr_cfg_t`` toward the way power
  controller, the way states, the cycle and wake counters and each bank's gated-cycle counter;
  Way power gating chapter).

``axl_regs_spare``, the bank sparing group 0x500 to 0x53F (read-only status of the bank map;
Bank sparing chapter), sits beside ``axl_regs_core`` in ``axl_regs`` and gives it the group's
read data, which words exist and the scratchpad aperture shrink.

Each register group is a module of its own. Toward ``axl_regs_core`` it takes a word select
(or the word offset within its range), the write data and strobes and a write strobe of an
accepted write, and gives a refusal, its read data and, for a group with gaps, whether the word
names a register (the read-only sparing group: the word in, its read data and whether it exists
out); toward its unit it drives configuration fields and reads status. A group takes
one select value in ``axl_regs_pkg``, a branch for its word range in the decode of
``axl_regs_dec``, and, in ``axl_regs_core``, its instance, its refusal in the error check and
its read data in the read multiplexer. Offsets of a group that name no register answer PSLVERR.

There is one access in flight at a time, as APB allows; an access takes about two synchronizer
delays in each direction plus one core cycle and the APB output register (about 8 APB cycles
at 100 MHz APB and 500 MHz core, more when the APB clock is the faster one).

Core side
---------

All configuration registers, the interrupt status and enables, the event counters and the
error-log clear are core-domain flops with asynchronous reset; ``cfg_o`` is driven from them and
from constants, so units read their configuration
without synchronizers. Quasi-static fields may change only by a register write; the hash masks
are protected by refusing the write while any configured bank reports a valid line.

* Error-log clear: a write of 1 to ERR_CLEAR bit 0 (with its strobe) gives a one-cycle pulse on
  ``err_log_clear_o``.
* Error interrupt: the status bit sets in the cycle the error log's uncorrectable counter is
  seen above its value of the previous cycle (after a clear, above zero). The log counts every
  uncorrectable and downstream error, so each one sets the bit, until the counter saturates.
* ``irq_err_o`` and ``irq_maint_o`` are flops loaded with status and enable of the next state,
  so they follow a status change or an enable write in the same edge.
* Event counters: 32-bit, each cycle adds the number of configured banks pulsing the event; a
  write loads zero plus that cycle's events. A per-partition counter adds the configured banks
  whose ``evt_hit`` (``evt_miss``) pulses with ``evt_dem_part`` equal to its partition.
* Maintenance interrupt: the status bit sets in a cycle where ``status_i.mnt.done`` or
  ``status_i.sp.done`` pulses.
* Maintenance command push: a MAINT_CMD write with PUSH is accepted only while
  ``mnt_cmd_ready_i`` is high in its access cycle and KIND is not 3; the command (fields as
  written, range and set/way registers, ``zero`` 0) is loaded into an output register and
  ``mnt_cmd_valid_o`` is high for the next cycle. The engine's queue is filled only by the
  register block, and the next access comes several core cycles later, so ready is still high
  then (an assertion checks it).
* SP_WAYS: a write with PSTRB[0] is accepted while ``status_i.sp.busy`` is low and the count is
  at most ways minus one; it gives a one-cycle ``sp_req_valid_o`` with ``sp_req_ways_o`` from a
  register in the next cycle. Partition control raises ``busy`` in the cycle after that pulse,
  before the next access can be performed.
* SCRUB_INTERVAL drives ``cfg_o.scrub_interval``; SCRUB_PASS_COUNT reads
  ``status_i.scrub_pass``. ``cfg_o.sp_ways`` and ``cfg_o.sp_alloc_off`` are driven 0: the top
  level replaces them with partition control's registers.

Error log
---------

``axl_err_log`` (rtl/ecc) takes one ``axl_err_evt_t`` per bank and cycle. The first event since
reset or clear is stored (valid, kind, bank, set, way, word, line address, syndrome); among
banks reporting in the same cycle the lowest bank is stored and the others count and set the
overflow flag. The bank field is the input index. Every event increments the correctable
counter (kinds ``*_CE``) or the uncorrectable counter (all others), both 16 bits and saturating;
a cycle adds up to the bank count. ``clear_i`` empties the log; events of the clear cycle are
recorded into the emptied log. Latency one edge.

Verification
------------

``dv/unit/regs/tb_axl_regs.sv`` runs the whole block twice from reset, with an APB clock of 10.3 ns
and of 3.1 ns against a 2.0 ns core clock, and checks against the register map typed in the test:
reset values of every register and of ``cfg_o``; STATUS against the bank status inputs (absent
banks ignored); byte strobes; read-back masks (scratchpad alignment, way masks, reserved bits);
PSLVERR for unmapped offsets, read-only registers and a hash mask write while each configured bank
holds a valid line (and none for an absent bank); MAINT_CMD pushes with the modelled queue ready
and not ready and with the reserved kind (the pushed command compared field by field, nothing
pushed when refused); SP_WAYS writes while busy, above ways minus one and without PSTRB[0] (request
pulses compared); MAINT_STATUS, SP_STATUS and SCRUB_PASS_COUNT against driven status values; the
maintenance interrupt from both done pulses; the per-partition counters against the test's own
sums; that refused writes change nothing; the error-log view; exactly one clear pulse per ERR_CLEAR
write of bit 0; interrupt set, mask, write-one-to-clear and re-trigger after a log clear with the
irq outputs; the event counters against the test's own sum of random pulses, and their clear. Every
access must complete within 100 APB cycles. Run for Gateway, Controller and Midpoint with
``-GPreset``. It asserts both resets together; a reset of one domain alone during a transfer is
exercised at the top level by ``apb_reset`` (reads and writes cut by a core reset or by an APB
reset: the answer of each, PRDATA 0 beside PSLVERR, and the register after a cut write; Test plan)
and in the crossing cell's own testbench and proof (Common cells chapter). The error log is
exercised at the top level only.
