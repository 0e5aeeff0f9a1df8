package grl_disp_pkg;

  import grl_pkg::*;

  // decoders: the hard decoder, then the soft cores
  localparam int unsigned DEC_HARD = 0;
  localparam int unsigned DEC_SOFT = 1;
  localparam int unsigned DEC_BANKS = HDEC_BANKS;
  localparam int unsigned DEC_BANK_W = HDEC_BANK_W;

  // stream column as held inside the dispatcher
  // a hard column keeps its bits in the low Z_MAX bits of the llr field
  localparam int unsigned COL_DATA_W = Z_MAX * LLR_W;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic is_soft;
    logic first;
    logic last;
    logic error;
    logic [COL_W-1:0] col;
    logic [COL_DATA_W-1:0] data;
  } stream_col_t;

  typedef struct packed {
    hdec_load_t load;
    logic error;
  } load_entry_t;

  typedef struct packed {
    sdec_load_t load;
    logic error;
  } soft_entry_t;

  // decode result of either decoder kind
  typedef struct packed {
    logic [DEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    logic converged;
    logic stopped;
    logic [ITER_W-1:0] iterations;
    logic [SYN_WEIGHT_W-1:0] initial_weight;
    logic [SYN_WEIGHT_W-1:0] final_weight;
  } dec_done_t;

  typedef struct packed {
    logic [DEC_BANK_W-1:0] bank;
    bank_cmd_e cmd;
  } dec_cmd_t;

  // bank, buffer and write engine states
  localparam int unsigned DEC_BANK_STATE_W = 3;
  localparam int unsigned OBUF_STATE_W = 3;
  localparam int unsigned ENG_STATE_W = 2;

  typedef enum logic [DEC_BANK_STATE_W-1:0] {
    BANK_FREE    = 3'd0,
    BANK_FILL    = 3'd1,
    BANK_BUSY    = 3'd2,
    BANK_RELEASE = 3'd3,
    BANK_DRAIN   = 3'd4
  } bank_state_e;

  typedef enum logic [OBUF_STATE_W-1:0] {
    OBUF_FREE    = 3'd0,
    OBUF_FILL    = 3'd1,
    OBUF_CHECKED = 3'd2,
    OBUF_QUEUED  = 3'd3,
    OBUF_WRITE   = 3'd4,
    OBUF_WAIT    = 3'd5
  } obuf_state_e;

  // output buffer write engine
  typedef enum logic [ENG_STATE_W-1:0] {
    ENG_IDLE  = 2'd0,
    ENG_CMD   = 2'd1,
    ENG_READ  = 2'd2,
    ENG_FLUSH = 2'd3
  } eng_state_e;

  // output buffers hold the information beats of the largest legal code
  localparam int unsigned OBUF_DEPTH = OUT_BEATS_MAX;
  localparam int unsigned OBUF_ADDR_W = $clog2(OBUF_DEPTH);
  localparam int unsigned OBUF_WORD_W = AXI_DATA_W;

  // tag_busy looks at the head and the newest entry only, so this stays at 2
  localparam int unsigned STREAM_FIFO_DEPTH = 2;
  localparam int unsigned LOAD_FIFO_DEPTH = 2;
  localparam int unsigned CHK_FIFO_DEPTH = 2;
  localparam int unsigned BEAT_FIFO_DEPTH = 3;

endpackage
