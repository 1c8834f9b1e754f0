// -----------------------------------------------------------------------------------------------
// axl_pwr_model -- SoC power controller model of the top-level testbench: one power domain per
//                  way (that way's data RAMs in every bank).
// Function : per way two four-phase handshakes, retention (ret_req_i / ret_ack_o) and power-off
//            (off_req_i / off_ack_o): each acknowledge follows its request after a delay
//            (axl_pwr_soc: +PWR_ACK_DELAY=<n> cycles, default 12, plus a random 0 to
//            +PWR_ACK_JITTER=<n>), both edges; a test may hold a way's acknowledges
//            (axl_pwr_soc::hold_ack). Publishes every way's domain state as the SoC side sees it,
//            counts the completed handshakes (axl_pwr_soc) and their cover points (axl_cov_points;
//            a retention exit while software still asks RET counts as a wake-up).
//            Checks (concurrent assertions, each failure also counted): a request stays high
//            until its acknowledge rises, and low until it falls; a request rises only when the
//            way's other handshake is idle (a domain is in one state at a time); requests are
//            known out of reset; no data array access of a way whose domain is not ON, from the
//            cycle its request rises until its acknowledge has fallen (acc_i, one bit per bank
//            and way, from the bank probes of the testbench top). Reset with the cache
//            (acknowledges low), as the cache's reset returns every domain to ON.
// Latency  : acknowledge edge ack_delay (+ jitter) cycles after the request edge it answers.
// Handshake: four-phase request/acknowledge per way and kind, as above.
// -----------------------------------------------------------------------------------------------
module axl_pwr_model
  import axl_pkg::*;
  import axl_dv_pkg::*;
