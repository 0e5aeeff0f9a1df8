module grl_ct_flip_sva
  import grl_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TAGS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  reg_valid,
    input logic                  reg_write,
    input logic [APB_ADDR_W-1:0] reg_addr,
    input logic [APB_DATA_W-1:0] reg_wdata,
    input logic                  reg_ready,
    input logic                  reg_error,
    input logic [SQ_INDEX_W-1:0] sq_head,
    input logic [SQ_INDEX_W-1:0] sq_tail,
    input logic                  active_bank,
    input logic                  job_start_valid,
    input logic                  job_start_bank,
    input logic                  job_end_valid,
    input logic                  job_end_bank,
    input logic                  inval_valid,
    input logic                  inval_bank
);

  logic access_q;
  logic [CT_BANKS-1:0][COUNT_W:0] jobs_q;
  logic flip_request;
  logic flip_taken;
  logic pending_q;
  logic [SQ_INDEX_W-1:0] point_q;
  logic bank_q;
  logic pending;
  logic [SQ_INDEX_W-1:0] point;
  logic pending_at_request_q;
  logic flip_due;
  logic [CT_BANKS-1:0] bank_used_q;

  // flip requests seen at the port
  // a flip is pending from its response and takes effect at the recorded tail, or in the cycle
  // after the ring is seen empty
  assign flip_request = reg_valid && reg_write && reg_addr[CT_REG_SEL_LSB+:CT_REG_SEL_W] == CT_REG_CTRL
      && reg_wdata[CT_FLIP_BIT];
  assign flip_taken = flip_request && reg_ready && !reg_error;
  assign pending = pending_q || flip_taken;
  assign point = pending_q ? point_q : sq_tail;
  assign flip_due = pending && sq_head == point;

  // the records below reset like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      jobs_q <= '0;
      pending_q <= 1'b0;
      point_q <= '0;
      bank_q <= 1'b0;
      pending_at_request_q <= 1'b0;
      bank_used_q <= '0;
    end else begin
      access_q <= reg_valid && !reg_ready;
      for (int unsigned bank = 0; bank < CT_BANKS; bank++) begin
        jobs_q[bank] <= jobs_q[bank] + (COUNT_W + 1)'(job_start_valid && job_start_bank == 1'(bank))
            - (COUNT_W + 1)'(job_end_valid && job_end_bank == 1'(bank));
        bank_used_q[bank] <= jobs_q[bank] != '0 || (job_start_valid && job_start_bank == 1'(bank))
            || active_bank == 1'(bank) || pending;
      end
      if (flip_due) begin
        pending_q <= 1'b0;
        bank_q <= !bank_q;
      end else if (flip_taken) begin
        pending_q <= 1'b1;
        point_q   <= sq_tail;
      end else if (pending_q && sq_head == sq_tail) begin
        point_q <= sq_head;
      end
      if (!access_q) begin
        pending_at_request_q <= pending_q;
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  flip_at_point :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank == (bank_q ^ flip_due));

  // the ring empties away from the point only when a ring size write clears both indices
  ring_emptied_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q && sq_head == sq_tail && sq_head != point_q |-> sq_head == '0);

  second_flip_refused :
  assert property (@(posedge clk) disable iff (!rst_n) flip_taken |-> !pending_at_request_q);

  used_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n) inval_valid |-> !bank_used_q[inval_bank]);

endmodule
