module grl_seq_rr_sva #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  WIDTH-1:0] request,
    input logic               advance,
    input logic [  WIDTH-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid == (request != '0) && grant_valid == (grant != '0));

  grant_index_names_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // a held request is passed over by at most WIDTH - 1 grants, also proved by make formal
  for (genvar i = 0; i < WIDTH; i++) begin : g_requester
    logic [INDEX_W:0] passed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!request[i] || (advance && grant[i])) begin
        passed_q <= '0;
      end else if (advance && grant_valid) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_q) < WIDTH);
  end

endmodule