#(
  parameter int unsigned NW = 4,  // ways (power domains)
  parameter int unsigned NB = 1   // banks probed for data array accesses
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // four-phase handshakes with the cache
  input  logic [NW-1:0]         ret_req_i,
  output logic [NW-1:0]         ret_ack_o,
  input  logic [NW-1:0]         off_req_i,
  output logic [NW-1:0]         off_ack_o,
  // data array accesses in this cycle, per bank and way (bank probes)
  input  logic [NB-1:0][NW-1:0] acc_i
);
  timeunit 1ns; timeprecision 1ps;

  initial axl_pwr_soc::configure();

  for (genvar w = 0; w < int'(NW); w++) begin : g_way
    logic        ret_ack_q;
    logic        off_ack_q;
    bit          ret_wait;  // a retention request edge is being answered
    bit          off_wait;
    int unsigned ret_cnt;  // cycles left before the acknowledge edge
    int unsigned off_cnt;
    logic        acc_any;  // an access of this way in any bank
    logic        not_on;  // the domain is not ON (a request or an acknowledge high)

    assign ret_ack_o[w] = ret_ack_q;
    assign off_ack_o[w] = off_ack_q;

    always_comb begin
      acc_any = 1'b0;
      for (int b = 0; b < int'(NB); b++) if (acc_i[b][w] === 1'b1) acc_any = 1'b1;
    end
    assign not_on = (ret_req_i[w] === 1'b1) || ret_ack_q || (off_req_i[w] === 1'b1) || off_ack_q;

    // Retention acknowledge: follows the request after the delay
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_ack_q <= 1'b0;
        ret_wait  <= 1'b0;
        ret_cnt   <= 0;
      end else if (ret_req_i[w] !== ret_ack_q && (ret_req_i[w] === 1'b0 ||
                                                  ret_req_i[w] === 1'b1)) begin
        if (!ret_wait) begin
          ret_wait <= 1'b1;
          ret_cnt  <= axl_pwr_soc::next_delay();
          axl_pwr_soc::t_req_edge[w] <= g_cycle;
        end else if (ret_cnt > 1) begin
          ret_cnt <= ret_cnt - 1;
        end else if (!axl_pwr_soc::hold_ack[w]) begin
          ret_ack_q <= ret_req_i[w];
          ret_wait  <= 1'b0;
          if (ret_req_i[w]) begin
            axl_pwr_soc::n_hs[w][axl_pwr_soc::HS_RET_ENTER]++;
            axl_cov_points::pwr(axl_cov_points::PW_RET_ENTER);
          end else begin
            axl_pwr_soc::n_hs[w][axl_pwr_soc::HS_RET_EXIT]++;
            axl_pwr_soc::t_ret_exit[w] <= g_cycle;
            axl_cov_points::pwr(axl_cov_points::PW_RET_EXIT);
            // software still asks RET: the way was woken by a demand access
            if (axl_pwr_soc::sw_req[w] == 2'(AXL_WAY_RET)) begin
              axl_pwr_soc::n_wake[w]++;
              axl_cov_points::pwr(axl_cov_points::PW_WAKE);
            end
          end
        end
      end else begin
        ret_wait <= 1'b0;
      end
    end

    // Power-off acknowledge: the same
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        off_ack_q <= 1'b0;
        off_wait  <= 1'b0;
        off_cnt   <= 0;
      end else if (off_req_i[w] !== off_ack_q && (off_req_i[w] === 1'b0 ||
                                                  off_req_i[w] === 1'b1)) begin
        if (!off_wait) begin
          off_wait <= 1'b1;
          off_cnt  <= axl_pwr_soc::next_delay();
          axl_pwr_soc::t_req_edge[w] <= g_cycle;
        end else if (off_cnt > 1) begin
          off_cnt <= off_cnt - 1;
        end else if (!axl_pwr_soc::hold_ack[w]) begin
          off_ack_q <= off_req_i[w];
          off_wait  <= 1'b0;
          if (off_req_i[w]) begin
            axl_pwr_soc::n_hs[w][axl_pwr_soc::HS_OFF_ENTER]++;
            axl_cov_points::pwr(axl_cov_points::PW_OFF_ENTER);
          end else begin
            axl_pwr_soc::n_hs[w][axl_pwr_soc::HS_OFF_EXIT]++;
            axl_cov_points::pwr(axl_cov_points::PW_OFF_EXIT);
          end
        end
      end else begin
        off_wait <= 1'b0;
      end
    end

    // Domain state on the SoC side, and the accesses of a domain that is not ON
    always @(posedge clk_i) begin
      if (rst_ni !== 1'b1) begin
        axl_pwr_soc::state[w] <= axl_pwr_soc::SOC_ON;
      end else begin
        if (ret_ack_q) begin
          axl_pwr_soc::state[w] <= ret_req_i[w] ? axl_pwr_soc::SOC_RET : axl_pwr_soc::SOC_FROM_RET;
        end else if (off_ack_q) begin
          axl_pwr_soc::state[w] <= off_req_i[w] ? axl_pwr_soc::SOC_OFF : axl_pwr_soc::SOC_FROM_OFF;
        end else if (ret_req_i[w] === 1'b1) begin
          axl_pwr_soc::state[w] <= axl_pwr_soc::SOC_TO_RET;
        end else if (off_req_i[w] === 1'b1) begin
          axl_pwr_soc::state[w] <= axl_pwr_soc::SOC_TO_OFF;
        end else begin
          axl_pwr_soc::state[w] <= axl_pwr_soc::SOC_ON;
        end
        if (acc_any) axl_pwr_soc::t_last_acc[w] <= g_cycle;
        if (acc_any && not_on) begin
          axl_pwr_soc::n_bad_access++;
          if (axl_pwr_soc::first_bad == "") begin
            axl_pwr_soc::first_bad = $sformatf(
              "cycle %0d: data array access of way %0d, requests ret %0b off %0b, acks %0b %0b",
              g_cycle,
              w,
              ret_req_i[w],
              off_req_i[w],
              ret_ack_q,
              off_ack_q
            );
          end
        end
      end
    end

    // Four-phase rules of the cache's requests
    a_ret_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ret_req_i[w] && !ret_ack_q |=> ret_req_i[w])
    else $error("way %0d: retention request dropped before its acknowledge", w);
    a_ret_rel_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ret_req_i[w] && ret_ack_q |=> !ret_req_i[w])
    else $error("way %0d: retention request raised again before its acknowledge fell", w);
    a_off_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     off_req_i[w] && !off_ack_q |=> off_req_i[w])
    else $error("way %0d: power-off request dropped before its acknowledge", w);
    a_off_rel_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !off_req_i[w] && off_ack_q |=> !off_req_i[w])
    else $error("way %0d: power-off request raised again before its acknowledge fell", w);
    // one state at a time: a request rises only while the other handshake is idle
    a_ret_rise_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ret_req_i[w] ##1 ret_req_i[w] |-> !off_req_i[w] && !off_ack_q)
    else $error("way %0d: retention requested while the power-off handshake is not idle", w);
    a_off_rise_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !off_req_i[w] ##1 off_req_i[w] |-> !ret_req_i[w] && !ret_ack_q)
    else $error("way %0d: power-off requested while the retention handshake is not idle", w);
    a_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ret_req_i[w]
    ) && !$isunknown(
      off_req_i[w]
    ))
    else $error("way %0d: power request unknown out of reset", w);
    // no access of a way whose domain is not ON
    a_no_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(acc_any && not_on))
    else
      $error(
        "way %0d: data array access while its domain is not ON (requests %0b %0b, acks %0b %0b)",
        w,
        ret_req_i[w],
        off_req_i[w],
        ret_ack_q,
        off_ack_q
      );
  end

endmodule
