Interfaces
==========

This chapter fixes every link between the units of Axial-L2C and the port list of every unit
module. Types, widths and encodings are those of ``rtl/pkg/axl_pkg.sv``; this chapter names them
and gives their handshakes and timing. A unit's own chapter under ``doc/units`` describes its
inside; it may add internal signals but never changes a port listed here without this chapter
being changed first.

Conventions
-----------

* Clock ``clk_i`` (core, 500 MHz) and reset ``rst_ni`` (active low, asserted asynchronously,
  released synchronously by ``axl_reset_sync``) on every core-domain unit.
* ``_i`` and ``_o`` ports; ``_q`` register outputs, ``_d`` their next state.
* Arrays over ports, banks or manager ports are packed, index 0 first: ``[NumPorts-1:0]``.
  ``NumPorts = Cfg.num_ports``, ``NumBanks = Cfg.num_banks``, ``NumMports = Cfg.num_mports``,
  ``BanksPerMport = NumBanks / NumMports``, ``PortDataW = Cfg.port_data_w``,
  ``MemDataW = Cfg.mem_data_w``.
* Index fields in link structs have the maximum width over all configurations (for example
  ``AXL_MSHR_IDX_W`` = 4 also on Controller, which has four MSHRs); upper bits a configuration
  does not use are zero and receivers may ignore them.
* Byte order: byte ``i`` of a line is ``data[8*i +: 8]``; word ``w`` is ``data[64*w +: 64]``;
  half ``h`` is ``data[256*h +: 256]``; a port beat of ``PortDataW`` bits at byte offset ``o``
  within the line is ``data[8*o +: PortDataW]``.

Link kinds
~~~~~~~~~~

``credited``
  The sender keeps a credit counter per receiving queue, initialised to the queue depth. It
  sends (``valid`` for one cycle with payload) only with a credit and takes one; the receiver
  registers the entry and returns one credit (a one-cycle ``credit`` pulse from a register) when
  it pops it. There is no ready. The sender's ``valid`` may be combinational from its own
  registers; it never depends on a signal of the receiver in the same cycle.

``valid/ready``
  ``valid`` and payload come from a register of the sender (a queue head or an output register)
  and stay stable until ``ready``. ``ready`` may be a combinational function of the receiver's
  registers and of the ``valid`` inputs of the receiver's arbiter (a grant), never of a signal
  that itself depends on ``ready``. Transfer on ``valid && ready``. This is used only where the
  receiver is an arbiter among several registered sources.

``always accepted``
  ``valid`` with payload for one cycle; the receiver has reserved space beforehand and has no
  ready. Used for fill beats and write-back responses (a fill buffer and an eviction entry exist
  before a memory request issues) and for read data and completions reaching a port front end
  (its reorder buffer slot and write tracker exist before a line request issues).

Every FIFO, credit counter and one-hot grant carries concurrent assertions (no push when full,
no pop when empty, credit count within 0..depth, grant one-hot and only to a requester).

Top level: ``axl_l2c``
----------------------

.. code-block:: systemverilog

   module axl_l2c #(
     parameter string    Preset = "gateway",  // "gateway", "controller", "midpoint"
     parameter axl_cfg_t Cfg    = axl_preset(Preset),
     localparam int unsigned NP = Cfg.num_ports,
     localparam int unsigned DW = Cfg.port_data_w,
     localparam int unsigned NM = Cfg.num_mports,
     localparam int unsigned MW = Cfg.mem_data_w,
     localparam int unsigned NW = Cfg.num_ways,
     localparam int unsigned NPB = axl_pbanks(Cfg)
   ) (
     input  logic clk_i,      // core clock
     input  logic rst_ni,     // core reset, active low, asynchronous assert
     input  logic test_en_i,  // test mode: clock gates open, reset synchronizers bypassed
     // AXI4 subordinate ports, one element per requester port
     input  logic [NP-1:0]                  s_axi_awvalid_i,
     output logic [NP-1:0]                  s_axi_awready_o,
     input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_awid_i,
     input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_awaddr_i,
     input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_awlen_i,
     input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_awsize_i,
     input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_awburst_i,
     input  logic [NP-1:0]                  s_axi_awlock_i,
     input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_awcache_i,
     input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_awprot_i,
     input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_awqos_i,
     input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_awuser_i,  // {hint[1:0], partition[2:0]}
     input  logic [NP-1:0][AXL_ATOP_W-1:0]  s_axi_awatop_i,
     input  logic [NP-1:0]                  s_axi_wvalid_i,
     output logic [NP-1:0]                  s_axi_wready_o,
     input  logic [NP-1:0][DW-1:0]          s_axi_wdata_i,
     input  logic [NP-1:0][DW/8-1:0]        s_axi_wstrb_i,
     input  logic [NP-1:0]                  s_axi_wlast_i,
     output logic [NP-1:0]                  s_axi_bvalid_o,
     input  logic [NP-1:0]                  s_axi_bready_i,
     output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_bid_o,
     output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_bresp_o,
     input  logic [NP-1:0]                  s_axi_arvalid_i,
     output logic [NP-1:0]                  s_axi_arready_o,
     input  logic [NP-1:0][AXL_ID_W-1:0]    s_axi_arid_i,
     input  logic [NP-1:0][AXL_PA_W-1:0]    s_axi_araddr_i,
     input  logic [NP-1:0][AXL_LEN_W-1:0]   s_axi_arlen_i,
     input  logic [NP-1:0][AXL_SIZE_W-1:0]  s_axi_arsize_i,
     input  logic [NP-1:0][AXL_BURST_W-1:0] s_axi_arburst_i,
     input  logic [NP-1:0]                  s_axi_arlock_i,
     input  logic [NP-1:0][AXL_CACHE_W-1:0] s_axi_arcache_i,
     input  logic [NP-1:0][AXL_PROT_W-1:0]  s_axi_arprot_i,
     input  logic [NP-1:0][AXL_QOS_W-1:0]   s_axi_arqos_i,
     input  logic [NP-1:0][AXL_USER_W-1:0]  s_axi_aruser_i,
     output logic [NP-1:0]                  s_axi_rvalid_o,
     input  logic [NP-1:0]                  s_axi_rready_i,
     output logic [NP-1:0][AXL_ID_W-1:0]    s_axi_rid_o,
     output logic [NP-1:0][DW-1:0]          s_axi_rdata_o,
     output logic [NP-1:0][AXL_RESP_W-1:0]  s_axi_rresp_o,
     output logic [NP-1:0]                  s_axi_rlast_o,
     // AXI4 manager ports, one element per manager port
     output logic [NM-1:0]                     m_axi_awvalid_o,
     input  logic [NM-1:0]                     m_axi_awready_i,
     output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_awid_o,
     output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_awaddr_o,
     output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_awlen_o,
     output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_awsize_o,
     output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_awburst_o,
     output logic [NM-1:0]                     m_axi_awlock_o,
     output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_awcache_o,
     output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_awprot_o,
     output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_awqos_o,
     output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_awuser_o,  // partition of the cause
     output logic [NM-1:0]                     m_axi_wvalid_o,
     input  logic [NM-1:0]                     m_axi_wready_i,
     output logic [NM-1:0][MW-1:0]             m_axi_wdata_o,
     output logic [NM-1:0][MW/8-1:0]           m_axi_wstrb_o,
     output logic [NM-1:0]                     m_axi_wlast_o,
     output logic [NM-1:0]                     m_axi_wuser_o,   // poison of this beat
     input  logic [NM-1:0]                     m_axi_bvalid_i,
     output logic [NM-1:0]                     m_axi_bready_o,
     input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_bid_i,
     input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_bresp_i,
     output logic [NM-1:0]                     m_axi_arvalid_o,
     input  logic [NM-1:0]                     m_axi_arready_i,
     output logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_arid_o,
     output logic [NM-1:0][AXL_PA_W-1:0]       m_axi_araddr_o,
     output logic [NM-1:0][AXL_LEN_W-1:0]      m_axi_arlen_o,
     output logic [NM-1:0][AXL_SIZE_W-1:0]     m_axi_arsize_o,
     output logic [NM-1:0][AXL_BURST_W-1:0]    m_axi_arburst_o,
     output logic [NM-1:0]                     m_axi_arlock_o,
     output logic [NM-1:0][AXL_CACHE_W-1:0]    m_axi_arcache_o,
     output logic [NM-1:0][AXL_PROT_W-1:0]     m_axi_arprot_o,
     output logic [NM-1:0][AXL_QOS_W-1:0]      m_axi_arqos_o,
     output logic [NM-1:0][AXL_MEM_USER_W-1:0] m_axi_aruser_o,
     input  logic [NM-1:0]                     m_axi_rvalid_i,
     output logic [NM-1:0]                     m_axi_rready_o,
     input  logic [NM-1:0][AXL_MEM_ID_W-1:0]   m_axi_rid_i,
     input  logic [NM-1:0][MW-1:0]             m_axi_rdata_i,
     input  logic [NM-1:0][AXL_RESP_W-1:0]     m_axi_rresp_i,
     input  logic [NM-1:0]                     m_axi_rlast_i,
     // APB4 register port, own clock domain
     input  logic                      pclk_i,
     input  logic                      presetn_i,
     input  logic                      psel_i,
     input  logic                      penable_i,
     input  logic                      pwrite_i,
     input  logic [AXL_APB_ADDR_W-1:0] paddr_i,
     input  logic [AXL_APB_DATA_W-1:0] pwdata_i,
     input  logic [AXL_APB_STRB_W-1:0] pstrb_i,
     input  logic [AXL_APB_PROT_W-1:0] pprot_i,
     output logic [AXL_APB_DATA_W-1:0] prdata_o,
     output logic                      pready_o,
     output logic                      pslverr_o,
     // interrupts, active-high levels in the core clock domain
     output logic irq_err_o,
     output logic irq_maint_o,
     // SoC power controller, one power domain per way (that way's data RAMs in every bank):
     // four-phase request and acknowledge for retention and for power-off (Integration chapter)
     output logic [NW-1:0] pwr_ret_req_o,
     input  logic [NW-1:0] pwr_ret_ack_i,
     output logic [NW-1:0] pwr_off_req_o,
     input  logic [NW-1:0] pwr_off_ack_i,
     // bank fuses, sampled once after reset release and static after (Integration chapter)
     input  logic           fuse_valid_i,     // the disabled-bank mask is programmed
     input  logic [NPB-1:0] fuse_bank_dis_i   // physical banks disabled by the fuses
   );

The localparams ``NP``, ``DW``, ``NM`` and ``MW`` name the port counts and data widths of the
configuration, ``NW`` its ways and ``NPB`` its physical banks (logical banks and spares); the
power and fuse ports are described under "Next-release links: way power gating and bank
sparing". The top level instantiates two ``axl_reset_sync`` (core and APB) and these units and
groups:

