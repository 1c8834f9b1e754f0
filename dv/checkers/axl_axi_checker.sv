// -----------------------------------------------------------------------------------------------
// axl_axi_checker -- AXI4 protocol checker for one port (subordinate or manager side).
// Function : concurrent assertions: valid held and payload stable until ready on every channel,
//            no X on valids (and on the control payload while valid) out of reset, burst rules
//            (no reserved burst, size within the bus, FIXED of at most 16 beats, WRAP of
//            2/4/8/16 beats with an aligned start, INCR within 4 KiB, exclusive size and
//            alignment), outstanding limits. A clocked bookkeeping block tracks bursts and
//            per-ID outstanding requests and checks WLAST on the right beat, RLAST on the right
//            beat of the oldest outstanding burst of the RID (a response that overtakes an older
//            one of its ID shows when their lengths differ), R and B only for an outstanding ID,
//            and each B only after the last W beat of its own write (W bursts follow AW order);
//            atomics with a return value (AWATOP) expect R beats with the AWID. IS_MANAGER_SIDE
//            adds: one outstanding request per ID and channel, no atomics, no exclusives. Data
//            order within an ID is the scoreboard's. The X checks cannot fire in Verilator's
//            two-state simulation; the design's four-state check is the netlist test of make pnr.
// Reporting: every failure increments err_cnt[check] and err_total and calls $error (or only
//            prints, with 'quiet' set, for tests that plant violations on purpose).
// Ports    : named like the signals of axl_axi_if, so a bind into the interface may use .*.
// -----------------------------------------------------------------------------------------------
`timescale 1ns / 1ps
module axl_axi_checker #(
  parameter int DW              = 128,
  parameter int IDW             = 6,
  parameter int UW              = 5,
  parameter int MAX_RD          = 32,
  parameter int MAX_WR          = 16,
  parameter bit IS_MANAGER_SIDE = 1'b0
) (
  input logic            clk,
  input logic            rst_n,
  // write address channel
  input logic            awvalid,
  input logic            awready,
  input logic [IDW-1:0]  awid,
  input logic [39:0]     awaddr,
  input logic [7:0]      awlen,
  input logic [2:0]      awsize,
  input logic [1:0]      awburst,
  input logic            awlock,
  input logic [3:0]      awcache,
  input logic [2:0]      awprot,
  input logic [3:0]      awqos,
  input logic [UW-1:0]   awuser,
  input logic [5:0]      awatop,
  // write data channel
  input logic            wvalid,
  input logic            wready,
  input logic [DW-1:0]   wdata,
  input logic [DW/8-1:0] wstrb,
  input logic            wlast,
  input logic [0:0]      wuser,
  // write response channel
  input logic            bvalid,
  input logic            bready,
  input logic [IDW-1:0]  bid,
  input logic [1:0]      bresp,
  // read address channel
  input logic            arvalid,
  input logic            arready,
  input logic [IDW-1:0]  arid,
  input logic [39:0]     araddr,
  input logic [7:0]      arlen,
  input logic [2:0]      arsize,
  input logic [1:0]      arburst,
  input logic            arlock,
  input logic [3:0]      arcache,
  input logic [2:0]      arprot,
  input logic [3:0]      arqos,
  input logic [UW-1:0]   aruser,
  // read data channel
  input logic            rvalid,
  input logic            rready,
  input logic [IDW-1:0]  rid,
  input logic [DW-1:0]   rdata,
  input logic [1:0]      rresp,
  input logic            rlast
);
  localparam int NID = 1 << IDW;
  localparam int BUS_SIZE = $clog2(DW / 8);  // largest AxSIZE
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] BURST_RSVD = 2'b11;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_CMP = 6'b110001;
  localparam logic [1:0] ATOP_LOAD = 2'b10;

  // check indexes of err_cnt
  localparam int C_AW_HOLD = 0;
  localparam int C_AW_STABLE = 1;
  localparam int C_W_HOLD = 2;
  localparam int C_W_STABLE = 3;
  localparam int C_B_HOLD = 4;
  localparam int C_B_STABLE = 5;
  localparam int C_AR_HOLD = 6;
  localparam int C_AR_STABLE = 7;
  localparam int C_R_HOLD = 8;
  localparam int C_R_STABLE = 9;
  localparam int C_X_VALID = 10;
  localparam int C_X_PAYLOAD = 11;
  localparam int C_AW_BURST = 12;
  localparam int C_AR_BURST = 13;
  localparam int C_WLAST = 14;
  localparam int C_RLAST = 15;
  localparam int C_RID = 16;
  localparam int C_BID = 17;
  localparam int C_RD_LIMIT = 18;
  localparam int C_WR_LIMIT = 19;
  localparam int C_ID_UNIQUE = 20;
  localparam int C_MGR_FIELDS = 21;
  localparam int NUM_CHECKS = 22;

  int unsigned err_cnt[NUM_CHECKS];
  int unsigned err_total;
  bit          quiet;

  initial begin
    for (int i = 0; i < NUM_CHECKS; i++) err_cnt[i] = 0;
    err_total = 0;
    quiet = 1'b0;
  end

  function automatic string check_name(int c);
    case (c)
      C_AW_HOLD: return "AWVALID dropped before AWREADY";
      C_AW_STABLE: return "AW payload changed while AWVALID and not AWREADY";
      C_W_HOLD: return "WVALID dropped before WREADY";
      C_W_STABLE: return "W payload changed while WVALID and not WREADY";
      C_B_HOLD: return "BVALID dropped before BREADY";
      C_B_STABLE: return "B payload changed while BVALID and not BREADY";
      C_AR_HOLD: return "ARVALID dropped before ARREADY";
      C_AR_STABLE: return "AR payload changed while ARVALID and not ARREADY";
      C_R_HOLD: return "RVALID dropped before RREADY";
      C_R_STABLE: return "R payload changed while RVALID and not RREADY";
      C_X_VALID: return "X or Z on a valid or ready";
      C_X_PAYLOAD: return "X or Z on control payload while valid";
      C_AW_BURST: return "illegal AW burst";
      C_AR_BURST: return "illegal AR burst";
      C_WLAST: return "WLAST not on the last beat";
      C_RLAST: return "RLAST not on the last beat of its ID";
      C_RID: return "R with no outstanding request of its ID";
      C_BID: return "B with no outstanding write of its ID or before the last W of its write";
      C_RD_LIMIT: return "more reads outstanding than the limit";
      C_WR_LIMIT: return "more writes outstanding than the limit";
      C_ID_UNIQUE: return "manager reused an outstanding ID";
      C_MGR_FIELDS: return "manager issued an atomic or exclusive";
      default: return "unknown check";
    endcase
  endfunction

  function automatic void fail(int c, string detail = "");
    err_cnt[c]++;
    err_total++;
    if (quiet) $display("[%0t] %m: AXI check: %s %s", $time, check_name(c), detail);
    else $error("%m: AXI check: %s %s", check_name(c), detail);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Burst legality of the address channels (combinational on the current payload)
  // -----------------------------------------------------------------------------------------
  function automatic logic burst_ok(logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst, logic lock);
    logic [12:0] start;
    logic [20:0] bytes;
    logic [12:0] mask;
    logic        ok;
    mask = (13'd1 << size) - 13'd1;
    start = {1'b0, addr[11:0]} & ~mask;
    bytes = (21'(len) + 21'd1) << size;
    ok = (burst != BURST_RSVD) && (int'(size) <= BUS_SIZE);
    if (burst == BURST_FIXED) ok &= (len <= 8'd15);
    if (burst == BURST_WRAP)
      ok &= ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15)) &&
            ((addr[12:0] & mask) == 13'd0);
    if (burst == BURST_INCR) ok &= (21'(start) + bytes) <= 21'd4096;
    if (lock) begin
      // exclusive: at most 16 beats and 128 bytes, a power of two, aligned to the total
      ok &= (len <= 8'd15) && (bytes <= 21'd128) && ((bytes & (bytes - 21'd1)) == 21'd0) &&
            ((21'(addr[6:0]) & (bytes - 21'd1)) == 21'd0);
    end
    return ok;
  endfunction

  logic aw_burst_ok;
  logic ar_burst_ok;
  logic mgr_fields_ok;
  always_comb aw_burst_ok = burst_ok(awaddr, awlen, awsize, awburst, awlock);
  always_comb ar_burst_ok = burst_ok(araddr, arlen, arsize, arburst, arlock);
  always_comb
    mgr_fields_ok = !IS_MANAGER_SIDE ||
                              (!(awvalid && ((awatop != 6'd0) || awlock)) &&
                               !(arvalid && arlock));

  // -----------------------------------------------------------------------------------------
  // Concurrent properties
  // -----------------------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else fail(C_AW_HOLD);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awatop}
  ))
  else fail(C_AW_STABLE);
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else fail(C_W_HOLD);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
    {wdata, wstrb, wlast, wuser}
  ))
  else fail(C_W_STABLE);
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else fail(C_B_HOLD);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}))
  else fail(C_B_STABLE);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else fail(C_AR_HOLD);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser}
  ))
  else fail(C_AR_STABLE);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
  else fail(C_R_HOLD);
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
    {rid, rdata, rresp, rlast}
  ))
  else fail(C_R_STABLE);

  // X checks: they cannot fire in Verilator's two-state simulation (every bit is 0 or 1 there);
  // the four-state check of the design is the netlist test of the layout flow (make pnr: the
  // synthesized netlist, started from X in Icarus, leaves reset with every control output known)
  a_x_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {awvalid, wvalid, bvalid, arvalid, rvalid, awready, wready, bready, arready, rready}
  ))
  else fail(C_X_VALID);
  a_x_aw :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown(
    {awid, awaddr, awlen, awsize, awburst, awlock, awatop}
  ))
  else fail(C_X_PAYLOAD, "(AW)");
  a_x_w :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else fail(C_X_PAYLOAD, "(W)");
  a_x_b :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else fail(C_X_PAYLOAD, "(B)");
  a_x_ar :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(
    {arid, araddr, arlen, arsize, arburst, arlock}
  ))
  else fail(C_X_PAYLOAD, "(AR)");
  a_x_r :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rid, rresp, rlast}))
  else fail(C_X_PAYLOAD, "(R)");

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_burst_ok)
  else
    fail(C_AW_BURST, $sformatf(
         "addr=%h len=%0d size=%0d burst=%0d lock=%0d", awaddr, awlen, awsize, awburst, awlock));
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_burst_ok)
  else
    fail(C_AR_BURST, $sformatf(
         "addr=%h len=%0d size=%0d burst=%0d lock=%0d", araddr, arlen, arsize, arburst, arlock));
  a_mgr_fields :
  assert property (@(posedge clk) disable iff (!rst_n) mgr_fields_ok)
  else fail(C_MGR_FIELDS);

  // -----------------------------------------------------------------------------------------
  // Bookkeeping: bursts and outstanding requests per ID. Responses are taken before requests
  // of the same edge (a response never belongs to a request of its own cycle), AW before W
  // (a W beat may go with its AW).
  // -----------------------------------------------------------------------------------------
  int unsigned rexp_beats[NID][$];   // R bursts expected per ID (reads and atomics)
  bit          rexp_atomic[NID][$];
  int unsigned r_beat[NID];          // beats seen of the oldest R burst of each ID
  int unsigned wr_seq[NID][$];       // AW sequence numbers of writes without B, per ID
  int unsigned aw_len_q[$];          // AWLEN of bursts whose W beats are not all seen
  int unsigned w_early_q[$];         // beat counts of W bursts that finished before their AW
  int unsigned w_cnt;                // beats of the current W burst
  int unsigned aw_seq;               // AW handshakes since reset (sequence number of the next)
  int unsigned w_bursts;             // W bursts complete and matched to their AW, in AW order
  int unsigned rd_total;             // reads outstanding (AR to last R)
  int unsigned wr_total;             // writes outstanding (AW to B)

  function automatic int unsigned atomic_r_beats(logic [5:0] atop, logic [7:0] len);
    if (atop[5:4] == ATOP_LOAD) return int'(len) + 1;
    if (atop == ATOP_SWAP) return int'(len) + 1;
    if (atop == ATOP_CMP) return (len == 8'd0) ? 1 : (int'(len) + 1) / 2;
    return 0;
  endfunction

  task automatic clear_books();
    for (int i = 0; i < NID; i++) begin
      rexp_beats[i].delete();
      rexp_atomic[i].delete();
      r_beat[i] = 0;
      wr_seq[i].delete();
    end
    aw_len_q.delete();
    w_early_q.delete();
    w_cnt = 0;
    aw_seq = 0;
    w_bursts = 0;
    rd_total = 0;
    wr_total = 0;
  endtask

  always @(posedge clk) begin : books
    int unsigned id;
    int unsigned n;
    int unsigned seq;
    bit          exp_last;
    if (rst_n !== 1'b1) begin
      clear_books();
    end else begin
      // R
      if (rvalid && rready) begin
        id = int'(rid);
        if (rexp_beats[id].size() == 0) begin
          fail(C_RID, $sformatf("rid=%0d", id));
        end else begin
          exp_last = (r_beat[id] + 1 == rexp_beats[id][0]);
          if (rlast != exp_last)
            fail(C_RLAST, $sformatf(
                 "rid=%0d beat %0d of %0d rlast=%0d", id, r_beat[id] + 1, rexp_beats[id][0], rlast
                 ));
          if (rlast || exp_last) begin
            if (!rexp_atomic[id][0] && (rd_total != 0)) rd_total--;
            void'(rexp_beats[id].pop_front());
            void'(rexp_atomic[id].pop_front());
            r_beat[id] = 0;
          end else begin
            r_beat[id]++;
          end
        end
      end
      // B
      if (bvalid && bready) begin
        id = int'(bid);
        if (wr_seq[id].size() == 0) begin
          fail(C_BID, $sformatf("bid=%0d", id));
        end else begin
          // The oldest write of the ID; W bursts complete in AW order, so its W burst is
          // complete once w_bursts has passed its sequence number.
          seq = wr_seq[id].pop_front();
          if (wr_total != 0) wr_total--;
          if (seq >= w_bursts)
            fail(C_BID, $sformatf("bid=%0d before the last W beat of its write", id));
        end
      end
      // AR
      if (arvalid && arready) begin
        id = int'(arid);
        if (IS_MANAGER_SIDE && (rexp_beats[id].size() != 0))
          fail(C_ID_UNIQUE, $sformatf("arid=%0d", id));
        rexp_beats[id].push_back(int'(arlen) + 1);
        rexp_atomic[id].push_back(1'b0);
        rd_total++;
      end
      // AW
      if (awvalid && awready) begin
        id = int'(awid);
        if (IS_MANAGER_SIDE && (wr_seq[id].size() != 0))
          fail(C_ID_UNIQUE, $sformatf("awid=%0d", id));
        wr_seq[id].push_back(aw_seq);
        aw_seq++;
        wr_total++;
        n = atomic_r_beats(awatop, awlen);
        if (n != 0) begin
          rexp_beats[id].push_back(n);
          rexp_atomic[id].push_back(1'b1);
        end
        if (w_early_q.size() != 0) begin
          n = w_early_q.pop_front();
          if (n != int'(awlen) + 1)
            fail(C_WLAST, $sformatf(
                 "W burst of %0d beats sent ahead of an AW of %0d", n, int'(awlen) + 1));
          w_bursts++;
        end else begin
          aw_len_q.push_back(int'(awlen));
        end
      end
      // W
      if (wvalid && wready) begin
        if (aw_len_q.size() != 0) begin
          exp_last = (w_cnt == aw_len_q[0]);
          if (wlast != exp_last)
            fail(C_WLAST, $sformatf("beat %0d of %0d wlast=%0d", w_cnt + 1, aw_len_q[0] + 1, wlast
                 ));
          if (wlast || exp_last) begin
            void'(aw_len_q.pop_front());
            w_cnt = 0;
            w_bursts++;
          end else begin
            w_cnt++;
          end
        end else begin
          w_cnt++;
          if (wlast) begin
            w_early_q.push_back(w_cnt);
            w_cnt = 0;
          end
        end
      end
    end
  end

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_total <= MAX_RD)
  else fail(C_RD_LIMIT, $sformatf("%0d reads", rd_total));
  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_total <= MAX_WR)
  else fail(C_WR_LIMIT, $sformatf("%0d writes", wr_total));

  // Outstanding requests, for the testbench's end-of-test checks.
  function automatic int unsigned reads_outstanding();
    return rd_total;
  endfunction
  function automatic int unsigned writes_outstanding();
    return wr_total;
  endfunction
endmodule

