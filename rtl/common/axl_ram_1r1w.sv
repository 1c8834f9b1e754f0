// -----------------------------------------------------------------------------------------------
// axl_ram_1r1w -- one-read one-write synchronous RAM wrapper, Depth words of Width bits, write
//                 enable per column of ColW bits.
// Function : we_i writes the columns selected by wbe_i at waddr_i; re_i reads raddr_i. A read
//            of the address written in the same cycle returns the old data (read before
//            write). Contents are not reset; rst_ni resets only the read-valid flops.
//            Behavioral array by default; with AXL_ASAP7 an array of more than FlopMaxBits
//            (4,096) bits is tiled onto the ASAP7 fakeregfile macros (the cheapest by area):
//            the word is cut into slices of the macro width and the column enables drive the
//            macros' bit write mask, so columns may share a macro; depth beyond one macro is
//            split into banks by the upper address bits. Smaller arrays stay as flops.
//            Power: PwrSegs segments by the upper address bits, each with retention (ret_i)
//            and power-down (pd_i) inputs, default 0 (always on); see the Common cells chapter.
// Latency  : read data at rdata_o one cycle after re_i. With Hold (the default) it is held
//            until the next read; without, it is valid only in the cycle after the read (for a
//            reader that always takes it then): the macro path then has no hold register, and
//            the behavioral array presents the inverted word in the other cycles of a
//            simulation, so that a reader relying on the hold fails its checks.
// Handshake: none; one read and one write per cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_ram_1r1w
  import axl_pkg::*;
#(
  parameter int unsigned Width = 64,
  parameter int unsigned Depth = 256,
  parameter int unsigned ColW  = Width,
  parameter bit          Hold  = 1'b1,  // rdata_o held after the cycle of the read
  // With AXL_ASAP7, arrays of more bits than this go onto macros (at most the flow's limit on
  // flop arrays, 4,096 bits); a lower value puts smaller arrays onto macros as well.
  parameter int unsigned FlopMaxBits = 4096,
  // Power segments: Depth / PwrSegs words each (a power of two), by the upper address bits.
  parameter int unsigned PwrSegs = 1
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,  // resets the read-valid tracking only
  // read port
  input  logic                     re_i,
  input  logic [$clog2(Depth)-1:0] raddr_i,
  output logic [Width-1:0]         rdata_o,
  // write port
  input  logic                     we_i,
  input  logic [Width/ColW-1:0]    wbe_i,
  input  logic [$clog2(Depth)-1:0] waddr_i,
  input  logic [Width-1:0]         wdata_i,
  // power inputs per segment, active high; left unconnected the RAM is always on
  input  logic [PwrSegs-1:0]       ret_i = '0,  // retention: contents kept, no access
  input  logic [PwrSegs-1:0]       pd_i = '0    // power-down: contents lost, no access
);

  localparam int unsigned Cols = Width / ColW;

  `AXL_ELAB_CHECK(g_chk_col, (ColW >= 1) && ((Width % ColW) == 0),
                  "axl_ram_1r1w: Width must be a multiple of ColW")
  `AXL_ELAB_CHECK(g_chk_depth, Depth >= 2, "axl_ram_1r1w: Depth must be at least 2")
  `AXL_ELAB_CHECK(g_chk_flop_max, FlopMaxBits <= 4096,
                  "axl_ram_1r1w: flop arrays above 4,096 bits are refused by the flow")
  localparam int unsigned SegDepth = Depth / PwrSegs;  // words of a power segment
  localparam bit SegPow2 = (PwrSegs == 1) || ((SegDepth & (SegDepth - 1)) == 0);
  `AXL_ELAB_CHECK(g_chk_segs, (PwrSegs >= 1) && ((Depth % PwrSegs) == 0) && SegPow2,
                  "axl_ram_1r1w: power segments must split Depth into powers of two")
  localparam int unsigned SegAW = $clog2(SegDepth);
  localparam int unsigned SegW = axl_w(PwrSegs);

`ifndef AXL_ASAP7
  // The behavioral array has no control state to reset.
  logic unused_rst;
  assign unused_rst = rst_ni;
`endif