* ``axl_l2c_ports``: one ``axl_port_fe`` per port and the scratchpad in-flight tracker
  ``axl_part_ctrl_track``;
* ``axl_req_xbar`` and ``axl_resp_xbar``;
* ``axl_l2c_banks``, the bank array: one ``axl_bank`` per physical bank and, in a configuration
  with a spare bank, the fuse sample ``axl_fuse_sample``, the bank map ``axl_bank_map``, the
  link selects ``axl_bank_xmap`` and one ``axl_clk_gate`` per physical bank;
* ``axl_prefetcher``, the stream prefetcher;
* ``axl_l2c_pf``: in a configuration with list contexts, the list prefetcher ``axl_list_pf``
  and per bank the merge ``axl_pf_merge`` of the two prefetchers' requests (without list
  contexts the stream prefetcher's requests pass straight to the banks);
* ``axl_part_ctrl`` and ``axl_scrubber``;
* ``axl_l2c_mports``: one ``axl_mem_mgr`` per manager port and the bandwidth regulation unit
  ``axl_bw_reg``;
* ``axl_l2c_ctrl``: the maintenance engine ``axl_maint_engine``, the register block
  ``axl_regs``, the error log ``axl_err_log`` and the way power controller ``axl_pwr_ctrl``.

It checks ``axl_cfg_legal(Cfg)``, ``axl_preset_known(Preset)`` and a bank count within the
status bits (``AXL_MAX_BANKS``) at elaboration. Manager port ``m`` serves banks
``m*BanksPerMport`` to ``(m+1)*BanksPerMport-1``.

Registered outputs. Every output port of ``axl_l2c`` is driven straight from a flop (or is a
constant): no gate, multiplexer or memory read port lies between the flop and the port, so an
integrator's input delay budget on these signals is the whole period less the flop's
clock-to-output. The flops are:

* subordinate ports: ``AWREADY``, ``WREADY`` and ``ARREADY`` from the front end's input buffers
  (``axl_port_inbuf``; low until every bank has finished its tag walk), ``RVALID`` and the R
  payload from the reorder buffer's R output register, ``BVALID`` and the B payload from the write
  trackers' B register;
* manager ports: ``AxVALID`` and the AR, AW and W payloads from the memory-side manager's skid
  buffers, ``RREADY`` and ``BREADY`` from registers that are low in reset and high after it; the
  fixed fields (``AxLEN``, ``AxSIZE``, ``AxCACHE``, ...) are constants;
* APB port: ``PREADY``, ``PRDATA`` and ``PSLVERR`` from the output registers of
  ``axl_regs_apb`` (APB clock);
* interrupts: the interrupt flops of the register block (core clock).

``make elab`` checks this on every preset: after the elaboration checks it hides the internal
names of the flattened design, lists every output port with a driving cell other than a flop,
and every output port wired to an input, and fails if there is one.

Manager port fixed fields: ``AxBURST`` WRAP for refills (INCR for a refill that starts at beat
0), INCR for write-backs, ``AxLEN`` = beats a line minus one, ``AxSIZE`` = log2(MW/8),
``AxCACHE`` = 4'b0011, ``AxPROT`` = 3'b000, ``AxLOCK`` = 0, ``AxQOS`` = 0,
``AxID`` = {bank within the port [1:0], MSHR index [3:0]} on AR and {bank within the port
[1:0], eviction tracker index [3:0]} on AW. ``ARUSER`` is the partition of the request that
allocated the MSHR. ``AWUSER`` is the partition of the request or maintenance operation that
caused the write-back: for the eviction of a victim by a miss, the missing request's partition
(not the partition the victim was written with); for a clean by maintenance (CLEAN or
CLEAN_INV), the command's partition (MAINT_CMD.PART as written, for every scope; 0 for the
commands of a scratchpad split); for a write that misses without allocating (an L1 write-back
of a line the cache does not keep), its request's partition; for the merged write bytes of a
refill that failed or had no way, the partition of the request that allocated the MSHR.

Bank hash and address split: ``axl_bank_hash``, ``axl_line_addr`` (rtl/xbar)
----------------------------------------------------------------------------

With ``b = axl_bank_bits(Cfg)`` and ``s = axl_set_bits(Cfg)``: ``h[i] = ^(hash_mask[i] &
LA[b+31:b])`` over the bits of LA that exist (bits above 33 are zero), ``bank = LA[b-1:0] ^ h``,
``set = LA[b+s-1:b]``, ``tag = LA[33:b+s]``. The mask register covers the 32 line-address bits
above the bank bits; on a 2-bank point this leaves LA[33] out of the hash. Because ``h`` uses
only bits above the bank bits, ``axl_line_addr`` rebuilds LA from (tag, set, bank).

.. code-block:: systemverilog

   module axl_bank_hash #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic [AXL_LA_W-1:0]                           la_i,
     input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
     // bank-index bits not in use, 0 at full capacity (static configuration, Bank sparing)
     input  logic [AXL_BANK_DROP_W-1:0]                     bank_drop_i,
     output logic [AXL_BANK_IDX_W-1:0]                     bank_o,  // zero on one bank
     output logic [AXL_SET_IDX_W-1:0]                      set_o,   // zero-extended
     output logic [AXL_MAX_TAG_W-1:0]                      tag_o    // zero-extended
   );
   module axl_line_addr #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic [AXL_MAX_TAG_W-1:0]                      tag_i,
     input  logic [AXL_SET_IDX_W-1:0]                      set_i,
     input  logic [AXL_BANK_IDX_W-1:0]                     bank_i,
     input  logic [AXL_BANK_IDX_W-1:0][AXL_HASH_MASK_W-1:0] hash_mask_i,
     output logic [AXL_LA_W-1:0]                           la_o
   );

Both are combinational. Scratchpad window accesses do not use the hash (architecture, Address
map): the front end computes their bank, set and way directly and sets ``scratch``.

Port front end to request crossbar (credited)
---------------------------------------------

One line request per cycle per port: a command only. ``AXL_VOQ_DEPTH`` entries per (port, bank)
queue in the request crossbar, so the front end holds ``AXL_VOQ_DEPTH`` credits per bank. A
write (or atomic) request issues only when all of its line's data has been gathered and written
into the port's write line buffer (``AXL_WLB_SLOTS`` slots, one line and its byte mask each);
``req.wslot`` names the slot. Reads carry ``wslot`` zero. The request crossbar reads the slot
through the buffer's read port after it has granted the command to its bank; the read frees the
slot.

================== ======================== ==============================================
signal             type                     meaning
================== ======================== ==============================================
``req_valid``      logic                    one request this cycle (takes a credit of bank)
``req_bank``       [AXL_BANK_IDX_W-1:0]     destination bank
``req``            ``axl_req_t``            command; ``wslot`` for a write or atomic
``req_credit``     [NumBanks-1:0]           crossbar to port: one credit of that bank back
``wlb_rd_valid``   logic                    crossbar to port: read slot ``wlb_rd_slot``
``wlb_rd_slot``    [AXL_WLB_IDX_W-1:0]      slot read; it is free from the next cycle on
``wlb_rdata``      ``axl_wline_t``          port to crossbar: the slot's line and byte mask,
                                            the cycle after ``wlb_rd_valid`` (RAM output)
================== ======================== ==============================================

Timing: ``wlb_rd_valid`` and ``wlb_rd_slot`` come from crossbar registers and drive the RAM read
port directly; ``wlb_rdata`` is the RAM's output register, so the data path crosses the link
without logic on the front end side. The crossbar asserts ``wlb_rd_valid`` at most once per
slot per write command, and only for a slot named by a command it has received. The front end
writes a slot's line at least one cycle before it issues the command, so a read never meets the
write of its own slot.

Request crossbar to bank (credited)
-----------------------------------

Per bank one request per cycle, chosen by the bank's arbiter (a head whose port has waited more
than ``cfg.aging_limit`` cycles first, the oldest of them first, ties by lowest port; else the
highest ``qos``, weighted round-robin among equal QoS with ``cfg.qos_weight``; Crossbars
chapter). The bank registers it in its demand input queue of ``AXL_BANK_IQ_DEPTH`` entries and
returns ``bank_credit`` when it pops one; the crossbar holds ``AXL_BANK_IQ_DEPTH`` credits per
bank. The crossbar's ``bank_req_valid_o`` is combinational from its queue heads and credit
counters (the arbitration cycle); the bank's input queue is the register of that cycle.

Write data travels on its own link. Each bank has ``AXL_LAND_SLOTS`` landing slots; the
crossbar holds a free mask of them per bank (the slots are its credits) and grants a write or
atomic only with a free slot, which it writes into ``req.land``. The line follows on the
write-data link exactly two cycles after the command (``bank_req_valid`` in cycle G, the line
in cycle G+2), so it is in the landing buffer before the command can reach S2 (S0 in G+1 at the
earliest, S2 in G+3): the bank never waits for write data. The bank returns the slot on
``land_free`` when the operation has no further use of its line (see Bank-internal links).

================== ======================== ==============================================
signal             type                     meaning
================== ======================== ==============================================
``req_valid``      logic                    one request this cycle (takes a credit)
``req``            ``axl_req_t``            command; ``land`` for a write or atomic (zero
                                            for a read), ``wslot`` zero
``req_credit``     logic                    bank to crossbar: one input queue credit back
``wdata_valid``    logic                    a line for landing slot ``wdata_land``
``wdata_land``     [AXL_LAND_IDX_W-1:0]     landing slot of the line
``wdata``          ``axl_wline_t``          line data and byte mask (from the port's
                                            write line buffer, through a multiplexer)
``land_free``      logic                    bank to crossbar (register): slot freed
``land_free_idx``  [AXL_LAND_IDX_W-1:0]     the freed slot
================== ======================== ==============================================

Timing of the unloaded read hit (edge 0 is the AR handshake, which loads the front end's AR
job queue through its empty input buffer): edge 1 line request written into the (port, bank)
queue; edge 2 arbiter winner written into the bank input queue; edge 3 S0 winner into S1 (tag
array address captured); edge 4 tag entries registered (S1); edge 5 S2 result registered;
edge 6 data array output (S3); edge 7 S4 result written into the bank response queue; edge 8
the front end's R register (the response crossbar passes the queue head through its arbiter in
cycle 8 and the reorder buffer steers the beat into its R output register; the half is also written
into the reorder buffer); edge 9 first R beat handshake with RREADY high. No stage may be added
on this path; the write-data path is beside it.

Bank to response crossbar to port front end
-------------------------------------------

Read data (``axl_rdata_t``, valid/ready from bank to crossbar, always accepted by the port):
a bank presents one half line of the head of its response queue; the crossbar's per-port
round-robin arbiter grants one bank per port per cycle and passes the half to the port in the
same cycle (``rdata_valid``/``rdata`` to the front end, one half per cycle, combinational from
the banks' response queue registers and the arbiters' state); the front end registers it. The
crossbar has no read data register: its cycle of the latency budget is the front end's R
register. A bank sends
the critical half of a line first. A response may carry one half only (critical-word-first
forwarding of a fill). Every read line request is answered by exactly two half transfers, one
per half, in either order (critical half first): the front end frees a reorder buffer slot only
after both halves have landed, so a late half never lands in a reused slot.

