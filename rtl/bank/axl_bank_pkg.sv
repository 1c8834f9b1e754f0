// -----------------------------------------------------------------------------------------------
// axl_bank_pkg -- definitions shared by the modules of the bank pipeline.
// Function : the kind of an operation in the pipeline and the operation record that travels
//            from S0 to S3 with it (the same in every configuration). The S2 decision record
//            and the S3 to S4 record follow the configuration: axl_bank declares them and
//            passes them to axl_bank_s2 and axl_bank_s3 as type parameters.
// Latency  : none (definitions only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_bank_pkg;
  import axl_pkg::*;

  localparam int unsigned AXL_BANK_AGE_W = 8;  // age stamp of demand requests

  typedef enum logic [2:0] {
    AXL_BANK_OP_NONE  = 3'd0,
    AXL_BANK_OP_REQ   = 3'd1,  // demand request (from the input queue or the replay queue)
    AXL_BANK_OP_PF    = 3'd2,  // prefetch: a read with no target
    AXL_BANK_OP_FWD   = 3'd3,  // MSHR forward of one half to the read target
    AXL_BANK_OP_FILL  = 3'd4,  // MSHR fill: write the line and its state, answer, free
    AXL_BANK_OP_DRAIN = 3'd5   // empty slot that lets the full write merge buffer drain
  } axl_bank_op_e;

  typedef struct packed {
    axl_bank_op_e                kind;
    logic                        replayed;
    logic [AXL_BANK_AGE_W-1:0]   age;       // demand order: stamped when leaving the input queue
    logic                        rd_resv;   // holds a read data queue reservation
    logic                        ack_resv;  // holds an ack queue reservation
    axl_req_t                    req;
    logic [AXL_MSHR_IDX_W-1:0]   mshr;
    logic                        half;
  } axl_bank_op_t;

endpackage
