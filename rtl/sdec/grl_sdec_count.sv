module grl_sdec_count
  import grl_pkg::*;
#(
    parameter  int unsigned TAG_BITS = 1,
    localparam int unsigned BITS     = Z_MAX,
    localparam int unsigned COUNT_W  = $clog2(BITS + 1),
    localparam int unsigned LEAF     = 16,
    localparam int unsigned LEAVES   = BITS / LEAF,
    localparam int unsigned LEAF_W   = $clog2(LEAF + 1),
    localparam int unsigned GROUP    = 8,
    localparam int unsigned GROUPS   = (LEAVES + GROUP - 1) / GROUP,
    localparam int unsigned GROUP_W  = $clog2(LEAF * GROUP + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic [    BITS-1:0] in_bits,
    input  logic [TAG_BITS-1:0] in_tag,
    output logic                out_valid,
    output logic [ COUNT_W-1:0] out_count,
    output logic [TAG_BITS-1:0] out_tag
);

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic [TAG_BITS-1:0] tag_s1;
  logic [TAG_BITS-1:0] tag_s2;
  logic [TAG_BITS-1:0] tag_s3;
  logic [LEAVES-1:0][LEAF_W-1:0] leaf_count;
  logic [LEAVES-1:0][LEAF_W-1:0] leaf_count_s1;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_s2;
  logic [COUNT_W-1:0] total;
  logic [COUNT_W-1:0] total_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      tag_s1   <= '0;
      tag_s2   <= '0;
      tag_s3   <= '0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      tag_s1   <= in_valid ? in_tag : '0;
      tag_s2   <= tag_s1;
      tag_s3   <= tag_s2;
    end
  end

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      leaf_count[leaf] = '0;
      for (int bit_index = 0; bit_index < LEAF; bit_index++) begin
        leaf_count[leaf] = leaf_count[leaf] + LEAF_W'(in_bits[leaf*LEAF+bit_index]);
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_count[group] = '0;
      // the last group is partly empty when the lanes are not a whole number of groups
      for (int leaf = 0; leaf < GROUP; leaf++) begin
        if (group * GROUP + leaf < LEAVES) begin
          group_count[group] = group_count[group] + GROUP_W'(leaf_count_s1[group*GROUP+leaf]);
        end
      end
    end
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total = total + COUNT_W'(group_count_s2[group]);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      leaf_count_s1 <= leaf_count;
    end
    if (valid_s1) begin
      group_count_s2 <= group_count;
    end
    if (valid_s2) begin
      total_s3 <= total;
    end
  end

  assign out_valid = valid_s3;
  assign out_count = total_s3;
  assign out_tag   = tag_s3;

endmodule
