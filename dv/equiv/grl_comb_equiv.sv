module grl_comb_equiv
  import grl_pkg::*;
(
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

  // this release, client parameters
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
      .WIDEST(1'b0)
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
  // a whole soft group fits in the cycles checked; the region buffer needs two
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
        col_equal : assert (new_col == old_col);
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
