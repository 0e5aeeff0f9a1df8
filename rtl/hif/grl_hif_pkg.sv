package grl_hif_pkg;

  import grl_pkg::*;

  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned BASE_LSB = 5;
  localparam int unsigned BASE_W = AXI_ADDR_W - BASE_LSB;
  localparam int unsigned JOBS_W = 7;
  localparam int unsigned DESC_DEPTH = 32;
  localparam int unsigned PENDING_W = 7;
  localparam int unsigned OUT_CNT_W = 4;
  localparam int unsigned BURST_LEN_W = 5;
  localparam int unsigned PAGE_BEATS_4K = 4096 / BEAT_BYTES;

  // register address fields
  localparam int unsigned REG_BYTE_W = $clog2(APB_DATA_W / 8);
  localparam int unsigned REG_PAGE_W = 4;
  localparam int unsigned REG_CFG_INDEX_W = 4;
  localparam int unsigned LLR_SET_W = $clog2(LLR_SENSE_SETS);
  localparam int unsigned LLR_WORD_W = 1;

  // register pages of the retry, soft and llr tables
  localparam logic [REG_PAGE_W-1:0] REG_PAGE_CFG = 4'h1;
  localparam logic [REG_PAGE_W-1:0] REG_PAGE_LLR = 4'h2;
  localparam logic [REG_PAGE_W-1:0] REG_PAGE_LLR_WIDEST = 4'h3;

  // word address of a retry or soft setting, 0x100 + 0x40p + 4k
  typedef struct packed {
    logic [REG_PAGE_W-1:0] page;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [REG_CFG_INDEX_W-1:0] index;
  } reg_cfg_addr_t;

  // word address of an llr table word, 0x200 + 0x40p + 0x20t + 0x8g + 4w
  typedef struct packed {
    logic [REG_PAGE_W-1:0]  page;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [LLR_SET_W-1:0]   set;
    logic [WL_GROUP_W-1:0]  wl_group;
    logic [LLR_WORD_W-1:0]  word;
  } reg_llr_addr_t;

  // word address of a 15-sense llr table word, 0x300 + 0x40p + 0x10g + 4w
  localparam int unsigned LLR_WIDEST_WORD_W = 2;

  typedef struct packed {
    logic [REG_PAGE_W-1:0] page;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [LLR_WIDEST_WORD_W-1:0] word;
  } reg_llr_widest_addr_t;

  // register layouts
  localparam int unsigned ID_MAGIC_W = $bits(ID_MAGIC);
  localparam int unsigned ID_VERSION_W = $bits(VERSION);
  localparam int unsigned ID_SOFT_CORES_W = 3;
  localparam int unsigned ID_STREAMS_W = 2;
  localparam int unsigned ID_RESERVED_W =
      APB_DATA_W - ID_MAGIC_W - ID_VERSION_W - ID_STREAMS_W - ID_SOFT_CORES_W - 1;

  typedef struct packed {
    logic [ID_MAGIC_W-1:0] magic;
    logic [ID_VERSION_W-1:0] version;
    logic [ID_RESERVED_W-1:0] reserved;
    logic [ID_STREAMS_W-1:0] streams;
    logic [ID_SOFT_CORES_W-1:0] soft_cores;
    logic enterprise;
  } reg_id_t;

  localparam int unsigned STATUS_JOBS_LSB = 8;
  localparam int unsigned STATUS_FLAGS_W = 3;

  typedef struct packed {
    logic [APB_DATA_W-STATUS_JOBS_LSB-JOBS_W-1:0] reserved_high;
    logic [JOBS_W-1:0] jobs;
    logic [STATUS_JOBS_LSB-STATUS_FLAGS_W-1:0] reserved_low;
    logic cpl_error;
    logic fetch_error;
    logic fatal;
  } reg_status_t;

  // ring base, 32-byte aligned, split over a low and a high register
  localparam int unsigned BASE_LO_W = APB_DATA_W - BASE_LSB;

  typedef struct packed {
    logic [BASE_LO_W-1:0] base;
    logic [BASE_LSB-1:0]  reserved;
  } reg_base_lo_t;

  localparam int unsigned CQ_PHASE_BIT = 16;

  typedef struct packed {
    logic [APB_DATA_W-CQ_PHASE_BIT-2:0] reserved_high;
    logic phase;
    logic [CQ_PHASE_BIT-RING_IDX_W-1:0] reserved_low;
    logic [RING_IDX_W-1:0] tail;
  } reg_cq_tail_t;

  localparam int unsigned SOFT_WIDE_LSB = 16;

  typedef struct packed {
    logic [APB_DATA_W-SOFT_WIDE_LSB-SYN_WEIGHT_W-1:0] reserved_high;
    logic [SYN_WEIGHT_W-1:0] wide_threshold;
    logic [SOFT_WIDE_LSB-VOFFSET_W-1:0] reserved_low;
    logic [VOFFSET_W-1:0] step;
  } reg_soft_cfg_t;

  typedef struct packed {
    logic [APB_DATA_W-SOFT_WIDE_LSB-SYN_WEIGHT_W-1:0] reserved_high;
    logic [SYN_WEIGHT_W-1:0] widest_threshold;
    logic [SOFT_WIDE_LSB-VOFFSET_W-1:0] reserved_low;
    logic [VOFFSET_W-1:0] step;
  } reg_soft_widest_t;

  // descriptor fields that admission uses
  typedef struct packed {
    logic [7:0] opcode;
    logic [TAG_W-1:0] tag;
    logic [CT_CODE_W-1:0] code;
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
    logic [COOKIE_W-1:0] cookie;
    logic [AXI_ADDR_W-1:0] buf_addr;
  } hif_desc_t;

  // per-tag admission data
  typedef struct packed {
    logic [COOKIE_W-1:0] cookie;
    logic bank;
  } tag_info_t;

  // queued completion
  typedef struct packed {
    logic from_seq;
    logic bank;
    cpl_req_t req;
    logic [COOKIE_W-1:0] cookie;
  } cpl_item_t;

  // entry write awaiting response
  typedef struct packed {
    logic from_seq;
    logic bank;
    logic [TAG_W-1:0] tag;
  } cpl_track_t;

  // payload burst awaiting response
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic cmd_last;
  } wr_track_t;

  typedef enum logic [1:0] {
    WR_SRC_PAYLOAD = 2'd0,
    WR_SRC_CPL     = 2'd1,
    WR_SRC_ENC     = 2'd2
  } wr_src_e;

  // write data order token
  typedef struct packed {
    wr_src_e src;
    logic [AXI_LEN_W-1:0] len;
  } w_token_t;

  // admitted encode jobs, one entry per tag so that admission never waits on the encode path
  localparam int unsigned ENC_QUEUE_DEPTH = TAGS;
  localparam int unsigned ENC_BEAT_W = OUT_BEAT_W;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    geom_t geom;
    logic [BASE_W-1:0] buf_base;
  } enc_entry_t;

  // one read burst of an encode job, or the end of a job stopped before its last burst
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic z512;
    logic upper_only;
    logic [COL_W-1:0] first_col;
    logic last;
    logic stop;
  } enc_burst_t;

  // encode crc and parity write
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic z512;
    logic [BASE_W-1:0] base;
    logic [ENC_BEAT_W-1:0] beats;
  } enc_write_t;

  // the source and bank of an item stay inside the block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CPL_BITS-1:0] cpl_pack(input cpl_item_t item, input logic phase);
    cpl_t entry;
    entry = '0;
    entry.phase = phase;
    entry.tag = item.req.tag;
    entry.status = item.req.status;
    entry.step = item.req.step;
    entry.iterations = item.req.iterations;
    entry.senses = item.req.senses;
    entry.corrected = item.req.corrected;
    entry.initial_weight = item.req.initial_weight;
    entry.final_weight = item.req.final_weight;
    entry.best_offset = item.req.best_offset;
    entry.cookie = item.cookie;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
