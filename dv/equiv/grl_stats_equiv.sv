module grl_stats_equiv
  import grl_pkg::*;
(
    input logic clk,

    input logic                  hif_stats_reg_valid,
    input logic                  hif_stats_reg_write,
    input logic [APB_ADDR_W-1:0] hif_stats_reg_addr,
    input logic [APB_DATA_W-1:0] hif_stats_reg_wdata,

    input logic seq_stats_cpl_valid,
    input cpl_req_t seq_stats_cpl,
    input logic disp_stats_decode_valid,
    input decode_res_t disp_stats_decode,
    input logic disp_stats_check_valid,
    input check_res_t disp_stats_check,
    input logic seq_stats_sense_valid,
    input old_pkg::sense_req_t seq_stats_sense,
    input logic comb_stats_done_valid,
    input old_pkg::sense_done_t comb_stats_done,
    // the client's combiner reports zeros here, and the statistics unit must not read them
    input logic [REGIONS-REGIONS_NARROW-1:0][REGION_COUNT_W-1:0] done_regions_upper
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // request and done record widening
  // the client's sequencer leaves the high bits of position and group size at zero
  sense_req_t  new_sense;
  sense_done_t new_done;

  always_comb begin
    new_sense.req.tag = seq_stats_sense.req.tag;
    new_sense.req.page_addr = seq_stats_sense.req.page_addr;
    new_sense.req.page_type = seq_stats_sense.req.page_type;
    new_sense.req.wl_group = seq_stats_sense.req.wl_group;
    new_sense.req.voffset = seq_stats_sense.req.voffset;
    new_sense.req.position = SENSE_POS_W'(seq_stats_sense.req.position);
    new_sense.req.group_size = SENSE_POS_W'(seq_stats_sense.req.group_size);
    new_sense.req.beats = seq_stats_sense.req.beats;
    new_sense.code = seq_stats_sense.code;
    new_sense.geom = seq_stats_sense.geom;
    new_sense.is_soft = seq_stats_sense.is_soft;

    new_done.tag = comb_stats_done.tag;
    new_done.group_last = comb_stats_done.group_last;
    new_done.error = comb_stats_done.error;
    new_done.ones = comb_stats_done.ones;
    new_done.regions = {done_regions_upper, comb_stats_done.regions};
  end

  // release 1.0
  logic old_ready;
  logic [APB_DATA_W-1:0] old_rdata;
  logic old_error;

  old_stats #(
      .STREAMS(1)
  ) u_old (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hif_stats_reg_valid    (hif_stats_reg_valid),
      .hif_stats_reg_write    (hif_stats_reg_write),
      .hif_stats_reg_addr     (hif_stats_reg_addr),
      .hif_stats_reg_wdata    (hif_stats_reg_wdata),
      .stats_hif_reg_ready    (old_ready),
      .stats_hif_reg_rdata    (old_rdata),
      .stats_hif_reg_error    (old_error),
      .seq_stats_cpl_valid    (seq_stats_cpl_valid),
      .seq_stats_cpl          (seq_stats_cpl),
      .disp_stats_decode_valid(disp_stats_decode_valid),
      .disp_stats_decode      (disp_stats_decode),
      .disp_stats_check_valid (disp_stats_check_valid),
      .disp_stats_check       (disp_stats_check),
      .seq_stats_sense_valid  (seq_stats_sense_valid),
      .seq_stats_sense        (seq_stats_sense),
      .comb_stats_done_valid  (comb_stats_done_valid),
      .comb_stats_done        (comb_stats_done)
  );

  // this release, client build
  logic new_ready;
  logic [APB_DATA_W-1:0] new_rdata;
  logic new_error;

  grl_stats #(
      .STREAMS(1)
  ) u_new (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hif_stats_reg_valid    (hif_stats_reg_valid),
      .hif_stats_reg_write    (hif_stats_reg_write),
      .hif_stats_reg_addr     (hif_stats_reg_addr),
      .hif_stats_reg_wdata    (hif_stats_reg_wdata),
      .stats_hif_reg_ready    (new_ready),
      .stats_hif_reg_rdata    (new_rdata),
      .stats_hif_reg_error    (new_error),
      .seq_stats_cpl_valid    (seq_stats_cpl_valid),
      .seq_stats_cpl          (seq_stats_cpl),
      .disp_stats_decode_valid(disp_stats_decode_valid),
      .disp_stats_decode      (disp_stats_decode),
      .disp_stats_check_valid (disp_stats_check_valid),
      .disp_stats_check       (disp_stats_check),
      .seq_stats_sense_valid  (seq_stats_sense_valid),
      .seq_stats_sense        (new_sense),
      .comb_stats_done_valid  (comb_stats_done_valid),
      .comb_stats_done        (new_done)
  );

  // a hard read is a group of one and a soft read of 3 or 7 senses
  always_comb begin
    if (rst_n && seq_stats_sense_valid) begin
      size_legal :
      assume (seq_stats_sense.is_soft ? (seq_stats_sense.req.group_size == 3'd3
          || seq_stats_sense.req.group_size == 3'd7) : (seq_stats_sense.req.group_size == 3'd1));
      position_legal : assume (seq_stats_sense.req.position < seq_stats_sense.req.group_size);
    end
  end

  // register responses of both copies
  always_comb begin
    if (rst_n) begin
      ready_equal : assert (new_ready == old_ready);
      if (new_ready && old_ready) begin
        error_equal : assert (new_error == old_error);
        rdata_equal : assert (new_rdata == old_rdata);
      end
    end
  end

endmodule
