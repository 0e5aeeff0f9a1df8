module grl_seq_cpl
  import grl_pkg::*;
  import grl_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [TAGS-1:0] ready_to_complete,
    input seq_entry_t [TAGS-1:0] entry,

    // aborts still on their way into the table
    input logic             abort_valid_s1,
    input logic [TAG_W-1:0] abort_tag_s1,
    input logic             hif_seq_abort_valid,
    input logic [TAG_W-1:0] hif_seq_abort_tag,

    output logic [TAGS-1:0] cpl_issue,
    output logic [TAGS-1:0] cpl_accept,
    output logic [TAGS-1:0] cpl_waiting,

    output logic     seq_hif_cpl_valid,
    output cpl_req_t seq_hif_cpl,
    input  logic     hif_seq_cpl_ready
);

  logic [TAGS-1:0] grant;
  logic [TAG_W-1:0] grant_index;
  logic grant_valid;

  logic pick_valid_s1;
  logic [TAG_W-1:0] pick_tag_s1;
  logic cpl_valid_s2;
  cpl_req_t cpl_s2;

  logic load_s2;
  logic load_s1;
  // the entry is read only for the fields of this port
  // verilator lint_off UNUSEDSIGNAL
  seq_entry_t picked;
  // verilator lint_on UNUSEDSIGNAL
  logic aborted;
  cpl_req_t built;

  // round-robin pick in stage 1
  assign load_s2   = pick_valid_s1 && (!cpl_valid_s2 || hif_seq_cpl_ready);
  assign load_s1   = !pick_valid_s1 || load_s2;
  assign cpl_issue = grant & {TAGS{load_s1}};

  grl_seq_rr #(
      .WIDTH(TAGS)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready_to_complete),
      .advance    (load_s1),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1 <= 1'b0;
    end else if (load_s1) begin
      pick_valid_s1 <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1 && grant_valid) begin
      pick_tag_s1 <= grant_index;
    end
  end

  // completion entry in stage 2
  // an abort that arrives before the entry is offered still wins, so both
  // the registered abort and the one on the port this cycle are looked at
  assign picked = entry[pick_tag_s1];
  assign aborted = picked.aborted || (abort_valid_s1 && (abort_tag_s1 == pick_tag_s1))
                   || (hif_seq_abort_valid && (hif_seq_abort_tag == pick_tag_s1));

  always_comb begin
    built = '0;
    built.tag = pick_tag_s1;
    if (aborted) begin
      built.status = ST_ABORTED;
    end else if (picked.nand_error) begin
      built.status = ST_NAND_ERROR;
    end else if (picked.write_error) begin
      built.status = ST_HOST_WRITE_ERR;
    end else if (picked.written && picked.passed) begin
      built.status = ST_OK;
    end else if (picked.check_failed) begin
      built.status = ST_CHECK_MISMATCH;
    end else begin
      built.status = ST_UNCORRECTABLE;
    end
    built.step = picked.last_step;
    built.iterations = picked.iterations;
    built.senses = CPL_SENSES_W'(picked.used);
    built.corrected = (built.status == ST_OK) ? picked.corrected : '0;
    built.initial_weight = CPL_WEIGHT_W'(picked.first_weight);
    built.final_weight = CPL_WEIGHT_W'(picked.final_weight);
    built.best_offset = picked.best_offset;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_s2 <= 1'b0;
    end else if (load_s2) begin
      cpl_valid_s2 <= 1'b1;
    end else if (hif_seq_cpl_ready) begin
      cpl_valid_s2 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      cpl_s2 <= built;
    end
  end

  assign seq_hif_cpl_valid = cpl_valid_s2;
  assign seq_hif_cpl = cpl_s2;
  assign cpl_accept = (cpl_valid_s2 && hif_seq_cpl_ready) ? (TAGS'(1) << cpl_s2.tag) : '0;

  // a pick waiting here is not yet offered, so an abort still wins over it
  assign cpl_waiting = pick_valid_s1 ? (TAGS'(1) << pick_tag_s1) : '0;

endmodule