Write completion (``axl_wack_t``, valid/ready from bank to crossbar, always accepted by the
port): one per write or atomic line request, per-port round-robin, registered output.

The bank reserves a response queue entry at S0 before issuing any operation that answers, so
its queue always has room; the port reserves the reorder buffer slot and write tracker before
issuing, so the crossbar never waits on a port.

Bank to memory-side manager
---------------------------

================== ============================== =========================================
signal             type                           handshake, meaning
================== ============================== =========================================
``mem_rd``         ``axl_mem_rd_t``               valid/ready: refill of a line for an MSHR
``fill``           ``axl_fill_hdr_t`` + data      always accepted: one manager beat a cycle,
                   ``[MemDataW-1:0]``             in WRAP order from ``crit_beat``
``mem_wr``         ``axl_mem_wr_t``               valid/ready: write-back of an eviction entry
``wb_rd``          idx, beat, last -> data,       combinational read port of the eviction
                   strb, poison                   buffer, used by the manager for W beats;
                                                  ``last`` pulses when the manager reads an
                                                  entry's last beat (its data slot frees)
``wb_resp``        ``axl_wb_resp_t``              always accepted: B of a write-back
================== ============================== =========================================

The manager's downstream IDs are unique per outstanding transaction, so R and B are steered
by ID alone. An error on a refill is carried in ``fill_hdr.resp`` of every beat that had it.
An error on a write-back is carried in ``wb_resp.resp``; the bank reports it to the error log.

Prefetcher, maintenance, scrubber links of a bank
-------------------------------------------------

``pf_req`` (``axl_pf_req_t``, valid/ready; the bank's S0 arbiter takes it, ``pf_req_ready``
is its grant, and the sender holds valid and payload until then), ``pf_evt``
(``axl_pf_evt_t``, valid, may be dropped), ``pf_pause`` (level: free MSHRs at or below
``cfg.pf_mshr_reserve``); ``mnt_op`` (``axl_mnt_op_t``, valid/ready) with ``mnt_done``;
``scrub`` (``axl_scrub_req_t``, valid/ready). The S0 arbiter has their slots and priorities
(architecture, Bank): maintenance ahead of demand with a guaranteed share (not strict
priority), scrubs last with a starvation guard. The bank serves ``pf_req`` and drives
``pf_evt`` (demand misses, first demand hits on prefetched lines, demand accesses that meet a
prefetch's MSHR) and ``pf_pause``, all connected to the stream prefetcher.

Maintenance operation (``mnt_op``), one tag access of one set, decided at S2 like a request:

================ ==========================================================================
``sel``          ways the operation acts on
================ ==========================================================================
``BY_LINE``      the way holding line ``la`` (none: the operation finds nothing to do)
``BY_WAY``       way ``way`` of set ``set``
``BY_PART``      the ways of set ``set`` whose valid line carries partition ``part``
``BY_SET``       every way of set ``set``
``BY_TAGS``      the ways of set ``set`` whose valid line has a tag within ``tag_lo`` to
                 ``tag_hi`` (inclusive; none when ``tag_hi`` is below ``tag_lo``): the set
                 walk of a long address range, whose bounds the engine turns into a tag range
                 per (bank, set), so that the bank compares tags only and needs neither the
                 range nor the bank hash (Maintenance engine chapter)
================ ==========================================================================

Scratchpad ways (the top ``sp_ways``) are outside every selection. ``BY_LINE`` takes ``la``;
``BY_WAY``, ``BY_PART``, ``BY_SET`` and ``BY_TAGS`` take ``set``; ``part`` is the command's
partition for every selection (the scope of ``BY_PART``, and for all of them the ``AWUSER`` of
the write-backs the operation causes); fields a selection does not use are zero.

``kind`` CLEAN writes back a valid dirty line through the eviction buffer and leaves it valid
and clean; INVAL drops the line (dirty data is discarded, poison is cleared); CLEAN_INV writes
back a dirty line and drops it. An operation that meets an MSHR of its line, a fill-pending way
in its scope, an atomic's lock or any hazard replays (parked, as a request would) until the
event, so nothing of its scope is skipped. Where several ways of one operation need a
write-back, the bank takes one per pass through the pipeline and replays the operation for the
next. ``zero`` (``BY_WAY`` only, with INVAL): the way's data words are written zero with valid
check bits and its tag entry invalid (the scratchpad split). ``mnt_done`` is a one-cycle pulse
per accepted operation when it has finished in the bank: every write-back it caused holds an
eviction tracker entry (``wb_trk_valid`` shows it in the cycle of the pulse). The B of those
write-backs is seen on the tracker links below. ``mnt_ready`` is the S0 grant of the link; the
bank keeps the operations that must wait in a maintenance replay queue of its own (Bank
pipeline chapter, Maintenance operations), so the link takes a new operation while others
wait.

Two rules protect the scratchpad. An operation never acts on a way of the open window (the top
``cfg.sp_ways`` ways, as the bank sees ``cfg.sp_ways`` at S2): there the operation finds nothing
to do, so no maintenance command, whatever its scope, changes scratchpad data, and the split
commands below may name ways up to the top way. An INVAL of a way (``BY_WAY``, with or without
``zero``) drops the write merge buffer entry of its set and way, after the older operations of
that location in S3 and S4 have inserted theirs (a same-set hazard), so that no partial write
merged before it drains into the way afterwards.

Eviction tracker status (bank to maintenance engine): ``wb_trk_valid`` (one bit per tracker
entry, ``axl_wb_trk(Cfg)`` entries: the entry holds a write-back without its B) and
``wb_trk_free`` (one-cycle pulse per entry when its B frees it). The engine completes a command
only when every entry valid at the end of its walk has been freed, which covers the
write-backs of the command and every write-back of a line evicted before the command was
queued.

Scrub operation (``scrub``): way ``way`` of set ``set`` is checked as a read of the whole
line would be (every tag entry of the set and the way's eight data words). A correctable tag
or data error is corrected in place; an uncorrectable data error is handled by the bank's
policy (clean line: invalidated; dirty line: poisoned); an uncorrectable tag error invalidates
the way. Every error found is reported on the bank's error links like any other. A scrub of an
invalid way checks its tag entry only; a scrub of a scratchpad way checks and corrects its data
only. ``scrub_ready`` is the S0 grant; the bank gives it only while a follow-up entry is left
for the step (Bank chapter, Scrub operations), so a step may wait there with its valid held.

Maintenance engine, partition control and scrubber
--------------------------------------------------

================== ============================== ================================================
link               payload                        rule
================== ============================== ================================================
``mnt_cmd``        ``axl_mnt_cmd_t``              register block to engine, valid/ready: ready
                                                  while the four-entry queue has room; a
                                                  MAINT_CMD write with PUSH while it is low
                                                  answers PSLVERR and queues nothing
``split_cmd``      ``axl_mnt_cmd_t``              partition control to engine, valid/ready, with
                                                  ``split_done`` (pulse at its completion); the
                                                  engine starts it ahead of the queue at the
                                                  next command boundary
``pwr_cmd``        ``axl_mnt_cmd_t``              way power control to engine, valid/ready,
                                                  with ``pwr_done``: a power walk (scope
                                                  ``WAY``), started at a command boundary after
                                                  a waiting split command, ahead of the queue
``mnt_status``     ``axl_mnt_status_t``           engine to register block (MAINT_STATUS); its
                                                  ``done`` pulse sets IRQ_STATUS.MAINT
``sp_req``         way count (5 bits)             register block to partition control, a pulse
                                                  per SP_WAYS write that is accepted; the block
                                                  answers PSLVERR (nothing changes) while
                                                  ``sp_status.busy`` or for a count above ways
                                                  minus one
``sp_status``      ``axl_sp_status_t``            partition control to register block
                                                  (SP_STATUS); its ``done`` pulse sets
                                                  IRQ_STATUS.MAINT
``sp_cfg``         ``sp_ways``, ``sp_alloc_off``  partition control overrides these two fields
                                                  of the configuration the register block
                                                  drives, for every bank and port
``scrub_pass``     count                          scrubber to register block: passes over every
                                                  line of every bank completed
``sp_pend_ways``   [AXL_MAX_WAYS-1:0] per port    front end to partition control, level from
                                                  the front end's registers: bit ``w`` is set
                                                  while the port holds a scratchpad line item of
                                                  way ``w`` that it has decoded (``scratch``
                                                  = 1) and not yet issued to the crossbar, up
                                                  to and including its issue cycle
``sp_busy_ways``   [AXL_MAX_WAYS-1:0]             in-flight tracker to partition control: bit
                                                  ``w`` is set while a scratchpad access of way
                                                  ``w`` is decoded in a front end or issued and
                                                  not yet answered
================== ============================== ================================================

The register-side links are named ``mnt_cmd_valid``/``mnt_cmd``/``mnt_cmd_ready``,
``split_cmd_valid``/``split_cmd``/``split_cmd_ready`` with ``split_done``, and
``sp_req_valid``/``sp_req_ways`` at the units that drive them. ``mnt_status``, ``sp_status``
and ``scrub_pass`` reach the register block as fields of ``axl_unit_status_t``. The register
block takes a MAINT_CMD push only in a cycle where ``mnt_cmd_ready`` is high and then drives
``mnt_cmd_valid`` from a register in the next cycle; since only the register block fills the
queue, ready is still high then.

Split from ``n`` to ``k > n`` scratchpad ways (``W`` ways): ``sp_alloc_off`` = ``k`` at once
(the ways ``W-k .. W-n-1`` take no new allocation but still hit); ``split_cmd`` CLEAN_INV of
``TOP_WAYS`` from way ``W-k``, then INVAL with ``zero`` of ``TOP_WAYS`` from way ``W-k``
(the top ``n`` ways are the open window and the bank leaves them alone, see the bank rules
above, so both commands act on ways ``W-k .. W-n-1`` only); then ``sp_ways`` = ``k`` (the
window opens), ``done``. From ``n`` to ``k < n``: ``sp_ways`` = ``k`` at once (the window
shrinks: new accesses above it answer DECERR); once no scratchpad access of ways
``W-n .. W-k-1`` is in flight (``sp_busy_ways``), INVAL of ``TOP_WAYS`` from way ``W-n`` (the
tag entries and merge buffer entries of the returning ways; the top ``k`` ways are left
alone), then ``sp_alloc_off`` = ``k``, ``done``. A request equal to the current count
completes at once with ``done``.

How partition control knows that no scratchpad access is in flight: a count of idle cycles
would not do (a write line waits in its front end for its data as long as the requester holds
W back). A scratchpad access is in flight from the cycle its front end decodes it as
``scratch`` until its answer reaches the front end (both halves of a read, the completion of a
write or atomic). The front end reports the decoded part (``sp_pend_ways``); the in-flight
tracker ``axl_part_ctrl_track`` records every issued scratchpad line request by port and
reorder buffer slot (reads) or write tracker (writes, atomics) with its way, and clears it with
its answer. After the window shrinks, no new access decodes to the returning ways, so their
bits only fall; partition control waits until they are all zero.

Engine port list (``rtl/maint``):

.. code-block:: systemverilog

   module axl_maint_engine #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     input  axl_reg_cfg_t                                       cfg_i,  // hash masks
     // register block: command queue and status
     input  logic                                               mnt_cmd_valid_i,
     input  axl_mnt_cmd_t                                       mnt_cmd_i,
     output logic                                               mnt_cmd_ready_o,
     output axl_mnt_status_t                                    mnt_status_o,
     // partition control: split commands
     input  logic                                               split_cmd_valid_i,
     input  axl_mnt_cmd_t                                       split_cmd_i,
     output logic                                               split_cmd_ready_o,
     output logic                                               split_done_o,
     // way power control: power walks (Way power gating chapter)
     input  logic                                               pwr_cmd_valid_i,
     input  axl_mnt_cmd_t                                       pwr_cmd_i,
     output logic                                               pwr_cmd_ready_o,
     output logic                                               pwr_done_o,
     // banks: operations, completions, eviction trackers, write-back errors
     output logic        [Cfg.num_banks-1:0]                     mnt_valid_o,
     output axl_mnt_op_t [Cfg.num_banks-1:0]                     mnt_op_o,
     input  logic        [Cfg.num_banks-1:0]                     mnt_ready_i,
     input  logic        [Cfg.num_banks-1:0]                     mnt_done_i,
     input  logic        [Cfg.num_banks-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_valid_i,
     input  logic        [Cfg.num_banks-1:0][AXL_MAX_WB_TRK-1:0] wb_trk_free_i,
     input  logic        [Cfg.num_banks-1:0]                     wb_err_i
   );

``wb_err_i`` is the bank's write-back error event (``err_valid_o[AXL_ERR_SRC_WB]``).
``split_cmd_ready_o`` is high in the cycle the engine starts the split command (it is idle);
``split_done_o`` pulses when that command completes. ``mnt_cmd_ready_o`` is high while the
queue has room; the running register command stays at the queue head until it completes.

Next-release links: list prefetcher and bandwidth regulation
-------------------------------------------------------------

These links are fixed before the units that use them are built; the units' chapters (List
prefetcher, Bandwidth regulation) give their behaviour.

Requester index. The port field of ``axl_req_t``, ``axl_rdata_t``, ``axl_wack_t`` and
``axl_mshr_tgt_t`` is ``AXL_PORT_IDX_W`` (3) bits wide and names a requester of the crossbars:
the subordinate ports ``0`` to ``NumPorts-1``, then the list prefetcher's internal requester
at ``axl_lpf_req_idx(Cfg)`` = ``NumPorts`` when ``Cfg.num_lpf_ctx`` is not zero.
``axl_num_reqs(Cfg)`` (at most ``AXL_MAX_REQS``, five) is the requester count of the request
and response crossbars. The internal requester has its own virtual output queues and credits
in the request crossbar and its own read data and completion outputs of the response
crossbar, exactly as a port front end.

Configuration. ``axl_cfg_t.num_lpf_ctx``: list contexts, 0 to ``AXL_MAX_LPF_CTX`` (2); Gateway
2, Controller 1, Midpoint 1. 0 elaborates no list prefetcher and no internal requester.

================== ============================== ================================================
link               payload                        rule
================== ============================== ================================================
``dem_evt``        ``axl_dem_evt_t``, per bank    bank to list prefetcher: a valid pulse per
                                                  demand access of a subordinate port at the S2
                                                  decision that performs it (hit, or miss:
                                                  primary or secondary); never back-pressured;
                                                  the internal requester's accesses, prefetches,
                                                  maintenance and scrubs report nothing
``bw_charge``      ``axl_bw_charge_t``, per bank  bank to regulation unit, every cycle: a
                                                  refill read and a write-back issued toward
                                                  memory in that cycle, each one line charged
                                                  to the partition it carries; never
                                                  back-pressured, never dropped
``bw_state``       ``axl_bw_state_t``             regulation unit to every bank and memory-side
                                                  manager, from registers: per partition
                                                  ``hold`` (no new MSHR), ``demote`` (loses
                                                  priority), ``boost`` (priority at S0 and at
                                                  AR/AW issue), the MSHR quota per bank, and
                                                  the ``win_start`` pulse that wakes held
                                                  misses in the replay queue
================== ============================== ================================================

Registers and interrupts. The list prefetcher's registers are the group 0x200 to 0x2FF
(``AXL_REG_LPF``, module ``axl_regs_lpf``), the regulation registers the group 0x300 to 0x3FF
(``AXL_REG_BW``, module ``axl_regs_bw``). IRQ_STATUS bit 2 (LPF_DONE: a list context reached
its list end) drives ``irq_maint_o`` with bit 1; IRQ_STATUS bit 3 (LPF_ERR: a list read or
write answered with an error) drives ``irq_err_o`` with bit 0; both under IRQ_ENABLE and
cleared by IRQ_CLEAR like the others. No new top-level port.

Next-release links: way power gating and bank sparing
-----------------------------------------------------

These are fixed before the units that use them are built; the units' chapters (Way power
gating, Bank sparing) give their behaviour.

