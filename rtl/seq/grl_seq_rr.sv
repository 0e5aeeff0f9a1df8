module grl_seq_rr #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    input  logic               advance,
    output logic [  WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid
);

  logic [WIDTH-1:0] last_grant_q;
  logic [WIDTH-1:0] above;
  logic [WIDTH-1:0] masked;

  // ones at and above the lowest set bit, log depth
  function automatic logic [WIDTH-1:0] prefix_or(input logic [WIDTH-1:0] value);
    logic [WIDTH-1:0] acc;
    acc = value;
    for (int unsigned span = 1; span < WIDTH; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  function automatic logic [WIDTH-1:0] lowest_one(input logic [WIDTH-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  // the search starts just above the last grant
  assign above = prefix_or(last_grant_q) << 1;
  assign masked = request & above;
  assign grant = (masked != '0) ? lowest_one(masked) : lowest_one(request);
  assign grant_valid = (request != '0);

  // one OR tree per index bit
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      logic [WIDTH-1:0] members;
      for (int unsigned i = 0; i < WIDTH; i++) begin
        members[i] = ((i >> bit_index) & 1) != 0;
      end
      grant_index[bit_index] = |(grant & members);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= '0;
    end else if (advance && grant_valid) begin
      last_grant_q <= grant;
    end
  end

endmodule
