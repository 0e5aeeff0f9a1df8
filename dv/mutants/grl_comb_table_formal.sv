module grl_comb_table_formal
  import grl_pkg::*;
(
    input logic clk,

    input logic       seq_comb_sense_valid,
    input sense_req_t seq_comb_sense,

    input llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,

    input logic       nand_req_ready,
    input logic       nand_data_valid,
    input nand_data_t nand_data,
    input logic       disp_comb_col_ready
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic        comb_seq_sense_ready;
  logic        comb_seq_done_valid;
  sense_done_t comb_seq_done;
  logic        nand_req_valid;
  nand_req_t   nand_req;
  logic        nand_data_ready;
  logic        comb_disp_col_valid;
  comb_col_t   comb_disp_col;

  grl_comb u_comb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .comb_seq_done_valid (comb_seq_done_valid),
      .comb_seq_done       (comb_seq_done),
      .hif_comb_llr        (hif_comb_llr),
      .nand_req_valid      (nand_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (nand_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (nand_data_ready),
      .nand_data           (nand_data),
      .comb_disp_col_valid (comb_disp_col_valid),
      .comb_disp_col       (comb_disp_col),
      .disp_comb_col_ready (disp_comb_col_ready)
  );

  // the sequencer issues every soft group from its center sense
  logic sense_take;
  logic center_taken_q;

  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      center_taken_q <= 1'b0;
    end else if (sense_take && seq_comb_sense.is_soft && (seq_comb_sense.req.position == '0)) begin
      center_taken_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && sense_take && seq_comb_sense.is_soft) begin
      assume (seq_comb_sense.req.position == '0 || center_taken_q);
    end
  end

endmodule