Bank array. The banks sit in ``axl_l2c_banks``, which takes every per-bank link of the top
level as an array over the logical banks (element ``b`` is logical bank ``b``'s link) and holds
the physical banks. The units around it (crossbars, memory-side managers, prefetchers,
maintenance engine, scrubber, partition control, error log) see logical banks only; the bank
map (``axl_bank_map``, inside the bank array) routes logical bank ``n`` to the ``n``-th good
physical bank. An error event names its physical bank.

Configuration. ``axl_cfg_t.num_spare``: spare banks, 0 or ``AXL_MAX_SPARE`` (1); Gateway 1,
Controller 0, Midpoint 1; a spare needs at least two logical banks. ``axl_pbanks(Cfg)`` =
``num_banks + num_spare`` physical banks (at most ``AXL_MAX_PBANKS``, five), indexed by
``AXL_PBANK_IDX_W`` (3) bits. Way power states are ``axl_way_pwr_e``: ``AXL_WAY_ON``,
``AXL_WAY_RET``, ``AXL_WAY_OFF``.

Top-level ports (Integration chapter gives the timing contracts):

=================== ============ ==============================================================
port                width        rule
=================== ============ ==============================================================
``pwr_ret_req_o``   ways         per way, retention request, four-phase with ``pwr_ret_ack_i``
``pwr_ret_ack_i``   ways         per way, retention acknowledge
``pwr_off_req_o``   ways         per way, power-off request, four-phase with ``pwr_off_ack_i``
``pwr_off_ack_i``   ways         per way, power-off acknowledge
``fuse_valid_i``    1            the disabled-bank mask is programmed; sampled once after reset
``fuse_bank_dis_i`` phys. banks  physical banks disabled by the fuses; sampled with the flag
=================== ============ ==============================================================

A way's power domain is its data RAMs in every bank (tags stay powered). On Controller
(``num_spare`` 0) the fuse ports exist with one bit, since a port cannot be removed by a
parameter, and are ignored: the integrator ties them to 0.

Registers and interrupts. The way power registers are the group 0x400 to 0x4FF
(``AXL_REG_PWR``, module ``axl_regs_pwr``), the bank sparing status the group 0x500 to 0x53F
(``AXL_REG_SPARE``, module ``axl_regs_spare``). IRQ_STATUS bit 4 (PWR_DONE: every way has
reached its requested power state) drives ``irq_maint_o`` with bits 1 and 2, under IRQ_ENABLE
and cleared by IRQ_CLEAR like the others.

Next-release links: snoop filter and ACE ports
----------------------------------------------

These are fixed before the units that use them are built; the Snoop filter chapter gives the
behaviour. On this revision the packages, the configuration fields and the link fields exist;
the top-level ACE ports, the snoop links and the SF registers below are not built yet. Types
are in ``axl_ace_pkg`` (ACE encodings, ``axl_coh_e``) and ``axl_snoop_pkg`` (the snoop links).

Configuration. ``coh_ports`` (mask of coherent requester ports), ``sf_entries`` (directory
entries per bank, ``AXL_SF_WAYS`` = 8 a set) and ``num_snp_trk`` (trackers per bank,
``AXL_SNP_TRK_IDX_W`` = 2 bits): Gateway ``'h3``, 1,024, 4; Midpoint ``'h1``, 512, 2; Controller
0, 0, 0. ``axl_port_coh(Cfg, p)`` tells whether port ``p`` is coherent, ``axl_sf_sets(Cfg)``
gives the directory sets.

Top-level ports. One element per requester port, as the AXI ports; the elements of
non-coherent ports (every element on Controller) are ignored and tied to 0 by the integrator,
their outputs are 0. Every output comes from a flop.

======================= ============= ========================================================
port                    width         rule
======================= ============= ========================================================
``s_axi_arsnoop_i``     4             ARSNOOP
``s_axi_ardomain_i``    2             ARDOMAIN
``s_axi_arbar_i``       2             ARBAR (bit 0 set: barrier, answered SLVERR)
``s_axi_awsnoop_i``     3             AWSNOOP
``s_axi_awdomain_i``    2             AWDOMAIN
``s_axi_awbar_i``       2             AWBAR
``s_axi_rresp_ace_o``   2             RRESP[3:2]: bit 1 IsShared, bit 0 PassDirty (always 0);
                                      with every R beat, beside ``s_axi_rresp_o`` (RRESP[1:0])
``s_axi_rack_i``        1             RACK: one pulse per read transaction, in R-last order
``s_axi_wack_i``        1             WACK: one pulse per write transaction, in B order
``s_axi_acvalid_o``     1             AC channel, valid/ready
``s_axi_acready_i``     1
``s_axi_acaddr_o``      ``AXL_PA_W``  line aligned
``s_axi_acsnoop_o``     4             ``axl_acsnoop_e``
``s_axi_acprot_o``      3             ``AXL_ACPROT``
``s_axi_crvalid_i``     1             CR channel, valid/ready; CRREADY is high whenever the
``s_axi_crready_o``     1             port is out of reset (always accepted)
``s_axi_crresp_i``      5             CRRESP (``AXL_CR_*`` bit positions)
``s_axi_cdvalid_i``     1             CD channel, valid/ready; CDREADY as CRREADY
``s_axi_cdready_o``     1
``s_axi_cddata_i``      ``PortDataW`` one line per response with DataTransfer, in address
``s_axi_cdlast_i``      1             order from the line's first byte (ACADDR is aligned)
======================= ============= ========================================================

Line requests. ``axl_req_t.coh`` carries the coherent kind (``AXL_COH_IO`` on every
non-coherent port and for ReadNoSnoop, ReadOnce, WriteNoSnoop, WriteUnique, WriteLineUnique).
Dataless reads (CleanUnique to MakeInvalid, ``axl_coh_dataless_rd``) are ``AXL_OP_READ`` with a
reorder buffer slot; the bank answers them with two halves of zero data, and the port sends one
R beat. Evict is ``AXL_OP_EVICT`` (value 3): no line, no write line buffer
slot and no landing slot (``axl_op_has_line`` is 0); the bank answers it on the ack link.

Read data. ``axl_rdata_t.shared`` is IsShared for the port's RRESP[3]; a bank sets it on both
halves of a ``RD_SHARED`` answer when another holder remains, and leaves it 0 otherwise.

Snoop link, bank to response crossbar to port (``axl_snp_req_t``). Each bank has one snoop
output, valid/ready from a register of its trackers' snoop queue: ``snp_valid_o``,
``snp_o``, ``snp_ready_i``. The response crossbar grants per port one bank per cycle
(round-robin among the banks whose snoop names that port), writes the bank's logical index into
``bank``, and passes it to the port in the same cycle (``snp_valid_i``, ``snp_i`` of the front
end, always accepted: the port's AC queue has ``num_banks * num_snp_trk`` entries). The bank
array carries the snoop outputs of the physical banks to the logical view through the bank map.

Snoop response link, port to bank (``axl_snp_rsp_t`` and a half line). Each coherent port
drives ``snp_rsp_valid_o``, ``snp_rsp_o`` and ``snp_rsp_data_o`` (``AXL_HALF_W`` bits) from
registers, one transfer per cycle; the bank array delivers it to the logical bank
``snp_rsp_o.bank`` (through the bank map), whose inputs are per requester port:
``snp_rsp_valid_i[AXL_MAX_PORTS]``, ``snp_rsp_i[AXL_MAX_PORTS]``,
``snp_rsp_data_i[AXL_MAX_PORTS]``. Always accepted. A response without data is one transfer
with ``last``; with data, two (``half`` 0 then 1, ``last`` on the second). The port gathers the
CD beats of a half before it sends it.

Bank outputs for the registers (pulses, summed over the banks by the register block):
``evt_snp_sent_o`` (a snoop left on the link), ``evt_snp_data_o`` (a snoop response with data
completed), ``evt_sf_backinv_o`` (a filter victim's back-invalidation started),
``evt_snp_trk_full_o`` (a cycle in which a request needed a tracker and none was free), and
``sf_occ_o`` (``AXL_SF_OCC_W`` bits, valid directory entries, a register), ``inj_sf_done_o``
(the armed directory flip was applied). Every new bank port has a default value, so a unit
testbench may leave them out.

Errors and registers. Error source ``AXL_ERR_SRC_SF`` (value 4; ``AXL_ERR_SRCS`` is 5) carries
directory errors, kind ``AXL_ERR_SF_CE`` (value 7) or ``AXL_ERR_TAG_UE`` with set and way of the
directory. ``axl_reg_cfg_t`` gains ``sf_en`` (SF_CTRL.EN, reset 1) and ``inj_sf_bits`` (ERR_INJ's
directory field). The SF registers are the group 0x600 to 0x63F (``AXL_REG_SF``, module
``axl_regs_sf``).

Error events
------------

Each bank has ``AXL_ERR_SRCS`` (five) error event links, one per source (``axl_err_src_e``: tag
check, data correction, write-back response, refill response, snoop filter):
``err_valid[AXL_ERR_SRCS]`` and ``err[AXL_ERR_SRCS]`` (``axl_err_evt_t``), one-cycle pulses,
always accepted, so that errors found in the same cycle by different stages are all reported.
``axl_err_log`` takes ``banks x AXL_ERR_SRCS`` inputs; it counts every event (correctable and
uncorrectable counters, saturating), holds the first one (an uncorrectable event replaces a held
correctable one; among events of one cycle the lowest bank and source wins, uncorrectable first)
and sets the overflow flag when an event arrives while one is held.

Register block to units
-----------------------

``axl_regs`` drives ``cfg_o`` (``axl_reg_cfg_t``) from core-domain registers: every unit reads
its configuration fields from this struct with no synchronizer. Fields change only by register
writes; a unit that must not see a change mid-operation (the hash masks) is protected by the
write being refused while lines are valid. Status comes back as ``axl_unit_status_t``.
The next-release units have links of their own, in the core domain: the list prefetcher
contexts (``lpf_ctl_o`` out, ``lpf_stat_i`` in), the bandwidth regulation unit (``bw_cfg_o``
out; ``bw_state_i`` and ``bw_stat_i`` in) and the way power controller (``pwr_cfg_o`` out;
``pwr_status_i`` in, ``sp_ok_ways_i``, the ways settled ON that the SP_WAYS check reads, and
``cg_gated_i``, each bank's gated-cycle flag, which the register block counts).

Unit port lists
---------------

.. code-block:: systemverilog

   module axl_port_fe #(
     parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
     parameter int unsigned PortIdx = 0
   ) (
     input  logic clk_i,
     input  logic rst_ni,
     // AXI4 subordinate port (AR and AW payloads as axl_ax_t; atop is zero on AR)
     input  logic                              s_awvalid_i,
     output logic                              s_awready_o,
     input  axl_ax_t                           s_aw_i,
     input  logic                              s_wvalid_i,
     output logic                              s_wready_o,
     input  logic [Cfg.port_data_w-1:0]        s_wdata_i,
     input  logic [Cfg.port_data_w/8-1:0]      s_wstrb_i,
     input  logic                              s_wlast_i,
     output logic                              s_bvalid_o,
     input  logic                              s_bready_i,
     output logic [AXL_ID_W-1:0]               s_bid_o,
     output axl_resp_e                         s_bresp_o,
     input  logic                              s_arvalid_i,
     output logic                              s_arready_o,
     input  axl_ax_t                           s_ar_i,
     output logic                              s_rvalid_o,
     input  logic                              s_rready_i,
     output logic [AXL_ID_W-1:0]               s_rid_o,
     output logic [Cfg.port_data_w-1:0]        s_rdata_o,
     output axl_resp_e                         s_rresp_o,
     output logic                              s_rlast_o,
     // configuration and status
     input  axl_reg_cfg_t                      cfg_i,
     input  logic                              init_done_i,  // all banks ready; hold AR/AW
     // line requests to the request crossbar (credited per bank)
     output logic                              req_valid_o,
     output logic [AXL_BANK_IDX_W-1:0]         req_bank_o,
     output axl_req_t                          req_o,
     input  logic [Cfg.num_banks-1:0]          req_credit_i,
     // write line buffer read port (request crossbar's write-data path)
     input  logic                              wlb_rd_valid_i,
     input  logic [AXL_WLB_IDX_W-1:0]          wlb_rd_slot_i,
     output axl_wline_t                        wlb_rdata_o,    // the cycle after the read
     // read data and completions from the response crossbar (always accepted)
     input  logic                              rdata_valid_i,
     input  axl_rdata_t                        rdata_i,
     input  logic                              wack_valid_i,
     input  axl_wack_t                         wack_i,
     // scratchpad line items decoded and not yet issued, by way (partition control)
     output logic [AXL_MAX_WAYS-1:0]           sp_pend_ways_o
   );

   module axl_req_xbar #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     input  axl_reg_cfg_t                                      cfg_i,
     // from the requesters: the port front ends, then the list prefetcher's internal
     // requester at axl_lpf_req_idx(Cfg) (NR = axl_num_reqs(Cfg))
     input  logic       [NR-1:0]                                port_req_valid_i,
     input  logic       [NR-1:0][AXL_BANK_IDX_W-1:0]            port_req_bank_i,
     input  axl_req_t   [NR-1:0]                                port_req_i,
     output logic       [NR-1:0][Cfg.num_banks-1:0]             port_req_credit_o,
     // write line buffer read ports of the requesters
     output logic       [NR-1:0]                                port_wlb_rd_valid_o,
     output logic       [NR-1:0][AXL_WLB_IDX_W-1:0]             port_wlb_rd_slot_o,
     input  axl_wline_t [NR-1:0]                                port_wlb_rdata_i,
     // to the banks
     output logic       [Cfg.num_banks-1:0]                     bank_req_valid_o,
     output axl_req_t   [Cfg.num_banks-1:0]                     bank_req_o,
     input  logic       [Cfg.num_banks-1:0]                     bank_req_credit_i,
     // write-data link: line two cycles after its command; landing slots freed by the banks
     output logic       [Cfg.num_banks-1:0]                     bank_wdata_valid_o,
     output logic       [Cfg.num_banks-1:0][AXL_LAND_IDX_W-1:0] bank_wdata_land_o,
     output axl_wline_t [Cfg.num_banks-1:0]                     bank_wdata_o,
     input  logic       [Cfg.num_banks-1:0]                     bank_land_free_i,
     input  logic       [Cfg.num_banks-1:0][AXL_LAND_IDX_W-1:0] bank_land_free_idx_i,
     // bandwidth regulation: partitions a bank takes no further request of (registered there),
     // and the regulation state (priority classes of the partitions)
     input  logic       [Cfg.num_banks-1:0][AXL_MAX_PARTS-1:0]  bank_bw_stop_i,
     input  axl_bw_state_t                                      bw_state_i
   );

   module axl_resp_xbar #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     // from the banks (valid/ready; the port of a transfer is in its payload)
     input  logic       [Cfg.num_banks-1:0] bank_rdata_valid_i,
     input  axl_rdata_t [Cfg.num_banks-1:0] bank_rdata_i,
     output logic       [Cfg.num_banks-1:0] bank_rdata_ready_o,
     input  logic       [Cfg.num_banks-1:0] bank_wack_valid_i,
     input  axl_wack_t  [Cfg.num_banks-1:0] bank_wack_i,
     output logic       [Cfg.num_banks-1:0] bank_wack_ready_o,
     // to the requesters, NR = axl_num_reqs(Cfg) (read data in the grant cycle, completions
     // registered; always accepted)
     output logic       [NR-1:0]            port_rdata_valid_o,
     output axl_rdata_t [NR-1:0]            port_rdata_o,
     output logic       [NR-1:0]            port_wack_valid_o,
     output axl_wack_t  [NR-1:0]            port_wack_o
   );

   module axl_bank #(
     parameter axl_cfg_t    Cfg     = AXL_CFG_GATEWAY,
     parameter int unsigned BankIdx = 0
   ) (
     input  logic                              clk_i,
     input  logic                              rst_ni,
     input  axl_reg_cfg_t                      cfg_i,
     output logic                              init_done_o,   // tag walk finished
     output logic                              valid_any_o,   // some line valid
     // demand requests from the request crossbar (credited)
     input  logic                              req_valid_i,
     input  axl_req_t                          req_i,
     output logic                              req_credit_o,
     // write-data link from the request crossbar (landing buffer) and landing slots freed
     input  logic                              wdata_valid_i,
     input  logic [AXL_LAND_IDX_W-1:0]         wdata_land_i,
     input  axl_wline_t                        wdata_i,
     output logic                              land_free_o,
     output logic [AXL_LAND_IDX_W-1:0]         land_free_idx_o,
     // responses to the response crossbar (valid/ready)
     output logic                              rdata_valid_o,
     output axl_rdata_t                        rdata_o,
     input  logic                              rdata_ready_i,
     output logic                              wack_valid_o,
     output axl_wack_t                         wack_o,
     input  logic                              wack_ready_i,
     // memory-side manager
     output logic                              mem_rd_valid_o,
     output axl_mem_rd_t                       mem_rd_o,
     input  logic                              mem_rd_ready_i,
     input  logic                              fill_valid_i,
     input  axl_fill_hdr_t                     fill_hdr_i,
     input  logic [Cfg.mem_data_w-1:0]         fill_data_i,
     output logic                              mem_wr_valid_o,
     output axl_mem_wr_t                       mem_wr_o,
     input  logic                              mem_wr_ready_i,
     input  logic [AXL_WB_TRK_IDX_W-1:0]       wb_rd_idx_i,
     input  logic [AXL_BEAT_IDX_W-1:0]         wb_rd_beat_i,
     input  logic                              wb_rd_last_i,
     output logic [Cfg.mem_data_w-1:0]         wb_rd_data_o,
     output logic [Cfg.mem_data_w/8-1:0]       wb_rd_strb_o,
     output logic                              wb_rd_poison_o,
     input  logic                              wb_resp_valid_i,
     input  axl_wb_resp_t                      wb_resp_i,
     // prefetcher
     input  logic                              pf_req_valid_i,
     input  axl_pf_req_t                       pf_req_i,
     output logic                              pf_req_ready_o,
     output logic                              pf_evt_valid_o,
     output axl_pf_evt_t                       pf_evt_o,
     // list prefetcher: demand hits and misses of the subordinate ports (valid pulse,
     // registered one cycle after S3, beside pf_evt)
     output logic                              dem_evt_valid_o,
     output axl_dem_evt_t                      dem_evt_o,
     output logic                              pf_pause_o,
     // maintenance engine and partition control
     input  logic                              mnt_valid_i,
     input  axl_mnt_op_t                       mnt_op_i,
     output logic                              mnt_ready_o,
     output logic                              mnt_done_o,
     output logic [AXL_MAX_WB_TRK-1:0]         wb_trk_valid_o,  // eviction tracker entries to B
     output logic [AXL_MAX_WB_TRK-1:0]         wb_trk_free_o,   // pulse: the entry's B arrived
     // scrubber
     input  logic                              scrub_valid_i,
     input  axl_scrub_req_t                    scrub_i,
     output logic                              scrub_ready_o,
     // errors and event counters
     output logic [AXL_ERR_SRCS-1:0]           err_valid_o,   // one link per axl_err_src_e
     output axl_err_evt_t [AXL_ERR_SRCS-1:0]   err_o,
     output logic                              evt_hit_o,
     output logic                              evt_miss_o,
     output logic                              evt_evict_o,
     output logic                              evt_pf_issued_o,  // a prefetch allocated an MSHR
     output logic                              evt_pf_useful_o,  // first demand hit, prefetched
     output logic                              evt_pf_late_o,    // demand met a prefetch's MSHR
     output logic                              evt_pf_err_o,     // prefetch refill failed, dropped
     // error injection (cfg_i.inj_*): pulse when the armed flip was applied
     output logic                              inj_tag_done_o,
     output logic                              inj_data_done_o,
     // bandwidth regulation: line charges out, state in, stop of held or at-quota partitions
     // toward the request crossbar (a register)
     output axl_bw_charge_t                    bw_charge_o,
     input  axl_bw_state_t                     bw_state_i,
     output logic [AXL_MAX_PARTS-1:0]          bw_stop_o,
     // way power gating and idle clock gating (Way power gating chapter); an instance that does
     // not connect the inputs has every way on and the clock gate enabled
     input  logic                              test_en_i = 1'b0,    // opens the clock gate
     input  logic [Cfg.num_ways-1:0]           pwr_way_on_i = '1,   // access gate per way
     input  logic [Cfg.num_ways-1:0]           pwr_ram_ret_i = '0,  // data RAM retention
     input  logic [Cfg.num_ways-1:0]           pwr_ram_pd_i = '0,   // data RAM power-down
     input  logic                              pwr_wake_i = 1'b0,   // wake event (pulse)
     input  logic                              pwr_cg_dis_i = 1'b0, // idle clock gating off
     output logic [Cfg.num_ways-1:0]           pwr_busy_o,          // accesses in flight per way
     output logic [Cfg.num_ways-1:0]           pwr_wake_req_o,      // wake requests per way
     output logic                              cg_gated_o           // clock gated this cycle
   );

   module axl_mem_mgr #(
     parameter axl_cfg_t    Cfg      = AXL_CFG_GATEWAY,
     parameter int unsigned MportIdx = 0
   ) (
     input  logic clk_i,
     input  logic rst_ni,
     // banks served by this manager port: refills and fill beats
     input  logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_valid_i,
     input  axl_mem_rd_t   [axl_banks_per_mport(Cfg)-1:0]                     rd_i,
     output logic          [axl_banks_per_mport(Cfg)-1:0]                     rd_ready_o,
     output logic          [axl_banks_per_mport(Cfg)-1:0]                     fill_valid_o,
     output axl_fill_hdr_t [axl_banks_per_mport(Cfg)-1:0]                     fill_hdr_o,
     output logic          [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0] fill_data_o,
     // banks served by this manager port: write-backs, W beat read ports, B responses
     input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_valid_i,
     input  axl_mem_wr_t  [axl_banks_per_mport(Cfg)-1:0]                       wr_i,
     output logic         [axl_banks_per_mport(Cfg)-1:0]                       wr_ready_o,
     output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_o,
     output logic         [axl_banks_per_mport(Cfg)-1:0][AXL_BEAT_IDX_W-1:0]   wb_rd_beat_o,
     output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_last_o,
     input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w-1:0]   wb_rd_data_i,
     input  logic         [axl_banks_per_mport(Cfg)-1:0][Cfg.mem_data_w/8-1:0] wb_rd_strb_i,
     input  logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_rd_poison_i,
     output logic         [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_valid_o,
     output axl_wb_resp_t [axl_banks_per_mport(Cfg)-1:0]                       wb_resp_o,
     // regulation state (priority of boosted and demoted partitions at AR and AW issue)
     input  axl_bw_state_t                                                     bw_state_i,
     // AXI4 manager port: AW
     output logic                      m_awvalid_o,
     input  logic                      m_awready_i,
     output logic [AXL_MEM_ID_W-1:0]   m_awid_o,
     output logic [AXL_PA_W-1:0]       m_awaddr_o,
     output logic [AXL_LEN_W-1:0]      m_awlen_o,
     output logic [AXL_SIZE_W-1:0]     m_awsize_o,
     output logic [AXL_BURST_W-1:0]    m_awburst_o,
     output logic                      m_awlock_o,
     output logic [AXL_CACHE_W-1:0]    m_awcache_o,
     output logic [AXL_PROT_W-1:0]     m_awprot_o,
     output logic [AXL_QOS_W-1:0]      m_awqos_o,
     output logic [AXL_MEM_USER_W-1:0] m_awuser_o,
     // AXI4 manager port: W
     output logic                        m_wvalid_o,
     input  logic                        m_wready_i,
     output logic [Cfg.mem_data_w-1:0]   m_wdata_o,
     output logic [Cfg.mem_data_w/8-1:0] m_wstrb_o,
     output logic                        m_wlast_o,
     output logic                        m_wuser_o,  // poison
     // AXI4 manager port: B
     input  logic                    m_bvalid_i,
     output logic                    m_bready_o,
     input  logic [AXL_MEM_ID_W-1:0] m_bid_i,
     input  logic [AXL_RESP_W-1:0]   m_bresp_i,
     // AXI4 manager port: AR
     output logic                      m_arvalid_o,
     input  logic                      m_arready_i,
     output logic [AXL_MEM_ID_W-1:0]   m_arid_o,
     output logic [AXL_PA_W-1:0]       m_araddr_o,
     output logic [AXL_LEN_W-1:0]      m_arlen_o,
     output logic [AXL_SIZE_W-1:0]     m_arsize_o,
     output logic [AXL_BURST_W-1:0]    m_arburst_o,
     output logic                      m_arlock_o,
     output logic [AXL_CACHE_W-1:0]    m_arcache_o,
     output logic [AXL_PROT_W-1:0]     m_arprot_o,
     output logic [AXL_QOS_W-1:0]      m_arqos_o,
     output logic [AXL_MEM_USER_W-1:0] m_aruser_o,
     // AXI4 manager port: R
     input  logic                      m_rvalid_i,
     output logic                      m_rready_o,
     input  logic [AXL_MEM_ID_W-1:0]   m_rid_i,
     input  logic [Cfg.mem_data_w-1:0] m_rdata_i,
     input  logic [AXL_RESP_W-1:0]     m_rresp_i,
     input  logic                      m_rlast_i
   );

   module axl_regs #(
     parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
   ) (
     input  logic clk_i,      // core domain (register storage)
     input  logic rst_ni,
     input  logic pclk_i,     // APB domain (protocol only)
     input  logic presetn_i,  // synchronized APB reset
     input  logic test_en_i = 1'b0,  // test mode: the crossings' reset synchronizers bypassed
     // APB4 subordinate
     input  logic                      psel_i,
     input  logic                      penable_i,
     input  logic                      pwrite_i,
     input  logic [AXL_APB_ADDR_W-1:0] paddr_i,
     input  logic [AXL_APB_DATA_W-1:0] pwdata_i,
     input  logic [AXL_APB_STRB_W-1:0] pstrb_i,
     input  logic [AXL_APB_PROT_W-1:0] pprot_i,
     output logic [AXL_APB_DATA_W-1:0] prdata_o,
     output logic                      pready_o,
     output logic                      pslverr_o,
     // configuration and status of the units (core domain)
     output axl_reg_cfg_t     cfg_o,
     input  axl_unit_status_t status_i,
     input  axl_err_log_t     err_log_i,     // error log contents
     output logic             err_log_clear_o,
     // maintenance command queue (valid/ready) and scratchpad split request (pulse)
     output logic                     mnt_cmd_valid_o,
     output axl_mnt_cmd_t             mnt_cmd_o,
     input  logic                     mnt_cmd_ready_i,
     output logic                     sp_req_valid_o,
     output logic [AXL_WAY_CNT_W-1:0] sp_req_ways_o,
     // list prefetcher contexts (core domain)
     output axl_lpf_ctl_t  [AXL_MAX_LPF_CTX-1:0] lpf_ctl_o,
     input  axl_lpf_stat_t [AXL_MAX_LPF_CTX-1:0] lpf_stat_i,
     // bandwidth regulation unit: configuration out, state and status in (core domain)
     output axl_bw_cfg_t              bw_cfg_o,
     input  axl_bw_state_t            bw_state_i,
     input  axl_bw_stat_t             bw_stat_i,
     // way power controller: configuration out, status in; ways settled ON; gated bank cycles
     output axl_pwr_cfg_t             pwr_cfg_o,
     input  axl_pwr_status_t          pwr_status_i = '0,
     input  logic [AXL_MAX_WAYS-1:0]  sp_ok_ways_i = '1,
     input  logic [AXL_MAX_BANKS-1:0] cg_gated_i = '0,
     // interrupts, levels from core-domain flops
     output logic irq_err_o,
     output logic irq_maint_o
   );

   module axl_part_ctrl #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     // SP_WAYS request from the register block, SP_STATUS back
     input  logic                     sp_req_valid_i,
     input  logic [AXL_WAY_CNT_W-1:0] sp_req_ways_i,
     output axl_sp_status_t           sp_status_o,
     // split commands to the maintenance engine (valid/ready), completion pulse
     output logic                     split_cmd_valid_o,
     output axl_mnt_cmd_t             split_cmd_o,
     input  logic                     split_cmd_ready_i,
     input  logic                     split_done_i,
     // ways with a scratchpad access in flight (in-flight tracker)
     input  logic [AXL_MAX_WAYS-1:0]  sp_busy_ways_i,
     // override of cfg.sp_ways and cfg.sp_alloc_off for every unit (registered)
     output logic [AXL_WAY_CNT_W-1:0] sp_ways_o,
     output logic [AXL_WAY_CNT_W-1:0] sp_alloc_off_o
   );

   module axl_part_ctrl_track #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     // line requests leaving the front ends (the crossbar's inputs)
     input  logic       [Cfg.num_ports-1:0]                   port_req_valid_i,
     input  axl_req_t   [Cfg.num_ports-1:0]                   port_req_i,
     // answers reaching the front ends (the response crossbar's outputs)
     input  logic       [Cfg.num_ports-1:0]                   port_rdata_valid_i,
     input  axl_rdata_t [Cfg.num_ports-1:0]                   port_rdata_i,
     input  logic       [Cfg.num_ports-1:0]                   port_wack_valid_i,
     input  axl_wack_t  [Cfg.num_ports-1:0]                   port_wack_i,
     // scratchpad items decoded and not yet issued, per front end
     input  logic       [Cfg.num_ports-1:0][AXL_MAX_WAYS-1:0] fe_sp_pend_ways_i,
     output logic       [AXL_MAX_WAYS-1:0]                    sp_busy_ways_o
   );

   module axl_scrubber #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     input  axl_reg_cfg_t                                 cfg_i,       // scrub_interval
     // scrub links of the banks (valid/ready; every bank gets the same set and way)
     output logic           [Cfg.num_banks-1:0]           scrub_valid_o,
     output axl_scrub_req_t [Cfg.num_banks-1:0]           scrub_o,
     input  logic           [Cfg.num_banks-1:0]           scrub_ready_i,
     // completed passes over every set and way of every bank (wraps)
     output logic           [AXL_SCRUB_PASS_W-1:0]        pass_cnt_o
   );

   module axl_err_log #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     input  axl_reg_cfg_t                                       cfg_i,  // sp_base, sp_ways
     // error events, one link per bank and source (axl_err_src_e)
     input  logic         [Cfg.num_banks-1:0][AXL_ERR_SRCS-1:0] err_valid_i,
     input  axl_err_evt_t [Cfg.num_banks-1:0][AXL_ERR_SRCS-1:0] err_i,
     // clear from the register block (pulse)
     input  logic                                               clear_i,
     // log contents
     output axl_err_log_t                                       log_o
   );

