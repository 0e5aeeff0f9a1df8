package grl_seq_pkg;

  import grl_pkg::*;

  localparam int unsigned PHASE_W = 3;

  typedef enum logic [PHASE_W-1:0] {
    PHASE_FREE   = 3'd0,
    PHASE_SENSE  = 3'd1,
    PHASE_DECODE = 3'd2,
    PHASE_CHECK  = 3'd3,
    PHASE_DECIDE = 3'd4,
    PHASE_DRAIN  = 3'd5,
    PHASE_CPL    = 3'd6
  } phase_e;

  // room for a 15-sense group and a count that never reaches all ones
  localparam int unsigned OUTSTANDING_W = 5;

  // senses the soft read keeps in reserve
  localparam logic [BUDGET_W-1:0] NEED_NARROW = BUDGET_W'(SENSES_NARROW);
  localparam logic [BUDGET_W-1:0] NEED_WIDE = BUDGET_W'(SENSES_WIDE);
  localparam logic [BUDGET_W-1:0] NEED_WIDEST = BUDGET_W'(SENSES_WIDEST);

  // senses of one read
  localparam logic [SENSE_POS_W-1:0] GROUP_HARD = SENSE_POS_W'(1);
  localparam logic [SENSE_POS_W-1:0] GROUP_NARROW = SENSE_POS_W'(SENSES_NARROW);
  localparam logic [SENSE_POS_W-1:0] GROUP_WIDE = SENSE_POS_W'(SENSES_WIDE);
  localparam logic [SENSE_POS_W-1:0] GROUP_WIDEST = SENSE_POS_W'(SENSES_WIDEST);

  // a 15-sense offset before it is clipped, |o| + 7 * 255 < 2048
  localparam int unsigned WIDEST_SUM_W = 12;

  typedef struct packed {
    phase_e phase;

    // descriptor
    logic [STREAM_W-1:0] stream;
    code_ref_t code;
    geom_t geom;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic stop_default;
    logic [RETRY_W-1:0] retries;
    logic [BUDGET_W-1:0] budget;

    // progress
    logic [STEP_W-1:0] step;
    logic [STEP_W-1:0] last_step;
    logic [BUDGET_W-1:0] used;
    logic [OUTSTANDING_W-1:0] outstanding;
    logic [VOFFSET_W-1:0] offset;

    // current read, a group of one sense or a soft group
    logic is_soft;
    logic [SENSE_POS_W-1:0] group_size;
    logic [SENSE_POS_W-1:0] picked;
    logic [VOFFSET_W-1:0] center;

    // decode results
    logic decoded;
    logic [SYN_WEIGHT_W-1:0] first_weight;
    logic [SYN_WEIGHT_W-1:0] best_weight;
    logic [VOFFSET_W-1:0] best_offset;
    logic [ITER_W-1:0] iterations;
    logic [SYN_WEIGHT_W-1:0] final_weight;
    logic [CORRECTED_W-1:0] corrected;
    logic soft_converged;

    // output buffer
    logic outbuf_pending;
    logic outbuf_write;
    logic [OUT_BUF_W-1:0] out_buf;
    logic write_pending;

    // outcome
    logic aborted;
    logic nand_error;
    logic check_failed;
    logic passed;
    logic written;
    logic write_error;
    logic discarded;
    logic caught;
  } seq_entry_t;

  // what reaches one entry in a cycle
  typedef struct packed {
    logic admit;
    logic abort_hit;
    logic sense_pick;
    logic sense_cancel;
    logic sense_issue;
    logic done;
    logic done_error;
    logic decode;
    logic check;
    logic outbuf_issue;
    logic wr_done;
    logic cpl_issue;
    logic cpl_accept;
    logic stream_fault;
  } entry_events_t;

endpackage
