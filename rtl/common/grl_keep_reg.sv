// copies of one register must stay apart, so each lives in its own kept instance
(* keep_hierarchy *)
module grl_keep_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= '0;
    end else if (enable) begin
      q <= d;
    end
  end

endmodule