Bank-internal links
-------------------

The bank pipeline (``axl_bank``) instantiates ``axl_bank_miss`` (S3's MSHR side,
``axl_bank_s3``, with ``axl_mshr_file`` and ``axl_evict_buf``); the MSHR file and the eviction
buffer are written and tested against the port lists below.

Landing buffer
~~~~~~~~~~~~~~

``axl_bank_land`` holds the lines of the bank's demand writes and atomics from the write-data
link until their operation is done with them: the data in a 1R1W RAM (through
``axl_ram_1r1w``), the byte masks and a valid bit per slot in flops.

.. code-block:: systemverilog

   module axl_bank_land (
     input  logic clk_i,
     input  logic rst_ni,
     // write-data link from the request crossbar
     input  logic                        wr_valid_i,
     input  logic [AXL_LAND_IDX_W-1:0]   wr_slot_i,
     input  axl_wline_t                  wr_line_i,
     // S2: byte mask of the S2 operation's slot, and the data read for S3
     input  logic                        s2_valid_i,     // S2 holds a write or atomic
     input  logic [AXL_LAND_IDX_W-1:0]   s2_slot_i,
     output logic [AXL_LINE_BYTES-1:0]   s2_mask_o,
     // S3: the line of the S3 operation (data read in S2, mask of its slot; zero without one)
     input  logic                        s3_valid_i,     // S3 holds a write or atomic
     input  logic [AXL_LAND_IDX_W-1:0]   s3_slot_i,
     output axl_wline_t                  s3_line_o,
     // free: the operation is done with its line (S4)
     input  logic                        free_i,
     input  logic [AXL_LAND_IDX_W-1:0]   free_slot_i,
     output logic                        land_free_o,    // register, to the crossbar
     output logic [AXL_LAND_IDX_W-1:0]   land_free_idx_o
   );

