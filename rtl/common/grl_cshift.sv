module grl_cshift
  import grl_pkg::*;
#(
    parameter int unsigned LANE_W = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_z512,
    input  logic [SHIFT_W-1:0]             in_amount,
    input  logic [  Z_MAX-1:0][LANE_W-1:0] in_data,
    output logic                           out_valid,
    output logic [  Z_MAX-1:0][LANE_W-1:0] out_data
);

  localparam int unsigned LOW_LEVELS = 4;

  logic [Z_MAX-1:0][LANE_W-1:0] low_rotated;
  logic [Z_MAX-1:0][LANE_W-1:0] low_data_s1;
  logic [SHIFT_W-1:0] amount_s1;
  logic z512_s1;
  logic valid_s1;
  logic [Z_MAX-1:0][LANE_W-1:0] high_rotated;
  logic [Z_MAX-1:0][LANE_W-1:0] data_s2;
  logic valid_s2;

  function automatic logic [Z_MAX-1:0][LANE_W-1:0] rotate_level(
      input logic [Z_MAX-1:0][LANE_W-1:0] data, input logic z512, input int unsigned step);
    logic [Z_MAX-1:0][LANE_W-1:0] result;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (z512) begin
        result[lane] = data[(lane+step)%Z_MAX];
      end else begin
        result[lane] = data[(lane/Z_HALF)*Z_HALF+((lane%Z_HALF)+step)%Z_HALF];
      end
    end
    return result;
  endfunction

  // first stage rotates by amount[3:0] within each ring
  always_comb begin
    low_rotated = in_data;
    for (int unsigned level = 0; level < LOW_LEVELS; level++) begin
      if (in_amount[level]) begin
        low_rotated = rotate_level(low_rotated, in_z512, 1 << level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_data_s1 <= low_rotated;
      amount_s1 <= in_amount;
      z512_s1 <= in_z512;
    end
  end

  // second stage rotates by amount[8:4], and bit 8 only at z = 512
  always_comb begin
    high_rotated = low_data_s1;
    for (int unsigned level = LOW_LEVELS; level < SHIFT_W; level++) begin
      if (amount_s1[level] && (z512_s1 || level < SHIFT_W - 1)) begin
        high_rotated = rotate_level(high_rotated, z512_s1, 1 << level);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      data_s2 <= high_rotated;
    end
  end

  assign out_valid = valid_s2;
  assign out_data  = data_s2;

endmodule
