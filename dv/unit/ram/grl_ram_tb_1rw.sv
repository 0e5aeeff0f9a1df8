// stimulus is applied at the falling edge with blocking assignments, so the ram sees settled
// inputs at the rising edge and the reference follows program order
// read data is checked just after the next inputs are applied, to catch a read path that
// follows the new address
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHCONCAT */
module grl_ram_tb_1rw #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned READS     = 1000,
    parameter  int unsigned INDEX     = 0,
    parameter  bit          HOLD_READ = 1'b0,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               start,
    input  logic        [63:0] seed,
    input  logic               hold,
    output logic               done,
    output int unsigned        reads_compared,
    output int unsigned        read_errors,
    output int unsigned        holds_compared,
    output int unsigned        hold_errors
);

  localparam int unsigned RECENT = 8;
  localparam int unsigned ERRORS_SHOWN = 4;
  localparam int unsigned HOLD_CYCLES = 4;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // read data the body defines, small arrays of a layout build stay flops that hold and read old data
`ifdef GRL_RAM_MACROS
  localparam bit FLOPS = WIDTH * DEPTH <= FLOP_BITS_MAX;
`else
  localparam bit FLOPS = 1'b0;
`endif
  localparam bit HELD = HOLD_READ || FLOPS;

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  grl_ram_1rw #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .HOLD_READ(HOLD_READ)
  ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  logic        [ WIDTH-1:0] reference        [ DEPTH];
  logic        [ADDR_W-1:0] recent           [RECENT];
  logic        [ WIDTH-1:0] expected;
  logic        [ WIDTH-1:0] last_read;
  logic        [ WIDTH-1:0] checked_expected;
  logic        [ADDR_W-1:0] checked_addr;
  logic                     checked_pending;
  logic                     read_pending;
  logic                     have_read;
  logic        [ADDR_W-1:0] pending_addr;
  logic        [      63:0] state;
  logic        [      63:0] pick;
  int unsigned              fill_addr;
  int unsigned              write_count;
  int unsigned              reads_issued;
  int unsigned              idle_cycles;
  int unsigned              errors_shown;
  int unsigned              hold_matches;

  function automatic logic [63:0] next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < (WIDTH + 63) / 64; chunk++) begin
      word = (word << 64) | WIDTH'(next_random());
    end
    return word;
  endfunction

  // half the addresses from the recent writes, to read back soon after a write
  function automatic logic [ADDR_W-1:0] random_addr();
    logic [63:0] choice = next_random();
    if (choice[0]) return recent[32'(choice[8:1])%RECENT];
    return ADDR_W'(choice[63:16] % DEPTH);
  endfunction

  function automatic void report_error(input string kind, input logic [ADDR_W-1:0] word_addr,
                                       input logic [WIDTH-1:0] want);
    if (errors_shown < ERRORS_SHOWN) begin
      $display("ERROR %0dx%0d %s: addr %0d expected %h seen %h", WIDTH, DEPTH, kind, word_addr,
               want, read_data);
    end
    errors_shown++;
  endfunction

  // the seed is taken at the start, once the top has read it from the plusargs
  initial begin
    wait (start);
    state = seed ^ (64'(INDEX + 1) * 64'hc2b2_ae3d_27d4_eb4f);
    if (state == '0) state = 64'h1;
  end

  initial begin
    for (int unsigned slot = 0; slot < RECENT; slot++) recent[slot] = '0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    read_pending = 1'b0;
    have_read = 1'b0;
    fill_addr = 0;
    write_count = 0;
    reads_issued = 0;
    idle_cycles = 0;
    errors_shown = 0;
    hold_matches = 0;
    done = 1'b0;
    reads_compared = 0;
    read_errors = 0;
    holds_compared = 0;
    hold_errors = 0;
  end

  always @(negedge clk) begin
    if (start && !done) begin
      checked_pending = read_pending;
      checked_expected = expected;
      checked_addr = pending_addr;

      // next cycle, an idle, a write or a read
      read_pending = 1'b0;
      pick = next_random();
      enable = 1'b0;
      write = pick[4];
      addr = random_addr();
      write_data = random_word();
      if (fill_addr < DEPTH) begin
        enable = 1'b1;
        write  = 1'b1;
        addr   = ADDR_W'(fill_addr);
        fill_addr++;
      end else if (reads_issued < READS) begin
        enable = pick[1:0] != 2'd0;
        write  = pick[2];
      end else begin
        idle_cycles++;
        if (idle_cycles > HOLD_CYCLES) done = 1'b1;
        // an undefined read returns a random value here, and only a quarter may equal the defined one
        if (done && !HELD && hold_matches * 4 > holds_compared) hold_errors = hold_matches;
      end

      // reference
      if (enable && !write) begin
        expected = reference[addr];
        pending_addr = addr;
        read_pending = 1'b1;
        reads_issued++;
      end
      if (enable && write) begin
        reference[addr] = write_data;
        recent[write_count%RECENT] = addr;
        write_count++;
      end

      #1;

      // read data of the last rising edge, with the next cycle's inputs already applied
      if (checked_pending) begin
        reads_compared++;
        if (read_data !== checked_expected) begin
          read_errors++;
          report_error("read", checked_addr, checked_expected);
        end
        last_read = checked_expected;
        have_read = 1'b1;
      end else if (hold && have_read) begin
        holds_compared++;
        if (read_data === last_read) begin
          hold_matches++;
        end else if (HELD) begin
          hold_errors++;
          report_error("held read data", checked_addr, last_read);
        end
      end
    end
  end

endmodule
