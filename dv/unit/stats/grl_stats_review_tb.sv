module grl_stats_review_tb;
  import grl_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %s", message);
  endfunction

  // enterprise and client units side by side
  logic [1:0] reg_valid = '0;
  logic reg_write = 1'b0;
  logic [APB_ADDR_W-1:0] reg_addr = '0;
  logic [APB_DATA_W-1:0] reg_wdata = '0;
  logic [1:0] reg_ready;
  logic [1:0][APB_DATA_W-1:0] reg_rdata;
  logic [1:0] reg_error;

  logic [1:0] ent_sense_valid = '0;
  sense_req_t [1:0] ent_sense;
  logic [1:0] ent_done_valid = '0;
  sense_done_t [1:0] ent_done;
  logic [0:0] cli_sense_valid = '0;
  sense_req_t [0:0] cli_sense;
  logic [0:0] cli_done_valid = '0;
  sense_done_t [0:0] cli_done;

  grl_stats #(
      .STREAMS(2)
  ) u_enterprise (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hif_stats_reg_valid    (reg_valid[1]),
      .hif_stats_reg_write    (reg_write),
      .hif_stats_reg_addr     (reg_addr),
      .hif_stats_reg_wdata    (reg_wdata),
      .stats_hif_reg_ready    (reg_ready[1]),
      .stats_hif_reg_rdata    (reg_rdata[1]),
      .stats_hif_reg_error    (reg_error[1]),
      .seq_stats_cpl_valid    (1'b0),
      .seq_stats_cpl          ('0),
      .disp_stats_decode_valid(1'b0),
      .disp_stats_decode      ('0),
      .disp_stats_check_valid (1'b0),
      .disp_stats_check       ('0),
      .seq_stats_sense_valid  (ent_sense_valid),
      .seq_stats_sense        (ent_sense),
      .comb_stats_done_valid  (ent_done_valid),
      .comb_stats_done        (ent_done)
  );

  grl_stats #(
      .STREAMS(1)
  ) u_client (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hif_stats_reg_valid    (reg_valid[0]),
      .hif_stats_reg_write    (reg_write),
      .hif_stats_reg_addr     (reg_addr),
      .hif_stats_reg_wdata    (reg_wdata),
      .stats_hif_reg_ready    (reg_ready[0]),
      .stats_hif_reg_rdata    (reg_rdata[0]),
      .stats_hif_reg_error    (reg_error[0]),
      .seq_stats_cpl_valid    (1'b0),
      .seq_stats_cpl          ('0),
      .disp_stats_decode_valid(1'b0),
      .disp_stats_decode      ('0),
      .disp_stats_check_valid (1'b0),
      .disp_stats_check       ('0),
      .seq_stats_sense_valid  (cli_sense_valid),
      .seq_stats_sense        (cli_sense),
      .comb_stats_done_valid  (cli_done_valid),
      .comb_stats_done        (cli_done)
  );

  // register access, unit 1 enterprise and unit 0 client
  task automatic access (input int unit, input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata,
                         output bit error);
    @(negedge clk);
    reg_valid[unit] = 1'b1;
    reg_write = write;
    reg_addr = addr;
    reg_wdata = data;
    do @(negedge clk); while (!reg_ready[unit]);
    rdata = reg_rdata[unit];
    error = reg_error[unit];
    // the request is held through the edge that samples ready, as the host interface holds it
    @(negedge clk);
    reg_valid[unit] = 1'b0;
  endtask

  task automatic expect_read(input int unit, input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected, input bit expected_error,
                             input string what);
    logic [APB_DATA_W-1:0] rdata;
    bit error;
    access (unit, 1'b0, addr, '0, rdata, error);
    checks++;
    if (rdata !== expected || error !== expected_error) begin
      fail($sformatf(
           "%s: read %h of unit %0d gave %h error %0b, expected %h error %0b",
           what,
           addr,
           unit,
           rdata,
           error,
           expected,
           expected_error
           ));
    end
  endtask

  task automatic snapshot(input int unit);
    logic [APB_DATA_W-1:0] rdata;
    bit error;
    access (unit, 1'b1, 12'h400, 32'h1, rdata, error);
  endtask

  // soft group on a stream, its senses and then a done event per sense with the counts on the last
  task automatic group(input bit enterprise, input int stream, input int page, input int size,
                       input logic [VOFFSET_W-1:0] center, input logic [VOFFSET_W-1:0] plus_one,
                       input logic [REGIONS-1:0][REGION_COUNT_W-1:0] regions);
    for (int position = 0; position < size; position++) begin
      sense_req_t sense;
      sense = '0;
      sense.is_soft = 1'b1;
      sense.req.tag = TAG_W'(5);
      sense.req.page_type = PAGE_TYPE_W'(page);
      sense.req.position = SENSE_POS_W'(position);
      sense.req.group_size = SENSE_POS_W'(size);
      // positions past 1 carry offsets the record never reads
      sense.req.voffset = (position == 0) ? center : (position == 1) ? plus_one : VOFFSET_W'(
          position * 3);
      @(negedge clk);
      if (enterprise) begin
        ent_sense_valid[stream] = 1'b1;
        ent_sense[stream] = sense;
      end else begin
        cli_sense_valid[0] = 1'b1;
        cli_sense[0] = sense;
      end
      @(negedge clk);
      ent_sense_valid = '0;
      cli_sense_valid = '0;
    end
    for (int position = 0; position < size; position++) begin
      sense_done_t done;
      done = '0;
      done.tag = TAG_W'(5);
      done.group_last = (position == size - 1);
      done.ones = 16'(position);
      if (position == size - 1) done.regions = regions;
      @(negedge clk);
      if (enterprise) begin
        ent_done_valid[stream] = 1'b1;
        ent_done[stream] = done;
      end else begin
        cli_done_valid[0] = 1'b1;
        cli_done[0] = done;
      end
      @(negedge clk);
      ent_done_valid = '0;
      cli_done_valid = '0;
    end
    repeat (4) @(negedge clk);
  endtask

  function automatic logic [APB_ADDR_W-1:0] region_addr(int stream, int page, int word);
    return APB_ADDR_W'(12'h600 + 12'h80 * stream + 12'h20 * page + 4 * word);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] widest_addr(int stream, int page, int word);
    return APB_ADDR_W'(12'h700 + 12'h40 * stream + 12'h10 * page + 4 * word);
  endfunction

  logic [REGIONS-1:0][REGION_COUNT_W-1:0] counts;

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // 15 senses with t = 7 and more bits at e = 8 than at e = 0, suggesting 10 + 7
    for (int e = 0; e < REGIONS; e++) counts[e] = REGION_COUNT_W'(100 * e + 1);
    group(1'b1, 1, 2, 15, 8'd10, 8'd17, counts);
    snapshot(1);
    // record words hold e = 0 to 3 and 8 to 11
    expect_read(1, region_addr(1, 2, 0), {counts[1], counts[0]}, 1'b0, "15: region word 0");
    expect_read(1, region_addr(1, 2, 1), {counts[3], counts[2]}, 1'b0, "15: region word 1");
    expect_read(1, region_addr(1, 2, 2), {counts[9], counts[8]}, 1'b0, "15: region word 2");
    expect_read(1, region_addr(1, 2, 3), {counts[11], counts[10]}, 1'b0, "15: region word 3");
    // offset 17, recorded, 15 senses
    expect_read(1, region_addr(1, 2, 4), 32'h0000_F111, 1'b0, "15: region word 4");
    // widest words hold e = 4 to 7 and 12 to 15
    expect_read(1, widest_addr(1, 2, 0), {counts[5], counts[4]}, 1'b0, "15: widest word 0");
    expect_read(1, widest_addr(1, 2, 1), {counts[7], counts[6]}, 1'b0, "15: widest word 1");
    expect_read(1, widest_addr(1, 2, 2), {counts[13], counts[12]}, 1'b0, "15: widest word 2");
    expect_read(1, widest_addr(1, 2, 3), {counts[15], counts[14]}, 1'b0, "15: widest word 3");
    // no record
    expect_read(1, region_addr(0, 2, 4), 32'h0, 1'b0, "stream 0 page 2: no record");
    expect_read(1, widest_addr(0, 2, 0), 32'h0, 1'b0, "stream 0 page 2: no widest counts");
    // unmapped
    expect_read(1, region_addr(1, 2, 5), 32'h0, 1'b1, "region word 5");
    expect_read(1, 12'h780, 32'h0, 1'b1, "past STATS_REGION_WIDEST");

    // position 1 saturated at 72 gives t = 200, and fewer bits at e = 8 suggest -128 - 200
    for (int e = 0; e < REGIONS; e++) counts[e] = REGION_COUNT_W'(1000 - 7 * e);
    group(1'b1, 0, 1, 15, 8'h80, 8'd72, counts);
    snapshot(1);
    expect_read(1, region_addr(0, 1, 4), 32'h0000_F1B8, 1'b0, "15 low: region word 4");
    expect_read(1, region_addr(0, 1, 2), {counts[9], counts[8]}, 1'b0, "15 low: region word 2");
    expect_read(1, widest_addr(0, 1, 3), {counts[15], counts[14]}, 1'b0, "15 low: widest word 3");

    // a 7-sense record replaces the 15-sense one and clears the widest words
    counts = '0;
    for (int e = 0; e < REGIONS_NARROW; e++) counts[e] = REGION_COUNT_W'(50 + e);
    group(1'b1, 1, 2, 7, 8'hFD, 8'd2, counts);
    snapshot(1);
    expect_read(1, region_addr(1, 2, 0), {counts[1], counts[0]}, 1'b0, "7: region word 0");
    expect_read(1, region_addr(1, 2, 2), {counts[5], counts[4]}, 1'b0, "7: region word 2");
    expect_read(1, region_addr(1, 2, 3), {counts[7], counts[6]}, 1'b0, "7: region word 3");
    expect_read(1, region_addr(1, 2, 4), 32'h0000_7102, 1'b0, "7: region word 4");
    for (int w = 0; w < 4; w++) begin
      expect_read(1, widest_addr(1, 2, w), 32'h0, 1'b0, "7: widest words zero");
    end

    // client record without a sense count
    counts = '0;
    for (int e = 0; e < REGIONS_NARROW; e++) counts[e] = REGION_COUNT_W'(20 + e);
    counts[4] = 16'd20;
    group(1'b0, 0, 3, 3, 8'd40, 8'd46, counts);
    snapshot(0);
    expect_read(0, region_addr(0, 3, 2), {counts[5], counts[4]}, 1'b0, "client 3: region word 2");
    expect_read(0, region_addr(0, 3, 4), 32'h0000_0128, 1'b0, "client 3: region word 4");
    expect_read(0, widest_addr(0, 3, 0), 32'h0, 1'b1, "client: STATS_REGION_WIDEST unmapped");
    expect_read(0, region_addr(1, 3, 0), 32'h0, 1'b1, "client: stream 1 unmapped");

    $display("%0d register reads compared", checks);
    if (errors == 0 && checks > 0) $display("PASS test-stats-review");
    else $display("FAIL test-stats-review: %0d wrong", errors);
    $finish;
  end

endmodule
