module grl_stats
  import grl_pkg::*;
#(
    parameter  int unsigned STREAMS        = 1,
    localparam int unsigned COUNTER_W      = 32,
    localparam int unsigned STATUS_NUM     = 10,
    localparam int unsigned BINS           = 16,
    localparam int unsigned BIN_W          = 4,
    localparam int unsigned SCALARS        = 5,
    localparam bit          WIDEST         = (STREAMS > 1),
    localparam int unsigned RECORD_REGIONS = WIDEST ? REGIONS : REGIONS_NARROW
) (
    input logic clk,
    input logic rst_n,

    // register window from the host interface
    input  logic                  hif_stats_reg_valid,
    input  logic                  hif_stats_reg_write,
    input  logic [APB_ADDR_W-1:0] hif_stats_reg_addr,
    input  logic [APB_DATA_W-1:0] hif_stats_reg_wdata,
    output logic                  stats_hif_reg_ready,
    output logic [APB_DATA_W-1:0] stats_hif_reg_rdata,
    output logic                  stats_hif_reg_error,

    // events
    input logic                      seq_stats_cpl_valid,
    input cpl_req_t                  seq_stats_cpl,
    input logic                      disp_stats_decode_valid,
    // verilator lint_off UNUSEDSIGNAL
    // tags and weights other than W_0 are not counted
    input decode_res_t               disp_stats_decode,
    input logic                      disp_stats_check_valid,
    input check_res_t                disp_stats_check,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [STREAMS-1:0] seq_stats_sense_valid,
    input sense_req_t  [STREAMS-1:0] seq_stats_sense,
    input logic        [STREAMS-1:0] comb_stats_done_valid,
    input sense_done_t [STREAMS-1:0] comb_stats_done
);

  // scalar counters
  localparam int unsigned SCALAR_W = $clog2(SCALARS);

  typedef enum logic [SCALAR_W-1:0] {
    SCALAR_JOBS       = 3'd0,
    SCALAR_SENSES     = 3'd1,
    SCALAR_CORRECTED  = 3'd2,
    SCALAR_CHECK_PASS = 3'd3,
    SCALAR_CHECK_FAIL = 3'd4
  } scalar_e;

  typedef struct packed {
    logic valid;
    logic [SENSE_POS_W-1:0] senses;
    logic [RECORD_REGIONS-1:0][REGION_COUNT_W-1:0] regions;
    logic [VOFFSET_W-1:0] offset;
  } record_t;

  typedef struct packed {
    logic [SCALARS-1:0][COUNTER_W-1:0] scalars;
    logic [STATUS_NUM-1:0][COUNTER_W-1:0] status;
    logic [BINS-1:0][COUNTER_W-1:0] w0_hist;
    logic [BINS-1:0][COUNTER_W-1:0] hard_iter;
    logic [BINS-1:0][COUNTER_W-1:0] soft_iter;
  } counters_t;

  // register map
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCALAR = 12'h404;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h440;
  localparam logic [APB_ADDR_W-1:0] ADDR_W0_HIST = 12'h480;
  localparam logic [APB_ADDR_W-1:0] ADDR_HARD_ITER = 12'h4C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_SOFT_ITER = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_REGION = 12'h600;
  localparam logic [APB_ADDR_W-1:0] ADDR_REGION_WIDEST = 12'h700;
  localparam int unsigned CTRL_SNAPSHOT = 0;
  localparam int unsigned CTRL_CLEAR = 1;
  localparam int unsigned W0_BIN_SHIFT = 7;
  localparam int unsigned RECORD_WORDS = 5;
  localparam int unsigned RECORD_WORD_W = 3;
  localparam int unsigned RECORD_WORD_LSB = 2;
  localparam int unsigned RECORD_PAGE_LSB = 5;
  localparam int unsigned RECORD_STREAM_LSB = 7;
  localparam int unsigned RECORD_STREAM_BYTES = 128;
  localparam int unsigned RECORD_SENSES_LSB = 12;
  localparam int unsigned WIDEST_PAGE_LSB = 4;
  localparam int unsigned WIDEST_STREAM_LSB = 6;
  localparam int unsigned WIDEST_STREAM_BYTES = 64;
  localparam int unsigned REGION_PAIR_W = $clog2(REGIONS_NARROW / 2);
  localparam int unsigned RECORD_INDEX_W = $clog2(RECORD_REGIONS);
  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_BYTES);

  // events, registered once
  logic cpl_valid_s1;
  // verilator lint_off UNUSEDSIGNAL
  // only status, senses and corrected are counted
  cpl_req_t cpl_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic hard_valid_s1;
  logic soft_valid_s1;
  logic [BIN_W-1:0] w0_bin_s1;
  logic [BIN_W-1:0] iter_bin_s1;
  logic check_valid_s1;
  logic check_pass_s1;

  // counters and records
  counters_t live_q;
  counters_t live_next;
  counters_t snapshot_counters_q;
  record_t [STREAMS-1:0][PAGE_TYPES-1:0] record_q;
  record_t [STREAMS-1:0][PAGE_TYPES-1:0] record_snapshot_q;
  logic [STREAMS-1:0] stream_record_valid;
  logic [STREAMS-1:0][PAGE_TYPE_W-1:0] stream_record_page_type;
  logic [STREAMS-1:0][RECORD_REGIONS-1:0][REGION_COUNT_W-1:0] stream_record_regions;
  logic [STREAMS-1:0][SENSE_POS_W-1:0] stream_record_senses;
  logic [STREAMS-1:0][VOFFSET_W-1:0] stream_record_offset;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic [STREAMS-1:0] stream_groups_full;
  // verilator lint_on UNUSEDSIGNAL

  // register access
  logic request;
  logic ctrl_write;
  logic snapshot;
  logic clear;
  logic refused_s1;
  logic [APB_DATA_W-1:0] read_s1;
  logic read_valid_s1;
  logic reg_ready_q;
  logic reg_error_q;
  logic [APB_DATA_W-1:0] reg_rdata_q;
  logic mapped;
  logic read_only;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_ADDR_W-1:0] offset;
  logic [STREAM_W-1:0] record_stream;
  logic [PAGE_TYPE_W-1:0] record_page;
  logic [RECORD_WORD_W-1:0] record_word;
  logic [REGION_PAIR_W-1:0] record_pair;
  logic [STREAM_W-1:0] widest_stream;
  logic [PAGE_TYPE_W-1:0] widest_page;
  logic [REGION_PAIR_W-1:0] widest_pair;
  logic [RECORD_INDEX_W-1:0] record_low;
  logic [RECORD_INDEX_W-1:0] widest_low;
  record_t record_read;
  logic [RECORD_REGIONS-1:0][REGION_COUNT_W-1:0] widest_regions;

  function automatic logic [COUNTER_W-1:0] saturating_add(input logic [COUNTER_W-1:0] count,
                                                          input logic [COUNTER_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  function automatic logic [BIN_W-1:0] bin_of(input logic [SYN_WEIGHT_W-1:0] value);
    return (value >= SYN_WEIGHT_W'(BINS - 1)) ? BIN_W'(BINS - 1) : BIN_W'(value);
  endfunction

  // event stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s1   <= 1'b0;
      hard_valid_s1  <= 1'b0;
      soft_valid_s1  <= 1'b0;
      check_valid_s1 <= 1'b0;
    end else begin
      cpl_valid_s1 <= seq_stats_cpl_valid;
      hard_valid_s1 <= disp_stats_decode_valid && !disp_stats_decode.discarded
          && !disp_stats_decode.is_soft;
      soft_valid_s1 <= disp_stats_decode_valid && !disp_stats_decode.discarded
          && disp_stats_decode.is_soft;
      check_valid_s1 <= disp_stats_check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_stats_cpl_valid) begin
      cpl_s1 <= seq_stats_cpl;
    end
    if (disp_stats_decode_valid) begin
      w0_bin_s1 <= bin_of(disp_stats_decode.initial_weight >> W0_BIN_SHIFT);
      iter_bin_s1 <= (disp_stats_decode.iterations >= ITER_W'(BINS - 1)) ?
          BIN_W'(BINS - 1) : BIN_W'(disp_stats_decode.iterations);
    end
    if (disp_stats_check_valid) begin
      check_pass_s1 <= disp_stats_check.pass;
    end
  end

  // counter update
  always_comb begin
    live_next = clear ? '0 : live_q;
    if (cpl_valid_s1) begin
      live_next.scalars[SCALAR_JOBS] =
          saturating_add(live_next.scalars[SCALAR_JOBS], COUNTER_W'(1));
      live_next.scalars[SCALAR_SENSES] =
          saturating_add(live_next.scalars[SCALAR_SENSES], COUNTER_W'(cpl_s1.senses));
      live_next.scalars[SCALAR_CORRECTED] =
          saturating_add(live_next.scalars[SCALAR_CORRECTED], COUNTER_W'(cpl_s1.corrected));
      if (cpl_s1.status < status_e'(STATUS_NUM)) begin
        live_next.status[cpl_s1.status] =
            saturating_add(live_next.status[cpl_s1.status], COUNTER_W'(1));
      end
    end
    if (check_valid_s1) begin
      if (check_pass_s1) begin
        live_next.scalars[SCALAR_CHECK_PASS] =
            saturating_add(live_next.scalars[SCALAR_CHECK_PASS], COUNTER_W'(1));
      end else begin
        live_next.scalars[SCALAR_CHECK_FAIL] =
            saturating_add(live_next.scalars[SCALAR_CHECK_FAIL], COUNTER_W'(1));
      end
    end
    if (hard_valid_s1) begin
      live_next.w0_hist[w0_bin_s1] = saturating_add(live_next.w0_hist[w0_bin_s1], COUNTER_W'(1));
      live_next.hard_iter[iter_bin_s1] =
          saturating_add(live_next.hard_iter[iter_bin_s1], COUNTER_W'(1));
    end
    if (soft_valid_s1) begin
      live_next.soft_iter[iter_bin_s1] =
          saturating_add(live_next.soft_iter[iter_bin_s1], COUNTER_W'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      snapshot_counters_q <= '0;
    end else begin
      live_q <= live_next;
      if (snapshot) begin
        snapshot_counters_q <= live_q;
      end
    end
  end

  // soft read records per stream and page type
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    grl_stats_stream #(
        .WIDEST(WIDEST)
    ) u_stream (
        .clk             (clk),
        .rst_n           (rst_n),
        .sense_valid     (seq_stats_sense_valid[stream]),
        .sense           (seq_stats_sense[stream]),
        .done_valid      (comb_stats_done_valid[stream]),
        .done            (comb_stats_done[stream]),
        .record_valid    (stream_record_valid[stream]),
        .record_page_type(stream_record_page_type[stream]),
        .record_regions  (stream_record_regions[stream]),
        .record_senses   (stream_record_senses[stream]),
        .record_offset   (stream_record_offset[stream]),
        .groups_full     (stream_groups_full[stream])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_q[stream] <= '0;
        record_snapshot_q[stream] <= '0;
      end else begin
        if (snapshot) begin
          record_snapshot_q[stream] <= record_q[stream];
        end
        for (int page = 0; page < PAGE_TYPES; page++) begin
          if (stream_record_valid[stream] && stream_record_page_type[stream] == PAGE_TYPE_W'(page))
          begin
            record_q[stream][page] <= '{
                valid: 1'b1,
                senses: stream_record_senses[stream],
                regions: stream_record_regions[stream],
                offset: stream_record_offset[stream]
            };
          end else if (clear) begin
            record_q[stream][page] <= '0;
          end
        end
      end
    end
  end

  // register decode
  assign request = hif_stats_reg_valid && !reg_ready_q && !read_valid_s1;

  // record address fields
  assign record_stream = hif_stats_reg_addr[RECORD_STREAM_LSB+:STREAM_W];
  assign record_page = hif_stats_reg_addr[RECORD_PAGE_LSB+:PAGE_TYPE_W];
  assign record_word = hif_stats_reg_addr[RECORD_WORD_LSB+:RECORD_WORD_W];
  assign record_pair = record_word[REGION_PAIR_W-1:0];
  assign widest_stream = hif_stats_reg_addr[WIDEST_STREAM_LSB+:STREAM_W];
  assign widest_page = hif_stats_reg_addr[WIDEST_PAGE_LSB+:PAGE_TYPE_W];
  assign widest_pair = hif_stats_reg_addr[RECORD_WORD_LSB+:REGION_PAIR_W];
  assign record_low = RECORD_INDEX_W'(2 * record_pair);
  assign widest_low = RECORD_INDEX_W'(RECORD_REGIONS - REGIONS_NARROW + 2 * widest_pair);
  assign record_read = record_snapshot_q[record_stream][record_page];
  assign widest_regions = record_snapshot_q[widest_stream][widest_page].regions;
  assign offset = hif_stats_reg_addr;

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b1;
    read_value = '0;
    if (offset == ADDR_CTRL) begin
      mapped = 1'b1;
      read_only = 1'b0;
    end else if (offset >= ADDR_SCALAR && offset < ADDR_SCALAR + APB_ADDR_W'(WORD_BYTES * SCALARS)) begin
      mapped = 1'b1;
      read_value = snapshot_counters_q.scalars[(offset-ADDR_SCALAR)>>WORD_SHIFT];
    end else if (offset >= ADDR_STATUS && offset < ADDR_STATUS + APB_ADDR_W'(WORD_BYTES * STATUS_NUM)) begin
      mapped = 1'b1;
      read_value = snapshot_counters_q.status[(offset-ADDR_STATUS)>>WORD_SHIFT];
    end else if (offset >= ADDR_W0_HIST && offset < ADDR_W0_HIST + APB_ADDR_W'(WORD_BYTES * BINS)) begin
      mapped = 1'b1;
      read_value = snapshot_counters_q.w0_hist[(offset-ADDR_W0_HIST)>>WORD_SHIFT];
    end else if (offset >= ADDR_HARD_ITER && offset < ADDR_HARD_ITER + APB_ADDR_W'(WORD_BYTES * BINS)) begin
      mapped = 1'b1;
      read_value = snapshot_counters_q.hard_iter[(offset-ADDR_HARD_ITER)>>WORD_SHIFT];
    end else if (offset >= ADDR_SOFT_ITER && offset < ADDR_SOFT_ITER + APB_ADDR_W'(WORD_BYTES * BINS)) begin
      mapped = 1'b1;
      read_value = snapshot_counters_q.soft_iter[(offset-ADDR_SOFT_ITER)>>WORD_SHIFT];
    end else if (offset >= ADDR_REGION && offset < ADDR_REGION + APB_ADDR_W'(RECORD_STREAM_BYTES * STREAMS)) begin
      if (record_word < RECORD_WORD_W'(RECORD_WORDS)) begin
        mapped = 1'b1;
        if (record_word == RECORD_WORD_W'(RECORD_WORDS - 1)) begin
          read_value = APB_DATA_W'({record_read.valid, record_read.offset});
          if (WIDEST) begin
            read_value[RECORD_SENSES_LSB+:SENSE_POS_W] = record_read.senses;
          end
        end else begin
          read_value = {record_read.regions[record_low+1'b1], record_read.regions[record_low]};
        end
      end
    end else if (WIDEST && offset >= ADDR_REGION_WIDEST
        && offset < ADDR_REGION_WIDEST + APB_ADDR_W'(WIDEST_STREAM_BYTES * STREAMS)) begin
      mapped = 1'b1;
      read_value = {widest_regions[widest_low+1'b1], widest_regions[widest_low]};
    end
  end

  assign ctrl_write = request && hif_stats_reg_write && mapped && !read_only;
  assign snapshot = ctrl_write && hif_stats_reg_wdata[CTRL_SNAPSHOT];
  assign clear = ctrl_write && hif_stats_reg_wdata[CTRL_CLEAR];

  // response, one cycle after the decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      refused_s1 <= 1'b0;
      reg_ready_q <= 1'b0;
      reg_error_q <= 1'b0;
    end else begin
      read_valid_s1 <= request;
      refused_s1 <= request && (!mapped || (hif_stats_reg_write && read_only));
      reg_ready_q <= read_valid_s1;
      reg_error_q <= read_valid_s1 && refused_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      read_s1 <= (hif_stats_reg_write || !mapped) ? '0 : read_value;
    end
    if (read_valid_s1) begin
      reg_rdata_q <= refused_s1 ? '0 : read_s1;
    end
  end

  assign stats_hif_reg_ready = reg_ready_q;
  assign stats_hif_reg_rdata = reg_rdata_q;
  assign stats_hif_reg_error = reg_error_q;

endmodule