`ifdef AXL_ASAP7
  localparam int unsigned AddrW = $clog2(Depth);
  localparam bit UseMacro = (Width * Depth) > FlopMaxBits;

  // The macro choice below is only used when the array is tiled onto macros.
  // verilator lint_off UNUSEDPARAM
  // Macro kinds, widths, depths and areas (square nanometres / 1000, from the platform LEFs).
  localparam int unsigned Kinds = 3;
  localparam int unsigned K128x64 = 0;
  localparam int unsigned K64x64 = 1;
  localparam int unsigned K32x46 = 2;

  function automatic int unsigned mac_w_f(int unsigned k);
    case (k)
      K128x64: return 64;
      K64x64:  return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned mac_d_f(int unsigned k);
    case (k)
      K128x64: return 128;
      K64x64:  return 64;
      default: return 32;
    endcase
  endfunction

  function automatic longint unsigned mac_area_f(int unsigned k);
    case (k)
      K128x64: return 64'd280896;  // 8.36 x 33.6 um
      K64x64:  return 64'd234080;  // 8.36 x 28.0 um
      default: return 64'd102144;  // 6.08 x 16.8 um
    endcase
  endfunction

  function automatic int unsigned ceil_div_f(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned pick_f(int unsigned width, int unsigned depth);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int unsigned k = 0; k < Kinds; k++) begin
      area = longint'(ceil_div_f(width, mac_w_f(k))) * ceil_div_f(depth, mac_d_f(k)) *
        mac_area_f(k);
      // with power segments a macro holds words of one segment only
      if ((area < best_area) && ((PwrSegs == 1) || (mac_d_f(k) <= SegDepth))) begin
        best_area = area;
        best      = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = pick_f(Width, Depth);
  localparam int unsigned MacW = mac_w_f(Kind);
  localparam int unsigned MacD = mac_d_f(Kind);
  localparam int unsigned MacAW = $clog2(MacD);
  localparam int unsigned Slices = ceil_div_f(Width, MacW);
  localparam int unsigned Banks = ceil_div_f(Depth, MacD);
  localparam int unsigned BankW = axl_w(Banks);
  localparam int unsigned PadW = Slices * MacW;
  // verilator lint_on UNUSEDPARAM
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] flop_rdata;

`ifndef SYNTHESIS
    // Behavioural power model: the segments seen in power-down at the previous edge.
    logic [PwrSegs-1:0] pd_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : pd_seen_reg
      if (!rst_ni) begin
        pd_seen_q <= '0;
      end else begin
        pd_seen_q <= pd_i;
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // Reason: the random bits beyond the word width are drawn whole and not used.
    function automatic logic [ColW-1:0] rand_word_f();
      logic [32*((ColW+31)/32)-1:0] w;
      for (int unsigned b = 0; b < (ColW + 31) / 32; b++) begin
        w[32*b+:32] = $urandom;
      end
      return w[ColW-1:0];
    endfunction
    // verilator lint_on UNUSEDSIGNAL
`endif

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [ColW-1:0] mem_q [Depth];
      logic [ColW-1:0] rdata_q;

      always_ff @(posedge clk_i) begin : write_port
        if (we_i && wbe_i[c]) begin
          mem_q[waddr_i] <= wdata_i[c*ColW+:ColW];
        end
`ifndef SYNTHESIS
        // Power-down loses the segment's contents: random words once it is powered again.
        for (int unsigned g = 0; g < PwrSegs; g++) begin
          if (pd_i[g] && !pd_seen_q[g]) begin
            for (int unsigned i = 0; i < SegDepth; i++) begin
              mem_q[g*SegDepth+i] <= rand_word_f();
            end
          end
        end
`endif
      end

      // Non-blocking assignments: a read in the cycle of a write to its address sees old data.
      always_ff @(posedge clk_i) begin : read_port
        if (re_i) begin
          rdata_q <= mem_q[raddr_i];
        end
      end

      assign flop_rdata[c*ColW+:ColW] = rdata_q;
    end

`ifndef SYNTHESIS
    if (!Hold) begin : g_no_hold
      logic fresh_q;  // the word is the read of the previous cycle

      always_ff @(posedge clk_i or negedge rst_ni) begin : fresh_reg
        if (!rst_ni) begin
          fresh_q <= 1'b0;
        end else begin
          fresh_q <= re_i;
        end
      end

      // Not valid outside the cycle after a read (as the macro outputs): presented inverted.
      assign rdata_o = fresh_q ? flop_rdata : ~flop_rdata;
    end else begin : g_hold
      assign rdata_o = flop_rdata;
    end
`else
    assign rdata_o = flop_rdata;
`endif
  end

