// -----------------------------------------------------------------------------------------------
// axl_list_pf_ctx -- one list context: mode control, event filter, record and replay.
// Function : registers the demand events that pass the context's port and partition filter
//            (event stage), runs the match window (replay) and the record packer (record) on
//            them, and the list reader. Start, stop, pause, list end and error handling as the
//            specification's List prefetcher chapter; status, positions and counter pulses to
//            the register group. Mode 1 records filtered misses; mode 3 records filtered misses
//            and the filtered events that matched the window.
// Latency  : events one edge into the event stage, one more into the window and the packer;
//            status and counter pulses registered.
// Handshake: reads and writes toward the internal requester valid/ready (see the submodules);
//            window prefetches and the list-line prefetch toward the issue path.
// -----------------------------------------------------------------------------------------------
`include "axl_assert.svh"

// verilator lint_off SYNCASYNCNET
// Reason: the reset is also the disable condition of the concurrent assertions; no logic
// samples it synchronously.

module axl_list_pf_ctx
  import axl_pkg::*;
  import axl_list_pf_pkg::*;
#(
  parameter axl_cfg_t    Cfg    = AXL_CFG_GATEWAY,
  localparam int unsigned NumEvt = Cfg.num_banks
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  // registers
  input  axl_lpf_ctl_t                         ctl_i,
  output axl_lpf_stat_t                        stat_o,
  input  logic [AXL_LPF_EVT_CNT_W-1:0]         issue_cnt_i,   // prefetches taken by banks
  // demand events of the banks (registered in the banks)
  input  logic         [NumEvt-1:0]            evt_valid_i,
  input  axl_dem_evt_t [NumEvt-1:0]            evt_i,
  // prefetches of the window and of the reader (list line) toward the issue path
  output logic                                 pf_valid_o,
  output logic [AXL_LA_W-1:0]                  pf_la_o,
  input  logic                                 pf_ready_i,
  output logic                                 lpf_valid_o,
  output logic [AXL_LA_W-1:0]                  lpf_la_o,
  input  logic                                 lpf_ready_i,
  // list reads toward the internal requester
  output logic                                 rd_valid_o,
  output logic [AXL_LA_W-1:0]                  rd_la_o,
  output logic                                 rd_half_o,
  input  logic                                 rd_ready_i,
  input  logic                                 rdata_valid_i,
  input  logic                                 rdata_half_i,
  input  logic                                 rdata_line_half_i,
  input  axl_resp_e                            rdata_resp_i,
  input  logic [AXL_HALF_W-1:0]                rdata_i,
  // list writes toward the internal requester
  output logic [1:0]                           wr_valid_o,
  output logic [1:0][AXL_LA_W-1:0]             wr_la_o,
  input  logic [1:0]                           wr_issue_i,
  input  logic [1:0]                           wr_free_i,
  output logic [1:0][AXL_LINE_W-1:0]           wr_line_o,
  input  logic                                 wr_err_i,      // pulse: error completion
  input  logic                                 wr_busy_i      // writes awaiting completion
);

  localparam int unsigned CntW = $clog2(NumEvt + 1);

  `AXL_ELAB_CHECK(gen_chk_cnt, CntW <= AXL_LPF_EVT_CNT_W, "axl_list_pf_ctx: event count width")

  // -------------------------------------------------------------------------------------------
  // Mode state
  // -------------------------------------------------------------------------------------------
  logic rec_on_q;     // recording
  logic play_on_q;    // replaying
  logic rec_end_q;
  logic play_end_q;
  logic rd_err_q;
  logic wr_err_q;
  logic rec_busy_q;   // REC_BUSY of the previous cycle (its fall raises LPF_DONE)
  logic mode3_q;      // the run records matched events too

  logic rec_start;
  logic play_start;
  logic rd_err;
  logic err_end;      // an error ends the context
  logic pack_end;
  logic pack_busy;
  logic win_end;
  logic rec_flush;
  logic rec_busy;
  logic rec_run;
  logic play_run;

  assign rec_start  = ctl_i.start && ((ctl_i.mode == AXL_LPF_RECORD) ||
                                      (ctl_i.mode == AXL_LPF_REC_PLAY));
  assign play_start = ctl_i.start && ((ctl_i.mode == AXL_LPF_REPLAY) ||
                                      (ctl_i.mode == AXL_LPF_REC_PLAY));
  assign err_end    = (rd_err || wr_err_i) && (rec_on_q || play_on_q);
  assign rec_flush  = rec_on_q && (ctl_i.stop || err_end) && !pack_end;
  assign rec_run    = rec_on_q && !ctl_i.pause;
  assign play_run   = play_on_q && !ctl_i.pause;
  assign rec_busy   = rec_on_q || pack_busy || wr_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : mode_regs
    if (!rst_ni) begin
      rec_on_q   <= 1'b0;
      play_on_q  <= 1'b0;
      rec_end_q  <= 1'b0;
      play_end_q <= 1'b0;
      rd_err_q   <= 1'b0;
      wr_err_q   <= 1'b0;
      rec_busy_q <= 1'b0;
      mode3_q    <= 1'b0;
    end else begin
      rec_busy_q <= rec_busy;
      if (ctl_i.start) begin
        rec_on_q   <= rec_start;
        play_on_q  <= play_start;
        rec_end_q  <= 1'b0;
        play_end_q <= 1'b0;
        rd_err_q   <= 1'b0;
        wr_err_q   <= 1'b0;
        mode3_q    <= (ctl_i.mode == AXL_LPF_REC_PLAY);
      end else begin
        if (ctl_i.stop || err_end) begin
          rec_on_q  <= 1'b0;
          play_on_q <= 1'b0;
        end
        if (rec_on_q && pack_end) begin
          rec_on_q  <= 1'b0;
          rec_end_q <= 1'b1;
        end
        if (play_on_q && win_end) begin
          play_on_q  <= 1'b0;
          play_end_q <= 1'b1;
        end
        if (rd_err && (rec_on_q || play_on_q)) begin
          rd_err_q <= 1'b1;
        end
        if (wr_err_i) begin
          wr_err_q <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Event stage: the filter, registered
  // -------------------------------------------------------------------------------------------
  logic [NumEvt-1:0]               ev_valid_q;
  logic [NumEvt-1:0]               ev_hit_q;
  logic [NumEvt-1:0][AXL_LA_W-1:0] ev_la_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : event_valid_regs
    if (!rst_ni) begin
      ev_valid_q <= '0;
    end else begin
      for (int e = 0; e < NumEvt; e++) begin
        ev_valid_q[e] <= evt_valid_i[e] && (int'(evt_i[e].port) < AXL_MAX_PORTS) &&
                         ctl_i.port_mask[evt_i[e].port[1:0]] && ctl_i.part_mask[evt_i[e].part];
      end
    end
  end

  always_ff @(posedge clk_i) begin : event_regs
    for (int e = 0; e < NumEvt; e++) begin
      if (evt_valid_i[e]) begin
        ev_hit_q[e] <= evt_i[e].hit;
        ev_la_q[e]  <= evt_i[e].la;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Replay: match window and list reader
  // -------------------------------------------------------------------------------------------
  logic [NumEvt-1:0]          win_match;
  logic                       win_line_req;
  logic [AXL_LPF_LEN_W-1:0]   win_line_idx;
  logic                       win_line_take;
  logic                       fill_valid;
  logic                       fill_ring_half;
  logic                       fill_line_half;
  logic [AXL_HALF_W-1:0]      fill_data;
  logic [AXL_LPF_POS_W-1:0]   head;
  logic [CntW-1:0]            match_cnt;
  logic [CntW-1:0]            nomatch_cnt;
  logic [AXL_LPF_SKIP_W-1:0]  skip_cnt;
  logic                       win_start;
  logic [AXL_LPF_POS_W-1:0]   win_start_pos;
  logic                       reader_busy;

  assign win_start     = play_start || ctl_i.play_pos_wr;
  assign win_start_pos = ctl_i.play_pos_wr ? ctl_i.pos_wdata : (ctl_i.resume ? head : '0);

  axl_list_pf_window #(
    .NumEvt(NumEvt)
  ) u_window (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    // control
    .start_i         (win_start),
    .start_pos_i     (win_start_pos),
    .run_i           (play_run),
    .len_i           (ctl_i.play_len),
    .depth_i         (ctl_i.depth),
    // events
    .evt_valid_i     (ev_valid_q),
    .evt_la_i        (ev_la_q),
    .evt_match_o     (win_match),
    // list line reads
    .line_req_o      (win_line_req),
    .line_req_idx_o  (win_line_idx),
    .line_req_take_i (win_line_take),
    // list line data
    .fill_valid_i    (fill_valid),
    .fill_ring_half_i(fill_ring_half),
    .fill_line_half_i(fill_line_half),
    .fill_data_i     (fill_data),
    // prefetches
    .pf_valid_o      (pf_valid_o),
    .pf_la_o         (pf_la_o),
    .pf_ready_i      (pf_ready_i),
    // state and counter pulses
    .head_o          (head),
    .end_o           (win_end),
    .match_cnt_o     (match_cnt),
    .nomatch_cnt_o   (nomatch_cnt),
    .skip_cnt_o      (skip_cnt)
  );

  axl_list_pf_reader u_reader (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    // control
    .start_i          (win_start),
    .base_i           (ctl_i.play_base),
    .len_i            (ctl_i.play_len),
    // next list line of the window (none in a start cycle: the window restarts)
    .line_req_i       (win_line_req && !win_start),
    .line_idx_i       (win_line_idx),
    .line_take_o      (win_line_take),
    // read requests
    .rd_valid_o       (rd_valid_o),
    .rd_la_o          (rd_la_o),
    .rd_half_o        (rd_half_o),
    .rd_ready_i       (rd_ready_i),
    // list-line prefetch
    .lpf_valid_o      (lpf_valid_o),
    .lpf_la_o         (lpf_la_o),
    .lpf_ready_i      (lpf_ready_i),
    // read data
    .rdata_valid_i    (rdata_valid_i),
    .rdata_half_i     (rdata_half_i),
    .rdata_line_half_i(rdata_line_half_i),
    .rdata_resp_i     (rdata_resp_i),
    .rdata_i          (rdata_i),
    // to the window
    .fill_valid_o     (fill_valid),
    .fill_ring_half_o (fill_ring_half),
    .fill_line_half_o (fill_line_half),
    .fill_data_o      (fill_data),
    // error and reads in flight
    .rd_err_o         (rd_err),
    .busy_o           (reader_busy)
  );

  // -------------------------------------------------------------------------------------------
  // Record: packer
  // -------------------------------------------------------------------------------------------
  logic [NumEvt-1:0]              ent_valid;
  logic [1:0][AXL_LPF_LEN_W-1:0]  wr_line;
  logic [AXL_LPF_POS_W-1:0]       rec_pos;
  logic [CntW-1:0]                drop_cnt;
  logic                           pack_load;

  // Mode 1: misses; mode 3: misses and the events that matched the window.
  always_comb begin : record_entries
    for (int e = 0; e < NumEvt; e++) begin
      ent_valid[e] = ev_valid_q[e] && (!ev_hit_q[e] || (mode3_q && win_match[e]));
    end
  end

  assign pack_load = rec_start || ctl_i.rec_pos_wr;

  axl_list_pf_pack #(
    .NumEvt(NumEvt)
  ) u_pack (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    // control
    .load_i     (pack_load),
    .load_pos_i (ctl_i.rec_pos_wr ? ctl_i.pos_wdata : '0),
    .run_i      (rec_run),
    .flush_i    (rec_flush),
    .len_i      (ctl_i.rec_len),
    // entries
    .ent_valid_i(ent_valid),
    .ent_la_i   (ev_la_q),
    // list line writes
    .wr_req_o   (wr_valid_o),
    .wr_line_o  (wr_line),
    .wr_issue_i (wr_issue_i),
    .wr_free_i  (wr_free_i),
    .line_o     (wr_line_o),
    // state
    .pos_o      (rec_pos),
    .end_o      (pack_end),
    .busy_o     (pack_busy),
    .drop_cnt_o (drop_cnt)
  );

  always_comb begin : write_addr
    for (int k = 0; k < 2; k++) begin
      wr_la_o[k] = ctl_i.rec_base + AXL_LA_W'(wr_line[k]);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Status and counter pulses (registered)
  // -------------------------------------------------------------------------------------------
  logic done_q;
  logic err_q;
  logic [AXL_LPF_EVT_CNT_W-1:0] issue_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : pulse_regs
    if (!rst_ni) begin
      done_q      <= 1'b0;
      err_q       <= 1'b0;
      issue_cnt_q <= '0;
    end else begin
      // LPF_DONE: REC_BUSY falls (list end, or a flush complete), or the replay ends.
      done_q      <= (rec_busy_q && !rec_busy) || (play_on_q && win_end && !ctl_i.start);
      err_q       <= err_end;
      issue_cnt_q <= issue_cnt_i;
    end
  end

  always_comb begin : status
    stat_o             = '0;
    stat_o.rec_busy    = rec_busy_q;
    stat_o.play_busy   = play_on_q;
    stat_o.rec_end     = rec_end_q;
    stat_o.play_end    = play_end_q;
    stat_o.rd_err      = rd_err_q;
    stat_o.wr_err      = wr_err_q;
    stat_o.paused      = ctl_i.pause && (rec_on_q || play_on_q);
    stat_o.rec_pos     = rec_pos;
    stat_o.play_pos    = head;
    stat_o.done        = done_q;
    stat_o.err         = err_q;
    stat_o.match_cnt   = AXL_LPF_EVT_CNT_W'(match_cnt);
    stat_o.nomatch_cnt = AXL_LPF_EVT_CNT_W'(nomatch_cnt);
    stat_o.skip_cnt    = skip_cnt;
    stat_o.issue_cnt   = issue_cnt_q;
    stat_o.drop_cnt    = AXL_LPF_EVT_CNT_W'(drop_cnt);
  end

  // The partition goes to the requester and the issue path from the unit level.
  logic unused_busy;
  assign unused_busy = ^{reader_busy, ctl_i.part};

  `AXL_ASSERT(a_start_stop, !(ctl_i.start && ctl_i.stop), clk_i, rst_ni)
  `AXL_ASSERT(a_start_not_busy, ctl_i.start |-> !rec_busy_q, clk_i, rst_ni)
  `AXL_ASSERT_KNOWN(a_evt_known, evt_valid_i, clk_i, rst_ni)

endmodule