The command carries only the slot (``req.land``) through the input queue, the replay queue and
S1 to S4. S2 reads the slot's byte mask from the flops (tag check of a write) and starts the
RAM read; S3 gets the line (data array write, MSHR allocation or merge) and registers it into
the S4 line register, which S4 uses (partial-word merge, atomic operand, non-allocating
write-back). The slot is freed in S4 by an operation that S2 did not replay and S4 does not
retry: a replayed or retried operation reads its line again on its next pass, so its slot stays
held while it waits in the replay queue. No replay waits for an event that needs a landing
slot (each waits for an MSHR, a refill, a B, a merge buffer drain, an unlock or older replays
of its line), so held slots cannot block their own release.

MSHR file
~~~~~~~~~

.. code-block:: systemverilog

   module axl_mshr_file #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     output logic [AXL_MSHR_IDX_W:0]     free_cnt_o,     // registered count of free entries
     // allocation, from S3 (one per cycle)
     input  logic                        alloc_valid_i,
     input  axl_mshr_alloc_t             alloc_i,
     input  axl_wline_t                  alloc_wline_i,  // bytes of a write primary
     output logic [AXL_MSHR_IDX_W-1:0]   alloc_idx_o,    // entry this allocation takes
     // eviction tracker state, to hold a refill behind a write-back of the same line
     input  logic [AXL_MAX_WB_TRK-1:0]   wb_valid_i,
     input  logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] wb_la_i,
     // entry state for the S2 decision of a secondary access (registered)
     output axl_mshr_stat_t [AXL_MAX_MSHR-1:0] stat_o,
     // secondary access performed in S3 on entry rd_idx_i
     input  logic                        tgt_add_i,      // read target into a free slot
     input  axl_mshr_tgt_t               tgt_i,
     input  logic                        merge_i,        // write bytes into the line buffer
     input  axl_wline_t                  merge_wline_i,
     input  logic                        met_i,          // a demand access met the entry
     // refill requests to the memory-side manager (valid/ready)
     output logic                        mem_rd_valid_o,
     output axl_mem_rd_t                 mem_rd_o,
     input  logic                        mem_rd_ready_i,
     // fill beats (always accepted)
     input  logic                        fill_valid_i,
     input  axl_fill_hdr_t               fill_hdr_i,
     input  logic [Cfg.mem_data_w-1:0]   fill_data_i,
     // fill bypass: the critical half of a primary read, to the read data queue (valid/ready)
     output logic                        byp_valid_o,
     output axl_rdata_t                  byp_o,
     output logic [AXL_MSHR_IDX_W-1:0]   byp_mshr_o,     // its entry
     input  logic                        byp_ready_i,
     // operation requests to S0 (valid/ready)
     output logic                        op_valid_o,
     output axl_mshr_op_t                op_o,
     input  logic                        op_ready_i,
     // line buffer read in S2 (data in S3): a FWD or FILL's entry, else the S2 line's entry
     input  logic                        pre_op_i,
     input  logic [AXL_MSHR_IDX_W-1:0]   pre_idx_i,
     input  logic [AXL_LA_W-1:0]         pre_la_i,
     // entry read port for S3 of a FWD, FILL or secondary access (combinational but rd_data_o)
     input  logic [AXL_MSHR_IDX_W-1:0]   rd_idx_i,
     input  logic [AXL_TGT_IDX_W-1:0]    rd_tgt_idx_i,   // target slot of a FWD
     output axl_mshr_alloc_t             rd_entry_o,     // what was allocated
     output axl_mshr_tgt_t               rd_tgt_o,       // the target slot's record
     output logic [AXL_LINE_W-1:0]       rd_data_o,      // line buffer read in S2, merged
     output logic [AXL_LINE_BYTES-1:0]   rd_merged_o,    // bytes written by write targets
     output axl_resp_e                   rd_resp_o,      // worst fill response so far
     output logic                        rd_pend_o,      // a read target is still valid
     output logic                        rd_met_o,       // a demand access met it
     // FWD of slot fwd_tgt_i of entry free_idx_i read in S3
     input  logic                        fwd_done_i,
     input  logic [AXL_TGT_IDX_W-1:0]    fwd_tgt_i,
     input  logic                        fwd_half_i,
     // FILL in S3 of entry free_idx_i: performed (free) or retried
     input  logic                        free_valid_i,
     input  logic                        fill_retry_i,
     input  logic [AXL_MSHR_IDX_W-1:0]   free_idx_i
   );

