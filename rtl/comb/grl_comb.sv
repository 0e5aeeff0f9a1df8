module grl_comb
  import grl_pkg::*;
  import grl_comb_pkg::*;
#(
    parameter bit WIDEST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic        seq_comb_sense_valid,
    input  sense_req_t  seq_comb_sense,
    output logic        comb_seq_sense_ready,
    output logic        comb_seq_done_valid,
    output sense_done_t comb_seq_done,

    input llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    // the client build has no 15-sense table
    // verilator lint_off UNUSEDSIGNAL
    input llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest,
    // verilator lint_on UNUSEDSIGNAL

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
  localparam int unsigned HALF_POS_W = COL_W + 1;
  localparam int unsigned AGREE_W = WIDEST ? AGREE_WIDEST_W : AGREE_NARROW_W;
  localparam int unsigned AGREE_ENTRIES = 2 ** AGREE_W;
  localparam int unsigned TABLE_ENTRIES = 2 * AGREE_ENTRIES;
  localparam int unsigned AGREE_NARROW_MAX = 2 ** AGREE_NARROW_W;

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

  typedef logic [TABLE_ENTRIES-1:0][LLR_W-1:0] group_table_t;

  logic sense_take;
  logic stream_fault;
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
  logic head_widest;
  llr_table_t head_table;
  group_table_t head_group_table;
  group_table_t table_q;

  logic valid_s1;
  beat_meta_t meta_s1;
  logic [NAND_BEAT_W-1:0] data_s1;
  logic [TABLE_ENTRIES-1:0][NAND_BEAT_W-1:0] region_mask_s1;

  // verilator lint_off UNUSEDSIGNAL
  // read only by the bound checker
  logic limit_reached;
  logic req_offered;
  logic [NAND_TIMEOUT_W-1:0] stall_count;
  logic col_push_valid;
  logic col_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic count_busy;

  // sense intake, request register and time-out
  grl_comb_intake #(
      .QUEUE_COUNT_W(QUEUE_COUNT_W)
  ) u_intake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_req        (seq_comb_sense.req),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .sense_take          (sense_take),
      .queue_push_ready    (queue_push_ready),
      .queue_count         (queue_count),
      .data_ready_normal   (data_ready_normal),
      .nand_req_valid      (nand_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (nand_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (nand_data_ready),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .stream_fault        (stream_fault),
      .limit_reached       (limit_reached),
      .req_offered         (req_offered),
      .stall_count         (stall_count)
  );

  assign comb_seq_fault = stream_fault;
  assign comb_seq_cutting = stream_fault && (queue_head_valid || valid_s1 || count_busy);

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
  assign data_ready_normal = queue_head_valid && col_room && !stream_fault;
  assign nand_data_ready = data_ready_normal || stream_fault;
  assign beat_take = (nand_data_valid && data_ready_normal) || cut_fill_take;
  assign beat_last = (beat_q == queue_head.beats - PAGE_BEAT_W'(1));
  assign half_pos = HALF_POS_W'(queue_head.geom.shorten) + HALF_POS_W'(beat_q);
  assign beat_upper = queue_head.geom.z512 && half_pos[0];
  assign col_complete = !queue_head.geom.z512 || half_pos[0];
  assign beat_col = queue_head.geom.z512 ? half_pos[COL_W:1] : half_pos[COL_W-1:0];

  // a wrong echoed tag or a misplaced last flag marks an error beat, and the beat count still
  // ends the page
  assign beat_fault = stream_fault || nand_data.error || (nand_data.tag != queue_head.tag)
      || (nand_data.last != beat_last);

  // cut of the page in fault
  // a page that has started into a decoder bank is filled to its end with error beats, so the
  // dispatcher frees the bank undecoded
  // every other queued sense is dropped one a cycle with a done event in error, and beats on the
  // port are taken and discarded
  assign cut_fill = stream_fault && queue_head_valid && (beat_q != '0) && head_final;
  assign cut_fill_take = cut_fill && col_room;
  assign cut_drop = stream_fault && queue_head_valid && !cut_fill;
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
    end else if (stream_fault) begin
      group_error_q <= 1'b0;
    end else if (beat_take && beat_last) begin
      group_error_q <= !head_final && (head_group_fault || sense_error_q || beat_fault);
    end
  end

  // the group's table is latched at the center sense's first beat
  assign head_wide   = (queue_head.group_size == SENSE_POS_W'(SENSES_WIDE));
  assign head_widest = WIDEST && (queue_head.group_size == SENSE_POS_W'(SENSES_WIDEST));
  assign head_table  = hif_comb_llr[queue_head.page_type][head_wide][queue_head.wl_group];

  // the enterprise build indexes every table by 8h + a, so an 8-entry table is moved to entries
  // 8h + a for a = 0 to 3 and the mapper never switches its index by group size
  if (WIDEST) begin : g_table_widest
    always_comb begin
      if (head_widest) begin
        head_group_table = hif_comb_llr_widest[queue_head.page_type][queue_head.wl_group];
      end else begin
        head_group_table = '0;
        for (int unsigned center = 0; center < 2; center++) begin
          for (int unsigned agree = 0; agree < AGREE_NARROW_MAX; agree++) begin
            head_group_table[center*AGREE_ENTRIES+agree] = head_table[center*AGREE_NARROW_MAX+agree];
          end
        end
      end
    end
  end else begin : g_table_narrow
    assign head_group_table = head_table;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (beat_take && head_center && (beat_q == '0)) begin
      table_q <= head_group_table;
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
      data_s1 <= stream_fault ? '0 : nand_data.data;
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
      meta_s1.widest <= head_widest;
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

  // merge, map and columns
  grl_comb_map #(
      .WIDEST        (WIDEST),
      .COL_FIFO_DEPTH(COL_FIFO_DEPTH)
  ) u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .region_read_enable (beat_take && queue_head.is_soft && !head_center),
      .region_read_addr   (REGION_ADDR_W'(beat_q)),
      .meta_s1            (meta_s1),
      .valid_s1           (valid_s1),
      .data_s1            (data_s1),
      .group_table        (table_q),
      .region_mask_s1     (region_mask_s1),
      .col_room           (col_room),
      .col_push_valid     (col_push_valid),
      .col_push_ready     (col_push_ready),
      .comb_disp_col_valid(comb_disp_col_valid),
      .comb_disp_col      (comb_disp_col),
      .disp_comb_col_ready(disp_comb_col_ready)
  );

  // ones and region counts, and the done event
  grl_comb_count #(
      .WIDEST(WIDEST)
  ) u_count (
      .clk                (clk),
      .rst_n              (rst_n),
      .meta_s1            (meta_s1),
      .valid_s1           (valid_s1),
      .data_s1            (data_s1),
      .region_mask_s1     (region_mask_s1),
      .count_busy         (count_busy),
      .comb_seq_done_valid(comb_seq_done_valid),
      .comb_seq_done      (comb_seq_done)
  );

endmodule
