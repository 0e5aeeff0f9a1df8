module grl_ram_tb;

  localparam int unsigned READS = 4000;
  localparam int unsigned CYCLE_LIMIT = 100000;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  typedef struct packed {
    int unsigned width;
    int unsigned depth;
    bit          hold;
  } shape_t;

  // shapes of both builds first, then wide, odd and one-row shapes
  localparam int unsigned CASES_1R1W = 32;
  localparam shape_t SHAPE_1R1W[CASES_1R1W] = '{
      '{7, 72, 1'b0},
      '{8, 80, 1'b0},
      '{20, 256, 1'b0},
      '{33, 64, 1'b0},
      '{40, 128, 1'b0},
      '{40, 256, 1'b0},
      '{59, 64, 1'b0},
      '{80, 256, 1'b0},
      '{256, 152, 1'b0},
      '{256, 256, 1'b0},
      '{512, 8, 1'b0},
      '{512, 72, 1'b0},
      '{512, 80, 1'b0},
      '{512, 80, 1'b1},
      '{1024, 160, 1'b0},
      '{1280, 160, 1'b0},
      '{1152, 8, 1'b0},
      '{4096, 80, 1'b0},
      '{4608, 72, 1'b0},
      '{8704, 8, 1'b0},
      '{1152, 8, 1'b1},
      '{512, 256, 1'b0},
      '{47, 72, 1'b0},
      '{100, 72, 1'b0},
      '{64, 300, 1'b0},
      '{130, 40, 1'b0},
      '{130, 32, 1'b0},
      '{138, 32, 1'b0},
      '{4160, 1, 1'b0},
      '{47, 72, 1'b1},
      '{130, 40, 1'b1},
      '{4160, 1, 1'b1}
  };
  localparam int unsigned CASES_1RW = 8;
  localparam shape_t SHAPE_1RW[CASES_1RW] = '{
      '{20, 4096, 1'b0},
      '{20, 5000, 1'b0},
      '{300, 256, 1'b0},
      '{40, 600, 1'b0},
      '{64, 256, 1'b0},
      '{64, 300, 1'b0},
      '{20, 5000, 1'b1},
      '{300, 256, 1'b1}
  };

  logic               clk;
  logic               start;
  logic        [63:0] seed;
  logic               collide;
  logic               hold;

  logic               done_1r1w               [CASES_1R1W];
  int unsigned        reads_compared_1r1w     [CASES_1R1W];
  int unsigned        read_errors_1r1w        [CASES_1R1W];
  int unsigned        collisions_compared_1r1w[CASES_1R1W];
  int unsigned        collision_errors_1r1w   [CASES_1R1W];
  int unsigned        holds_compared_1r1w     [CASES_1R1W];
  int unsigned        hold_errors_1r1w        [CASES_1R1W];
  logic               done_1rw                [ CASES_1RW];
  int unsigned        reads_compared_1rw      [ CASES_1RW];
  int unsigned        read_errors_1rw         [ CASES_1RW];
  int unsigned        holds_compared_1rw      [ CASES_1RW];
  int unsigned        hold_errors_1rw         [ CASES_1RW];

  for (genvar index = 0; index < CASES_1R1W; index++) begin : g_1r1w
    grl_ram_tb_1r1w #(
        .WIDTH    (SHAPE_1R1W[index].width),
        .DEPTH    (SHAPE_1R1W[index].depth),
        .READS    (READS),
        .INDEX    (index),
        .HOLD_READ(SHAPE_1R1W[index].hold)
    ) u_case (
        .clk                (clk),
        .start              (start),
        .seed               (seed),
        .collide            (collide),
        .hold               (hold),
        .done               (done_1r1w[index]),
        .reads_compared     (reads_compared_1r1w[index]),
        .read_errors        (read_errors_1r1w[index]),
        .collisions_compared(collisions_compared_1r1w[index]),
        .collision_errors   (collision_errors_1r1w[index]),
        .holds_compared     (holds_compared_1r1w[index]),
        .hold_errors        (hold_errors_1r1w[index])
    );
  end

  for (genvar index = 0; index < CASES_1RW; index++) begin : g_1rw
    grl_ram_tb_1rw #(
        .WIDTH    (SHAPE_1RW[index].width),
        .DEPTH    (SHAPE_1RW[index].depth),
        .READS    (READS),
        .INDEX    (CASES_1R1W + index),
        .HOLD_READ(SHAPE_1RW[index].hold)
    ) u_case (
        .clk           (clk),
        .start         (start),
        .seed          (seed),
        .hold          (hold),
        .done          (done_1rw[index]),
        .reads_compared(reads_compared_1rw[index]),
        .read_errors   (read_errors_1rw[index]),
        .holds_compared(holds_compared_1rw[index]),
        .hold_errors   (hold_errors_1rw[index])
    );
  end

  function automatic string body(input int unsigned width, input int unsigned depth);
