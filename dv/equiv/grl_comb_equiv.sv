module grl_comb_equiv
  import grl_pkg::*;
#(
    parameter bit WIDEST = 1'b0
) (
    input logic clk,

    input logic seq_comb_sense_valid,
    input old_pkg::sense_req_t seq_comb_sense,
    input llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    input llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest,
    input logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    input logic hif_comb_fault_clear,
    input logic nand_req_ready,
    input logic nand_data_valid,
    input nand_data_t nand_data,
    input logic disp_comb_col_ready
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // request widening
  // the client's sequencer leaves the high bits of position and group size at zero
  sense_req_t new_sense;

  always_comb begin
    new_sense.req.tag = seq_comb_sense.req.tag;
    new_sense.req.page_addr = seq_comb_sense.req.page_addr;
    new_sense.req.page_type = seq_comb_sense.req.page_type;
    new_sense.req.wl_group = seq_comb_sense.req.wl_group;
    new_sense.req.voffset = seq_comb_sense.req.voffset;
    new_sense.req.position = SENSE_POS_W'(seq_comb_sense.req.position);
    new_sense.req.group_size = SENSE_POS_W'(seq_comb_sense.req.group_size);
    new_sense.req.beats = seq_comb_sense.req.beats;
    new_sense.code = seq_comb_sense.code;
    new_sense.geom = seq_comb_sense.geom;
    new_sense.is_soft = seq_comb_sense.is_soft;
  end

  // release 1.0
  logic old_sense_ready;
  logic old_done_valid;
  old_pkg::sense_done_t old_done;
  logic old_fault;
  logic old_cutting;
  logic old_req_valid;
  old_pkg::nand_req_t old_req;
  logic old_data_ready;
  logic old_col_valid;
  old_pkg::comb_col_t old_col;

  old_comb u_old (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(old_sense_ready),
      .comb_seq_done_valid (old_done_valid),
      .comb_seq_done       (old_done),
      .hif_comb_llr        (hif_comb_llr),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .comb_seq_fault      (old_fault),
      .comb_seq_cutting    (old_cutting),
      .nand_req_valid      (old_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (old_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (old_data_ready),
      .nand_data           (nand_data),
      .comb_disp_col_valid (old_col_valid),
      .comb_disp_col       (old_col),
      .disp_comb_col_ready (disp_comb_col_ready)
  );

  // this release
  logic new_sense_ready;
  logic new_done_valid;
  sense_done_t new_done;
  logic new_fault;
  logic new_cutting;
  logic new_req_valid;
  nand_req_t new_req;
  logic new_data_ready;
  logic new_col_valid;
  comb_col_t new_col;

  grl_comb #(
      .WIDEST(WIDEST)
  ) u_new (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (new_sense),
      .comb_seq_sense_ready(new_sense_ready),
      .comb_seq_done_valid (new_done_valid),
      .comb_seq_done       (new_done),
      .hif_comb_llr        (hif_comb_llr),
      .hif_comb_llr_widest (hif_comb_llr_widest),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .comb_seq_fault      (new_fault),
      .comb_seq_cutting    (new_cutting),
      .nand_req_valid      (new_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (new_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (new_data_ready),
      .nand_data           (nand_data),
      .comb_disp_col_valid (new_col_valid),
      .comb_disp_col       (new_col),
      .disp_comb_col_ready (disp_comb_col_ready)
  );

  // senses as the sequencer sends them
  // a soft group comes whole, in position order and with one page geometry, and a group cut by
  // a time-out is never resumed, so the region buffer is read only where this group wrote it
  logic group_open_q;
  logic [2:0] group_next_q;
  old_pkg::sense_req_t group_center_q;
  logic sense_take;
  logic sense_follows;

  assign sense_take = seq_comb_sense_valid && new_sense_ready;
  assign sense_follows = seq_comb_sense.is_soft
      && (seq_comb_sense.req.position == group_next_q)
      && (seq_comb_sense.req.tag == group_center_q.req.tag)
      && (seq_comb_sense.req.page_addr == group_center_q.req.page_addr)
      && (seq_comb_sense.req.page_type == group_center_q.req.page_type)
      && (seq_comb_sense.req.wl_group == group_center_q.req.wl_group)
      && (seq_comb_sense.req.group_size == group_center_q.req.group_size)
      && (seq_comb_sense.req.beats == group_center_q.req.beats)
      && (seq_comb_sense.code == group_center_q.code)
      && (seq_comb_sense.geom == group_center_q.geom);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= 1'b0;
      group_next_q <= '0;
    end else if (new_fault) begin
      group_open_q <= 1'b0;
    end else if (sense_take) begin
      group_open_q <= seq_comb_sense.is_soft
          && (seq_comb_sense.req.position + 3'd1 != seq_comb_sense.req.group_size);
      group_next_q <= seq_comb_sense.req.position + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (sense_take && seq_comb_sense.is_soft && (seq_comb_sense.req.position == '0)) begin
      group_center_q <= seq_comb_sense;
    end
  end

  // a hard read is a group of one and a soft read of 3 or 7
  // every code has five beats or more, and pages of two to four beats are admitted too, so that
  // a whole soft group fits in the cycles a cover reaches (the region buffer needs two)
  always_comb begin
    if (rst_n && seq_comb_sense_valid) begin
      beats_legal :
      assume (seq_comb_sense.req.beats >= PAGE_BEAT_W'(2)
          && seq_comb_sense.req.beats <= PAGE_BEAT_W'(PAGE_BEATS_MAX));
      size_legal :
      assume (seq_comb_sense.is_soft ? (seq_comb_sense.req.group_size == 3'd3
          || seq_comb_sense.req.group_size == 3'd7) : (seq_comb_sense.req.group_size == 3'd1));
      position_legal : assume (seq_comb_sense.req.position < seq_comb_sense.req.group_size);
      if (group_open_q) begin
        group_whole : assume (sense_follows);
      end else if (seq_comb_sense.is_soft) begin
        group_center_first : assume (seq_comb_sense.req.position == '0);
      end
    end
  end

  // fault clear and time-out limit as the host interface drives them
  // a clear is refused while a job caught by the fault has not completed, and a cut in progress
  // holds such a job, so no clear comes before the cut is over
  always_comb begin
    if (rst_n) begin
      clear_after_cut : assume (!hif_comb_fault_clear || !new_cutting);
      timeout_legal : assume (hif_comb_timeout != '0);
    end
  end

  // a soft group's columns and its done record within the cycles checked
  always_comb begin
    if (rst_n) begin
      soft_column : cover (new_col_valid && old_col_valid && new_col.is_soft);
      soft_done : cover (new_done_valid && old_done_valid && old_done.regions != '0);
    end
  end

  // internal state of both copies
  // every flop of one copy is asserted equal to its twin in the other, so that the induction
  // closes, and a wider field of the current copy equals the narrower one padded with zeros
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_PTR_W = 4;
  localparam int unsigned COL_FIFO_DEPTH = 3;
  localparam int unsigned ENTRY_LOW_W = $bits(code_ref_t) + $bits(geom_t) + PAGE_BEAT_W + 1;
  localparam int unsigned ENTRY_HIGH_W = TAG_W + PAGE_TYPE_W + WL_GROUP_W;
  localparam int unsigned OLD_POS_W = SENSE_POS_PORT_W;
  localparam int unsigned NEW_ENTRY_W = ENTRY_HIGH_W + 2 * SENSE_POS_W + ENTRY_LOW_W;
  localparam int unsigned OLD_ENTRY_W = ENTRY_HIGH_W + 2 * OLD_POS_W + ENTRY_LOW_W;
  localparam int unsigned OLD_AGREE_W = grl_comb_pkg::AGREE_NARROW_W;
  localparam int unsigned NEW_AGREE_W = WIDEST ? grl_comb_pkg::AGREE_WIDEST_W : OLD_AGREE_W;
  localparam int unsigned OLD_AGREE_ENTRIES = 2 ** OLD_AGREE_W;
  localparam int unsigned NEW_AGREE_ENTRIES = 2 ** NEW_AGREE_W;
  localparam int unsigned NEW_INDEXES = 2 * NEW_AGREE_ENTRIES;
  localparam int unsigned OLD_WORD_W = NAND_BEAT_W * (OLD_AGREE_W + 2);
  localparam int unsigned NEW_WORD_W = NAND_BEAT_W * (NEW_AGREE_W + 2);
  localparam int unsigned REGION_WORDS = PAGE_BEATS_MAX;

  logic [QUEUE_DEPTH-1:0] queue_entry_equal;
  logic [REGION_WORDS-1:0] region_word_equal;
  logic [COL_FIFO_DEPTH-1:0] col_entry_equal;
  logic [COL_FIFO_DEPTH-1:0] col_entry_hard_equal;
  logic [NEW_INDEXES-1:0] region_count_equal;
  logic [NEW_INDEXES-1:0] table_equal;

  logic [QUEUE_DEPTH-1:0] queue_entry_legal;
  logic [NAND_BEAT_W-1:0] read_agree_equal;

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_queue_entry
    logic [NEW_ENTRY_W-1:0] new_entry;
    logic [OLD_ENTRY_W-1:0] old_entry;
    logic old_soft;
    logic [PAGE_BEAT_W-1:0] old_beats;
    logic [OLD_POS_W-1:0] old_size;
    logic [OLD_POS_W-1:0] old_position;
    logic [QUEUE_PTR_W-1:0] offset;
    logic held;

    assign new_entry = u_new.u_sense_queue.entry_q[entry];
    assign old_entry = u_old.u_sense_queue.entry_q[entry];
    assign old_soft = old_entry[0];
    assign old_beats = old_entry[1+:PAGE_BEAT_W];
    assign old_size = old_entry[ENTRY_LOW_W+:OLD_POS_W];
    assign old_position = old_entry[ENTRY_LOW_W+OLD_POS_W+:OLD_POS_W];

    // an entry never written is all zero, and every other holds a sense the harness admitted
    assign offset = QUEUE_PTR_W'(entry) - u_old.u_sense_queue.read_ptr_q;
    assign held = ({1'b0, offset} < u_old.u_sense_queue.count_q);
    assign queue_entry_legal[entry] = (!held && old_entry == '0) || ((old_beats >= PAGE_BEAT_W'(2))
        && (old_beats <= PAGE_BEAT_W'(PAGE_BEATS_MAX)) && (old_position < old_size)
        && (old_soft ? (old_size == 3'd3 || old_size == 3'd7) : (old_size == 3'd1)));

    assign queue_entry_equal[entry] = (new_entry[ENTRY_LOW_W-1:0] == old_entry[ENTRY_LOW_W-1:0])
        && (new_entry[NEW_ENTRY_W-1-:ENTRY_HIGH_W] == old_entry[OLD_ENTRY_W-1-:ENTRY_HIGH_W])
        && (new_entry[ENTRY_LOW_W+:SENSE_POS_W] == SENSE_POS_W'(old_entry[ENTRY_LOW_W+:OLD_POS_W]))
        && (new_entry[ENTRY_LOW_W+SENSE_POS_W+:SENSE_POS_W]
            == SENSE_POS_W'(old_entry[ENTRY_LOW_W+OLD_POS_W+:OLD_POS_W]));
  end

  // the enterprise build stores each agreeing count one bit wider
  for (genvar word = 0; word < REGION_WORDS; word++) begin : g_region_word
    logic [NEW_WORD_W-1:0] new_word;
    logic [OLD_WORD_W-1:0] old_word;
    logic [NAND_BEAT_W-1:0][NEW_AGREE_W-1:0] new_agree;
    logic [NAND_BEAT_W-1:0][OLD_AGREE_W-1:0] old_agree;
    logic [NAND_BEAT_W-1:0] agree_equal;

    assign new_word  = u_new.u_map.u_region_buffer.mem[word];
    assign old_word  = u_old.u_region_buffer.mem[word];
    assign new_agree = new_word[NAND_BEAT_W+:NAND_BEAT_W*NEW_AGREE_W];
    assign old_agree = old_word[NAND_BEAT_W+:NAND_BEAT_W*OLD_AGREE_W];
    for (genvar lane = 0; lane < NAND_BEAT_W; lane++) begin : g_lane
      assign agree_equal[lane] = (new_agree[lane] == NEW_AGREE_W'(old_agree[lane]));
    end
    assign region_word_equal[word] = (&agree_equal)
        && (new_word[NEW_WORD_W-1-:NAND_BEAT_W] == old_word[OLD_WORD_W-1-:NAND_BEAT_W])
        && (new_word[NAND_BEAT_W-1:0] == old_word[NAND_BEAT_W-1:0]);
  end

  for (genvar lane = 0; lane < NAND_BEAT_W; lane++) begin : g_read_lane
    assign read_agree_equal[lane] = (u_new.u_map.region_read_s1.agree[lane]
        == NEW_AGREE_W'(u_old.region_read_s1.agree[lane]));
  end

  for (genvar entry = 0; entry < COL_FIFO_DEPTH; entry++) begin : g_col_entry
    comb_col_t new_entry;
    old_pkg::comb_col_t old_entry;

    assign new_entry = u_new.u_map.u_col_fifo.entry_q[entry];
    assign old_entry = u_old.u_col_fifo.entry_q[entry];
    assign col_entry_hard_equal[entry] = (new_entry.tag == old_entry.tag)
        && (new_entry.code == old_entry.code) && (new_entry.is_soft == old_entry.is_soft)
        && (new_entry.first == old_entry.first) && (new_entry.last == old_entry.last)
        && (new_entry.error == old_entry.error) && (new_entry.col == old_entry.col)
        && (new_entry.hard == old_entry.hard);
    assign col_entry_equal[entry] = col_entry_hard_equal[entry] && (new_entry.llr == old_entry.llr);
  end

  // table entry and region index 8h + a of the enterprise build are 4h + a of release 1.0, and
  // the entries and counts above a = 3 stay zero
  for (genvar index = 0; index < NEW_INDEXES; index++) begin : g_region_index
    localparam int unsigned CENTER = index / NEW_AGREE_ENTRIES;
    localparam int unsigned AGREE = index % NEW_AGREE_ENTRIES;
    localparam int unsigned OLD_INDEX = CENTER * OLD_AGREE_ENTRIES + AGREE;

    if (AGREE < OLD_AGREE_ENTRIES) begin : g_shared
      assign table_equal[index] = (u_new.table_q[index] == u_old.table_q[OLD_INDEX]);
      assign region_count_equal[index] =
          (u_new.u_count.g_region_count[index].u_region_count.valid_s1
              == u_old.g_region_count[OLD_INDEX].u_region_count.valid_s1)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s2
              == u_old.g_region_count[OLD_INDEX].u_region_count.valid_s2)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s3
              == u_old.g_region_count[OLD_INDEX].u_region_count.valid_s3)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s4
              == u_old.g_region_count[OLD_INDEX].u_region_count.valid_s4)
          && (u_new.u_count.g_region_count[index].u_region_count.leaf_count_s1
              == u_old.g_region_count[OLD_INDEX].u_region_count.leaf_count_s1)
          && (u_new.u_count.g_region_count[index].u_region_count.group_count_s2
              == u_old.g_region_count[OLD_INDEX].u_region_count.group_count_s2)
          && (u_new.u_count.g_region_count[index].u_region_count.block_count_s3
              == u_old.g_region_count[OLD_INDEX].u_region_count.block_count_s3)
          && (u_new.u_count.g_region_count[index].u_region_count.total_s4
              == u_old.g_region_count[OLD_INDEX].u_region_count.total_s4)
          && (u_new.u_count.regions_q[index] == u_old.regions_q[OLD_INDEX]);
    end else begin : g_unused
      assign table_equal[index] = (u_new.table_q[index] == '0);
      assign region_count_equal[index] =
          (u_new.u_count.g_region_count[index].u_region_count.valid_s1
              == u_old.g_region_count[0].u_region_count.valid_s1)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s2
              == u_old.g_region_count[0].u_region_count.valid_s2)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s3
              == u_old.g_region_count[0].u_region_count.valid_s3)
          && (u_new.u_count.g_region_count[index].u_region_count.valid_s4
              == u_old.g_region_count[0].u_region_count.valid_s4)
          && (u_new.u_count.g_region_count[index].u_region_count.leaf_count_s1 == '0)
          && (u_new.u_count.g_region_count[index].u_region_count.group_count_s2 == '0)
          && (u_new.u_count.g_region_count[index].u_region_count.block_count_s3 == '0)
          && (u_new.u_count.g_region_count[index].u_region_count.total_s4 == '0)
          && (u_new.u_count.regions_q[index] == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      intake_equal :
      assert (u_new.u_intake.ports_up_q == u_old.ports_up_q
          && u_new.u_intake.req_valid_q == u_old.req_valid_q
          && u_new.u_intake.req_q.tag == u_old.req_q.tag
          && u_new.u_intake.req_q.page_addr == u_old.req_q.page_addr
          && u_new.u_intake.req_q.page_type == u_old.req_q.page_type
          && u_new.u_intake.req_q.wl_group == u_old.req_q.wl_group
          && u_new.u_intake.req_q.voffset == u_old.req_q.voffset
          && u_new.u_intake.req_q.position == SENSE_POS_W'(u_old.req_q.position)
          && u_new.u_intake.req_q.group_size == SENSE_POS_W'(u_old.req_q.group_size)
          && u_new.u_intake.req_q.beats == u_old.req_q.beats
          && u_new.u_intake.stall_count_q == u_old.stall_count_q
          && u_new.u_intake.limit_reached_q == u_old.limit_reached_q
          && u_new.u_intake.fault_q == u_old.fault_q);
      queue_equal :
      assert (u_new.u_sense_queue.write_ptr_q == u_old.u_sense_queue.write_ptr_q
          && u_new.u_sense_queue.read_ptr_q == u_old.u_sense_queue.read_ptr_q
          && u_new.u_sense_queue.count_q == u_old.u_sense_queue.count_q
          && (&queue_entry_equal));
      queue_legal :
      assert ((&queue_entry_legal) && u_old.u_sense_queue.count_q <= 5'(QUEUE_DEPTH)
          && u_old.u_sense_queue.write_ptr_q
              == u_old.u_sense_queue.read_ptr_q + QUEUE_PTR_W'(u_old.u_sense_queue.count_q));
      col_fifo_legal :
      assert (u_old.u_col_fifo.count_q <= 2'(COL_FIFO_DEPTH)
          && u_old.u_col_fifo.write_ptr_q < 2'(COL_FIFO_DEPTH)
          && u_old.u_col_fifo.read_ptr_q < 2'(COL_FIFO_DEPTH)
          && 3'(u_old.u_col_fifo.write_ptr_q) == (3'(u_old.u_col_fifo.read_ptr_q)
              + 3'(u_old.u_col_fifo.count_q)) % 3'(COL_FIFO_DEPTH));
      if (u_old.queue_head_valid) begin
        beat_in_page : assert (u_old.beat_q < u_old.queue_head.beats);
      end else begin
        beat_idle : assert (u_old.beat_q == '0);
      end
      beat_equal :
      assert (u_new.beat_q == u_old.beat_q && u_new.sense_error_q == u_old.sense_error_q
          && u_new.group_error_q == u_old.group_error_q && (&table_equal));
      stage_one_equal :
      assert (u_new.valid_s1 == u_old.valid_s1 && u_new.data_s1 == u_old.data_s1
          && u_new.meta_s1.tag == u_old.meta_s1.tag && u_new.meta_s1.code == u_old.meta_s1.code
          && u_new.meta_s1.col == u_old.meta_s1.col && u_new.meta_s1.addr == u_old.meta_s1.addr
          && u_new.meta_s1.first == u_old.meta_s1.first
          && u_new.meta_s1.last == u_old.meta_s1.last
          && u_new.meta_s1.upper == u_old.meta_s1.upper
          && u_new.meta_s1.lower_shortened == u_old.meta_s1.lower_shortened
          && u_new.meta_s1.complete == u_old.meta_s1.complete
          && u_new.meta_s1.soft_read == u_old.meta_s1.soft_read
          && u_new.meta_s1.widest == 1'b0
          && u_new.meta_s1.center == u_old.meta_s1.center
          && u_new.meta_s1.pair_open == u_old.meta_s1.pair_open
          && u_new.meta_s1.final_pass == u_old.meta_s1.final_pass
          && u_new.meta_s1.group_last == u_old.meta_s1.group_last
          && u_new.meta_s1.fault == u_old.meta_s1.fault
          && u_new.meta_s1.sense_fault == u_old.meta_s1.sense_fault
          && u_new.meta_s1.group_fault == u_old.meta_s1.group_fault);
      region_buffer_equal :
      assert ((&region_word_equal) && (&read_agree_equal)
          && u_new.u_map.region_read_s1.pending == u_old.region_read_s1.pending
          && u_new.u_map.region_read_s1.hard == u_old.region_read_s1.hard);
      column_equal :
      assert (u_new.u_map.lower_hard_q == u_old.lower_hard_q
          && u_new.u_map.lower_error_q == u_old.lower_error_q
          && u_new.u_map.u_col_fifo.write_ptr_q == u_old.u_col_fifo.write_ptr_q
          && u_new.u_map.u_col_fifo.read_ptr_q == u_old.u_col_fifo.read_ptr_q
          && u_new.u_map.u_col_fifo.count_q == u_old.u_col_fifo.count_q
          && (&col_entry_hard_equal));
      count_equal :
      assert (u_new.u_count.valid_s2 == u_old.valid_s2
          && u_new.u_count.valid_s3 == u_old.valid_s3
          && u_new.u_count.valid_s4 == u_old.valid_s4
          && u_new.u_count.valid_s5 == u_old.valid_s5
          && u_new.u_count.done_meta_s2.tag == u_old.done_meta_s2.tag
          && u_new.u_count.done_meta_s2.last == u_old.done_meta_s2.last
          && u_new.u_count.done_meta_s2.group_last == u_old.done_meta_s2.group_last
          && u_new.u_count.done_meta_s2.error == u_old.done_meta_s2.error
          && u_new.u_count.done_meta_s2.widest == 1'b0
          && u_new.u_count.done_meta_s3.tag == u_old.done_meta_s3.tag
          && u_new.u_count.done_meta_s3.last == u_old.done_meta_s3.last
          && u_new.u_count.done_meta_s3.group_last == u_old.done_meta_s3.group_last
          && u_new.u_count.done_meta_s3.error == u_old.done_meta_s3.error
          && u_new.u_count.done_meta_s3.widest == 1'b0
          && u_new.u_count.done_meta_s4.tag == u_old.done_meta_s4.tag
          && u_new.u_count.done_meta_s4.last == u_old.done_meta_s4.last
          && u_new.u_count.done_meta_s4.group_last == u_old.done_meta_s4.group_last
          && u_new.u_count.done_meta_s4.error == u_old.done_meta_s4.error
          && u_new.u_count.done_meta_s4.widest == 1'b0
          && u_new.u_count.done_meta_s5.tag == u_old.done_meta_s5.tag
          && u_new.u_count.done_meta_s5.last == u_old.done_meta_s5.last
          && u_new.u_count.done_meta_s5.group_last == u_old.done_meta_s5.group_last
          && u_new.u_count.done_meta_s5.error == u_old.done_meta_s5.error
          && u_new.u_count.done_meta_s5.widest == 1'b0
          && u_new.u_count.group_ones_s2 == u_old.group_ones_s2
          && u_new.u_count.beat_ones_s3 == u_old.beat_ones_s3
          && u_new.u_count.beat_ones_s4 == u_old.beat_ones_s4
          && u_new.u_count.beat_ones_s5 == u_old.beat_ones_s5
          && (&region_count_equal)
          && u_new.u_count.ones_q == u_old.ones_q
          && u_new.u_count.done_valid_q == u_old.done_valid_q);
      done_equal :
      assert (u_new.u_count.done_q.tag == u_old.done_q.tag
          && u_new.u_count.done_q.group_last == u_old.done_q.group_last
          && u_new.u_count.done_q.error == u_old.done_q.error
          && u_new.u_count.done_q.ones == u_old.done_q.ones
          && u_new.u_count.done_q.regions[REGIONS_NARROW-1:0] == u_old.done_q.regions
          && u_new.u_count.done_q.regions[REGIONS-1:REGIONS_NARROW] == '0);
    end
  end

  // group progress of the release 1.0 copy
  // a region buffer word is tagged with the position of the last soft pass through it, and a lane
  // of it counts no more agreeing pairs than that position has merged, so the last sense of a
  // group never reads a count of 3
  logic [2:0] stage_position_q;
  logic [REGION_WORDS-1:0][2:0] word_position_q;
  logic last_open_q;
  logic [2:0] last_position_q;
  logic [2:0] last_size_q;
  logic [PAGE_BEAT_W-1:0] last_beats_q;
  logic stage_soft;
  logic head_pop;
  logic head_soft;
  logic [2:0] head_position;
  logic [PAGE_BEAT_W-1:0] head_beats;
  logic head_tracked;
  logic read_bounded;
  logic [REGION_WORDS-1:0] word_bounded;
  logic [REGION_WORDS-1:0] word_progress;
  logic [REGION_WORDS-1:0] word_waiting;
  logic [QUEUE_DEPTH-1:0] queue_order;
  logic [QUEUE_DEPTH-1:0] entry_open;
  logic [QUEUE_DEPTH-1:0][2:0] entry_position;
  logic [QUEUE_DEPTH-1:0][2:0] entry_size;
  logic [QUEUE_DEPTH-1:0][PAGE_BEAT_W-1:0] entry_beats;
  logic queue_tail_open;
  logic [2:0] queue_tail_position;
  logic [2:0] queue_tail_size;
  logic [PAGE_BEAT_W-1:0] queue_tail_beats;

  assign stage_soft = u_old.valid_s1 && u_old.meta_s1.soft_read;
  assign head_pop = (u_old.beat_take && u_old.beat_last) || u_old.cut_drop;
  assign head_soft = u_old.queue_head_valid && u_old.queue_head.is_soft;
  assign head_position = u_old.queue_head.position;
  assign head_beats = u_old.queue_head.beats;
  // a page being cut is dropped sense by sense without reads, except the one being filled
  assign head_tracked = head_soft && (!u_old.fault_q || u_old.cut_fill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_position_q <= '0;
      word_position_q <= '0;
      last_open_q <= 1'b0;
      last_position_q <= '0;
      last_size_q <= '0;
      last_beats_q <= '0;
    end else begin
      if (u_old.beat_step) begin
        stage_position_q <= head_position;
      end
      if (stage_soft) begin
        word_position_q[u_old.meta_s1.addr] <= stage_position_q;
      end
      if (new_fault) begin
        last_open_q <= 1'b0;
      end else if (head_pop) begin
        last_open_q <= u_old.queue_head.is_soft && !u_old.head_final;
        last_position_q <= head_position;
        last_size_q <= u_old.queue_head.group_size;
        last_beats_q <= head_beats;
      end
    end
  end

  always_comb begin
    read_bounded = 1'b1;
    for (int unsigned lane = 0; lane < NAND_BEAT_W; lane++) begin
      if (3'(u_old.region_read_s1.agree[lane]) > ((stage_position_q - 3'd1) >> 1)) begin
        read_bounded = 1'b0;
      end
    end
  end

  for (genvar word = 0; word < REGION_WORDS; word++) begin : g_region_word_progress
    logic [NAND_BEAT_W-1:0] lane_bounded;
    logic pending;
    logic [2:0] expected;

    for (genvar lane = 0; lane < NAND_BEAT_W; lane++) begin : g_lane
      assign lane_bounded[lane] =
          (3'(g_region_word[word].old_agree[lane]) <= (word_position_q[word] >> 1));
    end
    assign word_bounded[word] = &lane_bounded;

    // a word the beat register is about to write still holds the tag of the pass before
    assign pending = stage_soft && (u_old.meta_s1.addr == grl_comb_pkg::REGION_ADDR_W'(word));
    assign expected = (PAGE_BEAT_W'(word) < u_old.beat_q) ? head_position : head_position - 3'd1;
    always_comb begin
      word_progress[word] = 1'b1;
      if (head_tracked && PAGE_BEAT_W'(word) < head_beats
          && (head_position != '0 || PAGE_BEAT_W'(word) < u_old.beat_q)) begin
        word_progress[word] = pending ? (stage_position_q == expected)
            : (word_position_q[word] == expected);
      end
    end

    always_comb begin
      word_waiting[word] = 1'b1;
      if (!u_old.fault_q && !u_old.queue_head_valid && last_open_q
          && PAGE_BEAT_W'(word) < last_beats_q) begin
        word_waiting[word] = pending ? (stage_position_q == last_position_q)
            : (word_position_q[word] == last_position_q);
      end
    end
  end

  // consecutive queue entries follow the group order, and the youngest one matches the harness
  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_queue_order
    localparam int unsigned NEXT = (entry + 1) % QUEUE_DEPTH;
    logic both_held;
    logic open;

    assign both_held = ({1'b0, g_queue_entry[entry].offset} + 5'd1 < u_old.u_sense_queue.count_q);
    assign open = g_queue_entry[entry].old_soft
        && (g_queue_entry[entry].old_position + 3'd1 != g_queue_entry[entry].old_size);
    assign entry_open[entry] = open;
    assign entry_position[entry] = g_queue_entry[entry].old_position;
    assign entry_size[entry] = g_queue_entry[entry].old_size;
    assign entry_beats[entry] = g_queue_entry[entry].old_beats;
    always_comb begin
      queue_order[entry] = 1'b1;
      if (both_held) begin
        if (open) begin
          queue_order[entry] = g_queue_entry[NEXT].old_soft
              && (g_queue_entry[NEXT].old_position == g_queue_entry[entry].old_position + 3'd1)
              && (g_queue_entry[NEXT].old_size == g_queue_entry[entry].old_size)
              && (g_queue_entry[NEXT].old_beats == g_queue_entry[entry].old_beats);
        end else begin
          queue_order[entry] = !g_queue_entry[NEXT].old_soft
              || (g_queue_entry[NEXT].old_position == '0);
        end
      end
    end
  end

  logic [QUEUE_PTR_W-1:0] queue_tail;

  assign queue_tail = u_old.u_sense_queue.write_ptr_q - QUEUE_PTR_W'(1);
  assign queue_tail_open = entry_open[queue_tail];
  assign queue_tail_position = entry_position[queue_tail];
  assign queue_tail_size = entry_size[queue_tail];
  assign queue_tail_beats = entry_beats[queue_tail];

  always_comb begin
    if (rst_n) begin
      words_bounded : assert (&word_bounded);
      if (stage_soft && !u_old.meta_s1.center) begin
        read_agree_bounded : assert (read_bounded && stage_position_q != '0);
      end
      words_in_progress : assert (&word_progress);
      words_waiting : assert (&word_waiting);
      queue_in_order : assert (&queue_order);
      if (!u_old.fault_q) begin
        if (u_old.queue_head_valid) begin
          if (last_open_q) begin
            head_follows :
            assert (u_old.queue_head.is_soft && head_position == last_position_q + 3'd1
                && u_old.queue_head.group_size == last_size_q && head_beats == last_beats_q);
          end else begin
            head_starts : assert (!u_old.queue_head.is_soft || head_position == '0);
          end
          tail_open :
          assert (group_open_q == queue_tail_open && (!queue_tail_open
              || (group_next_q == queue_tail_position + 3'd1
              && group_center_q.req.group_size == queue_tail_size
              && group_center_q.req.beats == queue_tail_beats)));
        end else begin
          last_open :
          assert (group_open_q == last_open_q && (!last_open_q
              || (group_next_q == last_position_q + 3'd1
              && group_center_q.req.group_size == last_size_q
              && group_center_q.req.beats == last_beats_q)));
        end
      end
      lower_llr_equal : assert (u_new.u_map.lower_llr_q == u_old.lower_llr_q);
      col_entry_llr_equal : assert (&col_entry_equal);
      if (new_col_valid && old_col_valid) begin
        col_llr_equal : assert (new_col.llr == old_col.llr);
      end
    end
  end

  // outputs of both copies
  always_comb begin
    if (rst_n) begin
      sense_ready_equal : assert (new_sense_ready == old_sense_ready);
      fault_equal : assert (new_fault == old_fault);
      cutting_equal : assert (new_cutting == old_cutting);
      req_valid_equal : assert (new_req_valid == old_req_valid);
      data_ready_equal : assert (new_data_ready == old_data_ready);
      col_valid_equal : assert (new_col_valid == old_col_valid);
      done_valid_equal : assert (new_done_valid == old_done_valid);

      if (new_req_valid && old_req_valid) begin
        req_fields_equal :
        assert (new_req.tag == old_req.tag
            && new_req.page_addr == old_req.page_addr
            && new_req.page_type == old_req.page_type
            && new_req.wl_group == old_req.wl_group
            && new_req.voffset == old_req.voffset
            && new_req.position[2:0] == old_req.position
            && new_req.group_size[2:0] == old_req.group_size
            && new_req.beats == old_req.beats);
        req_high_zero : assert (new_req.position[3] == 1'b0 && new_req.group_size[3] == 1'b0);
      end

      if (new_col_valid && old_col_valid) begin
        col_equal :
        assert (new_col.tag == old_col.tag && new_col.code == old_col.code
            && new_col.is_soft == old_col.is_soft && new_col.first == old_col.first
            && new_col.last == old_col.last && new_col.error == old_col.error
            && new_col.col == old_col.col && new_col.hard == old_col.hard);
      end

      if (new_done_valid && old_done_valid) begin
        done_fields_equal :
        assert (new_done.tag == old_done.tag
            && new_done.group_last == old_done.group_last
            && new_done.error == old_done.error
            && new_done.ones == old_done.ones);
        done_regions_equal : assert (new_done.regions[REGIONS_NARROW-1:0] == old_done.regions);
        done_regions_upper_zero : assert (new_done.regions[REGIONS-1:REGIONS_NARROW] == '0);
      end
    end
  end

endmodule
