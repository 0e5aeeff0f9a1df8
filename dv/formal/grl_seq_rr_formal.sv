module grl_seq_rr_formal #(
    parameter  int unsigned WIDTH   = 3,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input logic             clk,
    input logic [WIDTH-1:0] request,
    input logic             advance
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic [  WIDTH-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  grl_seq_rr #(
      .WIDTH(WIDTH)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    if (rst_n) begin
      grant_one_hot : assert ((grant & (grant - 1'b1)) == '0);
      grant_requested : assert ((grant & ~request) == '0);
      grant_when_requested :
      assert (grant_valid == (request != '0) && grant_valid == (grant != '0));
      grant_index_names_grant : assert (!grant_valid || grant[grant_index]);
    end
  end

  // grants to others while a request is held; the request keeps its place until granted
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

    always_comb begin
      if (rst_n) begin
        wait_bounded : assert (32'(passed_q) < WIDTH);
      end
    end

    always_comb begin
      if (rst_n) begin
        longest_wait : cover (32'(passed_q) == WIDTH - 1 && advance && grant[i]);
      end
    end
  end

endmodule