`ifdef GRL_RAM_MACROS
    return width * depth > FLOP_BITS_MAX ? "macros" : "flops";
`else
    return "array";
`endif
  endfunction

  function automatic bit all_done();
    for (int unsigned index = 0; index < CASES_1R1W; index++) begin
      if (!done_1r1w[index]) return 1'b0;
    end
    for (int unsigned index = 0; index < CASES_1RW; index++) begin
      if (!done_1rw[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int unsigned cycles;
    int unsigned reads;
    int unsigned collisions;
    int unsigned holds;
    int unsigned errors;
    int unsigned cases_short;
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd1;
    collide = $test$plusargs("collide");
    hold = $test$plusargs("hold");
    start = 1'b0;
    repeat (4) @(posedge clk);
    start  = 1'b1;

    cycles = 0;
    while (!all_done() && cycles < CYCLE_LIMIT) begin
      @(posedge clk);
      cycles++;
    end

    // results per case
    reads = 0;
    collisions = 0;
    holds = 0;
    errors = 0;
    cases_short = 0;
    for (int unsigned index = 0; index < CASES_1R1W; index++) begin
      $display(
          "grl_ram_1r1w %0dx%0d %s HOLD_READ=%0d: %0d reads, %0d same-cycle reads, %0d idle cycles, errors %0d %0d %0d",
          SHAPE_1R1W[index].width, SHAPE_1R1W[index].depth, body(
          SHAPE_1R1W[index].width, SHAPE_1R1W[index].depth), SHAPE_1R1W[index].hold,
          reads_compared_1r1w[index], collisions_compared_1r1w[index], holds_compared_1r1w[index],
          read_errors_1r1w[index], collision_errors_1r1w[index], hold_errors_1r1w[index]);
      reads += reads_compared_1r1w[index] + collisions_compared_1r1w[index];
      collisions += collisions_compared_1r1w[index];
      holds += holds_compared_1r1w[index];
      errors += read_errors_1r1w[index] + collision_errors_1r1w[index] + hold_errors_1r1w[index];
      if ((collide && collisions_compared_1r1w[index] == 0)
          || (!collide && collisions_compared_1r1w[index] != 0)
          || (hold && holds_compared_1r1w[index] == 0)) begin
        cases_short++;
      end
    end
    for (int unsigned index = 0; index < CASES_1RW; index++) begin
      $display("grl_ram_1rw %0dx%0d %s HOLD_READ=%0d: %0d reads, %0d idle cycles, errors %0d %0d",
               SHAPE_1RW[index].width, SHAPE_1RW[index].depth, body(SHAPE_1RW[index].width,
                                                                    SHAPE_1RW[index].depth),
               SHAPE_1RW[index].hold, reads_compared_1rw[index], holds_compared_1rw[index],
               read_errors_1rw[index], hold_errors_1rw[index]);
      reads += reads_compared_1rw[index];
      holds += holds_compared_1rw[index];
      errors += read_errors_1rw[index] + hold_errors_1rw[index];
      if (hold && holds_compared_1rw[index] == 0) cases_short++;
    end

    $display(
        "ram: %0d of %0d reads compared (%0d same-cycle), %0d cycles after a read compared, %0d errors, %0d cycles",
        reads, (CASES_1R1W + CASES_1RW) * READS, collisions, holds, errors, cycles);
    if (!all_done()) begin
      $display("FAIL cycle limit of %0d reached", CYCLE_LIMIT);
    end else if (reads != (CASES_1R1W + CASES_1RW) * READS || cases_short != 0) begin
      $display("FAIL %0d cases short of their planned checks", cases_short);
    end else if (errors != 0) begin
      $display("FAIL %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
