module grl_comb_tb #(
    parameter bit WIDEST = 1'b0
);
  import grl_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam logic [LLR_W-1:0] LLR_ONE = 5'b10001;
  localparam logic [LLR_W-1:0] LLR_ZERO = 5'b01111;
  localparam logic [TAG_W-1:0] TAG_FLIP = 6'h15;
  // table slots are named by a set: 0 and 1 for the LLR sets of 3 and 7 senses, 2 for LLR_WIDEST
  localparam int unsigned SET_WIDEST = LLR_SENSE_SETS;
  localparam int unsigned SETS = LLR_SENSE_SETS + 1;

  typedef logic [NAND_BEAT_W*LLR_W-1:0] llr_beat_t;
  typedef llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] llr_tables_t;
  typedef llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] llr_widest_tables_t;

  typedef struct {
    logic z512;
    int   n_cols;
    int   shorten;
  } shape_t;

  // fault kinds of a sense
  typedef enum int {
    FAULT_NONE,
    FAULT_ERROR_ONE,
    FAULT_ERROR_LAST,
    FAULT_ERROR_FEW,
    FAULT_TAG,
    FAULT_LAST_EARLY,
    FAULT_LAST_MISSING,
    FAULT_KINDS
  } fault_e;

  // one soft read group from the vector file, expected values from the mapper model
  class group_c;
    shape_t shape;
    int g;
    int page_type;
    int wl_group;
    llr_table_widest_t entries;
    logic [NAND_BEAT_W-1:0] sense_beat[SENSES_MAX][];
    llr_beat_t llr_beat[];
    int regions[REGIONS];

    function int set_index();
      if (g == SENSES_WIDEST) return SET_WIDEST;
      return (g == SENSES_WIDE) ? 1 : 0;
    endfunction

    function int table_size();
      return (g == SENSES_WIDEST) ? REGIONS : REGIONS_NARROW;
    endfunction
  endclass

  class sense_c;
    sense_req_t sense;
    logic [NAND_BEAT_W-1:0] beat[];
    bit error[];
    bit tag_bad[];
    bit last_bad[];
    int next_col;
    group_c group;
    bit final_sense;
    bit prior_fault;
    bit write_during;
    int served;
    bit cut;
    bit cut_last;
    int unsigned taken_cycle;
    int unsigned done_cycle;
    int unsigned last_col_cycle;
    bit done_seen;
    bit last_col_seen;
    sense_c group_senses[$];

    function int first_col_index();
      return (int'(sense.geom.shorten) * Z_HALF) / (sense.geom.z512 ? Z_MAX : Z_HALF);
    endfunction

    function bit fault_of(int b);
      return error[b] || tag_bad[b] || last_bad[b];
    endfunction

    function bit any_fault();
      foreach (beat[b]) if (fault_of(b)) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic seq_comb_sense_valid = 1'b0;
  sense_req_t seq_comb_sense = '0;
  logic comb_seq_sense_ready;
  logic comb_seq_done_valid;
  sense_done_t comb_seq_done;
  llr_tables_t hif_comb_llr = '0;
  llr_widest_tables_t hif_comb_llr_widest = '0;
  logic nand_req_valid;
  logic nand_req_ready = 1'b0;
  nand_req_t nand_req;
  logic nand_data_valid = 1'b0;
  logic nand_data_ready;
  nand_data_t nand_data = '0;
  logic comb_disp_col_valid;
  comb_col_t comb_disp_col;
  logic disp_comb_col_ready = 1'b0;
  logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout = NAND_TIMEOUT_RESET;
  logic hif_comb_fault_clear = 1'b0;
  logic comb_seq_fault;
  logic comb_seq_cutting;

  grl_comb #(
      .WIDEST(WIDEST)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(seq_comb_sense_valid),
      .seq_comb_sense      (seq_comb_sense),
      .comb_seq_sense_ready(comb_seq_sense_ready),
      .comb_seq_done_valid (comb_seq_done_valid),
      .comb_seq_done       (comb_seq_done),
      .hif_comb_llr        (hif_comb_llr),
      .hif_comb_llr_widest (hif_comb_llr_widest),
      .hif_comb_timeout    (hif_comb_timeout),
      .hif_comb_fault_clear(hif_comb_fault_clear),
      .comb_seq_fault      (comb_seq_fault),
      .comb_seq_cutting    (comb_seq_cutting),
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
  int unsigned table_churn_pct = 0;
  int unsigned write_after_take_pct = 0;
  int unsigned page_gap_pct = 100;
  bit hold_data_until_full = 1'b0;
  bit in_reset = 1'b1;

  // time-out knobs: the die refuses requests, sends a number of beats and goes silent, sends
  // beats while the stream is in fault, or pauses a little short of the limit
  bit req_stuck = 1'b0;
  int serve_limit = -1;
  bit late_beats = 1'b0;
  int unsigned long_gap_pct = 0;
  bit fault_expected = 1'b0;
  bit fault_seen = 1'b0;
  int unsigned stall_run = 0;
  longint limit_cycle = -1;
  int unsigned faults_checked = 0;
  int unsigned cut_senses = 0;
  int unsigned cut_fills = 0;
  int unsigned late_taken = 0;
  int unsigned long_gaps = 0;

  group_c groups[$];
  group_c widest_groups[$];
  group_c cycle_groups[$];
  int unsigned next_group = 0;
  int unsigned next_widest = 0;

  sense_c plan_q[$];
  sense_c nand_q[$];
  sense_c serve_q[$];
  sense_c col_q[$];
  sense_c done_q[$];

  int unsigned errors = 0;
  string test_name = WIDEST ? "test-comb-widest" : "test-comb";
  int unsigned senses_taken = 0;
  int unsigned cols_checked = 0;
  int unsigned soft_cols_checked = 0;
  int unsigned dones_checked = 0;
  int unsigned soft_groups_checked[SETS];
  int unsigned widest_short_checked = 0;
  int unsigned widest_z256_checked = 0;
  int unsigned widest_error_groups = 0;
  int unsigned widest_final_one = 0;
  int unsigned widest_final_last = 0;
  int unsigned widest_middle_one = 0;
  int unsigned widest_middle_last = 0;
  int unsigned widest_writes_after_take = 0;
  int unsigned widest_group_writes = 0;
  int unsigned error_cols_seen = 0;
  int unsigned soft_error_groups = 0;
  int unsigned faults_served[FAULT_KINDS];
  int unsigned group_writes = 0;
  int unsigned stall_cycles = 0;
  int unsigned full_seen = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned cycle = 0;

  // the table slot the data server is offering a center beat for, kept out of the churn
  bit pin_valid = 1'b0;
  int pin_page;
  int pin_set;
  int pin_group;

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

  function automatic llr_table_widest_t random_table();
    llr_table_widest_t entries;
    for (int e = 0; e < REGIONS; e++) entries[e] = LLR_W'(int'($urandom_range(30)) - 15);
    return entries;
  endfunction

  // a set of 0 or 1 takes the low eight entries
  task automatic write_table(input int page, input int set, input int group,
                             input llr_table_widest_t entries);
    if (set == SET_WIDEST) begin
      hif_comb_llr_widest[page][group] <= entries;
    end else begin
      hif_comb_llr[page][set][group] <= entries[REGIONS_NARROW-1:0];
    end
  endtask

  `include "grl_comb_tb_plan.svh"

  function automatic int z_of(sense_c s);
    return s.sense.geom.z512 ? Z_MAX : Z_HALF;
  endfunction

  function automatic int s_of(sense_c s);
    return int'(s.sense.geom.shorten) * Z_HALF;
  endfunction

  // reference column: page bits or the model's llrs, and the shortening rule
  task automatic expected_column(input sense_c s, input int c, output logic [Z_MAX-1:0] hard,
                                 output logic [Z_MAX-1:0][LLR_W-1:0] llr, output bit error,
                                 output bit first, output bit last);
    int z = z_of(s);
    int shorten_bits = s_of(s);
    int n_cols = int'(s.sense.geom.n_cols);
    hard  = '0;
    llr   = '0;
    error = s.prior_fault;
    for (int lane = 0; lane < z; lane++) begin
      int n = c * z + lane;
      if (n >= shorten_bits) begin
        int p = n - shorten_bits;
        if (s.group != null) begin
          hard[lane] = s.group.sense_beat[0][p/NAND_BEAT_W][p%NAND_BEAT_W];
          llr[lane]  = s.group.llr_beat[p/NAND_BEAT_W][LLR_W*(p%NAND_BEAT_W)+:LLR_W];
        end else begin
          hard[lane] = s.beat[p/NAND_BEAT_W][p%NAND_BEAT_W];
          llr[lane]  = hard[lane] ? LLR_ONE : LLR_ZERO;
        end
        if (s.fault_of(p / NAND_BEAT_W)) error = 1'b1;
      end else begin
        llr[lane] = LLR_ZERO;
      end
    end
    first = (c == shorten_bits / z);
    last  = (c == n_cols - 1);
    if (last && s.any_fault()) error = 1'b1;
  endtask

  // a cut sense counts the ones of the beats it took before the cut
  function automatic int ones_of(sense_c s);
    int ones = 0;
    foreach (s.beat[b]) if (!s.cut || b < s.served) ones += $countones(s.beat[b]);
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

  `include "grl_comb_tb_drive.svh"

  `include "grl_comb_tb_check.svh"

  task automatic run_fault(input string phase);
    int unsigned start = cycle;
    fault_expected = 1'b1;
    while (!fault_seen) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf("%s: no fault", phase));
        $finish;
      end
    end
    start = cycle;
    while (comb_seq_cutting || cut_pending()) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: cut not finished", phase));
        $finish;
      end
    end
    repeat (20) @(posedge clk);
    $display("%s: time-out at cycle %0d, queue %0d, beat %0d", phase, cycle, u_dut.queue_count,
             u_dut.beat_q);
    // the die is reset before the clear
    req_stuck   = 1'b0;
    serve_limit = -1;
    late_beats  = 1'b0;
    @(posedge clk);
    hif_comb_fault_clear <= 1'b1;
    @(posedge clk);
    hif_comb_fault_clear <= 1'b0;
    @(negedge clk);
    if (comb_seq_fault) fail($sformatf("%s: fault not cleared", phase));
    fault_seen = 1'b0;
    fault_expected = 1'b0;
    faults_checked++;
  endtask

  // the die sends this many beats of the planned senses and then goes silent
  function automatic int beats_planned(int senses);
    int total = 0;
    for (int i = 0; i < senses && i < plan_q.size(); i++) total += plan_q[i].beat.size();
    return total;
  endfunction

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

  // hard senses and soft groups mixed
  task automatic plan(int count, int error_pct, int soft_pct = 0);
    for (int i = 0; i < count; i++) begin
      if (chance(soft_pct)) begin
        plan_group(error_pct / 4, 1'b0);
      end else begin
        fault_e kind = FAULT_NONE;
        if (chance(error_pct)) kind = fault_e'(FAULT_ERROR_ONE + $urandom % 3);
        plan_q.push_back(make_sense(random_shape(), kind));
      end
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
    pin_valid = 1'b0;
    req_stuck = 1'b0;
    serve_limit = -1;
    late_beats = 1'b0;
    fault_seen = 1'b0;
    fault_expected = 1'b0;
    rst_n <= 1'b1;
  endtask

  // one group of the default code at full rate, from its first sense taken to its end
  task automatic measure_group(input group_c group, output int unsigned cycles);
    sense_c first;
    sense_c final_sense;
    plan_group_of(group, 0, 1'b0);
    first = plan_q[plan_q.size()-group.g];
    final_sense = plan_q[plan_q.size()-1];
    wait_drained($sformatf("cycles of %0d senses", group.g));
    cycles = final_sense.done_cycle - first.taken_cycle;
    if (final_sense.last_col_cycle > final_sense.done_cycle) begin
      cycles = final_sense.last_col_cycle - first.taken_cycle;
    end
  endtask

  // the fixed latency is that of the 3-sense group, and the wider groups may add only their beats
  task automatic run_cycles();
    // a limit of the testbench's own, since no latency figure is specified
    localparam int unsigned LATENCY_MAX = 16;
    int unsigned cycles  [SETS];
    int unsigned beats;
    int unsigned latency;
    req_ready_pct = 100;
    data_gap_pct = 0;
    col_ready_pct = 100;
    sense_gap_pct = 0;
    table_churn_pct = 0;
    page_gap_pct = 0;
    stall_cycles = 0;
    beats = beats_of(cycle_groups[0].shape);
    foreach (cycle_groups[i]) begin
      if (beats_of(cycle_groups[i].shape) != beats) fail("cycle groups of different pages");
      measure_group(cycle_groups[i], cycles[cycle_groups[i].set_index()]);
    end
    if (cycles[0] < SENSES_NARROW * beats) begin
      fail($sformatf("3-sense group in %0d cycles, fewer than its beats", cycles[0]));
    end
    latency = cycles[0] - SENSES_NARROW * beats;
    $display(
        "comb-cycles: %0d beats a sense, latency %0d cycles (3-sense group, %0d cycles), limit %0d",
        beats, latency, cycles[0], LATENCY_MAX);
    $display("comb-cycles: 7-sense group %0d cycles, bound %0d", cycles[1],
             SENSES_WIDE * beats + latency);
    $display("comb-cycles: 15-sense group %0d cycles, bound %0d", cycles[SET_WIDEST],
             SENSES_WIDEST * beats + latency);
    $display("comb-cycles: data channel stalls %0d", stall_cycles);
    if (latency > LATENCY_MAX) begin
      fail($sformatf("3-sense group latency %0d cycles, over %0d", latency, LATENCY_MAX));
    end
    if (cycles[1] > SENSES_WIDE * beats + latency) fail("7-sense group over its bound");
    if (cycles[SET_WIDEST] > SENSES_WIDEST * beats + latency) fail("15-sense group over its bound");
    if (stall_cycles != 0) fail("combiner stalled the data channel");
    page_gap_pct = 100;
  endtask

  // every page starts in the cycle after the last beat of the one before
  task automatic run_gapless();
    page_gap_pct = 0;
    req_ready_pct = 100;
    data_gap_pct = 0;
    col_ready_pct = 100;
    sense_gap_pct = 0;
    table_churn_pct = 20;
    stall_cycles = 0;
    foreach (shapes[i]) begin
      plan_q.push_back(make_sense(shapes[i], FAULT_NONE));
      plan_q.push_back(make_sense(shapes[(i+3)%shapes.size()], FAULT_NONE));
    end
    for (int i = 0; i < 2 * shapes.size(); i++) begin
      plan_group(0, 1'b0);
      if (WIDEST) plan_widest(0, 1'b0);
      plan_q.push_back(make_sense(random_shape(), FAULT_NONE));
    end
    wait_drained("gapless");
    if (stall_cycles != 0) begin
      fail($sformatf("gapless: data channel stalled for %0d cycles", stall_cycles));
    end

    col_ready_pct = 40;
    plan(24, 20, 50);
    if (WIDEST) for (int i = 0; i < 4; i++) plan_widest(20, 1'b0);
    wait_drained("gapless with backpressure");
    page_gap_pct = 100;
  endtask

  task automatic finish();
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  endtask

  initial begin
    string path;
    int unsigned expected_faults;
    void'($value$plusargs("test=%s", test_name));
    foreach (soft_groups_checked[i]) soft_groups_checked[i] = 0;
    foreach (faults_served[i]) faults_served[i] = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL %s: no +vectors= file", test_name);
      $fatal(1);
    end
    load_groups(path, groups);
    if (WIDEST) begin
      if (!$value$plusargs("widest=%s", path) || !$value$plusargs("cycles=%s", path)) begin
        $display("FAIL %s: no +widest= or +cycles= file", test_name);
        $fatal(1);
      end
      void'($value$plusargs("widest=%s", path));
      load_groups(path, widest_groups);
      void'($value$plusargs("cycles=%s", path));
      load_groups(path, cycle_groups);
    end
    for (int p = 0; p < PAGE_TYPES; p++) begin
      for (int t = 0; t < SETS; t++) begin
        for (int g = 0; g < WL_GROUPS; g++) write_table(p, t, g, random_table());
      end
    end

    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    if (!$value$plusargs("mode=%s", path)) path = "full";
    if (path == "cycles" && WIDEST) begin
      run_cycles();
      finish();
    end else if (path == "gapless") begin
      run_gapless();
      $display("senses %0d, columns %0d (soft %0d), soft groups of 3: %0d, of 7: %0d, of 15: %0d",
               senses_taken, cols_checked, soft_cols_checked, soft_groups_checked[0],
               soft_groups_checked[1], soft_groups_checked[SET_WIDEST]);
      if (soft_groups_checked[0] == 0 || soft_groups_checked[1] == 0
          || (WIDEST && soft_groups_checked[SET_WIDEST] == 0)) begin
        fail("gapless: a group size was not checked");
      end
      finish();
    end else if (path != "full") begin
      $display("FAIL %s: unknown mode %s", test_name, path);
      $fatal(1);
    end

    // random traffic with gaps, backpressure and a full sense queue at the start
    req_ready_pct = 70;
    data_gap_pct = 30;
    col_ready_pct = 60;
    sense_gap_pct = 20;
    table_churn_pct = 20;
    hold_data_until_full = 1'b1;
    plan(40, 40);
    wait_drained("random");
    if (full_seen == 0) begin
      fail("the sense queue never filled");
    end

    // soft groups of 3 and 7 senses between hard reads, tables written at random
    plan(40, 0, 50);
    wait_drained("soft");

    // heavy column backpressure
    col_ready_pct = 10;
    data_gap_pct  = 5;
    plan(8, 30, 40);
    wait_drained("backpressure");

    // nand errors inside soft groups, tag and last flag faults on hard and soft senses
    col_ready_pct = 70;
    data_gap_pct  = 10;
    for (int i = 0; i < 12; i++) plan_group(30, 1'b0);
    for (int i = 0; i < 12; i++) plan_group(30, 1'b1);
    for (int i = 0; i < 18; i++)
    plan_q.push_back(make_sense(random_shape(), fault_e'(FAULT_TAG + i % 3)));
    wait_drained("faults");

    // full rate: one beat per cycle, no stall
    req_ready_pct = 100;
    data_gap_pct  = 0;
    col_ready_pct = 100;
    sense_gap_pct = 0;
    stall_cycles  = 0;
    for (int i = 0; i < 6; i++) plan_q.push_back(make_sense(shapes[i%shapes.size()], FAULT_NONE));
    for (int i = 0; i < 6; i++) plan_group(0, 1'b0);
    wait_drained("full rate");
    if (stall_cycles != 0) begin
      fail($sformatf("full rate: data channel stalled for %0d cycles", stall_cycles));
    end

    if (WIDEST) begin
      // 15-sense groups on every shape between hard reads and narrower groups
      req_ready_pct = 80;
      data_gap_pct = 10;
      col_ready_pct = 80;
      sense_gap_pct = 10;
      table_churn_pct = 20;
      for (int i = 0; i < widest_groups.size(); i++) begin
        plan_widest(0, 1'b0);
        if (i % 3 == 0) plan(2, 0, 50);
      end
      wait_drained("widest");

      // data channel held back by the column sink, and a slow die
      col_ready_pct = 10;
      data_gap_pct  = 40;
      for (int i = 0; i < 3; i++) plan_widest(0, 1'b0);
      wait_drained("widest backpressure");

      // an error or channel fault in a middle sense of the group
      col_ready_pct = 70;
      data_gap_pct  = 10;
      for (int i = 0; i < 4; i++) plan_widest(0, 1'b0, 1 + $urandom % (SENSES_WIDEST - 2));
      for (int i = 0; i < 4; i++) plan_widest(0, 1'b1, 1 + $urandom % (SENSES_WIDEST - 2));
      plan_widest(0, 1'b0, SENSES_WIDEST - 1);
      wait_drained("widest faults");

      // LLR_WIDEST written as the center's first beat is taken and during the group
      table_churn_pct = 50;
      write_after_take_pct = 100;
      for (int i = 0; i < 6; i++) plan_widest(0, 1'b0);
      wait_drained("widest table writes");
      write_after_take_pct = 0;
      table_churn_pct = 20;
      if (widest_writes_after_take == 0 || widest_group_writes == 0) begin
        fail("no LLR_WIDEST write fell inside a group");
      end

      // groups of 3, 7 and 15 senses back to back at full rate
      req_ready_pct = 100;
      data_gap_pct  = 0;
      col_ready_pct = 100;
      sense_gap_pct = 0;
      stall_cycles  = 0;
      for (int i = 0; i < 4; i++) begin
        group_c narrow;
        group_c wide;
        narrow = null;
        wide   = null;
        foreach (groups[j]) begin
          if (groups[(j+i)%groups.size()].g == SENSES_NARROW && narrow == null) begin
            narrow = groups[(j+i)%groups.size()];
          end
          if (groups[(j+i)%groups.size()].g == SENSES_WIDE && wide == null) begin
            wide = groups[(j+i)%groups.size()];
          end
        end
        plan_group_of(narrow, 0, 1'b0);
        plan_group_of(wide, 0, 1'b0);
        plan_widest(0, 1'b0);
        plan_group_of(narrow, 0, 1'b0);
        plan_widest(0, 1'b0);
        plan_group_of(wide, 0, 1'b0);
      end
      wait_drained("mixed sizes");
      if (stall_cycles != 0) begin
        fail($sformatf("mixed sizes: data channel stalled for %0d cycles", stall_cycles));
      end

      run_cycles();
    end

    // reset in mid traffic, then a sense in the first cycle after reset
    req_ready_pct = 80;
    data_gap_pct  = 20;
    col_ready_pct = 70;
    plan(6, 30, 50);
    repeat (300) @(posedge clk);
    apply_reset(4);
    plan(1, 0);
    in_reset = 1'b0;
    @(posedge clk);
    plan(6, 30, 50);
    wait_drained("after reset");

    // time-out with a small limit, pauses a little short of it never timing out
    hif_comb_timeout = 64;
    req_ready_pct = 100;
    data_gap_pct = 0;
    col_ready_pct = 100;
    sense_gap_pct = 0;
    table_churn_pct = 0;
    long_gap_pct = 5;
    plan(10, 0, 30);
    wait_drained("pauses");
    long_gap_pct = 0;
    if (long_gaps == 0) fail("no pause short of the limit");

    // a die that never accepts, so the offered request is withdrawn
    req_stuck = 1'b1;
    plan(3, 0);
    run_fault("never accepts");
    wait_drained("after never accepts");

    // a die that accepts and never answers, beats sent in fault are dropped
    serve_limit = 0;
    late_beats  = 1'b1;
    plan(3, 0, 40);
    run_fault("never answers");
    wait_drained("after never answers");

    // stops in the middle of a hard page, then in the second sense of a soft group, then in the
    // final sense of a soft group
    plan_q.push_back(make_sense(shapes[0], FAULT_NONE));
    plan(2, 0);
    serve_limit = 10;
    run_fault("mid page");
    wait_drained("after mid page");
    plan_group(0, 1'b0);
    serve_limit   = plan_q[0].beat.size() + plan_q[0].beat.size() / 2;
    col_ready_pct = 60;
    run_fault("mid group");
    wait_drained("after mid group");
    plan_group(0, 1'b0);
    serve_limit = beats_planned(plan_q.size() - 1) + 3;
    late_beats  = 1'b1;
    run_fault("mid final pass");
    col_ready_pct = 100;
    wait_drained("after mid final pass");

    // a 15-sense group cut in its eighth sense, and another in its final sense
    if (WIDEST) begin
      plan_widest(0, 1'b0);
      serve_limit   = 7 * plan_q[0].beat.size() + plan_q[0].beat.size() / 2;
      col_ready_pct = 60;
      run_fault("widest mid group");
      wait_drained("after widest mid group");
      plan_widest(0, 1'b0);
      serve_limit = beats_planned(plan_q.size() - 1) + 5;
      late_beats  = 1'b1;
      run_fault("widest mid final pass");
      col_ready_pct = 100;
      wait_drained("after widest mid final pass");
    end

    // an early last flag and then silence, the beats still counted
    begin
      sense_c s;
      s = make_sense(shapes[2], FAULT_NONE);
      s.last_bad[5] = 1'b1;
      plan_q.push_back(s);
      plan(1, 0);
      serve_limit = 6;
      run_fault("early last");
      wait_drained("after early last");
    end

    // reset in fault, then a sense in the first cycle after reset
    serve_limit = 0;
    fault_expected = 1'b1;
    plan(2, 0);
    while (!fault_seen) @(posedge clk);
    repeat (5) @(posedge clk);
    apply_reset(3);
    plan(1, 0);
    in_reset = 1'b0;
    @(negedge clk);
    if (comb_seq_fault) fail("fault kept through reset");
    plan(3, 0, 30);
    wait_drained("after reset in fault");
    hif_comb_timeout = NAND_TIMEOUT_RESET;

    // the error flag alone in the final sense and in a middle sense of a 15-sense group, on a beat
    // before the last and on the last beat
    // these groups are planned last, so that every draw of the phases before stays as it was
    if (WIDEST) begin
      col_ready_pct = 70;
      data_gap_pct  = 10;
      for (int i = 0; i < 2; i++) begin
        plan_widest(0, 1'b0, SENSES_WIDEST - 1, FAULT_ERROR_ONE);
        plan_widest(0, 1'b0, SENSES_WIDEST - 1, FAULT_ERROR_LAST);
        plan_widest(0, 1'b0, 1 + $urandom % (SENSES_WIDEST - 2), FAULT_ERROR_ONE);
        plan_widest(0, 1'b0, 1 + $urandom % (SENSES_WIDEST - 2), FAULT_ERROR_LAST);
      end
      wait_drained("widest error flags");
    end

    expected_faults = WIDEST ? 8 : 6;
    $display("time-outs %0d, senses cut %0d, pages filled %0d, beats dropped in fault %0d",
             faults_checked, cut_senses, cut_fills, late_taken);
    if (faults_checked != expected_faults || cut_fills < (WIDEST ? 3 : 2) || late_taken == 0) begin
      fail("time-out cases not reached");
    end

    $display(
        "senses %0d, columns %0d (soft %0d), done events %0d, error columns %0d, deepest queue %0d",
        senses_taken, cols_checked, soft_cols_checked, dones_checked, error_cols_seen,
        max_outstanding);
    $display("soft groups of 3: %0d, of 7: %0d, with errors: %0d, table writes inside a group: %0d",
             soft_groups_checked[0], soft_groups_checked[1], soft_error_groups, group_writes);
    $display("error beats %0d, tag faults %0d, early last %0d, missing last %0d",
             faults_served[FAULT_ERROR_ONE], faults_served[FAULT_TAG],
             faults_served[FAULT_LAST_EARLY], faults_served[FAULT_LAST_MISSING]);
    if (error_cols_seen == 0) fail("no column carried the error flag");
    if (soft_groups_checked[0] == 0 || soft_groups_checked[1] == 0) begin
      fail("soft groups of both sizes were not checked");
    end
    if (soft_error_groups == 0) fail("no soft group ended with an error");
    if (group_writes == 0) fail("no table write fell inside a group");
    if (faults_served[FAULT_TAG] == 0 || faults_served[FAULT_LAST_EARLY] == 0
        || faults_served[FAULT_LAST_MISSING] == 0) begin
      fail("a channel fault kind was never served");
    end
    if (WIDEST) begin
      $display(
          "15-sense groups %0d (shortened %0d, Z = 256 %0d, with errors %0d), LLR_WIDEST writes inside a group %0d, at the center's first beat %0d",
          soft_groups_checked[SET_WIDEST], widest_short_checked, widest_z256_checked,
          widest_error_groups, widest_group_writes, widest_writes_after_take);
      if (soft_groups_checked[SET_WIDEST] < widest_groups.size() || widest_short_checked == 0
          || widest_z256_checked == 0 || widest_error_groups == 0) begin
        fail("15-sense cases not reached");
      end
      $display(
          "15-sense groups with one error flag: final sense %0d on a beat, %0d on the last beat, middle sense %0d on a beat, %0d on the last beat",
          widest_final_one, widest_final_last, widest_middle_one, widest_middle_last);
      if (widest_final_one == 0 || widest_final_last == 0 || widest_middle_one == 0
          || widest_middle_last == 0) begin
        fail("a 15-sense error flag case not reached");
      end
    end else if (soft_groups_checked[SET_WIDEST] != 0) begin
      fail("15-sense group in the client build");
    end
    finish();
  end

  initial begin
    #(64'd10 * TIMEOUT_CYCLES * 8);
    $display("FAIL %s: global time-out", test_name);
    $fatal(1);
  end

endmodule
