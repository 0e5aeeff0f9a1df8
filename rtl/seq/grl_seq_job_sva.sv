module grl_seq_job_sva
  import grl_pkg::*;
#(
  parameter int unsigned STREAMS = 1,
  localparam int unsigned OUTSTANDING_W = 5
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      job_take,
  input logic        [  TAG_W-1:0] job_tag,
  input logic        [BUDGET_W-1:0] job_budget,
  input logic        [STREAMS-1:0] sense_take,
  input sense_req_t  [STREAMS-1:0] sense,
  input logic        [STREAMS-1:0] done_valid,
  input sense_done_t [STREAMS-1:0] done,
  input logic                      check_valid,
  input logic        [  TAG_W-1:0] check_tag,
  input logic                      outbuf_take,
  input outbuf_cmd_t               outbuf,
  input logic                      wr_done_valid,
  input logic        [  TAG_W-1:0] wr_done_tag,
  input logic                      cpl_valid,
  input logic                      cpl_take,
  input logic        [  TAG_W-1:0] cpl_tag
);

  // each job as its neighbours see it, from its acceptance
  logic [TAGS-1:0] in_flight_q;
  logic [TAGS-1:0][1:0] completions_q;
  logic [TAGS-1:0][BUDGET_W:0] senses_q;
  logic [TAGS-1:0][BUDGET_W-1:0] budget_q;
  logic [TAGS-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic [TAGS-1:0] buffer_held_q;
  logic [TAGS-1:0] write_held_q;

  // the records below reset like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      completions_q <= '0;
      senses_q <= '0;
      budget_q <= '0;
      outstanding_q <= '0;
      buffer_held_q <= '0;
      write_held_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (job_take && job_tag == TAG_W'(tag)) begin
          in_flight_q[tag] <= 1'b1;
          completions_q[tag] <= '0;
          senses_q[tag] <= '0;
          budget_q[tag] <= job_budget;
          outstanding_q[tag] <= '0;
          buffer_held_q[tag] <= 1'b0;
          write_held_q[tag] <= 1'b0;
        end else begin
          logic [OUTSTANDING_W-1:0] issued;
          logic [OUTSTANDING_W-1:0] returned;
          issued = '0;
          returned = '0;
          for (int unsigned stream = 0; stream < STREAMS; stream++) begin
            issued = issued + OUTSTANDING_W'(sense_take[stream] && sense[stream].req.tag == TAG_W'(tag));
            returned = returned + OUTSTANDING_W'(done_valid[stream] && done[stream].tag == TAG_W'(tag));
          end
          senses_q[tag] <= senses_q[tag] + (BUDGET_W + 1)'(issued);
          outstanding_q[tag] <= outstanding_q[tag] + issued - returned;
          if (cpl_take && cpl_tag == TAG_W'(tag)) begin
            in_flight_q[tag] <= 1'b0;
            if (completions_q[tag] != 2'd3) begin
              completions_q[tag] <= completions_q[tag] + 1'b1;
            end
          end
          if (check_valid && check_tag == TAG_W'(tag)) begin
            buffer_held_q[tag] <= 1'b1;
          end else if (outbuf_take && outbuf.tag == TAG_W'(tag)) begin
            buffer_held_q[tag] <= 1'b0;
          end
          if (outbuf_take && outbuf.tag == TAG_W'(tag) && outbuf.write) begin
            write_held_q[tag] <= 1'b1;
          end else if (wr_done_valid && wr_done_tag == TAG_W'(tag)) begin
            write_held_q[tag] <= 1'b0;
          end
        end
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  completion_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_take |-> in_flight_q[cpl_tag] && completions_q[cpl_tag] == '0);

  completion_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> outstanding_q[cpl_tag] == '0 && !buffer_held_q[cpl_tag] && !write_held_q[cpl_tag]);

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    senses_within_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_q[tag] |-> senses_q[tag] <= (BUDGET_W + 1)'(budget_q[tag]));
  end

endmodule
