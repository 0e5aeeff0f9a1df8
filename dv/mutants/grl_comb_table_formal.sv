module grl_comb_table_formal
  import grl_pkg::*;
#(
    parameter bit WIDEST = 1'b0
) (
    input logic clk,

    input logic       seq_comb_sense_valid,
    input sense_req_t seq_comb_sense,

    input llr_table_t        [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    input llr_table_widest_t [PAGE_TYPES-1:0][     WL_GROUPS-1:0]                hif_comb_llr_widest,

    input logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    input logic                      hif_comb_fault_clear,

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
  logic        comb_seq_fault;
  logic        comb_seq_cutting;
  logic        nand_req_valid;
  nand_req_t   nand_req;
  logic        nand_data_ready;
  logic        comb_disp_col_valid;
  comb_col_t   comb_disp_col;

  grl_comb #(
      .WIDEST(WIDEST)
  ) u_comb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .comb_seq_done_valid (comb_seq_done_valid),
      .comb_seq_done       (comb_seq_done),
      .hif_comb_llr        (hif_comb_llr),
      .hif_comb_llr_widest (hif_comb_llr_widest),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .comb_seq_fault      (comb_seq_fault),
      .comb_seq_cutting    (comb_seq_cutting),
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

  // fault as the sequencer and the registers see it, one cycle late
  logic fault_seen_q;
  logic clear_allowed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_seen_q <= 1'b0;
      clear_allowed_q <= 1'b0;
    end else begin
      fault_seen_q <= comb_seq_fault;
      clear_allowed_q <= fault_seen_q && !comb_seq_cutting;
    end
  end

  // limit register, never zero because a write of zero is refused
  always_comb begin
    if (rst_n) begin
      assume (hif_comb_timeout != '0);
    end
  end

  // fault clear
  // refused while the stream is not seen in fault or a caught job remains, and every sense the
  // combiner still cuts belongs to a caught job
  always_comb begin
    if (rst_n && hif_comb_fault_clear) begin
      assume (clear_allowed_q);
    end
  end

  // sense order, as the sequencer's bound checker asserts it
  // nothing is taken while the fault is seen, because the request stage drops its sense then
  logic sense_take;
  logic open_q;
  logic [TAG_W-1:0] open_tag_q;
  logic [SENSE_POS_W-1:0] open_next_q;

  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
      open_next_q <= '0;
    end else if (fault_seen_q) begin
      open_q <= 1'b0;
    end else if (sense_take) begin
      open_q <= (seq_comb_sense.req.position + 1'b1) != seq_comb_sense.req.group_size;
      open_tag_q <= seq_comb_sense.req.tag;
      open_next_q <= seq_comb_sense.req.position + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && sense_take) begin
      assume (!fault_seen_q);
      if (seq_comb_sense.is_soft) begin
        assume (seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_NARROW)
            || seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_WIDE)
            || (WIDEST && seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_WIDEST)));
      end else begin
        assume (seq_comb_sense.req.group_size == SENSE_POS_W'(1));
      end
      assume (seq_comb_sense.req.position < seq_comb_sense.req.group_size);
      if (open_q) begin
        assume (seq_comb_sense.req.tag == open_tag_q);
        assume (seq_comb_sense.req.position == open_next_q);
      end else begin
        assume (seq_comb_sense.req.position == '0);
      end
    end
  end

endmodule