``axl_mshr_alloc_t`` (package): ``la``, ``way`` (victim way), ``allocate`` (0: no way, the
line is not kept), ``part``, ``prefetch`` (no target), ``full_line`` (no refill: the primary
write covers the line), ``crit_beat`` (manager beat of ``offset``), and the primary target
``axl_mshr_tgt_t``: ``kind`` (none, read, write), ``port``, ``rob_slot``, ``wtrk``, ``half``
(critical half). ``axl_mshr_op_t``: ``kind`` (FWD: send one half of the line buffer to a read
target; FILL: write the line into the arrays and free, or be retried), ``mshr``, ``tgt`` (read
target slot, ``AXL_TGT_IDX_W`` bits, of ``AXL_MSHR_TGTS`` = 5), ``half``.
``axl_mshr_stat_t``: ``half_in`` (both beats of each half in by the previous cycle),
``slots_free``, ``rd_pend``, ``prefetch``, as the MSHR file keeps them (the miss side applies
the read order to them for S2: MSHR file chapter, State for S2). ``rd_data_o`` is the line
buffer word of the entry read in S2 the cycle before (``pre_*``), with a merge into it in that
cycle applied; the rest of the read port follows ``rd_idx_i`` in the same cycle.

Sequencing of an entry: allocate (a read primary takes target slot 0); if no eviction tracker
entry with the same line is valid (``wb_valid`` and ``wb_la`` compared at allocation, the match
mask cleared as entries free at their B), request the refill, WRAP from ``crit_beat``; count
fill beats into the line buffer, never over merged bytes, keep the worst ``resp``; take
secondary read targets and write merges from S3; send the critical half of the primary read
through the fill bypass when it can (the MSHR chapter, Fill bypass), else, as for every other
read target, request FWD of a half once all its beats are in and every target recorded before
it has that half granted (the critical half first; each half goes to the targets in the order
they were recorded); after the last beat and every FWD granted (a bypassed half counts),
request FILL; free when S3 of the FILL performs it, request FILL again when S3 retries it. A
``full_line`` entry requests FILL at once. A prefetch entry requests only FILL (and FWDs of
secondary reads).

