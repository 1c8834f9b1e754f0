// -----------------------------------------------------------------------------------------------
// axl_bank_arrays -- tag array, data array and replacement state of a bank, with the selection
//                    of their S3 write and access ports.
// Function : the tag RAM is read from S0 for S1 and written by the initialization walk, else by
//            a FILL (its victim way, entry from the MSHR record), else by the per-way enables of
//            the S3 operation. The data array is used by S3: a FILL writes the whole line, a
//            hit reads the line or writes word columns; a cycle the S3 operation leaves idle
//            drains the lowest write merge buffer entry. The pseudo-LRU bits are read in S1 and
//            updated by S3 hits and by fills that write their line. Error injection for test
//            inverts the valid (and dirty) bit of the next tag write (lowest written way) and
//            data bit 0 (and 1) of the next data write (lowest written column) once per arming.
// Latency  : tag codewords the cycle after the S0 read; data codewords the cycle after the S3
//            read (in S4); writes take effect at the end of S3; an injection done pulse the
//            cycle after the write that carried it.
// Handshake: drain_o takes the merge buffer entry offered on drain_valid_i in that cycle.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

module axl_bank_arrays
  import axl_pkg::*;
#(
  parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY,
  // derived
  localparam int unsigned Ways = Cfg.num_ways,
  localparam int unsigned Sets = Cfg.sets_per_bank,
  localparam int unsigned EntW = axl_tag_bits(Cfg) + AXL_STATE_W,
  localparam int unsigned CwW  = EntW + axl_secded_check_w(EntW),
  localparam int unsigned WayW = axl_w(Ways),
  localparam int unsigned SetW = axl_w(Sets),
  localparam int unsigned KeyW = SetW + WayW
) (
  input  logic clk_i,
  input  logic rst_ni,
  // S0 tag read, S1 replacement read
  input  logic                     tag_re_i,
  input  logic [SetW-1:0]          tag_rset_i,
  output logic [Ways-1:0][CwW-1:0] tag_rcode_o,
  input  logic                     plru_rd_en_i,
  input  logic [SetW-1:0]          plru_rd_set_i,
  input  logic [Ways-1:0]          plru_allowed_i,
  output logic [WayW-1:0]          plru_victim_o,
  // initialization walk
  input  logic            init_we_i,
  input  logic [SetW-1:0] init_set_i,
  // S3 demand or prefetch operation with its S2 decision
  input  logic                                 s3_tag_op_i,
  input  logic [SetW-1:0]                      s3_set_i,
  input  logic [WayW-1:0]                      s3_way_i,
  input  logic [Ways-1:0]                      s3_tag_we_i,
  input  logic [Ways-1:0][EntW-1:0]            s3_tag_wentry_i,
  input  logic                                 s3_data_rd_i,
  input  logic                                 s3_data_wr_i,
  input  logic [AXL_WORDS-1:0]                 s3_wword_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] s3_wdata_i,
  input  logic                                 s3_plru_upd_i,
  // S3 FILL operation: tag write (allocating entry), line write (and no downstream error)
  input  logic                                 fill_tag_wr_i,
  input  logic                                 fill_data_wr_i,
  input  logic [SetW-1:0]                      fill_set_i,
  input  logic [WayW-1:0]                      fill_way_i,
  input  logic [EntW-1:0]                      fill_wentry_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] fill_data_i,
  // write merge buffer drain
  input  logic                                 drain_valid_i,
  input  logic [KeyW-1:0]                      drain_key_i,
  input  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] drain_data_i,
  input  logic [AXL_WORDS-1:0]                 drain_wmask_i,
  input  logic [AXL_WORDS-1:0]                 drain_poison_i,  // stored uncorrectable
  output logic                                 drain_o,
  // data array read codewords (S4) and the S3 tag write, for the set hazard
  output logic [AXL_WORDS-1:0][AXL_CW_W-1:0] da_rcode_o,
  output logic                               s3_tagw_o,
  output logic [SetW-1:0]                    s3_tset_o,
  // error injection for test: this bank selected, bits to invert (1 or 2), done pulses
  input  logic                      inj_sel_i,
  input  logic [AXL_INJ_BITS_W-1:0] inj_tag_bits_i,
  input  logic [AXL_INJ_BITS_W-1:0] inj_data_bits_i,
  output logic                      inj_tag_done_o,
  output logic                      inj_data_done_o,
  // way power gating: access gate and RAM power inputs per way; data array access per way
  input  logic [Ways-1:0]           pwr_way_on_i,
  input  logic [Ways-1:0]           pwr_ram_ret_i,
  input  logic [Ways-1:0]           pwr_ram_pd_i,
  output logic [Ways-1:0]           pwr_da_way_o
);

  `AXL_ELAB_CHECK(g_chk_cfg, axl_cfg_legal(Cfg), "axl_bank_arrays: illegal configuration")

  logic                                 tag_we;
  logic [Ways-1:0]                      tag_wway;
  logic [SetW-1:0]                      tag_wset;
  logic [Ways-1:0][EntW-1:0]            tag_wentry;
  logic                                 da_en;
  logic                                 da_we;
  logic [AXL_WORDS-1:0]                 da_wword;
  logic [KeyW-1:0]                      da_addr;
  logic [AXL_WORDS-1:0][AXL_WORD_W-1:0] da_wdata;
  logic                                 plru_upd;
  logic [SetW-1:0]                      plru_upd_set;
  logic [WayW-1:0]                      plru_upd_way;
  // error injection
  localparam int unsigned InjW = AXL_INJ_BITS_W;
  localparam logic [InjW-1:0] InjOneBit = InjW'(1);  // field value: invert one bit
  localparam logic [InjW-1:0] InjTwoBits = InjW'(2);  // field value: invert two bits
  // Tag codeword bits inverted: {valid, dirty} of the entry's line state (the codeword is
  // {check, tag, state} with the state's last field lowest), so that a correction that fails
  // shows as a lost line; data codeword bits inverted: data bits 0 (and 1) of the word.
  localparam int unsigned TagInjLsb = AXL_STATE_W - InjW;
  localparam axl_line_state_t StValid = '{valid: 1'b1, default: '0};
  localparam axl_line_state_t StDirty = '{dirty: 1'b1, default: '0};
  localparam logic [AXL_STATE_W-1:0] InjPair = {StValid | StDirty};
  `AXL_ELAB_CHECK(g_chk_inj, InjPair[TagInjLsb+:InjW] == '1 && $countones(InjPair) == InjW,
                  "axl_bank_arrays: tag injection expects valid and dirty as the top state bits")
  localparam logic [InjW-1:0] FlipOne = 2'b01;
  localparam logic [InjW-1:0] FlipTwo = 2'b11;
  logic [InjW-1:0]                      tag_flip;
  logic [InjW-1:0]                      data_flip;
  logic                                 tag_inj;
  logic                                 data_inj;
  logic [WayW-1:0]                      inj_way;
  logic                                 inj_way_any;
  logic [AXL_WORD_IDX_W-1:0]            inj_col;
  logic                                 inj_col_any;
  logic [Ways-1:0][CwW-1:0]             tag_wflip;
  logic [AXL_WORDS-1:0][AXL_CW_W-1:0]   da_wflip;
  logic                                 tag_injected_q;
  logic                                 data_injected_q;
  logic                                 tag_inj_done_q;
  logic                                 data_inj_done_q;

  // ---------------------------------------------------------------------------------------------
  // Tag array: the initialization walk, then a FILL, then the S3 operation
  // ---------------------------------------------------------------------------------------------
  // The entry and set are selected by the kind of the S3 operation (a FILL is never a tag-checked
  // operation), not by the FILL's late decision to write (fill_tag_wr_i, which waits for the
  // MSHR entry read and the retry checks): that decision only enables the write, so the SECDED
  // encoders start from the MSHR record at once.
  always_comb begin : tag_write_data
    if (init_we_i) begin
      tag_wset   = init_set_i;
      tag_wentry = '0;
    end else if (s3_tag_op_i) begin
      tag_wset   = s3_set_i;
      tag_wentry = s3_tag_wentry_i;
    end else begin
      tag_wset = fill_set_i;
      for (int w = 0; w < int'(Ways); w++) begin
        tag_wentry[w] = fill_wentry_i;
      end
    end
  end

  always_comb begin : tag_write_enable
    tag_we   = 1'b0;
    tag_wway = '0;
    if (init_we_i) begin
      tag_we   = 1'b1;
      tag_wway = '1;
    end else if (fill_tag_wr_i) begin
      tag_we               = 1'b1;
      tag_wway[fill_way_i] = 1'b1;
    end else if (s3_tag_op_i && (|s3_tag_we_i)) begin
      tag_we   = 1'b1;
      tag_wway = s3_tag_we_i;
    end
  end
  assign s3_tagw_o = tag_we && !init_we_i;
  assign s3_tset_o = tag_wset;

  axl_tag_array #(
    .Ways(Ways),
    .Sets(Sets),
    .EntW(EntW),
    .CwW (CwW)
  ) u_tags (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .re_i    (tag_re_i),
    .raddr_i (tag_rset_i),
    .rcode_o (tag_rcode_o),
    .we_i    (tag_we),
    .wway_i  (tag_wway),
    .waddr_i (tag_wset),
    .wentry_i(tag_wentry),
    .wflip_i (tag_wflip)
  );

  // ---------------------------------------------------------------------------------------------
  // Data array: the S3 operation first; a merge buffer entry drains when the array is idle
  // ---------------------------------------------------------------------------------------------
  always_comb begin : data_access
    da_en    = 1'b0;
    da_we    = 1'b0;
    da_wword = '0;
    da_addr  = {s3_set_i, s3_way_i};
    da_wdata = s3_wdata_i;
    drain_o  = 1'b0;
    if (fill_data_wr_i) begin
      da_en    = 1'b1;
      da_we    = 1'b1;
      da_wword = '1;
      da_addr  = {fill_set_i, fill_way_i};
      da_wdata = fill_data_i;
    end else if (s3_tag_op_i && s3_data_rd_i) begin
      da_en = 1'b1;
    end else if (s3_tag_op_i && s3_data_wr_i) begin
      da_en    = 1'b1;
      da_we    = 1'b1;
      da_wword = s3_wword_i;
    end else if (drain_valid_i) begin
      da_en    = 1'b1;
      da_we    = 1'b1;
      da_wword = drain_wmask_i;
      da_addr  = drain_key_i;
      da_wdata = drain_data_i;
      drain_o  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error injection for test. Armed while this bank is selected, the field asks for one or two
  // bits and nothing was injected since the field was last 0 (the register clears the field a
  // few cycles after the done pulse, so one arming injects once). The next tag write other than
  // the initialization walk inverts the valid bit (and the dirty bit) of the entry of its lowest
  // written way; the next data array write inverts data bit 0 (and 1) of its lowest written
  // column. Addresses, enables, data and timing of the writes are unchanged.
  // ---------------------------------------------------------------------------------------------
  assign tag_flip  = (inj_tag_bits_i == InjOneBit) ? FlipOne
                   : ((inj_tag_bits_i == InjTwoBits) ? FlipTwo : '0);
  assign data_flip = (inj_data_bits_i == InjOneBit) ? FlipOne
                   : ((inj_data_bits_i == InjTwoBits) ? FlipTwo : '0);

  axl_prio_enc #(
    .N(Ways)
  ) u_inj_way (
    .req_i  (tag_wway),
    .idx_o  (inj_way),
    .valid_o(inj_way_any)
  );

  axl_prio_enc #(
    .N(AXL_WORDS)
  ) u_inj_col (
    .req_i  (da_wword),
    .idx_o  (inj_col),
    .valid_o(inj_col_any)
  );

  assign tag_inj  = inj_sel_i && (|tag_flip) && !tag_injected_q && s3_tagw_o && inj_way_any;
  assign data_inj = inj_sel_i && (|data_flip) && !data_injected_q && da_we && inj_col_any;

  always_comb begin : inj_masks
    tag_wflip = '0;
    da_wflip  = '0;
    if (tag_inj) begin
      // one bit: valid; two bits: valid and dirty
      tag_wflip[inj_way][TagInjLsb+:InjW] = {tag_flip[0], tag_flip[1]};
    end
    if (data_inj) begin
      da_wflip[inj_col][InjW-1:0] = data_flip;
    end
    // A poisoned merge buffer word is stored with two data bits inverted: an uncorrectable
    // codeword, so that the word stays unreadable until it is wholly rewritten.
    for (int c = 0; c < int'(AXL_WORDS); c++) begin
      if (drain_o && drain_poison_i[c]) begin
        da_wflip[c][InjW-1:0] = da_wflip[c][InjW-1:0] | FlipTwo;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : inj_regs
    if (!rst_ni) begin
      tag_injected_q  <= 1'b0;
      data_injected_q <= 1'b0;
      tag_inj_done_q  <= 1'b0;
      data_inj_done_q <= 1'b0;
    end else begin
      tag_injected_q  <= tag_inj || (tag_injected_q && (inj_tag_bits_i != '0));
      data_injected_q <= data_inj || (data_injected_q && (inj_data_bits_i != '0));
      tag_inj_done_q  <= tag_inj;
      data_inj_done_q <= data_inj;
    end
  end

  assign inj_tag_done_o  = tag_inj_done_q;
  assign inj_data_done_o = data_inj_done_q;

  axl_data_array #(
    .Depth(Sets * Ways),
    .Ways (Ways)
  ) u_data (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (da_en),
    .we_i   (da_we),
    .wword_i(da_wword),
    .addr_i (da_addr),
    .wdata_i(da_wdata),
    .wflip_i(da_wflip),
    .rcode_o(da_rcode_o),
    .ret_i  (pwr_ram_ret_i),
    .pd_i   (pwr_ram_pd_i)
  );

  // Way power gating: the way of this cycle's data array access (busy report of the way).
  always_comb begin : da_way
    pwr_da_way_o = '0;
    pwr_da_way_o[da_addr[WayW-1:0]] = da_en;
  end

  // ---------------------------------------------------------------------------------------------
  // Replacement state: hits in S3, fills when they write the line
  // ---------------------------------------------------------------------------------------------
  always_comb begin : plru_update
    plru_upd     = s3_tag_op_i && s3_plru_upd_i;
    plru_upd_set = s3_set_i;
    plru_upd_way = s3_way_i;
    if (fill_data_wr_i) begin
      plru_upd     = 1'b1;
      plru_upd_set = fill_set_i;
      plru_upd_way = fill_way_i;
    end
  end

  axl_plru #(
    .Ways(Ways),
    .Sets(Sets)
  ) u_plru (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (plru_rd_en_i),
    .rd_set_i (plru_rd_set_i),
    .allowed_i(plru_allowed_i),
    .victim_o (plru_victim_o),
    .upd_en_i  (plru_upd),
    .upd_set_i (plru_upd_set),
    .upd_way_i (plru_upd_way),
    .init_we_i (init_we_i),
    .init_set_i(init_set_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // One operation is in S3: a FILL and a demand or prefetch access never meet there.
  `AXL_ASSERT(a_fill_alone, fill_tag_wr_i |-> !s3_tag_op_i, clk_i, rst_ni)
  `AXL_ASSERT(a_fill_data_allocates, fill_data_wr_i |-> fill_tag_wr_i, clk_i, rst_ni)
  // Nothing is in S3 during the initialization walk.
  `AXL_ASSERT(a_init_alone, init_we_i |-> !fill_tag_wr_i && !s3_tag_op_i, clk_i, rst_ni)
  `AXL_ASSERT(a_read_or_write, s3_tag_op_i |-> !(s3_data_rd_i && s3_data_wr_i), clk_i, rst_ni)
  // One injection per arming: nothing more until the field has been 0.
  `AXL_ASSERT(a_inj_tag_once, tag_injected_q |-> !tag_inj, clk_i, rst_ni)
  `AXL_ASSERT(a_inj_data_once, data_injected_q |-> !data_inj, clk_i, rst_ni)
  // Way power gating: an S3 access decided in S2 only at a way whose gate was open there (the
  // gate of the previous cycle); no access at all while the way's RAMs are not powered.
`ifndef SYNTHESIS
  logic [Ways-1:0] way_on_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : way_on_reg
    if (!rst_ni) begin
      way_on_q <= '1;
    end else begin
      way_on_q <= pwr_way_on_i;
    end
  end
  `AXL_ASSERT(a_pwr_gate, s3_tag_op_i && (s3_data_rd_i || s3_data_wr_i) |-> way_on_q[s3_way_i],
              clk_i, rst_ni)
`endif
  `AXL_ASSERT(a_pwr_no_access,
              da_en |-> !pwr_ram_ret_i[da_addr[WayW-1:0]] && !pwr_ram_pd_i[da_addr[WayW-1:0]],
              clk_i, rst_ni)
  `AXL_ASSERT(a_drain_when_idle,
              drain_o |-> !fill_data_wr_i && !(s3_tag_op_i && (s3_data_rd_i || s3_data_wr_i)),
              clk_i, rst_ni)

endmodule
