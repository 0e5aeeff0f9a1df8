module grl_enc_sva
  import grl_pkg::*;
  import grl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       job_valid,
    input logic                       job_ready,
    input logic      [     TAG_W-1:0] job_tag,
    input logic                       col_valid,
    input logic                       col_ready,
    input enc_col_t                   col,
    input logic                       out_valid,
    input logic                       out_ready,
    input enc_out_t                   out,
    input logic      [  ENC_SETS-1:0] set_busy,
    input logic      [  ENC_SETS-1:0] set_filling,
    input logic      [  ENC_SETS-1:0] set_full,
    input logic                       reserve_ptr,
    input logic                       fill_ptr,
    input logic                       parity_ptr,
    input enc_code_t                  fill_code,
    input logic                       acc_valid,
    input logic                       acc_set,
    input logic                       parity_start,
    input logic                       parity_done,
    input logic                       parity_done_set,
    input logic      [ENC_COPIES-1:0] copy_in_use,
    input logic                       load_start,
    input logic                       load_busy,
    input logic                       load_victim
);

  localparam int unsigned ORDER_DEPTH = 4;

  logic job_accept;
  logic col_accept;
  logic out_accept;
  logic [ORDER_DEPTH-1:0][TAG_W-1:0] order_q;
  logic [1:0] order_push_q;
  logic [1:0] order_pop_q;
  logic [COL_W-1:0] info_cols;

  assign job_accept = job_valid && job_ready;
  assign col_accept = col_valid && col_ready;
  assign out_accept = out_valid && out_ready;
  assign info_cols  = fill_code.n_cols - COL_W'(fill_code.m_rows);

  // tags of accepted jobs, in order
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_push_q <= '0;
      order_pop_q  <= '0;
    end else begin
      if (job_accept) begin
        order_q[order_push_q] <= job_tag;
        order_push_q <= order_push_q + 1'b1;
      end
      if (out_accept && out.last) begin
        order_pop_q <= order_pop_q + 1'b1;
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // reservation
  busy_sets_never_exceed_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    2'(order_push_q - order_pop_q) <= 2'(ENC_SETS));

  filling_set_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (set_filling & ~set_busy) == '0);

  full_set_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (set_full & ~set_busy) == '0);

  set_freed_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) parity_done |-> set_busy[parity_done_set]);

  // columns: a job holding a set never waits, and its columns are information columns
  column_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_ready);

  column_into_filling_set :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept |-> set_filling[fill_ptr]);

  column_is_information :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept && !col.drop |->
    col.col < info_cols);

  job_ends_at_last_information_column :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept && col.last && !col.drop |->
    col.col == info_cols - 1'b1);

  accumulate_only_filling_or_draining_set :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |->
    set_busy[acc_set] && !set_full[acc_set]);

  // parity in job order
  parity_only_from_full_set :
  assert property (@(posedge clk) disable iff (!rst_n) parity_start |-> set_full[parity_ptr]);

  output_in_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
    order_push_q != order_pop_q && out.tag == order_q[order_pop_q]);

  drop_is_one_column :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.drop |->
    out.first && out.last);

  // code loads never replace a copy in use
  load_victim_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) load_start && !load_busy |->
    !copy_in_use[load_victim]);

  // cover points
  cover_enc_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

  cover_enc_input_gap :
  cover property (@(posedge clk) disable iff (!rst_n) |set_filling && !col_valid);

endmodule
