module grl_chk_tb;
  import grl_pkg::*;

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_WORDS = 8 + EDGE_MAX;
  localparam int unsigned MAX_CODEWORDS = 512;
  localparam int unsigned META_WORDS = 5;
  localparam int unsigned MAX_COLUMNS = MAX_CODEWORDS * NB_MAX;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned DEFAULT_SLOT = 0;
  // the default code's 220 edges take 110 slots, a few cycles more go to the start and the window
  localparam int unsigned DEFAULT_CYCLES_MAX = 116;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic disp_chk_col_valid = 1'b0;
  drain_col_t disp_chk_col = '0;
  logic chk_disp_col_ready;
  logic chk_disp_verdict_valid;
  chk_verdict_t chk_disp_verdict;
  logic chk_ct_load_valid;
  ct_load_req_t chk_ct_load_req;
  logic ct_chk_load_ready = 1'b0;
  logic ct_chk_beat_valid = 1'b0;
  ct_load_beat_t ct_chk_beat = '0;
  code_rec_t ct_chk_rec = '0;
  logic ct_chk_inval_valid = 1'b0;
  logic ct_chk_inval_bank = 1'b0;

  grl_chk u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_chk_col_valid    (disp_chk_col_valid),
      .disp_chk_col          (disp_chk_col),
      .chk_disp_col_ready    (chk_disp_col_ready),
      .chk_disp_verdict_valid(chk_disp_verdict_valid),
      .chk_disp_verdict      (chk_disp_verdict),
      .chk_ct_load_valid     (chk_ct_load_valid),
      .chk_ct_load_req       (chk_ct_load_req),
      .ct_chk_load_ready     (ct_chk_load_ready),
      .ct_chk_beat_valid     (ct_chk_beat_valid),
      .ct_chk_beat           (ct_chk_beat),
      .ct_chk_rec            (ct_chk_rec),
      .ct_chk_inval_valid    (ct_chk_inval_valid),
      .ct_chk_inval_bank     (ct_chk_inval_bank)
  );

  always #5 clk = ~clk;

  logic [31:0] code_mem[SLOTS*SLOT_WORDS];
  logic [31:0] meta_mem[1+META_WORDS*MAX_CODEWORDS];
  logic [Z_MAX-1:0] col_mem[MAX_COLUMNS];

  typedef struct {
    int slot;
    code_ref_t code;
    logic [TAG_W-1:0] tag;
    int weight;
    bit syn_zero;
    bit crc_ok;
    int col_base;
  } codeword_t;

  codeword_t codewords[$];
  codeword_t expected_queue[$];
  int slot_of_ref[16];
  code_ref_t ref_of_slot[SLOTS];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned verdicts = 0;
  int unsigned loads = 0;
  int unsigned decoy_beats = 0;
  int unsigned invals = 0;
  bit in_reset = 1'b1;
  bit busy_responder = 1'b0;

  int unsigned col_gap_pct = 0;
  int unsigned load_delay_max = 4;
  int unsigned decoy_pct = 0;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic code_rec_t record_of(int slot);
    logic [CT_REC_WORDS-1:0][CT_WORD_W-1:0] words;
    for (int w = 0; w < CT_REC_WORDS; w++) words[w] = code_mem[slot*SLOT_WORDS+w];
    return rec_decode(words);
  endfunction

  // list words keep the table layout at every lane count, the shift field is cut to SHIFT_W
  function automatic edge_t edge_of(logic [31:0] word);
    edge_t entry;
    entry.last  = word[19];
    entry.row   = word[18:16];
    entry.col   = word[15:9];
    entry.shift = SHIFT_W'(word[8:0]);
    return entry;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(64'd10 * 4 * TIMEOUT_CYCLES);
    $display("FAIL test-chk: global time-out, %0d verdicts, %0d pending, load valid %0b", verdicts,
             expected_queue.size(), chk_ct_load_valid);
    $fatal(1);
  end

  bit load_seen = 1'b0;

  always @(negedge clk) load_seen = chk_ct_load_valid;

  int unsigned resets = 0;

  always @(negedge rst_n) resets++;

  // code table responder: one load at a time, beats back to back, other clients' beats between loads
  initial begin
    forever begin
      @(posedge clk);
      ct_chk_load_ready <= 1'b0;
      ct_chk_beat_valid <= 1'b0;
      if (in_reset) begin
        busy_responder = 1'b0;
      end else if (load_seen) begin
        int slot;
        code_rec_t rec;
        int edges;
        ct_load_req_t request;
        int unsigned resets_seen;
        resets_seen = resets;
        busy_responder = 1'b1;
        repeat ($urandom % (load_delay_max + 1)) @(posedge clk);
        // a reset in mid traffic withdraws the request, so it is dropped unanswered
        if (in_reset || resets != resets_seen) begin
          busy_responder = 1'b0;
          continue;
        end
        ct_chk_load_ready <= 1'b1;
        @(negedge clk);
        if (in_reset || resets != resets_seen) begin
          busy_responder = 1'b0;
          continue;
        end
        if (!chk_ct_load_valid) fail("load request dropped before ready");
        request = chk_ct_load_req;
        @(posedge clk);
        ct_chk_load_ready <= 1'b0;
        if (request.list != LIST_COLUMN) fail("load asks for the layer list");
        slot = slot_of_ref[request.code];
        if (slot < 0) begin
          fail($sformatf("load of unknown code %0d", request.code));
          slot = 0;
        end
        loads++;
        rec   = record_of(slot);
        edges = int'(rec.edges);
        repeat ($urandom % (load_delay_max + 1)) @(posedge clk);
        for (int e = 0; e < edges && !in_reset; e++) begin
          ct_chk_beat_valid <= 1'b1;
          ct_chk_beat.client <= CT_CLIENT_W'(CT_CLIENT_CHK);
          ct_chk_beat.first <= (e == 0);
          ct_chk_beat.last <= (e == edges - 1);
          ct_chk_beat.index <= EDGE_IDX_W'(e);
          ct_chk_beat.edge_entry <= edge_of(code_mem[slot*SLOT_WORDS+8+e]);
          ct_chk_rec <= rec;
          @(posedge clk);
        end
        ct_chk_beat_valid <= 1'b0;
        busy_responder = 1'b0;
      end else if (chance(decoy_pct)) begin
        ct_chk_beat_valid <= 1'b1;
        ct_chk_beat.client <= CT_CLIENT_W'(CT_CLIENT_HDEC);
        ct_chk_beat.first <= 1'($urandom);
        ct_chk_beat.last <= 1'($urandom);
        ct_chk_beat.index <= EDGE_IDX_W'($urandom);
        ct_chk_beat.edge_entry <= edge_t'($urandom);
        ct_chk_rec <= record_of($urandom % SLOTS);
        decoy_beats++;
      end
    end
  end

  // drain side: one codeword after another, columns in order, driven at the falling edge
  task automatic send_codeword(codeword_t codeword);
    code_rec_t rec = record_of(codeword.slot);
    int n_cols = int'(rec.n_cols);
    for (int c = 0; c < n_cols && !in_reset; c++) begin
      if (chance(col_gap_pct)) begin
        disp_chk_col_valid = 1'b0;
        repeat (1 + $urandom % 3) @(negedge clk);
      end
      disp_chk_col_valid = 1'b1;
      disp_chk_col.tag = codeword.tag;
      disp_chk_col.code = ref_of_slot[codeword.slot];
      disp_chk_col.geom.z512 = rec.z512;
      disp_chk_col.geom.n_cols = rec.n_cols;
      disp_chk_col.geom.m_rows = rec.m_rows;
      disp_chk_col.geom.shorten = rec.shorten;
      disp_chk_col.first = (c == 0);
      disp_chk_col.last = (c == n_cols - 1);
      disp_chk_col.col = COL_W'(c);
      disp_chk_col.bits = col_mem[codeword.col_base+c];
      disp_chk_col.corrected = CORRECTED_W'($urandom);
      while (!chk_disp_col_ready && !in_reset) @(negedge clk);
      @(negedge clk);
    end
    disp_chk_col_valid = 1'b0;
  endtask

  int unsigned verdict_cycle[$];

  always @(negedge clk) begin
    if (!in_reset && chk_disp_verdict_valid) begin
      if (expected_queue.size() == 0) begin
        fail("verdict without a codeword");
      end else begin
        codeword_t codeword;
        codeword = expected_queue.pop_front();
        if (chk_disp_verdict.tag != codeword.tag || chk_disp_verdict.syn_zero != codeword.syn_zero
            || chk_disp_verdict.crc_ok != codeword.crc_ok || int'(chk_disp_verdict.weight) != codeword.weight) begin
          fail($sformatf(
               "codeword of slot %0d tag %0d: got tag %0d syn_zero %0b crc_ok %0b weight %0d, expected syn_zero %0b crc_ok %0b weight %0d",
               codeword.slot,
               codeword.tag,
               chk_disp_verdict.tag,
               chk_disp_verdict.syn_zero,
               chk_disp_verdict.crc_ok,
               chk_disp_verdict.weight,
               codeword.syn_zero,
               codeword.crc_ok,
               codeword.weight
               ));
        end
        verdicts++;
        verdict_cycle.push_back(cycle);
      end
    end
  end

  // sampled a step after the edge, because the reset in mid traffic falls on a falling edge and the
  // outputs clear in that same time step
  always @(negedge clk) begin
    #1;
    if (!rst_n && (chk_disp_col_ready || chk_disp_verdict_valid || chk_ct_load_valid)) begin
      fail("port active during reset");
    end
  end

  task automatic wait_verdicts(string phase);
    int unsigned start = cycle;
    while (expected_queue.size() > 0) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf("%s: timed out with %0d verdicts missing", phase, expected_queue.size()));
        $display("FAIL test-chk: %0d errors", errors);
        $fatal(1);
      end
    end
  endtask

  // the rewritten bank swaps its two codes between their indices, so a stale copy gives wrong verdicts
  function automatic void rewrite_bank(logic bank);
    int first_slot = -1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (ref_of_slot[slot].bank == bank) begin
        if (first_slot < 0) begin
          first_slot = slot;
        end else begin
          code_ref_t swapped = ref_of_slot[slot];
          ref_of_slot[slot] = ref_of_slot[first_slot];
          ref_of_slot[first_slot] = swapped;
          slot_of_ref[ref_of_slot[slot]] = slot;
          slot_of_ref[ref_of_slot[first_slot]] = first_slot;
        end
      end
    end
  endfunction

  task automatic run(int first, int count, int inval_pct, string phase);
    for (int i = first; i < first + count; i++) begin
      if (chance(inval_pct)) begin
        // let the checker go idle first, as a bank is written only while no job uses it
        wait_verdicts(phase);
        while (busy_responder || chk_ct_load_valid) @(negedge clk);
        ct_chk_inval_valid = 1'b1;
        ct_chk_inval_bank  = 1'($urandom);
        rewrite_bank(ct_chk_inval_bank);
        @(negedge clk);
        ct_chk_inval_valid = 1'b0;
        invals++;
      end
      expected_queue.push_back(codewords[i]);
      send_codeword(codewords[i]);
    end
    wait_verdicts(phase);
  endtask

  // load policy: a code is loaded only when neither local copy holds it valid
  int unsigned policy_pick[SLOTS];
  int held[$];

  task automatic inval_bank(logic bank);
    wait_verdicts("policy");
    while (busy_responder || chk_ct_load_valid) @(negedge clk);
    ct_chk_inval_valid = 1'b1;
    ct_chk_inval_bank  = bank;
    rewrite_bank(bank);
    @(negedge clk);
    ct_chk_inval_valid = 1'b0;
    invals++;
    for (int k = held.size() - 1; k >= 0; k--) begin
      if (ref_of_slot[held[k]].bank == bank) held.delete(k);
    end
  endtask

  // a sequence over exactly two codes: each one not held is loaded once, then both are held
  task automatic policy_run(int slots[$]);
    int loads_before;
    int uses[$];
    int expected;
    uses = slots.unique();
    if (uses.size() != 2) begin
      fail("policy sequence must use two codes");
      return;
    end
    expected = 0;
    foreach (uses[k]) begin
      int found[$];
      found = held.find_index(x) with (x == uses[k]);
      if (found.size() == 0) expected++;
    end
    loads_before = loads;
    foreach (slots[k]) begin
      int seen = 0;
      int pick = -1;
      for (int i = 0; i < codewords.size() && pick < 0; i++) begin
        if (codewords[i].slot == slots[k]) begin
          if (seen == int'(policy_pick[slots[k]] % 8)) pick = i;
          seen++;
        end
      end
      policy_pick[slots[k]]++;
      expected_queue.push_back(codewords[pick]);
      send_codeword(codewords[pick]);
    end
    wait_verdicts("policy");
    if (int'(loads - loads_before) != expected) begin
      fail($sformatf(
           "sequence of %0d codewords made %0d code loads, policy allows %0d",
           slots.size(),
           loads - loads_before,
           expected
           ));
    end
    held = uses;
  endtask

  initial begin
    int count;
    int col_base = 0;
    int loads_before;
    int random_count;
    string vector_dir;
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/combchk/chk/vectors";
    $readmemh({vector_dir, "/codes.hex"}, code_mem);
    $readmemh({vector_dir, "/cw_meta.hex"}, meta_mem);
    $readmemh({vector_dir, "/cw_cols.hex"}, col_mem);
    count = int'(meta_mem[0]);
    if (count == 0 || count > MAX_CODEWORDS) begin
      $display("FAIL test-chk: no vectors");
      $fatal(1);
    end
    for (int r = 0; r < 16; r++) slot_of_ref[r] = -1;
    for (int i = 0; i < count; i++) begin
      codeword_t codeword;
      code_rec_t rec;
      codeword.slot = int'(meta_mem[1+META_WORDS*i]);
      codeword.code = code_ref_t'(meta_mem[2+META_WORDS*i][3:0]);
      codeword.tag = TAG_W'(meta_mem[3+META_WORDS*i]);
      codeword.weight = int'(meta_mem[4+META_WORDS*i]);
      codeword.syn_zero = meta_mem[5+META_WORDS*i][0];
      codeword.crc_ok = meta_mem[5+META_WORDS*i][1];
      codeword.col_base = col_base;
      rec = record_of(codeword.slot);
      col_base += int'(rec.n_cols);
      slot_of_ref[codeword.code] = codeword.slot;
      ref_of_slot[codeword.slot] = codeword.code;
      codewords.push_back(codeword);
    end
    if (col_base > MAX_COLUMNS) begin
      $display("FAIL test-chk: too many columns");
      $fatal(1);
    end

    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    in_reset = 1'b0;

    // mixed codes with gaps, loads and invalidations, other clients' beats on the bus
    random_count = count - 8;
    col_gap_pct = 25;
    decoy_pct = 30;
    run(0, random_count / 2, 15, "random");

    // reset in mid traffic: the copies are lost and must be loaded again
    fork
      begin
        for (int i = random_count / 2; i < random_count / 2 + 3 && !in_reset; i++) begin
          expected_queue.push_back(codewords[i]);
          send_codeword(codewords[i]);
        end
      end
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    // the sender is stopped here, because one left in a column gap would drive again after reset
    disable fork;
    in_reset = 1'b1;
    rst_n = 1'b0;
    disp_chk_col_valid = 1'b0;
    repeat (3) @(negedge clk);
    expected_queue.delete();
    rst_n = 1'b1;
    in_reset = 1'b0;
    run(random_count / 2 + 3, random_count - random_count / 2 - 3, 15, "after reset");

    // back to back default codewords at full rate
    col_gap_pct = 0;
    decoy_pct = 0;
    loads_before = loads;
    verdict_cycle.delete();
    run(random_count, 8, 0, "full rate");
    if (verdict_cycle.size() == 8) begin
      int worst;
      worst = 0;
      for (int i = 2; i < 8; i++) begin
        if (int'(verdict_cycle[i] - verdict_cycle[i-1]) > worst) begin
          worst = int'(verdict_cycle[i] - verdict_cycle[i-1]);
        end
      end
      $display("default code: %0d cycles per codeword back to back", worst);
      if (worst > DEFAULT_CYCLES_MAX) begin
        fail($sformatf("default codeword takes %0d cycles, limit %0d", worst, DEFAULT_CYCLES_MAX));
      end
    end

    // load counts: both banks invalidated, then two codes alternating, then one bank at a time
    col_gap_pct = 10;
    decoy_pct   = 10;
    inval_bank(1'b0);
    inval_bank(1'b1);
    held.delete();
    policy_run('{1, 2, 1, 2, 1});
    inval_bank(1'b0);
    policy_run('{2, 1, 2, 1});
    inval_bank(1'b1);
    policy_run('{1, 2, 1, 2});
    inval_bank(1'b0);
    policy_run('{0, 1, 0, 1, 0});
    policy_run('{1, 0, 1});
    inval_bank(1'b1);
    policy_run('{3, 1, 3, 1});

    $display("verdicts %0d, loads %0d, invalidations %0d, other clients' beats %0d", verdicts,
             loads, invals, decoy_beats);
    if (errors != 0) begin
      $display("FAIL test-chk: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-chk");
    $finish;
  end

endmodule
