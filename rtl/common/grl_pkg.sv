package grl_pkg;

  // builds
  typedef enum logic {
    BUILD_CLIENT     = 1'b0,
    BUILD_ENTERPRISE = 1'b1
  } build_e;

  // the enterprise build's version tells firmware of the 15-sense soft read
  localparam logic [7:0] VERSION = 8'h01;
  localparam logic [7:0] VERSION_ENTERPRISE = 8'h02;
  localparam logic [15:0] ID_MAGIC = 16'h4C44;

  // code geometry
  localparam int unsigned Z_MAX = 512;
  localparam int unsigned Z_HALF = 256;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned M_MAX = 8;
  localparam int unsigned M_ROWS_W = 4;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned NB_MAX = 80;
  localparam int unsigned COL_W = 7;
  localparam int unsigned EDGE_MAX = 256;
  localparam int unsigned EDGE_IDX_W = 8;
  localparam int unsigned EDGE_CNT_W = 9;
  localparam int unsigned COL_WEIGHT_MAX = 8;
  localparam int unsigned ROW_WEIGHT_MAX = 79;
  localparam int unsigned SHORTEN_W = 8;
  localparam int unsigned SYN_WEIGHT_W = 13;
  localparam int unsigned POPCOUNT_STAGES = 4;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned OFFSET_NUM = 16;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned BAND_NUM = 4;
  localparam int unsigned THRESH_W = 4;
  // flip threshold classes by column weight: 2, 3, 4 and more
  localparam int unsigned THRESH_CLASSES = 3;
  localparam int unsigned THRESH_WEIGHT_LOW = 2;
  localparam int unsigned THRESH_WEIGHT_MID = 3;
  localparam int unsigned CHAN_WEIGHT_W = 2;
  localparam int unsigned CORRECTED_W = 16;

  // fixed-point widths
  localparam int unsigned LLR_W = 5;
  localparam int unsigned C2V_W = 6;
  localparam int unsigned POST_W = 8;
  localparam int unsigned REGION_W = 4;

  // code table
  localparam int unsigned CT_BANKS = 2;
  localparam int unsigned CT_CODES = 8;
  localparam int unsigned CT_CODE_W = 3;
  localparam int unsigned CT_REC_WORDS = 8;
  localparam int unsigned CT_WORD_W = 32;
  localparam int unsigned CT_ADDR_W = 13;
  localparam int unsigned CT_LIST_DEPTH = CT_CODES * EDGE_MAX;
  localparam int unsigned SQ_INDEX_W = 16;

  // code table registers, one word each from CT_CTRL
  localparam int unsigned CT_REG_SEL_LSB = 2;
  localparam int unsigned CT_REG_SEL_W = 2;
  localparam int unsigned CT_FLIP_BIT = 0;

  typedef enum logic [CT_REG_SEL_W-1:0] {
    CT_REG_CTRL  = 2'd0,
    CT_REG_COUNT = 2'd1,
    CT_REG_ADDR  = 2'd2,
    CT_REG_DATA  = 2'd3
  } ct_reg_sel_e;

  // jobs and host
  localparam int unsigned TAGS = 64;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned STREAMS_MAX = 2;
  localparam int unsigned STREAM_W = 1;
  localparam int unsigned PAGE_TYPES = 4;
  localparam int unsigned PAGE_TYPE_W = 2;
  localparam int unsigned WL_GROUPS = 4;
  localparam int unsigned WL_GROUP_W = 2;
  localparam int unsigned RETRY_MAX = 8;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned BUDGET_W = 5;
  localparam int unsigned VOFFSET_W = 8;
  // position and group size inside the block; the client's port keeps the narrower fields
  localparam int unsigned SENSE_POS_W = 4;
  localparam int unsigned SENSE_POS_PORT_W = 3;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned PAGE_ADDR_W = 32;
  localparam int unsigned COOKIE_W = 32;
  localparam int unsigned CPL_SENSES_W = 8;
  localparam int unsigned CPL_WEIGHT_W = 16;

  // axi
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam int unsigned AXI_OUTSTANDING = 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_RESP_W = 2;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_CACHE_W-1:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  // fixed axi ids per client
  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC_FETCH = 4'h0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_ENC_PAYLOAD = 4'h1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DEC_PAYLOAD = 4'h2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_ENC_CODEWORD = 4'h3;
  localparam logic [AXI_ID_W-1:0] AXI_ID_COMPLETION = 4'h4;

  // apb
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // nand channel
  localparam int unsigned NAND_BEAT_W = 256;
  localparam int unsigned PAGE_BEATS_MAX = NB_MAX * Z_MAX / NAND_BEAT_W;
  localparam int unsigned PAGE_BEAT_W = 9;

  // nand channel time-out, one limit for every stream
  localparam int unsigned NAND_TIMEOUT_W = 24;
  localparam logic [NAND_TIMEOUT_W-1:0] NAND_TIMEOUT_RESET = 24'h100000;

  // payload and buffers
  localparam int unsigned OUT_BUFS = 2;
  localparam int unsigned OUT_BUF_W = 1;
  localparam int unsigned OUT_BEATS_MAX = (NB_MAX - 4) * Z_MAX / AXI_DATA_W;
  localparam int unsigned OUT_BEAT_W = 9;
  localparam int unsigned HDEC_BANKS = 2;
  localparam int unsigned HDEC_BANK_W = 1;

  // hard decoder schedule
  // a write issued in slot t lands in slot t + HDEC_WRITE_DELAY
  localparam int unsigned HDEC_WRITE_DELAY = 12;

  // descriptor opcodes and completion status
  localparam int unsigned OPCODE_W = 8;
  localparam int unsigned STATUS_W = 8;

  typedef enum logic [OPCODE_W-1:0] {
    OP_READ   = 8'h01,
    OP_ENCODE = 8'h02
  } opcode_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK             = 8'h00,
    ST_UNCORRECTABLE  = 8'h01,
    ST_CHECK_MISMATCH = 8'h02,
    ST_ABORTED        = 8'h03,
    ST_NAND_ERROR     = 8'h04,
    ST_HOST_READ_ERR  = 8'h05,
    ST_HOST_WRITE_ERR = 8'h06,
    ST_INVALID_DESC   = 8'h07,
    ST_BAD_CODE       = 8'h08,
    ST_TAG_IN_USE     = 8'h09
  } status_e;

  // steps reported in the completion
  localparam logic [STEP_W-1:0] STEP_DEFAULT = 4'd0;
  localparam logic [STEP_W-1:0] STEP_SOFT = 4'd9;
  localparam logic [STEP_W-1:0] STEP_NONE = 4'd15;

  // edge list entry as stored in a bank, one 32-bit word
  typedef struct packed {
    logic [31:20] reserved;
    logic last;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [SHIFT_W-1:0] shift;
  } ct_edge_word_t;

  typedef struct packed {
    logic last;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [SHIFT_W-1:0] shift;
  } edge_t;

  // code record, decoded from its eight words
  typedef struct packed {
    logic valid;
    logic z512;
    logic [M_ROWS_W-1:0] m_rows;
    logic [COL_W-1:0] n_cols;
    logic [SHORTEN_W-1:0] shorten;
    logic [ROW_W-1:0] parity_mid;
    logic [SHIFT_W-1:0] parity_shift;
    logic [EDGE_CNT_W-1:0] edges;
    logic [ITER_W-1:0] soft_iter_max;
    logic [ITER_W-1:0] hard_iter_max;
    logic [OFFSET_NUM-1:0][OFFSET_W-1:0] offsets;
    logic [BAND_NUM-2:0][SYN_WEIGHT_W-1:0] band_bounds;
    logic [BAND_NUM-1:0][THRESH_CLASSES-1:0][THRESH_W-1:0] thresholds;
    logic [CHAN_WEIGHT_W-1:0] chan_weight;
  } code_rec_t;

  typedef struct packed {
    logic bank;
    logic [CT_CODE_W-1:0] code;
  } code_ref_t;

  typedef struct packed {
    logic z512;
    logic [COL_W-1:0] n_cols;
    logic [M_ROWS_W-1:0] m_rows;
    logic [SHORTEN_W-1:0] shorten;
  } geom_t;

  // code loads
  typedef enum logic {
    LIST_LAYER  = 1'b0,
    LIST_COLUMN = 1'b1
  } list_e;

  localparam int unsigned CT_CLIENTS = 5;
  localparam int unsigned CT_CLIENT_W = 3;
  localparam int unsigned CT_CLIENT_HDEC = 0;
  localparam int unsigned CT_CLIENT_CHK = 1;
  localparam int unsigned CT_CLIENT_ENC = 2;
  localparam int unsigned CT_CLIENT_SDEC = 3;

  typedef struct packed {
    code_ref_t code;
    list_e list;
  } ct_load_req_t;

  typedef struct packed {
    logic [CT_CLIENT_W-1:0] client;
    logic first;
    logic last;
    logic [EDGE_IDX_W-1:0] index;
    edge_t edge_entry;
  } ct_load_beat_t;

  // descriptor, one 256-bit beat
  typedef struct packed {
    logic [63:0] reserved7_6;
    logic [AXI_ADDR_W-1:0] buf_addr;
    logic [COOKIE_W-1:0] cookie;
    logic [31:24] reserved2b;
    logic [VOFFSET_W-1:0] soft_center;
    logic [15:9] reserved2a;
    logic [BUDGET_W-1:0] budget;
    logic [RETRY_W-1:0] retries;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic flag_soft_widest;
    logic flag_soft_wide;
    logic flag_start_soft;
    logic flag_stop_default;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [23:21] reserved0a;
    logic [STREAM_W-1:0] stream;
    logic [19:19] reserved0c;
    logic [CT_CODE_W-1:0] code;
    logic [15:14] reserved0d;
    logic [TAG_W-1:0] tag;
    logic [OPCODE_W-1:0] opcode;
  } desc_t;

  // completion entry, one 256-bit beat
  typedef struct packed {
    logic [95:0] reserved7_5;
    logic [COOKIE_W-1:0] cookie;
    logic [31:8] reserved3;
    logic [VOFFSET_W-1:0] best_offset;
    logic [CPL_WEIGHT_W-1:0] final_weight;
    logic [CPL_WEIGHT_W-1:0] initial_weight;
    logic [CORRECTED_W-1:0] corrected;
    logic [CPL_SENSES_W-1:0] senses;
    logic [ITER_W-1:0] iterations;
    logic [31:28] reserved0a;
    logic [STEP_W-1:0] step;
    logic [STATUS_W-1:0] status;
    logic [15:14] reserved0b;
    logic [TAG_W-1:0] tag;
    logic [7:1] reserved0c;
    logic phase;
  } cpl_t;

  localparam int unsigned DESC_BITS = $bits(desc_t);
  localparam int unsigned CPL_BITS = $bits(cpl_t);

  // job admitted by the host interface to the sequencer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic [STREAM_W-1:0] stream;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic flag_stop_default;
    logic flag_start_soft;
    logic flag_soft_wide;
    logic flag_soft_widest;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic [RETRY_W-1:0] retries;
    logic [BUDGET_W-1:0] budget;
    logic [VOFFSET_W-1:0] soft_center;
    geom_t geom;
  } seq_job_t;

  // completion request from the sequencer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    status_e status;
    logic [STEP_W-1:0] step;
    logic [ITER_W-1:0] iterations;
    logic [CPL_SENSES_W-1:0] senses;
    logic [CORRECTED_W-1:0] corrected;
    logic [CPL_WEIGHT_W-1:0] initial_weight;
    logic [CPL_WEIGHT_W-1:0] final_weight;
    logic [VOFFSET_W-1:0] best_offset;
  } cpl_req_t;

  // nand channel request inside the block
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [VOFFSET_W-1:0] voffset;
    logic [SENSE_POS_W-1:0] position;
    logic [SENSE_POS_W-1:0] group_size;
    logic [PAGE_BEAT_W-1:0] beats;
  } nand_req_t;

  // nand channel request at the port: the client build's layout, and the enterprise build's with
  // the high bits of position and group size above it, so that no field of the client's moves
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [VOFFSET_W-1:0] voffset;
    logic [SENSE_POS_PORT_W-1:0] position;
    logic [SENSE_POS_PORT_W-1:0] group_size;
    logic [PAGE_BEAT_W-1:0] beats;
  } nand_port_req_t;

  typedef struct packed {
    logic group_size_high;
    logic position_high;
    nand_port_req_t base;
  } nand_port_req_wide_t;

  localparam int unsigned NAND_PORT_REQ_W = $bits(nand_port_req_t);
  localparam int unsigned NAND_PORT_REQ_WIDE_W = $bits(nand_port_req_wide_t);

  function automatic nand_port_req_wide_t nand_req_to_port(input nand_req_t req);
    nand_port_req_wide_t port;
    port.group_size_high = req.group_size[SENSE_POS_W-1];
    port.position_high = req.position[SENSE_POS_W-1];
    port.base.tag = req.tag;
    port.base.page_addr = req.page_addr;
    port.base.page_type = req.page_type;
    port.base.wl_group = req.wl_group;
    port.base.voffset = req.voffset;
    port.base.position = req.position[SENSE_POS_PORT_W-1:0];
    port.base.group_size = req.group_size[SENSE_POS_PORT_W-1:0];
    port.base.beats = req.beats;
    return port;
  endfunction

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic last;
    logic error;
    logic [NAND_BEAT_W-1:0] data;
  } nand_data_t;

  // sense request from the sequencer to a stream's combiner
  typedef struct packed {
    nand_req_t req;
    code_ref_t code;
    geom_t geom;
    logic is_soft;
  } sense_req_t;

  // soft read groups
  // position 0 is the center, and positions 2k - 1 and 2k sit at +k and -k soft steps
  localparam int unsigned SENSES_NARROW = 3;
  localparam int unsigned SENSES_WIDE = 7;
  localparam int unsigned SENSES_WIDEST = 15;
  localparam int unsigned SENSES_MAX = SENSES_WIDEST;
  // region index {h, a}: 4h + a for 3 and 7 senses, 8h + a for 15
  localparam int unsigned REGIONS_NARROW = 8;
  localparam int unsigned REGIONS = 16;
  localparam int unsigned REGION_COUNT_W = 16;
  localparam int unsigned SENSE_ONES_W = 16;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic group_last;
    logic error;
    logic [SENSE_ONES_W-1:0] ones;
    logic [REGIONS-1:0][REGION_COUNT_W-1:0] regions;
  } sense_done_t;

  // llr table entry i maps region index i; sets 0 and 1 serve 3 and 7 senses, and the
  // 16-entry tables serve 15 senses (enterprise build)
  typedef logic [REGIONS_NARROW-1:0][LLR_W-1:0] llr_table_t;
  typedef logic [REGIONS-1:0][LLR_W-1:0] llr_table_widest_t;
  localparam int unsigned LLR_SENSE_SETS = 2;

  // column from a combiner to the dispatcher
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic is_soft;
    logic first;
    logic last;
    logic error;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0] hard;
    logic [Z_MAX-1:0][LLR_W-1:0] llr;
  } comb_col_t;

  // hard decoder load, drain and result
  typedef struct packed {
    logic [HDEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic first;
    logic last;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0] hard;
  } hdec_load_t;

  typedef struct packed {
    logic [HDEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    logic converged;
    logic stopped;
    logic [ITER_W-1:0] iterations;
    logic [SYN_WEIGHT_W-1:0] initial_weight;
    logic [SYN_WEIGHT_W-1:0] final_weight;
  } hdec_done_t;

  typedef struct packed {
    logic [HDEC_BANK_W-1:0] bank;
    logic [ITER_W-1:0] iteration;
    logic [SYN_WEIGHT_W-1:0] weight;
  } hdec_iter_t;

  typedef enum logic [1:0] {
    BANK_CMD_DRAIN   = 2'd0,
    BANK_CMD_RELEASE = 2'd1,
    BANK_CMD_STOP    = 2'd2
  } bank_cmd_e;

  typedef struct packed {
    logic [HDEC_BANK_W-1:0] bank;
    bank_cmd_e cmd;
  } hdec_cmd_t;

  // soft decoder cores, load, results, per-iteration summaries and commands
  localparam int unsigned SDEC_MAX = 2;
  localparam int unsigned SDEC_W = 1;
  localparam int unsigned SDEC_BANKS = 2;
  localparam int unsigned SDEC_BANK_W = 1;
  localparam int unsigned SIGN_CHANGE_W = 16;

  typedef struct packed {
    logic [SDEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic first;
    logic last;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0][LLR_W-1:0] llr;
  } sdec_load_t;

  typedef struct packed {
    logic [SDEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    logic converged;
    logic stopped;
    logic [ITER_W-1:0] iterations;
    logic [SYN_WEIGHT_W-1:0] final_weight;
  } sdec_done_t;

  typedef struct packed {
    logic [SDEC_BANK_W-1:0] bank;
    logic [TAG_W-1:0] tag;
    logic [ITER_W-1:0] iteration;
    logic [SYN_WEIGHT_W-1:0] check_weight;
    logic [SIGN_CHANGE_W-1:0] sign_changes;
  } sdec_iter_t;

  typedef struct packed {
    logic [SDEC_BANK_W-1:0] bank;
    bank_cmd_e cmd;
  } sdec_cmd_t;

  // encoder job, information columns in and parity columns out
  localparam int unsigned CRC_BITS = 32;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
  } enc_job_t;

  typedef struct packed {
    logic first;
    logic last;
    logic drop;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0] bits;
  } enc_col_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic first;
    logic last;
    logic drop;
    logic [CRC_BITS-1:0] crc;
    logic [Z_MAX-1:0] bits;
  } enc_out_t;

  // decoded column leaving a decoder towards the checker and output buffer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    geom_t geom;
    logic first;
    logic last;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0] bits;
    logic [CORRECTED_W-1:0] corrected;
  } drain_col_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic syn_zero;
    logic crc_ok;
    logic [SYN_WEIGHT_W-1:0] weight;
  } chk_verdict_t;

  // dispatcher reports to the sequencer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic is_soft;
    logic converged;
    logic discarded;
    logic [ITER_W-1:0] iterations;
    logic [SYN_WEIGHT_W-1:0] initial_weight;
    logic [SYN_WEIGHT_W-1:0] final_weight;
  } decode_res_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic pass;
    logic syn_zero;
    logic crc_ok;
    logic [SYN_WEIGHT_W-1:0] weight;
    logic [CORRECTED_W-1:0] corrected;
    logic [OUT_BUF_W-1:0] out_buf;
  } check_res_t;

  // sequencer commands to the dispatcher for an output buffer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [OUT_BUF_W-1:0] out_buf;
    logic write;
  } outbuf_cmd_t;

  // payload write from the dispatcher to the host interface
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [OUT_BEAT_W-1:0] beats;
  } wr_cmd_t;

  typedef struct packed {
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } wr_beat_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic error;
  } wr_done_t;

  // sequencer tables written over apb
  typedef struct packed {
    logic [RETRY_MAX:0][VOFFSET_W-1:0] offsets;
    logic [VOFFSET_W-1:0] soft_step;
    logic [SYN_WEIGHT_W-1:0] wide_threshold;
    logic [VOFFSET_W-1:0] widest_step;
    logic [SYN_WEIGHT_W-1:0] widest_threshold;
  } page_cfg_t;

  // widest threshold after reset: above any syndrome weight, so the 15-sense read stays off
  localparam logic [SYN_WEIGHT_W-1:0] WIDEST_THRESHOLD_RESET = '1;

  // axi channel payloads
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
  } axi_b_t;

  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

  // code record words
  typedef struct packed {
    logic [31:27] reserved_27;
    logic [ROW_W-1:0] parity_mid;
    logic [SHORTEN_W-1:0] shorten;
    logic [15:15] reserved_15;
    logic [COL_W-1:0] n_cols;
    logic [M_ROWS_W-1:0] m_rows;
    logic [3:2] reserved_2;
    logic z512;
    logic valid;
  } rec_word0_t;

  typedef struct packed {
    logic [31:25] reserved_25;
    logic [SHIFT_W-1:0] parity_shift;
    logic [15:9] reserved_9;
    logic [EDGE_CNT_W-1:0] edges;
  } rec_word1_t;

  typedef struct packed {
    logic [31:18] reserved_18;
    logic [CHAN_WEIGHT_W-1:0] chan_weight;
    logic [ITER_W-1:0] hard_iter_max;
    logic [ITER_W-1:0] soft_iter_max;
  } rec_word2_t;

  // words 3 and 4 hold one offset a nibble
  typedef struct packed {
    logic [3:3] reserved_3;
    logic [OFFSET_W-1:0] offset;
  } rec_offset_t;

  typedef rec_offset_t [OFFSET_NUM/2-1:0] rec_offset_word_t;

  typedef struct packed {
    logic [31:29] reserved_29;
    logic [SYN_WEIGHT_W-1:0] band_bound_2;
    logic [15:13] reserved_13;
    logic [SYN_WEIGHT_W-1:0] band_bound_1;
  } rec_word5_t;

  typedef struct packed {
    logic [BAND_NUM-1:0][THRESH_W-1:0] thresholds_heavy;
    logic [15:13] reserved_13;
    logic [SYN_WEIGHT_W-1:0] band_bound_3;
  } rec_word6_t;

  typedef struct packed {
    logic [BAND_NUM-1:0][THRESH_W-1:0] thresholds_low;
    logic [BAND_NUM-1:0][THRESH_W-1:0] thresholds_mid;
  } rec_word7_t;

  // record word decoding, reserved bits left unread
  // verilator lint_off UNUSEDSIGNAL
  function automatic code_rec_t rec_decode(input logic [CT_REC_WORDS-1:0][CT_WORD_W-1:0] words);
    code_rec_t rec;
    rec_word0_t word0;
    rec_word1_t word1;
    rec_word2_t word2;
    rec_offset_word_t word3;
    rec_offset_word_t word4;
    rec_word5_t word5;
    rec_word6_t word6;
    rec_word7_t word7;

    word0 = words[0];
    word1 = words[1];
    word2 = words[2];
    word3 = words[3];
    word4 = words[4];
    word5 = words[5];
    word6 = words[6];
    word7 = words[7];

    rec.valid = word0.valid;
    rec.z512 = word0.z512;
    rec.m_rows = word0.m_rows;
    rec.n_cols = word0.n_cols;
    rec.shorten = word0.shorten;
    rec.parity_mid = word0.parity_mid;
    rec.edges = word1.edges;
    rec.parity_shift = word1.parity_shift;
    rec.soft_iter_max = word2.soft_iter_max;
    rec.hard_iter_max = word2.hard_iter_max;
    rec.chan_weight = word2.chan_weight;
    for (int unsigned i = 0; i < OFFSET_NUM / 2; i++) begin
      rec.offsets[i] = word3[i].offset;
      rec.offsets[i+OFFSET_NUM/2] = word4[i].offset;
    end
    rec.band_bounds[0] = word5.band_bound_1;
    rec.band_bounds[1] = word5.band_bound_2;
    rec.band_bounds[2] = word6.band_bound_3;
    for (int unsigned i = 0; i < BAND_NUM; i++) begin
      rec.thresholds[i][0] = word7.thresholds_low[i];
      rec.thresholds[i][1] = word7.thresholds_mid[i];
      rec.thresholds[i][2] = word6.thresholds_heavy[i];
    end
    return rec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
