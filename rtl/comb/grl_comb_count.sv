module grl_comb_count
  import grl_pkg::*;
  import grl_comb_pkg::*;
#(
    parameter bit WIDEST = 1'b0,
    localparam int unsigned INDEXES = WIDEST ? REGIONS : REGIONS_NARROW
) (
    input logic clk,
    input logic rst_n,

    // the counts take only the fields of the done event
    // verilator lint_off UNUSEDSIGNAL
    input beat_meta_t meta_s1,
    // verilator lint_on UNUSEDSIGNAL
    input logic valid_s1,
    input logic [NAND_BEAT_W-1:0] data_s1,
    input logic [INDEXES-1:0][NAND_BEAT_W-1:0] region_mask_s1,

    output logic        count_busy,
    output logic        comb_seq_done_valid,
    output sense_done_t comb_seq_done
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = NAND_BEAT_W / GROUP_W;
  // the beat's adder tree takes 16 group counts, a narrower beat pads the rest with zeros
  localparam int unsigned SUM_GROUPS = 16;
  localparam int unsigned GROUP_ONES_W = $clog2(GROUP_W + 1);
  localparam int unsigned BEAT_ONES_W = $clog2(NAND_BEAT_W + 1);
  localparam int unsigned ONES_W = $bits(comb_seq_done.ones);
  localparam int unsigned AGREE_NARROW_MAX = 2 ** AGREE_NARROW_W;
  localparam int unsigned AGREE_WIDEST_MAX = 2 ** AGREE_WIDEST_W;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic last;
    logic group_last;
    logic widest;
    logic error;
  } done_meta_t;

  function automatic logic [GROUP_ONES_W-1:0] popcount_group(input logic [GROUP_W-1:0] bits);
    logic [7:0][1:0] level1;
    logic [3:0][2:0] level2;
    logic [1:0][3:0] level3;
    for (int unsigned i = 0; i < 8; i++) begin
      level1[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  function automatic logic [BEAT_ONES_W-1:0] sum_groups(
      input logic [SUM_GROUPS-1:0][GROUP_ONES_W-1:0] counts);
    logic [7:0][  GROUP_ONES_W:0] level1;
    logic [3:0][GROUP_ONES_W+1:0] level2;
    logic [1:0][GROUP_ONES_W+2:0] level3;
    for (int unsigned i = 0; i < 8; i++) begin
      level1[i] = {1'b0, counts[2*i]} + {1'b0, counts[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      level2[i] = {1'b0, level1[2*i]} + {1'b0, level1[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      level3[i] = {1'b0, level2[2*i]} + {1'b0, level2[2*i+1]};
    end
    return {1'b0, level3[0]} + {1'b0, level3[1]};
  endfunction

  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  done_meta_t done_meta_s2;
  done_meta_t done_meta_s3;
  done_meta_t done_meta_s4;
  // verilator lint_off UNUSEDSIGNAL
  // the group width is read by the enterprise build only
  done_meta_t done_meta_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic [GROUPS-1:0][GROUP_ONES_W-1:0] group_ones_s2;
  logic [BEAT_ONES_W-1:0] beat_ones_s3;
  logic [BEAT_ONES_W-1:0] beat_ones_s4;
  logic [BEAT_ONES_W-1:0] beat_ones_s5;
  logic [INDEXES-1:0][BEAT_ONES_W-1:0] region_count_s5;
  logic [ONES_W-1:0] ones_q;
  logic [ONES_W-1:0] ones_total;
  logic [INDEXES-1:0][REGION_COUNT_W-1:0] regions_q;
  logic [INDEXES-1:0][REGION_COUNT_W-1:0] regions_total;
  logic [REGIONS-1:0][REGION_COUNT_W-1:0] regions_report;
  logic done_valid_q;
  sense_done_t done_q;

  // ones and region counts, four stages after the beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      done_meta_s2.tag <= meta_s1.tag;
      done_meta_s2.last <= meta_s1.last;
      done_meta_s2.group_last <= meta_s1.group_last;
      done_meta_s2.widest <= meta_s1.widest;
      done_meta_s2.error <= meta_s1.fault || meta_s1.sense_fault || meta_s1.group_fault;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_ones_s2[group] <= popcount_group(data_s1[group*GROUP_W+:GROUP_W]);
      end
    end
    if (valid_s2) begin
      done_meta_s3 <= done_meta_s2;
      beat_ones_s3 <= sum_groups((SUM_GROUPS * GROUP_ONES_W)'(group_ones_s2));
    end
    if (valid_s3) begin
      done_meta_s4 <= done_meta_s3;
      beat_ones_s4 <= beat_ones_s3;
    end
    if (valid_s4) begin
      done_meta_s5 <= done_meta_s4;
      beat_ones_s5 <= beat_ones_s4;
    end
  end

  for (genvar region_index = 0; region_index < INDEXES; region_index++) begin : g_region_count
    grl_popcount #(
        .BITS   (NAND_BEAT_W),
        .COUNT_W(BEAT_ONES_W)
    ) u_region_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_s1),
        .in_bits  (region_mask_s1[region_index]),
        // verilator lint_off PINCONNECTEMPTY
        // the counts run in step with valid_s5
        .out_valid(),
        // verilator lint_on PINCONNECTEMPTY
        .out_count(region_count_s5[region_index])
    );
  end

  // sense totals
  assign ones_total = ones_q + ONES_W'(beat_ones_s5);

  always_comb begin
    for (int unsigned region = 0; region < INDEXES; region++) begin
      regions_total[region] = regions_q[region] + REGION_COUNT_W'(region_count_s5[region]);
    end
  end

  // reported region order
  // the mapper counts a 3- or 7-sense group at 8h + a like a 15-sense group, so its counts move
  // down to 4h + a here, and the upper eight report zero
  if (WIDEST) begin : g_report_widest
    always_comb begin
      regions_report = '0;
      if (done_meta_s5.widest) begin
        regions_report = regions_total;
      end else begin
        for (int unsigned center = 0; center < 2; center++) begin
          for (int unsigned agree = 0; agree < AGREE_NARROW_MAX; agree++) begin
            regions_report[center*AGREE_NARROW_MAX+agree] =
                regions_total[center*AGREE_WIDEST_MAX+agree];
          end
        end
      end
    end
  end else begin : g_report_narrow
    assign regions_report = (REGIONS * REGION_COUNT_W)'(regions_total);
  end

  // done event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ones_q <= '0;
      regions_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= valid_s5 && done_meta_s5.last;
      if (valid_s5) begin
        ones_q <= done_meta_s5.last ? '0 : ones_total;
        regions_q <= done_meta_s5.last ? '0 : regions_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 && done_meta_s5.last) begin
      done_q.tag <= done_meta_s5.tag;
      done_q.group_last <= done_meta_s5.group_last;
      done_q.error <= done_meta_s5.error;
      done_q.ones <= ones_total;
      done_q.regions <= regions_report;
    end
  end

  assign count_busy = valid_s2 || valid_s3 || valid_s4 || valid_s5 || done_valid_q;
  assign comb_seq_done_valid = done_valid_q;
  assign comb_seq_done = done_q;

endmodule