`ifdef AXL_ASAP7
  if (UseMacro) begin : g_macro
    // Power hook: each macro bank holds words of one segment; mac_ret and mac_pd are that
    // segment's inputs, for a macro with retention and power-down pins (the platform's
    // macros have none, so they are not connected).
    logic [Banks-1:0] mac_ret;
    logic [Banks-1:0] mac_pd;
    logic             unused_pwr;

    `AXL_ELAB_CHECK(g_chk_mac_seg, (PwrSegs == 1) || (MacD <= SegDepth),
                    "axl_ram_1r1w: no macro fits in one power segment")

    for (genvar b = 0; b < Banks; b++) begin : g_pwr
      assign mac_ret[b] = ret_i[(b*MacD)/SegDepth];
      assign mac_pd[b]  = pd_i[(b*MacD)/SegDepth];
    end
    assign unused_pwr = ^{mac_ret, mac_pd};

    logic [BankW-1:0]            rbank;
    logic [BankW-1:0]            wbank;
    logic [MacAW-1:0]            mac_raddr;
    logic [MacAW-1:0]            mac_waddr;
    logic [BankW-1:0]            rd_bank_q;
    logic                        rd_fresh_q;  // macro outputs carry the previous cycle's read
    logic [Width-1:0]            wmask;
    logic [PadW-1:0]             wd_pad;
    logic [PadW-1:0]             wm_pad;
    logic [Banks-1:0][PadW-1:0]  rd_bank;
    logic [Width-1:0]            rd_word;

    if (Banks > 1) begin : g_banked
      assign rbank     = raddr_i[AddrW-1:MacAW];
      assign wbank     = waddr_i[AddrW-1:MacAW];
      assign mac_raddr = raddr_i[MacAW-1:0];
      assign mac_waddr = waddr_i[MacAW-1:0];
    end else begin : g_single
      assign rbank     = '0;
      assign wbank     = '0;
      assign mac_raddr = MacAW'(raddr_i);
      assign mac_waddr = MacAW'(waddr_i);
    end

    for (genvar c = 0; c < Cols; c++) begin : g_mask
      assign wmask[c*ColW+:ColW] = {ColW{wbe_i[c]}};
    end

    assign wd_pad = PadW'(wdata_i);
    assign wm_pad = PadW'(wmask);

    always_ff @(posedge clk_i or negedge rst_ni) begin : read_track
      if (!rst_ni) begin
        rd_fresh_q <= 1'b0;
      end else begin
        rd_fresh_q <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin : read_bank
      if (re_i) begin
        rd_bank_q <= rbank;
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic ren;
      logic wen;
      assign ren = re_i && (rbank == BankW'(b));
      assign wen = we_i && (wbank == BankW'(b));
      for (genvar s = 0; s < Slices; s++) begin : g_slice
        if (Kind == K128x64) begin : g_m
          fakeregfile_128x64 u_mac (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (mac_raddr),
            .rdata_out(rd_bank[b][s*MacW+:MacW]),
            .wen_in   (wen),
            .waddr_in (mac_waddr),
            .wdata_in (wd_pad[s*MacW+:MacW]),
            .wmask_in (wm_pad[s*MacW+:MacW])
          );
        end else if (Kind == K64x64) begin : g_m
          fakeregfile_64x64 u_mac (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (mac_raddr),
            .rdata_out(rd_bank[b][s*MacW+:MacW]),
            .wen_in   (wen),
            .waddr_in (mac_waddr),
            .wdata_in (wd_pad[s*MacW+:MacW]),
            .wmask_in (wm_pad[s*MacW+:MacW])
          );
        end else begin : g_m
          fakeregfile_32x46 u_mac (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (mac_raddr),
            .rdata_out(rd_bank[b][s*MacW+:MacW]),
            .wen_in   (wen),
            .waddr_in (mac_waddr),
            .wdata_in (wd_pad[s*MacW+:MacW]),
            .wmask_in (wm_pad[s*MacW+:MacW])
          );
        end
      end
    end

    assign rd_word = rd_bank[rd_bank_q][Width-1:0];

    if (Hold) begin : g_hold
      logic [Width-1:0] hold_q;

      // The macro outputs are only defined the cycle after a read; hold them for later cycles.
      always_ff @(posedge clk_i) begin : hold_reg
        if (rd_fresh_q) begin
          hold_q <= rd_word;
        end
      end

      assign rdata_o = rd_fresh_q ? rd_word : hold_q;
    end else begin : g_no_hold
      assign rdata_o = rd_word;
    end
  end
`endif

  // Addresses within the array (Depth need not be a power of two), out of reset: the accessing
  // logic's pointers and enables are reset, and hold random values before the first reset.
  `AXL_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < Depth), clk_i, rst_ni)
  `AXL_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < Depth), clk_i, rst_ni)

  // No access to a segment in retention or power-down; never both at once.
  if (PwrSegs > 1) begin : g_seg_chk
    logic [SegW-1:0] seg_raddr;
    logic [SegW-1:0] seg_waddr;
    assign seg_raddr = SegW'(raddr_i >> SegAW);
    assign seg_waddr = SegW'(waddr_i >> SegAW);
    `AXL_ASSERT(a_no_read_off, re_i |-> !(ret_i[seg_raddr] || pd_i[seg_raddr]), clk_i, rst_ni)
    `AXL_ASSERT(a_no_write_off, we_i |-> !(ret_i[seg_waddr] || pd_i[seg_waddr]), clk_i, rst_ni)
  end else begin : g_one_seg
    `AXL_ASSERT(a_no_read_off, re_i |-> !(ret_i[0] || pd_i[0]), clk_i, rst_ni)
    `AXL_ASSERT(a_no_write_off, we_i |-> !(ret_i[0] || pd_i[0]), clk_i, rst_ni)
  end
  `AXL_ASSERT(a_ret_pd_excl, (ret_i & pd_i) == '0, clk_i, rst_ni)

endmodule
