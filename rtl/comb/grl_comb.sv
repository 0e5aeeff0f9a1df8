module grl_comb
  import grl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        seq_comb_sense_valid,
    input  sense_req_t  seq_comb_sense,
    output logic        comb_seq_sense_ready,
    output logic        comb_seq_done_valid,
    output sense_done_t comb_seq_done,

    output logic       nand_req_valid,
    input  logic       nand_req_ready,
    output nand_req_t  nand_req,
    input  logic       nand_data_valid,
    output logic       nand_data_ready,
    // verilator lint_off UNUSEDSIGNAL
    // tag and last are checked by the bound checker, the beat count decides the end
    input  nand_data_t nand_data,
    // verilator lint_on UNUSEDSIGNAL

    output logic      comb_disp_col_valid,
    output comb_col_t comb_disp_col,
    input  logic      disp_comb_col_ready
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COL_FIFO_DEPTH = 2;
  localparam int unsigned HALF_POS_W = COL_W + 1;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = NAND_BEAT_W / GROUP_W;
  localparam int unsigned GROUP_ONES_W = $clog2(GROUP_W + 1);
  localparam int unsigned BEAT_ONES_W = $clog2(NAND_BEAT_W + 1);
  localparam int unsigned ONES_W = $bits(comb_seq_done.ones);
  localparam logic [LLR_W-1:0] LLR_HARD_ONE = LLR_W'(-15);
  localparam logic [LLR_W-1:0] LLR_HARD_ZERO = LLR_W'(15);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SENSE_POS_W-1:0] position;
    logic [SENSE_POS_W-1:0] group_size;
    code_ref_t code;
    geom_t geom;
    logic [PAGE_BEAT_W-1:0] beats;
    logic is_soft;
  } sense_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic z512;
    logic first;
    logic last;
    logic error;
    logic [COL_W-1:0] col;
    logic [Z_MAX-1:0] hard;
  } col_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic group_last;
    logic error;
  } done_meta_t;

  function automatic logic [GROUP_ONES_W-1:0] popcount_group(input logic [GROUP_W-1:0] bits);
    logic [7:0][1:0] level1;
    logic [3:0][2:0] level2;
    logic [1:0][3:0] level3;
    for (int unsigned i = 0; i < 8; i++) begin
      level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  function automatic logic [BEAT_ONES_W-1:0] sum_groups(
      input logic [GROUPS-1:0][GROUP_ONES_W-1:0] counts);
    logic [7:0][  GROUP_ONES_W:0] level1;
    logic [3:0][GROUP_ONES_W+1:0] level2;
    logic [1:0][GROUP_ONES_W+2:0] level3;
    for (int unsigned i = 0; i < 8; i++) begin
      level1[i] = {1'b0, counts[2*i]} + {1'b0, counts[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  logic ports_up_q;

  logic sense_take;
  logic req_valid_q;
  nand_req_t req_q;

  sense_entry_t queue_push_entry;
  logic queue_push_ready;
  logic queue_head_valid;
  // verilator lint_off UNUSEDSIGNAL
  // is_soft and the count are read only by the bound checker
  sense_entry_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  logic beat_take;
  logic beat_last;
  logic [PAGE_BEAT_W-1:0] beat_q;
  logic [HALF_POS_W-1:0] half_pos;
  logic beat_upper;
  logic col_complete;
  logic [COL_W-1:0] beat_col;
  logic [NAND_BEAT_W-1:0] lower_q;
  logic lower_error_q;
  logic sense_error_q;

  col_entry_t col_push_entry;
  col_entry_t col_head;
  logic col_push_ready;

  logic valid_s1;
  logic last_s1;
  done_meta_t meta_s1;
  logic [NAND_BEAT_W-1:0] data_s1;
  logic valid_s2;
  logic last_s2;
  done_meta_t meta_s2;
  logic [GROUPS-1:0][GROUP_ONES_W-1:0] group_ones_s2;
  logic valid_s3;
  logic last_s3;
  done_meta_t meta_s3;
  logic [BEAT_ONES_W-1:0] beat_ones_s3;
  logic [ONES_W-1:0] ones_q;
  logic [ONES_W-1:0] ones_total;
  logic done_valid_q;
  sense_done_t done_q;

  // ports stay closed until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_up_q <= 1'b0;
    end else begin
      ports_up_q <= 1'b1;
    end
  end

  // sense intake and request register
  assign comb_seq_sense_ready = ports_up_q && !req_valid_q && queue_push_ready;
  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (sense_take) begin
      req_valid_q <= 1'b1;
    end else if (nand_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sense_take) begin
      req_q <= seq_comb_sense.req;
    end
  end

  assign nand_req_valid = req_valid_q;
  assign nand_req = req_q;

  // outstanding senses
  assign queue_push_entry = '{
          tag: seq_comb_sense.req.tag,
          position: seq_comb_sense.req.position,
          group_size: seq_comb_sense.req.group_size,
          code: seq_comb_sense.code,
          geom: seq_comb_sense.geom,
          beats: seq_comb_sense.req.beats,
          is_soft: seq_comb_sense.is_soft
      };

  grl_fifo #(
      .WIDTH($bits(sense_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_sense_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sense_take),
      .push_ready(queue_push_ready),
      .push_data (queue_push_entry),
      .pop_valid (queue_head_valid),
      .pop_ready (beat_take && beat_last),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // beat position: page bit p is codeword bit S + p, counted here in 256-bit halves
  assign nand_data_ready = queue_head_valid && col_push_ready;
  assign beat_take = nand_data_valid && nand_data_ready;
  assign beat_last = (beat_q == queue_head.beats - PAGE_BEAT_W'(1));
  assign half_pos = HALF_POS_W'(queue_head.geom.shorten) + HALF_POS_W'(beat_q);
  assign beat_upper = queue_head.geom.z512 && half_pos[0];
  assign col_complete = !queue_head.geom.z512 || half_pos[0];
  assign beat_col = queue_head.geom.z512 ? half_pos[COL_W:1] : half_pos[COL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      sense_error_q <= 1'b0;
    end else if (beat_take) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
      sense_error_q <= !beat_last && (sense_error_q || nand_data.error);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !col_complete) begin
      lower_q <= nand_data.data;
      lower_error_q <= nand_data.error;
    end
  end

  // column assembly
  always_comb begin
    col_push_entry.tag   = queue_head.tag;
    col_push_entry.code  = queue_head.code;
    col_push_entry.z512  = queue_head.geom.z512;
    col_push_entry.col   = beat_col;
    col_push_entry.last  = beat_last;
    col_push_entry.error = nand_data.error || (beat_last && sense_error_q);
    if (beat_upper) begin
      // the first beat of a sense completes a column only when its lower half is shortened
      col_push_entry.first = (beat_q < PAGE_BEAT_W'(2));
      col_push_entry.hard  = {nand_data.data, (beat_q == '0) ? NAND_BEAT_W'(0) : lower_q};
      col_push_entry.error = col_push_entry.error || ((beat_q != '0) && lower_error_q);
    end else begin
      col_push_entry.first = (beat_q == '0);
      col_push_entry.hard  = {NAND_BEAT_W'(0), nand_data.data};
    end
  end

  grl_fifo #(
      .WIDTH($bits(col_entry_t)),
      .DEPTH(COL_FIFO_DEPTH)
  ) u_col_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_take && col_complete),
      .push_ready(col_push_ready),
      .push_data (col_push_entry),
      .pop_valid (comb_disp_col_valid),
      .pop_ready (disp_comb_col_ready),
      .pop_data  (col_head),
      // verilator lint_off PINCONNECTEMPTY
      // push_ready already gives the room, the count is not needed
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    comb_disp_col.tag = col_head.tag;
    comb_disp_col.code = col_head.code;
    comb_disp_col.is_soft = 1'b0;
    comb_disp_col.first = col_head.first;
    comb_disp_col.last = col_head.last;
    comb_disp_col.error = col_head.error;
    comb_disp_col.col = col_head.col;
    comb_disp_col.hard = col_head.hard;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (lane < Z_HALF || col_head.z512) begin
        comb_disp_col.llr[lane] = col_head.hard[lane] ? LLR_HARD_ONE : LLR_HARD_ZERO;
      end else begin
        comb_disp_col.llr[lane] = '0;
      end
    end
  end

  // ones count, pipelined over three stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= beat_take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      last_s1 <= beat_last;
      data_s1 <= nand_data.data;
      meta_s1.tag <= queue_head.tag;
      meta_s1.group_last <= (queue_head.position == queue_head.group_size - SENSE_POS_W'(1));
      meta_s1.error <= sense_error_q || nand_data.error;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      last_s2 <= last_s1;
      meta_s2 <= meta_s1;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_ones_s2[group] <= popcount_group(data_s1[group*GROUP_W+:GROUP_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      last_s3 <= last_s2;
      meta_s3 <= meta_s2;
      beat_ones_s3 <= sum_groups(group_ones_s2);
    end
  end

  // sense total and done event
  assign ones_total = ones_q + ONES_W'(beat_ones_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= valid_s3 && last_s3;
      if (valid_s3) begin
        ones_q <= last_s3 ? '0 : ones_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && last_s3) begin
      done_q.tag <= meta_s3.tag;
      done_q.group_last <= meta_s3.group_last;
      done_q.error <= meta_s3.error;
      done_q.ones <= ones_total;
    end
  end

  assign comb_seq_done_valid = done_valid_q;
  assign comb_seq_done = done_q;

endmodule
