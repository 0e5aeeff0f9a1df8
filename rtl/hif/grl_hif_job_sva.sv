module grl_hif_job_sva
  import grl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [ TAGS-1:0] tag_busy,
    input logic             admit_pass,
    input logic [TAG_W-1:0] admit_tag,
    input logic             entry_commit,
    input logic             entry_from_seq,
    input logic [TAG_W-1:0] entry_tag,
    input logic             release_valid,
    input logic [TAG_W-1:0] release_tag,
    input logic             seq_cpl_valid,
    input logic [TAG_W-1:0] seq_cpl_tag,
    input logic             enc_cpl_valid,
    input logic [TAG_W-1:0] enc_cpl_tag,
    input logic             abort_valid,
    input logic [TAG_W-1:0] abort_tag,
    input logic             abort_ignored,
    input logic             seq_abort_valid,
    input logic [TAG_W-1:0] seq_abort_tag
);

  // entries written and completions offered per tag since its admission
  logic [TAGS-1:0][1:0] entries_q;
  logic [TAGS-1:0] offered_q;
  logic late_abort;
  logic late_abort_q;
  logic [TAG_W-1:0] late_abort_tag_q;

  assign late_abort = abort_valid && (!tag_busy[abort_tag] || offered_q[abort_tag]
      || (seq_cpl_valid && seq_cpl_tag == abort_tag) || (enc_cpl_valid && enc_cpl_tag == abort_tag));

  // the records below reset like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
      offered_q <= '0;
      late_abort_q <= 1'b0;
      late_abort_tag_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (admit_pass && admit_tag == TAG_W'(tag)) begin
          entries_q[tag] <= '0;
          offered_q[tag] <= 1'b0;
        end else begin
          if (entry_commit && entry_from_seq && entry_tag == TAG_W'(tag) && entries_q[tag] != 2'd3) begin
            entries_q[tag] <= entries_q[tag] + 1'b1;
          end
          if ((seq_cpl_valid && seq_cpl_tag == TAG_W'(tag))
              || (enc_cpl_valid && enc_cpl_tag == TAG_W'(tag))) begin
            offered_q[tag] <= 1'b1;
          end
        end
      end
      late_abort_q <= late_abort;
      late_abort_tag_q <= abort_tag;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  entry_for_held_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_commit && entry_from_seq |-> tag_busy[entry_tag] && entries_q[entry_tag] == 2'd0);

  release_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> entries_q[release_tag] == 2'd1);

  free_abort_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_valid && !tag_busy[abort_tag] |-> abort_ignored);

  late_abort_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_abort_q |-> !(seq_abort_valid && seq_abort_tag == late_abort_tag_q));

endmodule
