// -----------------------------------------------------------------------------------------------
// axl_list_pf_pkg -- definitions of the list prefetcher (List prefetcher chapter).
// Function : widths of list positions and lengths, the window and ring sizes, the list entry
//            format, the mode encoding, and the structs between the register group
//            (axl_regs_lpf) and the contexts (axl_list_pf_ctx).
// Latency  : none (definitions only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_list_pf_pkg;
  import axl_pkg::*;

  localparam int unsigned AXL_LPF_LEN_W = 16;  // list length in lines
  localparam int unsigned AXL_LPF_ENTRIES = 8;  // entries in a list line
  localparam int unsigned AXL_LPF_ENTRY_IDX_W = 3;
  localparam int unsigned AXL_LPF_POS_W = AXL_LPF_LEN_W + AXL_LPF_ENTRY_IDX_W;  // 19: entry index
  localparam int unsigned AXL_LPF_DEPTH_W = 4;  // replay depth field
  localparam int unsigned AXL_LPF_MAX_DEPTH = 8;
  localparam int unsigned AXL_LPF_WIN = 8;  // window entries compared per event
  localparam int unsigned AXL_LPF_RING = 16;  // ring entries: two list lines
  localparam int unsigned AXL_LPF_RING_IDX_W = 4;
  localparam int unsigned AXL_LPF_HALF_ENTRIES = 4;  // entries in a half line transfer
  localparam int unsigned AXL_LPF_ENTRY_W = 64;  // bits of an entry in memory
  localparam int unsigned AXL_LPF_ENTRY_V = 63;  // bit of the V flag (0: end of list)
  localparam int unsigned AXL_LPF_CNT_W = 32;  // counters of the register group
  localparam int unsigned AXL_LPF_SKIP_W = 4;  // skipped entries per cycle, 0 to 8
  localparam int unsigned AXL_LPF_EVT_CNT_W = 3;  // events per cycle, 0 to 4
  // Tags of the internal requester: rob_slot, wtrk and wslot are 2 * context + ring half.
  localparam int unsigned AXL_LPF_TAG_W = AXL_LPF_CTX_IDX_W + 1;
  localparam int unsigned AXL_LPF_WR_OUT_W = 4;  // list writes of a context awaiting completion

  typedef enum logic [1:0] {
    AXL_LPF_OFF      = 2'd0,
    AXL_LPF_RECORD   = 2'd1,
    AXL_LPF_REPLAY   = 2'd2,
    AXL_LPF_REC_PLAY = 2'd3
  } axl_lpf_mode_e;

  // Register group -> context (core domain). Pulses are one cycle, from the accepted write.
  typedef struct packed {
    axl_lpf_mode_e              mode;
    logic                       pause;
    logic                       start;      // pulse: MODE changed from OFF
    logic                       resume;     // with start: keep PLAY_POS
    logic                       stop;       // pulse: MODE changed to OFF
    logic [AXL_LPF_DEPTH_W-1:0] depth;      // 0 to 8
    logic [AXL_PART_W-1:0]      part;       // partition of list accesses and prefetches
    logic [AXL_MAX_PORTS-1:0]   port_mask;
    logic [AXL_MAX_PARTS-1:0]   part_mask;
    logic [AXL_LA_W-1:0]        rec_base;   // line address of the record list
    logic [AXL_LPF_LEN_W-1:0]   rec_len;
    logic [AXL_LA_W-1:0]        play_base;  // line address of the play list
    logic [AXL_LPF_LEN_W-1:0]   play_len;
    logic                       rec_pos_wr;   // pulse: write REC_POS (mode OFF, not busy)
    logic                       play_pos_wr;  // pulse: write PLAY_POS
    logic [AXL_LPF_POS_W-1:0]   pos_wdata;
  } axl_lpf_ctl_t;

  // Context -> register group: state and counter pulses (registered)
  typedef struct packed {
    logic                         rec_busy;
    logic                         play_busy;
    logic                         rec_end;
    logic                         play_end;
    logic                         rd_err;
    logic                         wr_err;
    logic                         paused;
    logic [AXL_LPF_POS_W-1:0]     rec_pos;
    logic [AXL_LPF_POS_W-1:0]     play_pos;
    logic                         done;         // pulse: LPF_DONE
    logic                         err;          // pulse: LPF_ERR
    logic [AXL_LPF_EVT_CNT_W-1:0] match_cnt;    // counter increments of this cycle
    logic [AXL_LPF_EVT_CNT_W-1:0] nomatch_cnt;
    logic [AXL_LPF_SKIP_W-1:0]    skip_cnt;
    logic [AXL_LPF_EVT_CNT_W-1:0] issue_cnt;
    logic [AXL_LPF_EVT_CNT_W-1:0] drop_cnt;
  } axl_lpf_stat_t;

  // A prefetch in an issue queue: the request and the context it counts for
  typedef struct packed {
    axl_pf_req_t                  req;
    logic [AXL_LPF_CTX_IDX_W-1:0] ctx;
  } axl_lpf_pf_t;

  // List entry of a line address as written to memory
  function automatic logic [AXL_LPF_ENTRY_W-1:0] axl_lpf_entry(logic v, logic [AXL_LA_W-1:0] la);
    logic [AXL_LPF_ENTRY_W-1:0] e;
    e = '0;
    if (v) begin
      e[AXL_LA_W-1:0] = la;
      e[AXL_LPF_ENTRY_V] = 1'b1;
    end
    return e;
  endfunction

endpackage
