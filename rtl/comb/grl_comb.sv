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

    input llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,

    // time-out
    input  logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    input  logic                      hif_comb_fault_clear,
    output logic                      comb_seq_fault,
    output logic                      comb_seq_cutting,

    output logic       nand_req_valid,
    input  logic       nand_req_ready,
    output nand_req_t  nand_req,
    input  logic       nand_data_valid,
    output logic       nand_data_ready,
    input  nand_data_t nand_data,

    output logic      comb_disp_col_valid,
    output comb_col_t comb_disp_col,
    input  logic      disp_comb_col_ready
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COL_FIFO_DEPTH = 3;
  localparam int unsigned COL_COUNT_W = $clog2(COL_FIFO_DEPTH + 1);
  localparam int unsigned HALF_POS_W = COL_W + 1;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = NAND_BEAT_W / GROUP_W;
  // the beat's adder tree takes 16 group counts, a narrower beat pads the rest with zeros
  localparam int unsigned SUM_GROUPS = 16;
  localparam int unsigned GROUP_ONES_W = $clog2(GROUP_W + 1);
  localparam int unsigned BEAT_ONES_W = $clog2(NAND_BEAT_W + 1);
  localparam int unsigned ONES_W = $bits(comb_seq_done.ones);
  localparam int unsigned AGREE_W = REGION_W - 1;
  localparam int unsigned REGION_ADDR_W = $clog2(PAGE_BEATS_MAX);
  localparam logic [LLR_W-1:0] LLR_HARD_ONE = LLR_W'(-15);
  localparam logic [LLR_W-1:0] LLR_HARD_ZERO = LLR_W'(15);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    logic [SENSE_POS_W-1:0] position;
    logic [SENSE_POS_W-1:0] group_size;
    code_ref_t code;
    geom_t geom;
    logic [PAGE_BEAT_W-1:0] beats;
    logic is_soft;
  } sense_entry_t;

  // region buffer word: per lane the center bit, the agreeing pairs and the first sense of an open pair
  typedef struct packed {
    logic [NAND_BEAT_W-1:0] pending;
    logic [NAND_BEAT_W-1:0][AGREE_W-1:0] agree;
    logic [NAND_BEAT_W-1:0] hard;
  } region_word_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic [COL_W-1:0] col;
    logic [REGION_ADDR_W-1:0] addr;
    logic first;
    logic last;
    logic upper;
    logic lower_shortened;
    logic complete;
    logic soft_read;
    logic center;
    logic pair_open;
    logic final_pass;
    logic group_last;
    logic fault;
    logic sense_fault;
    logic group_fault;
  } beat_meta_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic last;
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
      input logic [SUM_GROUPS-1:0][GROUP_ONES_W-1:0] counts);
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

  logic [NAND_TIMEOUT_W-1:0] stall_count_q;
  logic stall_at_limit;
  logic stall_counted;
  logic stream_transfer;
  logic req_outstanding;
  logic limit_reached_q;
  logic fault_q;
  logic cut_fill;
  logic cut_fill_take;
  logic cut_drop;
  logic col_room;
  logic data_ready_normal;
  logic beat_step;

  sense_entry_t queue_push_entry;
  logic queue_push_ready;
  logic queue_head_valid;
  sense_entry_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  logic beat_take;
  logic beat_last;
  logic beat_fault;
  logic head_center;
  logic head_final;
  logic head_group_fault;
  logic [PAGE_BEAT_W-1:0] beat_q;
  logic [HALF_POS_W-1:0] half_pos;
  logic beat_upper;
  logic col_complete;
  logic [COL_W-1:0] beat_col;
  logic sense_error_q;
  logic group_error_q;
  logic head_wide;
  llr_table_t head_table;
  llr_table_t table_q;

  logic valid_s1;
  beat_meta_t meta_s1;
  logic [NAND_BEAT_W-1:0] data_s1;
  region_word_t region_read_s1;
  region_word_t region_write_s1;
  logic region_write_s1_en;
  logic [NAND_BEAT_W-1:0][AGREE_W-1:0] agree_s1;
  logic [NAND_BEAT_W-1:0][REGION_W-1:0] region_s1;
  logic [NAND_BEAT_W-1:0] beat_hard_s1;
  logic [NAND_BEAT_W-1:0][LLR_W-1:0] beat_llr_s1;
  logic [REGIONS-1:0][NAND_BEAT_W-1:0] region_mask_s1;

  logic [NAND_BEAT_W-1:0] lower_hard_q;
  logic [NAND_BEAT_W-1:0][LLR_W-1:0] lower_llr_q;
  logic lower_error_q;

  logic col_push_valid;
  comb_col_t col_push_entry;
  // verilator lint_off UNUSEDSIGNAL
  // room is taken from the count, push_ready is read only by the bound checker
  logic col_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [COL_COUNT_W-1:0] col_count;

  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  done_meta_t done_meta_s2;
  done_meta_t done_meta_s3;
  done_meta_t done_meta_s4;
  done_meta_t done_meta_s5;
  logic [GROUPS-1:0][GROUP_ONES_W-1:0] group_ones_s2;
  logic [BEAT_ONES_W-1:0] beat_ones_s3;
  logic [BEAT_ONES_W-1:0] beat_ones_s4;
  logic [BEAT_ONES_W-1:0] beat_ones_s5;
  logic [REGIONS-1:0][BEAT_ONES_W-1:0] region_count_s5;
  logic [ONES_W-1:0] ones_q;
  logic [ONES_W-1:0] ones_total;
  logic [REGIONS-1:0][REGION_COUNT_W-1:0] regions_q;
  logic [REGIONS-1:0][REGION_COUNT_W-1:0] regions_total;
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
  // no sense is taken once the limit is reached, so every request taken is seen on the port
  assign comb_seq_sense_ready = ports_up_q && !req_valid_q && queue_push_ready && !limit_reached_q
      && !fault_q;
  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (fault_q) begin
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

  // entering fault withdraws an offered request
  assign nand_req_valid = req_valid_q && !fault_q;
  assign nand_req = req_q;

  // stall counter
  // the offered request is the youngest queue entry, so a request is outstanding only when the
  // queue holds more than that one
  // a cycle with the data channel held not ready is this block's stall and does not count, even
  // with a request on offer
  assign req_outstanding = (queue_count > QUEUE_COUNT_W'(req_valid_q));
  assign stream_transfer = (nand_req_valid && nand_req_ready)
      || (nand_data_valid && nand_data_ready);
  assign stall_counted = !fault_q && !stream_transfer && data_ready_normal
      && ((nand_req_valid && !nand_req_ready) || (req_outstanding && !nand_data_valid));
  assign stall_at_limit = (stall_count_q >= hif_comb_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (!stall_counted) begin
      stall_count_q <= '0;
    end else if (!stall_at_limit) begin
      stall_count_q <= stall_count_q + 1'b1;
    end
  end

  // fault entry, registered twice to keep the compare off the beat path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_reached_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      limit_reached_q <= stall_at_limit && !fault_q;
      if (fault_q) begin
        fault_q <= !hif_comb_fault_clear;
      end else if (limit_reached_q) begin
        fault_q <= 1'b1;
      end
    end
  end

  assign comb_seq_fault = fault_q;
  assign comb_seq_cutting = fault_q && (queue_head_valid || valid_s1 || valid_s2 || valid_s3
      || valid_s4 || valid_s5 || done_valid_q);

  // outstanding senses
  assign queue_push_entry = '{
          tag: seq_comb_sense.req.tag,
          page_type: seq_comb_sense.req.page_type,
          wl_group: seq_comb_sense.req.wl_group,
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
      .pop_ready ((beat_take && beat_last) || cut_drop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // beat position in 256-bit halves
  // page bit p is codeword bit S + p, so the shortened halves are added to the beat count
  assign col_room = (col_count + COL_COUNT_W'(col_push_valid) < COL_COUNT_W'(COL_FIFO_DEPTH));
  assign data_ready_normal = queue_head_valid && col_room && !fault_q;
  assign nand_data_ready = data_ready_normal || fault_q;
  assign beat_take = (nand_data_valid && data_ready_normal) || cut_fill_take;
  assign beat_last = (beat_q == queue_head.beats - PAGE_BEAT_W'(1));
  assign half_pos = HALF_POS_W'(queue_head.geom.shorten) + HALF_POS_W'(beat_q);
  assign beat_upper = queue_head.geom.z512 && half_pos[0];
  assign col_complete = !queue_head.geom.z512 || half_pos[0];
  assign beat_col = queue_head.geom.z512 ? half_pos[COL_W:1] : half_pos[COL_W-1:0];

  // a wrong echoed tag or a misplaced last flag marks an error beat, and the beat count still
  // ends the page
  assign beat_fault = fault_q || nand_data.error || (nand_data.tag != queue_head.tag)
      || (nand_data.last != beat_last);

  // cut of the page in fault
  // a page that has started into a decoder bank is filled to its end with error beats, so the
  // dispatcher frees the bank undecoded
  // every other queued sense is dropped one a cycle with a done event in error, and beats on the
  // port are taken and discarded
  assign cut_fill = fault_q && queue_head_valid && (beat_q != '0) && head_final;
  assign cut_fill_take = cut_fill && col_room;
  assign cut_drop = fault_q && queue_head_valid && !cut_fill;
  assign beat_step = beat_take || cut_drop;

  assign head_center = queue_head.is_soft && (queue_head.position == '0);
  assign head_final = !queue_head.is_soft
      || (queue_head.position == queue_head.group_size - SENSE_POS_W'(1));
  assign head_group_fault = queue_head.is_soft && (queue_head.position != '0) && group_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      sense_error_q <= 1'b0;
    end else if (cut_drop) begin
      beat_q <= '0;
      sense_error_q <= 1'b0;
    end else if (beat_take) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
      sense_error_q <= !beat_last && (sense_error_q || beat_fault);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_error_q <= 1'b0;
    end else if (fault_q) begin
      group_error_q <= 1'b0;
    end else if (beat_take && beat_last) begin
      group_error_q <= !head_final && (head_group_fault || sense_error_q || beat_fault);
    end
  end

  // the group's table is latched at the center sense's first beat
  assign head_wide  = (queue_head.group_size == SENSE_POS_W'(SENSES_MAX));
  assign head_table = hif_comb_llr[queue_head.page_type][head_wide][queue_head.wl_group];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (beat_take && head_center && (beat_q == '0)) begin
      table_q <= head_table;
    end
  end

  // beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= beat_step;
    end
  end

  // a dropped sense passes as one final beat that writes nothing and pushes no column
  always_ff @(posedge clk) begin
    if (beat_step) begin
      data_s1 <= fault_q ? '0 : nand_data.data;
      meta_s1.tag <= queue_head.tag;
      meta_s1.code <= queue_head.code;
      meta_s1.col <= beat_col;
      meta_s1.addr <= REGION_ADDR_W'(beat_q);
      meta_s1.first <= beat_upper ? (beat_q < PAGE_BEAT_W'(2)) : (beat_q == '0);
      meta_s1.last <= beat_last || cut_drop;
      meta_s1.upper <= beat_upper;
      meta_s1.lower_shortened <= (beat_q == '0);
      meta_s1.complete <= col_complete;
      meta_s1.soft_read <= queue_head.is_soft && !cut_drop;
      meta_s1.center <= head_center;
      meta_s1.pair_open <= queue_head.position[0];
      meta_s1.final_pass <= head_final && !cut_drop;
      // the last sense of a cut ends the group, so the statistics unit starts afresh
      meta_s1.group_last <= head_final || (cut_drop && (queue_count == QUEUE_COUNT_W'(1)));
      meta_s1.fault <= beat_fault;
      meta_s1.sense_fault <= sense_error_q;
      meta_s1.group_fault <= head_group_fault;
    end
  end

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
      .read_enable (beat_take && queue_head.is_soft && !head_center),
      .read_addr   (REGION_ADDR_W'(beat_q)),
      .read_data   (region_read_s1)
  );

  // merge of one pass, and the final pass's regions and llrs
  always_comb begin
    for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
      agree_s1[lane] = region_read_s1.agree[lane]
          + AGREE_W'(region_read_s1.pending[lane] == data_s1[lane]);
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

    for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
      region_s1[lane] = {region_read_s1.hard[lane], agree_s1[lane]};
      if (meta_s1.soft_read) begin
        beat_hard_s1[lane] = region_read_s1.hard[lane];
        beat_llr_s1[lane]  = table_q[region_s1[lane]];
      end else begin
        beat_hard_s1[lane] = data_s1[lane];
        beat_llr_s1[lane]  = data_s1[lane] ? LLR_HARD_ONE : LLR_HARD_ZERO;
      end
    end

    for (int unsigned region = 0; region < REGIONS; region++) begin
      for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
        region_mask_s1[region][lane] = meta_s1.soft_read && meta_s1.final_pass
            && (region_s1[lane] == REGION_W'(region));
      end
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

  // ones and region counts, four stages after the beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      done_meta_s2.tag <= meta_s1.tag;
      done_meta_s2.last <= meta_s1.last;
      done_meta_s2.group_last <= meta_s1.group_last;
      done_meta_s2.error <= meta_s1.fault || meta_s1.sense_fault || meta_s1.group_fault;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_ones_s2[group] <= popcount_group(data_s1[group*GROUP_W+:GROUP_W]);
      end
    end
    if (valid_s2) begin
      done_meta_s3 <= done_meta_s2;
      beat_ones_s3 <= sum_groups((SUM_GROUPS * GROUP_ONES_W)'(group_ones_s2));
    end
    if (valid_s3) begin
      done_meta_s4 <= done_meta_s3;
      beat_ones_s4 <= beat_ones_s3;
    end
    if (valid_s4) begin
      done_meta_s5 <= done_meta_s4;
      beat_ones_s5 <= beat_ones_s4;
    end
  end

  for (genvar region_index = 0; region_index < REGIONS; region_index++) begin : g_region_count
    grl_popcount #(
        .BITS   (NAND_BEAT_W),
        .COUNT_W(BEAT_ONES_W)
    ) u_region_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_s1),
        .in_bits  (region_mask_s1[region_index]),
        // verilator lint_off PINCONNECTEMPTY
        // the counts run in step with valid_s5
        .out_valid(),
        // verilator lint_on PINCONNECTEMPTY
        .out_count(region_count_s5[region_index])
    );
  end

  // sense totals and done event
  assign ones_total = ones_q + ONES_W'(beat_ones_s5);

  always_comb begin
    for (int unsigned region = 0; region < REGIONS; region++) begin
      regions_total[region] = regions_q[region] + REGION_COUNT_W'(region_count_s5[region]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_q <= '0;
      regions_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= valid_s5 && done_meta_s5.last;
      if (valid_s5) begin
        ones_q <= done_meta_s5.last ? '0 : ones_total;
        regions_q <= done_meta_s5.last ? '0 : regions_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 && done_meta_s5.last) begin
      done_q.tag <= done_meta_s5.tag;
      done_q.group_last <= done_meta_s5.group_last;
      done_q.error <= done_meta_s5.error;
      done_q.ones <= ones_total;
      done_q.regions <= regions_total;
    end
  end

  assign comb_seq_done_valid = done_valid_q;
  assign comb_seq_done = done_q;

endmodule
