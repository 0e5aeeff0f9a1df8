module grl_comb_tb;
  import grl_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam logic [LLR_W-1:0] LLR_ONE = 5'b10001;
  localparam logic [LLR_W-1:0] LLR_ZERO = 5'b01111;

  typedef struct {
    logic z512;
    int   n_cols;
    int   shorten;
  } shape_t;

  class sense_c;
    sense_req_t sense;
    logic [NAND_BEAT_W-1:0] beat[];
    bit error[];
    int next_col;

    function int first_col_index();
      return (int'(sense.geom.shorten) * 256) / (sense.geom.z512 ? 512 : 256);
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic seq_comb_sense_valid = 1'b0;
  sense_req_t seq_comb_sense = '0;
  logic comb_seq_sense_ready;
  logic comb_seq_done_valid;
  sense_done_t comb_seq_done;
  logic nand_req_valid;
  logic nand_req_ready = 1'b0;
  nand_req_t nand_req;
  logic nand_data_valid = 1'b0;
  logic nand_data_ready;
  nand_data_t nand_data = '0;
  logic comb_disp_col_valid;
  comb_col_t comb_disp_col;
  logic disp_comb_col_ready = 1'b0;

  grl_comb u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .comb_seq_done_valid (comb_seq_done_valid),
      .comb_seq_done       (comb_seq_done),
      .nand_req_valid      (nand_req_valid),
      .nand_req_ready      (nand_req_ready),
      .nand_req            (nand_req),
      .nand_data_valid     (nand_data_valid),
      .nand_data_ready     (nand_data_ready),
      .nand_data           (nand_data),
      .comb_disp_col_valid (comb_disp_col_valid),
      .comb_disp_col       (comb_disp_col),
      .disp_comb_col_ready (disp_comb_col_ready)
  );

  always #5 clk = ~clk;

  // traffic knobs
  int unsigned req_ready_pct = 100;
  int unsigned data_gap_pct = 0;
  int unsigned col_ready_pct = 100;
  int unsigned sense_gap_pct = 0;
  bit hold_data_until_full = 1'b0;
  bit in_reset = 1'b1;

  sense_c plan_q[$];
  sense_c nand_q[$];
  sense_c serve_q[$];
  sense_c col_q[$];
  sense_c done_q[$];

  int unsigned errors = 0;
  int unsigned senses_taken = 0;
  int unsigned cols_checked = 0;
  int unsigned dones_checked = 0;
  int unsigned error_cols_seen = 0;
  int unsigned stall_cycles = 0;
  int unsigned full_seen = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned cycle = 0;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int beats_of(shape_t shape);
    return shape.n_cols * (shape.z512 ? 2 : 1) - shape.shorten;
  endfunction

  // errors: 0 none, 1 one random beat, 2 last beat only, 3 a few beats
  function automatic sense_c make_sense(shape_t shape, int error_kind);
    sense_c s = new();
    int beats = beats_of(shape);
    s.sense = '0;
    s.sense.req.tag = TAG_W'($urandom);
    s.sense.req.page_addr = $urandom;
    s.sense.req.page_type = PAGE_TYPE_W'($urandom);
    s.sense.req.wl_group = WL_GROUP_W'($urandom);
    s.sense.req.voffset = VOFFSET_W'($urandom);
    s.sense.req.position = '0;
    s.sense.req.group_size = SENSE_POS_W'(1);
    s.sense.req.beats = PAGE_BEAT_W'(beats);
    s.sense.code.bank = 1'($urandom);
    s.sense.code.code = CT_CODE_W'($urandom);
    s.sense.geom.z512 = shape.z512;
    s.sense.geom.n_cols = COL_W'(shape.n_cols);
    s.sense.geom.m_rows = 4'(4 + $urandom % 5);
    s.sense.geom.shorten = SHORTEN_W'(shape.shorten);
    s.sense.is_soft = 1'b0;
    s.beat = new[beats];
    s.error = new[beats];
    for (int b = 0; b < beats; b++) begin
      for (int w = 0; w < NAND_BEAT_W / 32; w++) begin
        s.beat[b][32*w+:32] = $urandom;
      end
      s.error[b] = 1'b0;
    end
    // a few pages of all ones or all zeros to reach the count limits
    if ($urandom % 16 == 0) begin
      logic fill = 1'($urandom);
      for (int b = 0; b < beats; b++) s.beat[b] = {NAND_BEAT_W{fill}};
    end
    case (error_kind)
      1: s.error[$urandom%beats] = 1'b1;
      2: s.error[beats-1] = 1'b1;
      3: for (int k = 0; k < 3; k++) s.error[$urandom%beats] = 1'b1;
      default: ;
    endcase
    s.next_col = s.first_col_index();
    return s;
  endfunction

  function automatic int z_of(sense_c s);
    return s.sense.geom.z512 ? 512 : 256;
  endfunction

  function automatic int s_of(sense_c s);
    return int'(s.sense.geom.shorten) * 256;
  endfunction

  // reference column built from the page bits and the shortening rule
  task automatic expected_column(input sense_c s, input int c, output logic [Z_MAX-1:0] hard,
                                 output bit error, output bit first, output bit last);
    int z = z_of(s);
    int shorten_bits = s_of(s);
    int n_cols = int'(s.sense.geom.n_cols);
    hard  = '0;
    error = 1'b0;
    for (int lane = 0; lane < z; lane++) begin
      int n = c * z + lane;
      if (n >= shorten_bits) begin
        int p = n - shorten_bits;
        hard[lane] = s.beat[p/256][p%256];
        if (s.error[p/256]) error = 1'b1;
      end
    end
    first = (c == shorten_bits / z);
    last  = (c == n_cols - 1);
    if (last) begin
      foreach (s.error[b]) if (s.error[b]) error = 1'b1;
    end
  endtask

  function automatic int ones_of(sense_c s);
    int ones = 0;
    foreach (s.beat[b]) ones += $countones(s.beat[b]);
    return ones;
  endfunction

  // shapes cover Z = 512 with S mod 512 = 0 and 256, fully shortened columns, and Z = 256
  shape_t shapes[$];
  initial begin
    shapes.push_back('{1'b1, 72, 0});
    shapes.push_back('{1'b1, 72, 1});
    shapes.push_back('{1'b1, 20, 5});
    shapes.push_back('{1'b1, 12, 4});
    shapes.push_back('{1'b1, 8, 3});
    shapes.push_back('{1'b0, 40, 0});
    shapes.push_back('{1'b0, 80, 7});
    shapes.push_back('{1'b0, 9, 4});
  end

  function automatic shape_t random_shape();
    return shapes[$urandom%shapes.size()];
  endfunction

  // handshakes are sampled mid-cycle, where every signal has settled
  bit sense_hs = 1'b0;
  bit sense_full = 1'b0;
  bit req_hs = 1'b0;
  nand_req_t req_seen;

  always @(negedge clk) begin
    sense_hs = seq_comb_sense_valid && comb_seq_sense_ready;
    sense_full = seq_comb_sense_valid && !comb_seq_sense_ready
                 && u_dut.queue_count == 5'(QUEUE_DEPTH);
    req_hs = nand_req_valid && nand_req_ready;
    req_seen = nand_req;
  end

  // sequencer side
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_reset) begin
      seq_comb_sense_valid <= 1'b0;
    end else begin
      if (sense_hs) begin
        sense_c s;
        s = plan_q.pop_front();
        nand_q.push_back(s);
        col_q.push_back(s);
        done_q.push_back(s);
        senses_taken++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        seq_comb_sense_valid <= 1'b0;
      end
      if (sense_full) begin
        full_seen++;
      end
      if ((!seq_comb_sense_valid || sense_hs) && plan_q.size() > 0 && !chance(sense_gap_pct)) begin
        seq_comb_sense_valid <= 1'b1;
        seq_comb_sense <= plan_q[0].sense;
      end
    end
  end

  // nand request channel
  always @(posedge clk) begin
    if (in_reset) begin
      nand_req_ready <= 1'b0;
    end else begin
      if (req_hs) begin
        if (nand_q.size() == 0) begin
          fail("nand request without a sense");
        end else begin
          sense_c s;
          s = nand_q.pop_front();
          if (req_seen != s.sense.req) begin
            fail($sformatf("nand request %h, expected %h", req_seen, s.sense.req));
          end
          serve_q.push_back(s);
        end
      end
      nand_req_ready <= chance(req_ready_pct);
    end
  end

  // nand data channel: serves each request's beats in order
  initial begin
    forever begin
      @(posedge clk);
      if (in_reset) begin
        nand_data_valid <= 1'b0;
      end else if (serve_q.size() > 0 && (!hold_data_until_full || full_seen >= 3)) begin
        sense_c s;
        int b;
        bit taken;
        s = serve_q[0];
        b = 0;
        hold_data_until_full = 1'b0;
        while (b < s.beat.size() && !in_reset) begin
          if (chance(data_gap_pct)) begin
            nand_data_valid <= 1'b0;
            @(posedge clk);
          end else begin
            nand_data_valid <= 1'b1;
            nand_data.tag   <= s.sense.req.tag;
            nand_data.last  <= (b == s.beat.size() - 1);
            nand_data.error <= s.error[b];
            nand_data.data  <= s.beat[b];
            do begin
              @(negedge clk);
              taken = nand_data_ready;
              if (!taken && data_gap_pct == 0 && col_ready_pct == 100) begin
                stall_cycles++;
              end
              @(posedge clk);
            end while (!taken && !in_reset);
            b++;
          end
        end
        nand_data_valid <= 1'b0;
        if (!in_reset) begin
          void'(serve_q.pop_front());
          outstanding--;
        end
      end
    end
  end

  // column sink and scoreboard
  always @(posedge clk) begin
    disp_comb_col_ready <= !in_reset && chance(col_ready_pct);
  end

  always @(negedge clk) begin
    if (!in_reset && comb_disp_col_valid && disp_comb_col_ready) begin
      check_column();
    end
  end

  task automatic check_column();
    logic [Z_MAX-1:0] hard;
    bit error;
    bit first;
    bit last;
    sense_c s;
    if (col_q.size() == 0) begin
      fail("column without a sense");
      return;
    end
    s = col_q[0];
    expected_column(s, s.next_col, hard, error, first, last);
    if (comb_disp_col.tag != s.sense.req.tag || comb_disp_col.code != s.sense.code
        || comb_disp_col.is_soft || comb_disp_col.col != COL_W'(s.next_col)
        || comb_disp_col.first != first || comb_disp_col.last != last
        || comb_disp_col.error != error) begin
      fail($sformatf(
           "column %0d of tag %0d: got col %0d first %0b last %0b error %0b, expected first %0b last %0b error %0b",
           s.next_col,
           s.sense.req.tag,
           comb_disp_col.col,
           comb_disp_col.first,
           comb_disp_col.last,
           comb_disp_col.error,
           first,
           last,
           error
           ));
    end
    if (comb_disp_col.hard !== hard) begin
      fail($sformatf("column %0d of tag %0d: hard bits differ", s.next_col, s.sense.req.tag));
    end
    for (int lane = 0; lane < Z_MAX; lane++) begin
      logic [LLR_W-1:0] llr = (lane >= z_of(s)) ? '0 : (hard[lane] ? LLR_ONE : LLR_ZERO);
      if (comb_disp_col.llr[lane] !== llr) begin
        fail($sformatf(
             "column %0d of tag %0d: llr of lane %0d is %b",
             s.next_col,
             s.sense.req.tag,
             lane,
             comb_disp_col.llr[lane]
             ));
        break;
      end
    end
    if (error) error_cols_seen++;
    cols_checked++;
    if (last) void'(col_q.pop_front());
    else s.next_col++;
  endtask

  always @(negedge clk) begin
    if (!in_reset && comb_seq_done_valid) begin
      if (done_q.size() == 0) begin
        fail("done without a sense");
      end else begin
        sense_c s;
        bit error;
        s = done_q.pop_front();
        error = 1'b0;
        foreach (s.error[b]) if (s.error[b]) error = 1'b1;
        if (comb_seq_done.tag != s.sense.req.tag || comb_seq_done.group_last != 1'b1
            || comb_seq_done.error != error || int'(comb_seq_done.ones) != ones_of(
                s
            )) begin
          fail($sformatf(
               "done of tag %0d: got group_last %0b error %0b ones %0d, expected error %0b ones %0d",
               s.sense.req.tag,
               comb_seq_done.group_last,
               comb_seq_done.error,
               comb_seq_done.ones,
               error,
               ones_of(
                   s
               )
               ));
        end
        dones_checked++;
      end
    end
  end

  // every output stays quiet while in reset
  always @(negedge clk) begin
    if (!rst_n && (comb_seq_sense_ready || nand_req_valid || nand_data_ready
                   || comb_disp_col_valid || comb_seq_done_valid)) begin
      fail("port active during reset");
    end
  end

  task automatic wait_drained(input string phase);
    int unsigned start = cycle;
    while (plan_q.size() > 0 || col_q.size() > 0 || done_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf(
             "%s: timed out with %0d senses planned, %0d column streams and %0d done events pending",
             phase,
             plan_q.size(),
             col_q.size(),
             done_q.size()
             ));
        $finish;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic plan(int count, int error_pct);
    for (int i = 0; i < count; i++) begin
      int kind = 0;
      if (chance(error_pct)) kind = 1 + $urandom % 3;
      plan_q.push_back(make_sense(random_shape(), kind));
    end
  endtask

  task automatic apply_reset(int cycles);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    plan_q.delete();
    nand_q.delete();
    serve_q.delete();
    col_q.delete();
    done_q.delete();
    outstanding = 0;
    hold_data_until_full = 1'b0;
    rst_n <= 1'b1;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    // random traffic with gaps, backpressure and a full sense queue at the start
    req_ready_pct = 70;
    data_gap_pct = 30;
    col_ready_pct = 60;
    sense_gap_pct = 20;
    hold_data_until_full = 1'b1;
    plan(40, 40);
    wait_drained("random");
    if (full_seen == 0) begin
      fail("the sense queue never filled");
    end

    // heavy column backpressure
    col_ready_pct = 10;
    data_gap_pct  = 5;
    plan(8, 30);
    wait_drained("backpressure");

    // full rate: one beat per cycle, no stall
    req_ready_pct = 100;
    data_gap_pct  = 0;
    col_ready_pct = 100;
    sense_gap_pct = 0;
    stall_cycles  = 0;
    for (int i = 0; i < 6; i++) plan_q.push_back(make_sense(shapes[i%shapes.size()], 0));
    wait_drained("full rate");
    if (stall_cycles != 0) begin
      fail($sformatf("full rate: data channel stalled for %0d cycles", stall_cycles));
    end

    // reset in mid traffic, then a sense in the first cycle after reset
    req_ready_pct = 80;
    data_gap_pct  = 20;
    col_ready_pct = 70;
    plan(6, 30);
    repeat (300) @(posedge clk);
    apply_reset(4);
    plan(1, 0);
    in_reset = 1'b0;
    @(posedge clk);
    plan(6, 30);
    wait_drained("after reset");

    $display("senses %0d, columns %0d, done events %0d, error columns %0d, deepest queue %0d",
             senses_taken, cols_checked, dones_checked, error_cols_seen, max_outstanding);
    if (error_cols_seen == 0) begin
      fail("no column carried the error flag");
    end
    if (errors != 0) begin
      $display("FAIL test-comb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-comb");
    $finish;
  end

  initial begin
    #(64'd10 * TIMEOUT_CYCLES * 4);
    $display("FAIL test-comb: global time-out");
    $fatal(1);
  end

endmodule
