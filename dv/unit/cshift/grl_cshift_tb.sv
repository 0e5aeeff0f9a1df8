module grl_cshift_tb;
  import grl_pkg::*;

  localparam int unsigned WIDE_W = 8;
  localparam int unsigned LATENCY = 2;

  typedef logic [Z_MAX-1:0][WIDE_W-1:0] wide_t;
  typedef logic [Z_MAX-1:0] narrow_t;

  typedef struct {
    longint unsigned cycle;
    wide_t wide;
    narrow_t narrow;
  } expect_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_z512;
  logic [SHIFT_W-1:0] in_amount;
  wide_t in_wide;
  narrow_t in_narrow;
  logic wide_valid;
  wide_t wide_out;
  logic narrow_valid;
  narrow_t narrow_out;

  longint unsigned cycle;
  int errors;
  int checked;
  expect_t expected[$];

  grl_cshift #(
      .LANE_W(WIDE_W)
  ) u_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_z512  (in_z512),
      .in_amount(in_amount),
      .in_data  (in_wide),
      .out_valid(wide_valid),
      .out_data (wide_out)
  );

  grl_cshift #(
      .LANE_W(1)
  ) u_narrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_z512  (in_z512),
      .in_amount(in_amount),
      .in_data  (in_narrow),
      .out_valid(narrow_valid),
      .out_data (narrow_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference rotation: out[j] = in[(j + amount) mod z], two rings at z = 256
  function automatic int unsigned source_lane(int unsigned lane, bit z512, int unsigned amount);
    int unsigned ring;
    int unsigned base;
    ring = z512 ? 512 : 256;
    base = z512 ? 0 : (lane >= 256 ? 256 : 0);
    return base + ((lane - base + amount) & (ring - 1));
  endfunction

  function automatic wide_t random_wide();
    wide_t value;
    for (int unsigned word = 0; word < Z_MAX * WIDE_W / 32; word++) begin
      value[word*4+:4] = $urandom;
    end
    return value;
  endfunction

  function automatic narrow_t random_narrow();
    narrow_t value;
    for (int unsigned word = 0; word < Z_MAX / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  wide_t   drive_wide;
  narrow_t drive_narrow;

  task automatic idle(int unsigned cycles);
    in_valid  <= 1'b0;
    in_wide   <= random_wide();
    in_narrow <= random_narrow();
    in_amount <= SHIFT_W'($urandom);
    in_z512   <= 1'($urandom);
    repeat (cycles) @(posedge clk);
  endtask

  // inputs are taken at the edge that the shifter samples them
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      expect_t item;
      item.cycle = cycle + LATENCY;
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        automatic int unsigned source = source_lane(lane, in_z512, int'(in_amount));
        item.wide[lane]   = in_wide[source];
        item.narrow[lane] = in_narrow[source];
      end
      expected.push_back(item);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (wide_valid !== narrow_valid) begin
        $display("ERROR cycle %0d: out_valid differs between lane widths", cycle);
        errors++;
      end
      if (expected.size() > 0 && expected[0].cycle == cycle) begin
        expect_t item;
        item = expected.pop_front();
        checked++;
        if (wide_valid !== 1'b1) begin
          $display("ERROR cycle %0d: out_valid missing", cycle);
          errors++;
        end
        if (wide_out !== item.wide || narrow_out !== item.narrow) begin
          if (errors < 10) begin
            $display("ERROR cycle %0d: rotated data differs", cycle);
          end
          errors++;
        end
      end else if (wide_valid !== 1'b0) begin
        $display("ERROR cycle %0d: out_valid without input", cycle);
        errors++;
      end
    end
  end

  task automatic sweep(bit z512, bit gaps);
    for (int unsigned amount = 0; amount < 2 * Z_HALF; amount++) begin
      drive_wide   = random_wide();
      drive_narrow = random_narrow();
      drive_with(z512, amount);
      if (gaps && ($urandom % 4) == 0) begin
        idle($urandom_range(1, 3));
      end
    end
  endtask

  task automatic drive_with(bit z512, int unsigned amount);
    in_valid  <= 1'b1;
    in_z512   <= z512;
    in_amount <= SHIFT_W'(amount);
    in_wide   <= drive_wide;
    in_narrow <= drive_narrow;
    @(posedge clk);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_z512 = 1'b0;
    in_amount = '0;
    in_wide = '0;
    in_narrow = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every amount back to back, then with idle gaps, at both sizes
    sweep(1'b1, 1'b0);
    sweep(1'b0, 1'b0);
    idle(4);
    sweep(1'b1, 1'b1);
    sweep(1'b0, 1'b1);

    // sizes and amounts mixed from cycle to cycle
    for (int unsigned count = 0; count < 2000; count++) begin
      drive_wide   = random_wide();
      drive_narrow = random_narrow();
      drive_with(1'($urandom), $urandom_range(0, 511));
      if (($urandom % 8) == 0) begin
        idle(1);
      end
    end
    idle(LATENCY + 2);

    if (expected.size() != 0) begin
      $display("ERROR: %0d results never came out", expected.size());
      errors++;
    end
    if (checked < 4 * 512 + 2000) begin
      $display("ERROR: only %0d results checked", checked);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL grl_cshift_tb: %0d errors", errors);
    end
    $display("checked %0d rotations", checked);
    $display("TB PASS");
    $finish;
  end

endmodule