Eviction buffer
~~~~~~~~~~~~~~~

.. code-block:: systemverilog

   module axl_evict_buf #(parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY) (
     input  logic clk_i,
     input  logic rst_ni,
     output logic [AXL_WB_IDX_W:0]       free_cnt_o,     // new write-backs that fit
     output logic [AXL_MAX_WB_TRK-1:0]   valid_o,        // tracker entries in use (to B)
     output logic [AXL_MAX_WB_TRK-1:0][AXL_LA_W-1:0] la_o,  // their line addresses
     output logic [AXL_MAX_WB_TRK-1:0]   issued_o,       // AW sent, B not yet received
     output logic                        release_o,      // a data slot or entry frees (pulse)
     // write from S4: allocate a new entry, or merge into an entry not yet issued
     input  logic                        wr_valid_i,
     input  logic                        wr_merge_i,
     input  logic [AXL_WB_TRK_IDX_W-1:0] wr_merge_idx_i,
     input  logic [AXL_LA_W-1:0]         wr_la_i,
     input  logic [AXL_PART_W-1:0]       wr_part_i,
     input  logic [AXL_LINE_W-1:0]       wr_data_i,
     input  logic [AXL_LINE_BYTES-1:0]   wr_mask_i,
     input  logic [AXL_WORDS-1:0]        wr_poison_i,    // words with uncorrectable data
     // write-back requests to the manager, oldest first (valid/ready)
     output logic                        mem_wr_valid_o,
     output axl_mem_wr_t                 mem_wr_o,
     input  logic                        mem_wr_ready_i,
     input  logic [AXL_WB_TRK_IDX_W-1:0] wb_rd_idx_i,
     input  logic [AXL_BEAT_IDX_W-1:0]   wb_rd_beat_i,   // beats of issued entries, in issue
                                                         // order, the first two cycles or more
                                                         // after the mem_wr handshake
     input  logic                        wb_rd_last_i,   // last beat read: data slot frees
     output logic [Cfg.mem_data_w-1:0]   wb_rd_data_o,
     output logic [Cfg.mem_data_w/8-1:0] wb_rd_strb_o,
     output logic                        wb_rd_poison_o,
     input  logic                        wb_resp_valid_i,
     input  axl_wb_resp_t                wb_resp_i,
     // downstream error on a write-back (pulse, with the line)
     output logic                        wb_err_valid_o,
     output logic [AXL_LA_W-1:0]         wb_err_la_o
   );

A tracker entry (``axl_wb_trk(Cfg)``: twice ``num_wb``, at most 16) frees on its B, its data
slot (``num_wb``) when the manager reads its last W beat. The tracker index is the write-back
index of ``axl_mem_wr_t.wb``, ``axl_wb_resp_t.wb`` (``AXL_WB_TRK_IDX_W`` = 4 bits) and the
W beat read port. A merge is legal only into a valid entry with ``issued_o`` low; the
bank checks that at S2 and replays a write-back to a line whose entry is issued (ordering rule
5). Reserving an entry is the bank's job: it checks ``free_cnt_o`` against the entries its
operations in S3 and S4 will take.

Common cells (rtl/common)
-------------------------

.. code-block:: systemverilog

   module axl_fifo #(parameter type T = logic, parameter int unsigned Depth = 2) (
     input  logic clk_i, input logic rst_ni,
     input  logic push_i, input T data_i, output logic full_o,
     input  logic pop_i,  output T data_o, output logic empty_o,
     output logic [$clog2(Depth+1)-1:0] count_o
   );  // flop based; data_o is the head; a push into an empty FIFO is visible next cycle
   module axl_fifo_ram #(parameter int unsigned Width = 8, parameter int unsigned Depth = 16) (
     input  logic clk_i, input logic rst_ni,
     input  logic push_i, input logic [Width-1:0] data_i, output logic full_o,
     input  logic pop_i,  output logic [Width-1:0] data_o, output logic empty_o,
     output logic [$clog2(Depth+1)-1:0] count_o
   );  // words in an axl_ram_1r1w, head in registers; a push into an empty FIFO is visible
       // next cycle
   module axl_skid #(parameter type T = logic) (
     input  logic clk_i, input logic rst_ni,
     input  logic in_valid_i, output logic in_ready_o, input T in_data_i,
     output logic out_valid_o, input logic out_ready_i, output T out_data_o
   );  // registered valid and ready, full throughput
   module axl_rr_arb #(parameter int unsigned N = 4) (
     input  logic clk_i, input logic rst_ni,
     input  logic [N-1:0] req_i, input logic advance_i,   // advance: the grant was taken
     output logic [N-1:0] gnt_o, output logic [axl_w(N)-1:0] gnt_idx_o, output logic valid_o
   );
   module axl_wrr_arb #(parameter int unsigned N = 4, parameter int unsigned QosW = AXL_QOS_W,
                        parameter bit StrictTop = 1'b0) (  // StrictTop: top key bit strict
     input  logic clk_i, input logic rst_ni,
     input  logic [N-1:0] req_i, input logic [N-1:0] pend_i,  // pend: req and masked waits
     input  logic [N-1:0][QosW-1:0] qos_i,
     input  logic [N-1:0][AXL_QOS_WEIGHT_W-1:0] weight_i,
     input  logic [AXL_AGING_W-1:0] aging_limit_i,
     input  logic advance_i,
     output logic [N-1:0] gnt_o, output logic [axl_w(N)-1:0] gnt_idx_o, output logic valid_o,
     output logic [N-1:0] old_o  // waited past the aging limit (registered counters)
   );  // oldest aged competing request first (ties by lowest index), then highest key, then
       // weighted round-robin (weight 0 acts as 1)
   module axl_credit_cnt #(parameter int unsigned Max = 2) (
     input  logic clk_i, input logic rst_ni, input logic take_i, input logic give_i,
     output logic avail_o, output logic [$clog2(Max+1)-1:0] count_o
   );
   module axl_onehot_enc #(parameter int unsigned N = 4)
     (input logic [N-1:0] onehot_i, output logic [axl_w(N)-1:0] idx_o);
   module axl_prio_enc #(parameter int unsigned N = 4)   // lowest set index
     (input logic [N-1:0] req_i, output logic [axl_w(N)-1:0] idx_o, output logic valid_o);
   module axl_popcount #(parameter int unsigned N = 4)
     (input logic [N-1:0] vec_i, output logic [$clog2(N+1)-1:0] count_o);
   module axl_secded_enc #(parameter int unsigned DataW = 64)
     (input logic [DataW-1:0] data_i,
      output logic [DataW+axl_secded_check_w(DataW)-1:0] code_o);  // {check, data}
   module axl_secded_dec #(parameter int unsigned DataW = 64) (
     input  logic [DataW+axl_secded_check_w(DataW)-1:0] code_i,
     output logic [DataW-1:0] data_o,                           // corrected
     output logic [axl_secded_check_w(DataW)-1:0] syndrome_o,
     output logic ce_o, output logic ue_o
   );
   module axl_ram_sp #(parameter int unsigned Width = 72, parameter int unsigned Depth = 4096,
                       parameter int unsigned ColW = Width, parameter bit Hold = 1'b1,
                       parameter int unsigned FlopMaxBits = 4096,
                       parameter int unsigned PwrSegs = 1) (
     input  logic clk_i, input logic rst_ni, input logic en_i, input logic we_i,
     input  logic [Width/ColW-1:0] be_i, input logic [$clog2(Depth)-1:0] addr_i,
     input  logic [Width-1:0] wdata_i, output logic [Width-1:0] rdata_o,
     input  logic [PwrSegs-1:0] ret_i = '0, input logic [PwrSegs-1:0] pd_i = '0
   );  // read data one cycle after en_i && !we_i, held until the next read (Hold 0: one cycle)
   module axl_ram_1r1w #(parameter int unsigned Width = 64, parameter int unsigned Depth = 256,
                         parameter int unsigned ColW = Width, parameter bit Hold = 1'b1,
                         parameter int unsigned FlopMaxBits = 4096,
                         parameter int unsigned PwrSegs = 1) (
     input  logic clk_i, input logic rst_ni,
     input  logic re_i, input logic [$clog2(Depth)-1:0] raddr_i, output logic [Width-1:0] rdata_o,
     input  logic we_i, input logic [Width/ColW-1:0] wbe_i, input logic [$clog2(Depth)-1:0] waddr_i,
     input  logic [Width-1:0] wdata_i,
     input  logic [PwrSegs-1:0] ret_i = '0, input logic [PwrSegs-1:0] pd_i = '0
   );  // a read of the address written in the same cycle returns the old data
   module axl_clk_gate (input logic clk_i, input logic en_i, input logic test_en_i,
                        output logic clk_o);
   module axl_sync #(parameter int unsigned Stages = 2, parameter logic ResetVal = 1'b0)
     (input logic clk_i, input logic rst_ni, input logic d_i, output logic q_o);
   module axl_reset_sync (input logic clk_i, input logic rst_ni, input logic test_en_i,
                          output logic rst_no);
   module axl_cdc_hs #(parameter int unsigned Width = 32) (
     input  logic test_en_i,
     input  logic src_clk_i, input logic src_rst_ni, output logic src_rst_no,
     input  logic src_valid_i, output logic src_ready_o, input logic [Width-1:0] src_data_i,
     input  logic dst_clk_i, input logic dst_rst_ni, output logic dst_rst_no,
     output logic dst_valid_o, input logic dst_ready_i, output logic [Width-1:0] dst_data_o
   );  // four-phase request/acknowledge; data held stable in the source while in flight;
       // either reset clears both halves (each reset synchronized into the other domain)
