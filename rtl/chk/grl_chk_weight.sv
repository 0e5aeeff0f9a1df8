module grl_chk_weight
  import grl_pkg::*;
#(
    localparam int unsigned SYN_W = M_MAX * Z_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic         [TAG_W-1:0] in_tag,
    input  logic                     in_crc_ok,
    input  logic         [SYN_W-1:0] in_syndrome,
    output logic                     verdict_valid,
    output chk_verdict_t             verdict
);

  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = SYN_W / GROUP_W;
  localparam int unsigned GROUP_ONES_W = $clog2(GROUP_W + 1);
  localparam int unsigned BLOCK_GROUPS = 8;
  localparam int unsigned BLOCKS = GROUPS / BLOCK_GROUPS;
  localparam int unsigned BLOCK_ONES_W = $clog2(BLOCK_GROUPS * GROUP_W + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic crc_ok;
  } meta_t;

  // balanced adder tree over a power-of-two number of terms
  function automatic logic [GROUP_ONES_W-1:0] popcount_group(input logic [GROUP_W-1:0] bits);
    logic [GROUP_W-1:0][GROUP_ONES_W-1:0] sums;
    for (int unsigned i = 0; i < GROUP_W; i++) begin
      sums[i] = GROUP_ONES_W'(bits[i]);
    end
    for (int unsigned width = GROUP_W / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        sums[i] = sums[2*i] + sums[2*i+1];
      end
    end
    return sums[0];
  endfunction

  function automatic logic [BLOCK_ONES_W-1:0] sum_block(
      input logic [BLOCK_GROUPS-1:0][GROUP_ONES_W-1:0] counts);
    logic [BLOCK_GROUPS-1:0][BLOCK_ONES_W-1:0] sums;
    for (int unsigned i = 0; i < BLOCK_GROUPS; i++) begin
      sums[i] = BLOCK_ONES_W'(counts[i]);
    end
    for (int unsigned width = BLOCK_GROUPS / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        sums[i] = sums[2*i] + sums[2*i+1];
      end
    end
    return sums[0];
  endfunction

  function automatic logic [SYN_WEIGHT_W-1:0] sum_blocks(
      input logic [BLOCKS-1:0][BLOCK_ONES_W-1:0] counts);
    logic [BLOCKS-1:0][SYN_WEIGHT_W-1:0] sums;
    for (int unsigned i = 0; i < BLOCKS; i++) begin
      sums[i] = SYN_WEIGHT_W'(counts[i]);
    end
    for (int unsigned width = BLOCKS / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        sums[i] = sums[2*i] + sums[2*i+1];
      end
    end
    return sums[0];
  endfunction

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  meta_t meta_s1;
  meta_t meta_s2;
  meta_t meta_s3;
  logic [GROUPS-1:0][GROUP_ONES_W-1:0] group_ones_s1;
  logic [BLOCKS-1:0][BLOCK_ONES_W-1:0] block_ones_s2;
  logic [SYN_WEIGHT_W-1:0] weight_s3;
  logic verdict_valid_q;
  chk_verdict_t verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      verdict_valid_q <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      verdict_valid_q <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      meta_s1 <= '{tag: in_tag, crc_ok: in_crc_ok};
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_ones_s1[group] <= popcount_group(in_syndrome[group*GROUP_W+:GROUP_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      meta_s2 <= meta_s1;
      for (int unsigned block = 0; block < BLOCKS; block++) begin
        block_ones_s2[block] <= sum_block(group_ones_s1[block*BLOCK_GROUPS+:BLOCK_GROUPS]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      meta_s3   <= meta_s2;
      weight_s3 <= sum_blocks(block_ones_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      verdict_q.tag <= meta_s3.tag;
      verdict_q.crc_ok <= meta_s3.crc_ok;
      verdict_q.syn_zero <= (weight_s3 == '0);
      verdict_q.weight <= weight_s3;
    end
  end

  assign verdict_valid = verdict_valid_q;
  assign verdict = verdict_q;

endmodule
