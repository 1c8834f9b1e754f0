// -----------------------------------------------------------------------------------------------
// axl_bank_pkg -- definitions shared by the modules of the bank pipeline.
// Function : the kind of an operation in the pipeline, the operation record that travels
//            from S0 to S3 with it (the same in every configuration), the flags of a retry on
//            uncorrectable data and the event a replayed operation waits for in the replay
//            queue; the replay room of partition waits (bandwidth regulation). The S2 decision
//            record and the S3 to S4 record follow the configuration: the class axl_bank_rec,
//            parameterized by it, declares them, so that a part of the bank elaborated alone
//            (a layout unit) gets them from its own Cfg as the bank passes them.
// Latency  : none (definitions only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_bank_pkg;
  import axl_pkg::*;

  // Age stamp of demand requests: a replay may wait for memory, or for the next regulation window
  // (a partition held by its hard limit), so half the range covers two of the longest windows
  // (65,535 cycles, at most one stamp a cycle); the replay queue bounds it, see axl_replay_q.
  localparam int unsigned AXL_BANK_AGE_W = 18;

  // Replay queue entries kept for partition waits (a miss held by its partition's hard limit or
  // MSHR quota), beyond the entries of the demand depth (Bandwidth regulation chapter), and the
  // parked partition waits at which the bank stops the request crossbar from sending it more
  // requests of held or at-quota partitions.
  localparam int unsigned AXL_BW_HOLD_ROOM = 6;
  localparam int unsigned AXL_BW_STOP_AT = 2;

  // ---------------------------------------------------------------------------------------------
  // Depths that follow the configuration (bank chapter, Depths; the replay queue and the
  // landing buffer are sized in axl_pkg, as the request crossbar needs the landing slots)
  // ---------------------------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Reason: each function reads the fields of the configuration record it depends on.

  // Read data queue lines: eight in every configuration. S0 reserves a slot for every operation
  // with a read response from S0 until its last half has left, seven cycles at least (five to
  // the push at the end of S4, two on the link), so eight slots let S0 issue a read every cycle
  // while the link drains; fewer throttle the reads at S0. The entries behind the head are in a
  // RAM on macros, so the depth costs almost no cells. With three (the ports' R bandwidth on
  // Controller), Controller's merge test no longer keeps S3 busy enough for merge buffer words
  // to be read before they drain.
  function automatic int unsigned axl_bank_rdq_depth(axl_cfg_t c);
    return (c.num_banks >= 1) ? 8 : 8;
  endfunction

  // Ack queue entries: as the read data queue (a write is answered at the same point of the
  // pipeline as a read; an ack leaves in one link cycle where a line takes two).
  function automatic int unsigned axl_bank_ack_depth(axl_cfg_t c);
    return axl_bank_rdq_depth(c);
  endfunction

  // Write merge buffer entries: four in every configuration. An entry collects the partial
  // writes, in-place corrections and atomic results of one location until a drain slot writes it
  // into the array; reads of the location meanwhile take its words from the buffer. With two
  // entries Controller drains them before the reads of its merge test arrive (47 reads served
  // from the buffer, the test asks for 64), so the buffer does not shrink with the ports.
  function automatic int unsigned axl_bank_wmb_depth(axl_cfg_t c);
    return (c.num_banks >= 1) ? 4 : 4;
  endfunction

  // Maintenance replay queue entries: the maintenance operations in S1 and S2 (either may
  // replay) plus parked ones. A parked operation waits mostly for an eviction entry (a clean of
  // a dirty way), so one parked entry per two eviction data slots, at least one, at most two.
  function automatic int unsigned axl_bank_mnt_depth(axl_cfg_t c);
    int unsigned parked;
    parked = c.num_wb / 2;
    if (parked < 1) parked = 1;
    if (parked > 2) parked = 2;
    return 2 + parked;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Scrub follow-up entries: the specification's two a bank in every configuration. A scrub
  // step in S1 to S4 keeps one (it may arm it in S4), so more entries would only let the patrol
  // at interval 1 run without a wait; no configuration needs that.
  localparam int unsigned AXL_BANK_FIX_DEPTH = 2;

  typedef enum logic [2:0] {
    AXL_BANK_OP_NONE  = 3'd0,
    AXL_BANK_OP_REQ   = 3'd1,  // demand request (from the input queue or the replay queue)
    AXL_BANK_OP_PF    = 3'd2,  // prefetch: a read with no target
    AXL_BANK_OP_FWD   = 3'd3,  // MSHR forward of one half to the read target
    AXL_BANK_OP_FILL  = 3'd4,  // MSHR fill: write the line and its state, answer, free
    AXL_BANK_OP_DRAIN = 3'd5,  // empty slot that lets the full write merge buffer drain
    AXL_BANK_OP_MNT   = 3'd6   // maintenance operation (req.la holds the set it reads)
  } axl_bank_op_e;

  // Flags a replayed demand operation carries into its next pass. Retry of a read or atomic
  // from S4 on an uncorrectable data word (bank chapter, ECC handling): the operation hit a
  // cached line whose data had an uncorrectable word, and the line was dirty (poison it) or
  // clean (invalidate it and fetch it again) at that pass. Refill error of an atomic (atomic
  // unit chapter): the FILL of its line failed downstream, so the next pass answers fill_resp
  // instead of fetching the line again.
  typedef struct packed {
    logic      retry;
    logic      dirty;
    logic      fill_err;
    axl_resp_e fill_resp;
  } axl_bank_ue_t;

  typedef struct packed {
    axl_bank_op_e                kind;
    logic                        replayed;
    axl_bank_ue_t                ue;        // retried on an uncorrectable word
    logic [AXL_BANK_AGE_W-1:0]   age;       // demand order: stamped when leaving the input queue
    logic                        rd_resv;   // holds a read data queue reservation
    logic                        ack_resv;  // holds an ack queue reservation
    axl_req_t                    req;
    logic [AXL_MSHR_IDX_W-1:0]   mshr;
    logic [AXL_TGT_IDX_W-1:0]    tgt;       // read target slot of a FWD
    logic                        half;
    axl_mnt_op_t                 mnt;       // maintenance operation (kind AXL_BANK_OP_MNT)
  } axl_bank_op_t;

  // A patrol scrub travels through the pipeline as a maintenance operation of this kind (a
  // kind the maintenance link never carries), BY_WAY of its set and way.
  localparam axl_mnt_kind_e AXL_BANK_MNT_SCRUB = AXL_MNT_RSVD;

  // Event a replayed demand operation waits for before it re-enters S0.
  typedef enum logic [3:0] {
    AXL_WAIT_NONE  = 4'd0,  // next cycle: set hazard, tag correction, older buffer write
    AXL_WAIT_ORDER = 4'd1,  // older replays of the same line have left the queue
    AXL_WAIT_MSHR  = 4'd2,  // an MSHR is freed
    AXL_WAIT_SLOT  = 4'd3,  // a read target slot is freed (or an MSHR is freed)
    AXL_WAIT_FILL  = 4'd4,  // the FILL of its line has written the line
    AXL_WAIT_WB    = 4'd5,  // an eviction data slot or tracker entry is released
    AXL_WAIT_WMB   = 4'd6,  // a write merge buffer entry drains
    AXL_WAIT_LOCK  = 4'd7,  // a locked line is unlocked
    AXL_WAIT_WIN   = 4'd8,  // its partition is no longer held, or a regulation window starts
    AXL_WAIT_QUOTA = 4'd9,  // an MSHR of its partition is freed in this bank
    AXL_WAIT_PWR   = 4'd10  // a way returned to ON (its line is in a way in retention)
  } axl_bank_wait_e;

  // Class whose turn it is to take the last eviction entry left when both want one
  // (axl_bank_wb_share).
  typedef enum logic {
    AXL_WB_TURN_DEM = 1'b0,  // demand and prefetch operations
    AXL_WB_TURN_MNT = 1'b1   // maintenance operations
  } axl_wb_turn_e;

  // A partition wait: the entry waits for its partition's regulation, not for the bank.
  function automatic logic axl_bank_part_wait(axl_bank_wait_e w);
    return (w == AXL_WAIT_WIN) || (w == AXL_WAIT_QUOTA);
  endfunction

  // Pipeline records whose widths follow the configuration: the S2 decision, registered into S3
  // (fields as in axl_bank_tag_check), and the S3 to S4 record. A class only to carry the two
  // types for a configuration (axl_bank_rec#(Cfg)::dec_t); it has no members.
  // verilator lint_off DECLFILENAME
  // Reason: the class belongs to this package and is declared in its file.
  class axl_bank_rec #(
    parameter axl_cfg_t Cfg = AXL_CFG_GATEWAY
  );
    localparam int unsigned Ways = Cfg.num_ways;
    localparam int unsigned TagW = axl_tag_store_bits(Cfg);
    localparam int unsigned EntW = TagW + AXL_STATE_W;
    localparam int unsigned WayW = axl_w(Ways);
    localparam int unsigned SetW = axl_w(Cfg.sets_per_bank);

    typedef struct packed {
      logic                      replay;
      axl_bank_wait_e            wait_ev;
      logic [WayW-1:0]           way;
      logic                      data_rd;
      logic                      data_wr;
      logic [AXL_WORDS-1:0]      wword;
      logic [Ways-1:0]           tag_we;
      logic [Ways-1:0][EntW-1:0] tag_wentry;
      logic                      alloc;
      logic                      allocate;
      logic                      full_line;
      axl_tgt_kind_e             tgt;
      logic                      evict;
      logic [TagW-1:0]           victim_tag;
      logic                      wmb_inv;
      logic                      wb_write;
      logic                      wb_merge;
      logic [AXL_WB_TRK_IDX_W-1:0] wb_idx;
      logic                      wmb_ins;
      logic                      tgt_add;
      logic                      tgt_merge;
      logic                      mshr_rsp;
      logic [AXL_MSHR_IDX_W-1:0] mshr_idx;
      logic                      rsp_rd;
      logic                      rsp_ack;
      axl_resp_e                 resp;
      logic                      plru_upd;
      logic                      tag_ue;
      logic                      tag_lost;
      logic                      tag_ce;
      logic [WayW-1:0]           err_way;
      logic [AXL_SYND_W-1:0]     err_synd;
      logic                      evt_hit;
      logic                      evt_miss;
      logic                      evt_pf_hit;
      logic                      evt_pf_late;
      logic                      at_op;       // atomic performed on the line (S3 to S5 locked)
      logic                      ue_chk;      // read or atomic hit that S4 retries on a UE word
      logic                      ue_dirty;    // ... and its line was dirty
      logic                      vic_poison;  // the line read (hit or victim) is poisoned
      logic                      scrub_line;  // scrub of a valid cached way (follow-up on a UE)
    } dec_t;

    // S3 to S4 record
    typedef struct packed {
      axl_bank_op_e              kind;
      axl_req_t                  req;
      logic [SetW-1:0]           set;
      logic [WayW-1:0]           way;
      logic                      data_rd;     // the data array was read in S3
      logic                      read_hit;    // demand read hit (in-place correction allowed)
      logic                      rsp_rd;
      logic                      rsp_both;
      logic                      rsp_half;    // half sent first
      logic                      rsp_mshr;    // data from the MSHR line buffer
      logic                      rsp_ack;
      axl_resp_e                 resp;
      logic [AXL_PORT_IDX_W-1:0] port;
      logic [AXL_ROB_IDX_W-1:0]  rob_slot;
      logic [AXL_WTRK_IDX_W-1:0] wtrk;
      logic                      evict;
      logic [TagW-1:0]           victim_tag;
      logic                      wmb_inv;
      logic                      wb_write;
      logic                      wb_merge;
      logic [AXL_WB_TRK_IDX_W-1:0] wb_idx;
      logic                      wmb_ins;
      logic [AXL_BANK_AGE_W-1:0] age;         // demand age stamp (a retry from S4 keeps it)
      logic                      ue_chk;      // retried if the line read has an uncorrectable word
      logic                      ue_dirty;
      logic                      vic_poison;  // the line read is poisoned (no error reported)
      logic                      scrub_fix;   // scrub of a valid cached way: a UE arms a follow-up
      logic                      land_rel;    // frees its landing slot unless S4 retries it
    } s4_t;
  endclass
  // verilator lint_on DECLFILENAME

endpackage
