module grl_seq_sense
  import grl_pkg::*;
  import grl_seq_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic       [      TAGS-1:0] ready_to_sense,
  input seq_entry_t [      TAGS-1:0] entry,
  input page_cfg_t  [PAGE_TYPES-1:0] page_cfg,

  // aborts still on their way into the table
  input logic             abort_valid_s1,
  input logic [TAG_W-1:0] abort_tag_s1,
  input logic             hif_seq_abort_valid,
  input logic [TAG_W-1:0] hif_seq_abort_tag,

  output logic [     TAGS-1:0] sense_pick,
  output logic [     TAGS-1:0] sense_cancel,
  output logic [     TAGS-1:0] sense_issue,
  output logic [VOFFSET_W-1:0] offset_value,

  output logic       seq_comb_sense_valid,
  output sense_req_t seq_comb_sense,
  input  logic       comb_seq_sense_ready
);

  logic [TAGS-1:0] grant;
  logic [TAG_W-1:0] grant_index;
  logic grant_valid;

  logic pick_valid_s1;
  logic [TAG_W-1:0] pick_tag_s1;
  logic sense_valid_s2;
  sense_req_t sense_s2;

  logic s2_load;
  logic s1_load;
  logic s1_drop;
  logic aborted;
  // the entry is read only for the fields of this port
  /* verilator lint_off UNUSEDSIGNAL */
  seq_entry_t picked;
  /* verilator lint_on UNUSEDSIGNAL */
  sense_req_t built;

  // stage 1: round-robin pick
  // A job aborted while its pick waits here is dropped, so no sense is
  // offered for it after the abort.
  assign aborted = picked.aborted || (abort_valid_s1 && (abort_tag_s1 == pick_tag_s1))
                   || (hif_seq_abort_valid && (hif_seq_abort_tag == pick_tag_s1));
  assign s1_drop = pick_valid_s1 && aborted;
  assign s2_load = pick_valid_s1 && !aborted && (!sense_valid_s2 || comb_seq_sense_ready);
  assign s1_load = !pick_valid_s1 || s2_load || s1_drop;
  assign sense_pick = grant & {TAGS{s1_load}};
  assign sense_cancel = s1_drop ? (TAGS'(1) << pick_tag_s1) : '0;

  grl_seq_rr #(
    .WIDTH(TAGS)
  ) u_rr (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (ready_to_sense),
    .advance    (s1_load),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1 <= 1'b0;
    end else if (s1_load) begin
      pick_valid_s1 <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load && grant_valid) begin
      pick_tag_s1 <= grant_index;
    end
  end

  // stage 2: build the request from the job table
  assign picked = entry[pick_tag_s1];
  assign offset_value = page_cfg[picked.page_type].offsets[picked.step];
  assign sense_issue = s2_load ? (TAGS'(1) << pick_tag_s1) : '0;

  always_comb begin
    built = '0;
    built.req.tag = pick_tag_s1;
    built.req.page_addr = picked.page_addr;
    built.req.page_type = picked.page_type;
    built.req.wl_group = picked.wl_group;
    built.req.voffset = offset_value;
    built.req.position = '0;
    built.req.group_size = SENSE_POS_W'(1);
    built.req.beats = (picked.geom.z512 ? {1'b0, picked.geom.n_cols, 1'b0}
                                        : {2'b00, picked.geom.n_cols})
                      - PAGE_BEAT_W'(picked.geom.shorten);
    built.code = picked.code;
    built.geom = picked.geom;
    built.is_soft = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_valid_s2 <= 1'b0;
    end else if (s2_load) begin
      sense_valid_s2 <= 1'b1;
    end else if (comb_seq_sense_ready) begin
      sense_valid_s2 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      sense_s2 <= built;
    end
  end

  assign seq_comb_sense_valid = sense_valid_s2;
  assign seq_comb_sense = sense_s2;

endmodule
