module grl_comb_map
  import grl_pkg::*;
  import grl_comb_pkg::*;
#(
    parameter bit WIDEST = 1'b0,
    parameter int unsigned COL_FIFO_DEPTH = 3,
    localparam int unsigned AGREE_W = WIDEST ? AGREE_WIDEST_W : AGREE_NARROW_W,
    localparam int unsigned AGREE_ENTRIES = 2 ** AGREE_W,
    localparam int unsigned REGION_INDEX_W = AGREE_W + 1,
    localparam int unsigned INDEXES = 2 ** REGION_INDEX_W
) (
    input logic clk,
    input logic rst_n,

    input logic                     region_read_enable,
    input logic [REGION_ADDR_W-1:0] region_read_addr,

    // the mapper takes only the fields of its own pass
    // verilator lint_off UNUSEDSIGNAL
    input beat_meta_t meta_s1,
    // verilator lint_on UNUSEDSIGNAL
    input logic valid_s1,
    input logic [NAND_BEAT_W-1:0] data_s1,
    input logic [1:0][AGREE_ENTRIES-1:0][LLR_W-1:0] group_table,

    output logic [INDEXES-1:0][NAND_BEAT_W-1:0] region_mask_s1,
    output logic col_room,
    output logic col_push_valid,
    output logic col_push_ready,

    output logic      comb_disp_col_valid,
    output comb_col_t comb_disp_col,
    input  logic      disp_comb_col_ready
);

  localparam int unsigned COL_COUNT_W = $clog2(COL_FIFO_DEPTH + 1);
  localparam int unsigned AGREE_TOP = AGREE_ENTRIES - 1;
  localparam logic [LLR_W-1:0] LLR_HARD_ONE = LLR_W'(-15);
  localparam logic [LLR_W-1:0] LLR_HARD_ZERO = LLR_W'(15);

  // region buffer word: per lane the center bit, the agreeing pairs and the first sense of an open pair
  typedef struct packed {
    logic [NAND_BEAT_W-1:0] pending;
    logic [NAND_BEAT_W-1:0][AGREE_W-1:0] agree;
    logic [NAND_BEAT_W-1:0] hard;
  } region_word_t;

  typedef logic [AGREE_ENTRIES-1:0][LLR_W-1:0] center_table_t;

  region_word_t region_read_s1;
  region_word_t region_write_s1;
  logic region_write_s1_en;
  logic [NAND_BEAT_W-1:0] agree_match_s1;
  logic [NAND_BEAT_W-1:0][AGREE_W-1:0] agree_s1;
  logic [NAND_BEAT_W-1:0][REGION_INDEX_W-1:0] region_s1;
  center_table_t [1:0] table_step;
  center_table_t center_table;
  center_table_t center_step;
  logic [NAND_BEAT_W-1:0] beat_hard_s1;
  logic [NAND_BEAT_W-1:0][LLR_W-1:0] beat_llr_s1;

  logic [NAND_BEAT_W-1:0] lower_hard_q;
  logic [NAND_BEAT_W-1:0][LLR_W-1:0] lower_llr_q;
  logic lower_error_q;

  comb_col_t col_push_entry;
  logic [COL_COUNT_W-1:0] col_count;

  // region buffer
  // a word is written back one cycle after its read, so the next pass never reads it early
  // as long as a page has two beats or more, and every code has at least five
  grl_ram_1r1w #(
      .WIDTH($bits(region_word_t)),
      .DEPTH(PAGE_BEATS_MAX)
  ) u_region_buffer (
      .clk         (clk),
      .write_enable(region_write_s1_en),
      .write_addr  (meta_s1.addr),
      .write_data  (region_write_s1),
      .read_enable (region_read_enable),
      .read_addr   (region_read_addr),
      .read_data   (region_read_s1)
  );

  // table entries one count up, for a last pair that agrees
  // the top entry is never stepped from, because a count closes at most at the top
  always_comb begin
    for (int unsigned center = 0; center < 2; center++) begin
      for (int unsigned agree = 0; agree < AGREE_TOP; agree++) begin
        table_step[center][agree] = group_table[center][agree+1];
      end
      table_step[center][AGREE_TOP] = group_table[center][AGREE_TOP];
    end
  end

  // merge of one pass, and the final pass's regions and llrs
  always_comb begin
    for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
      agree_match_s1[lane] = (region_read_s1.pending[lane] == data_s1[lane]);
      agree_s1[lane] = region_read_s1.agree[lane] + AGREE_W'(agree_match_s1[lane]);
    end

    region_write_s1 = region_read_s1;
    if (meta_s1.center) begin
      region_write_s1.hard  = data_s1;
      region_write_s1.agree = '0;
    end else if (meta_s1.pair_open) begin
      region_write_s1.pending = data_s1;
    end else begin
      region_write_s1.agree = agree_s1;
    end
    region_write_s1_en = valid_s1 && meta_s1.soft_read && !meta_s1.final_pass;

    // the entry is selected by the stored count for both outcomes of the last pair, and the
    // compare of the last sense picks between the two, so the 16-entry select runs beside the
    // count instead of after it
    for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
      region_s1[lane] = {region_read_s1.hard[lane], agree_s1[lane]};
      center_table = group_table[region_read_s1.hard[lane]];
      center_step = table_step[region_read_s1.hard[lane]];
      if (meta_s1.soft_read) begin
        beat_hard_s1[lane] = region_read_s1.hard[lane];
        beat_llr_s1[lane] = agree_match_s1[lane] ? center_step[region_read_s1.agree[lane]]
            : center_table[region_read_s1.agree[lane]];
      end else begin
        beat_hard_s1[lane] = data_s1[lane];
        beat_llr_s1[lane]  = data_s1[lane] ? LLR_HARD_ONE : LLR_HARD_ZERO;
      end
    end
  end

  // region masks of the final pass
  for (genvar region = 0; region < INDEXES; region++) begin : g_region_mask
    for (genvar lane = 0; lane < NAND_BEAT_W; lane++) begin : g_lane
      assign region_mask_s1[region][lane] = meta_s1.soft_read && meta_s1.final_pass
          && (region_s1[lane] == REGION_INDEX_W'(region));
    end
  end

  // column assembly
  always_ff @(posedge clk) begin
    if (valid_s1 && meta_s1.final_pass && !meta_s1.complete) begin
      lower_hard_q  <= beat_hard_s1;
      lower_llr_q   <= beat_llr_s1;
      lower_error_q <= meta_s1.fault;
    end
  end

  always_comb begin
    col_push_valid = valid_s1 && meta_s1.final_pass && meta_s1.complete;
    col_push_entry.tag = meta_s1.tag;
    col_push_entry.code = meta_s1.code;
    col_push_entry.is_soft = meta_s1.soft_read;
    col_push_entry.first = meta_s1.first;
    col_push_entry.last = meta_s1.last;
    col_push_entry.col = meta_s1.col;
    col_push_entry.error = meta_s1.fault || meta_s1.group_fault
        || (meta_s1.last && meta_s1.sense_fault);
    if (meta_s1.upper) begin
      // the first beat of a sense completes a column only when its lower half is shortened
      if (meta_s1.lower_shortened) begin
        col_push_entry.hard = {beat_hard_s1, NAND_BEAT_W'(0)};
        col_push_entry.llr  = {beat_llr_s1, {NAND_BEAT_W{LLR_HARD_ZERO}}};
      end else begin
        col_push_entry.hard  = {beat_hard_s1, lower_hard_q};
        col_push_entry.llr   = {beat_llr_s1, lower_llr_q};
        col_push_entry.error = col_push_entry.error || lower_error_q;
      end
    end else begin
      col_push_entry.hard = {NAND_BEAT_W'(0), beat_hard_s1};
      col_push_entry.llr  = {{NAND_BEAT_W * LLR_W{1'b0}}, beat_llr_s1};
    end
  end

  grl_fifo #(
      .WIDTH($bits(comb_col_t)),
      .DEPTH(COL_FIFO_DEPTH)
  ) u_col_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(col_push_valid),
      .push_ready(col_push_ready),
      .push_data (col_push_entry),
      .pop_valid (comb_disp_col_valid),
      .pop_ready (disp_comb_col_ready),
      .pop_data  (comb_disp_col),
      .count     (col_count)
  );

  // room is taken from the count, and push_ready goes only to the bound checker
  assign col_room = (col_count + COL_COUNT_W'(col_push_valid) < COL_COUNT_W'(COL_FIFO_DEPTH));

endmodule
