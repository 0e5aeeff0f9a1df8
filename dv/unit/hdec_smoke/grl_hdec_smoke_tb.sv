module grl_hdec_smoke_tb;
  import grl_pkg::*;

  localparam int unsigned CODES = 8;
  localparam int unsigned D = HDEC_WRITE_DELAY;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned CYCLE_TARGET = 600;

  // flip thresholds per band and band bounds of the test codes
  localparam int TH_SMALL[4] = '{15, 3, 3, 3};
  localparam int TH_LOW[4] = '{15, 2, 2, 2};
  localparam int TH_NEVER[4] = '{15, 15, 15, 15};
  localparam int TH_BANDED[4] = '{15, 2, 3, 4};
  localparam int BOUNDS[3] = '{1, 200, 4000};
  localparam int BOUNDS_LOW[3] = '{1, 20, 60};
  localparam int TH_STEP[4] = '{15, 2, 3, 3};
  localparam int BOUNDS_STEP[3] = '{1, 12, 4000};

  typedef bit [Z_MAX-1:0] column_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // dut ports
  logic disp_hdec_load_valid;
  hdec_load_t disp_hdec_load;
  logic hdec_disp_load_ready;
  logic [HDEC_BANKS-1:0] hdec_disp_bank_free;
  logic hdec_disp_done_valid;
  hdec_done_t hdec_disp_done;
  logic disp_hdec_done_ready;
  logic disp_hdec_cmd_valid;
  hdec_cmd_t disp_hdec_cmd;
  logic hdec_disp_cmd_ready;
  logic hdec_disp_drain_valid;
  drain_col_t hdec_disp_drain;
  logic disp_hdec_drain_ready;
  logic hdec_iter_valid;
  hdec_iter_t hdec_iter;
  logic hdec_ct_load_valid;
  ct_load_req_t hdec_ct_load_req;
  logic ct_hdec_load_ready;
  logic ct_hdec_beat_valid;
  ct_load_beat_t ct_hdec_beat;
  code_rec_t ct_hdec_rec;
  logic ct_hdec_inval_valid;
  logic ct_hdec_inval_bank;

  grl_hdec u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_hdec_load_valid (disp_hdec_load_valid),
      .disp_hdec_load       (disp_hdec_load),
      .hdec_disp_load_ready (hdec_disp_load_ready),
      .hdec_disp_bank_free  (hdec_disp_bank_free),
      .hdec_disp_done_valid (hdec_disp_done_valid),
      .hdec_disp_done       (hdec_disp_done),
      .disp_hdec_done_ready (disp_hdec_done_ready),
      .disp_hdec_cmd_valid  (disp_hdec_cmd_valid),
      .disp_hdec_cmd        (disp_hdec_cmd),
      .hdec_disp_cmd_ready  (hdec_disp_cmd_ready),
      .hdec_disp_drain_valid(hdec_disp_drain_valid),
      .hdec_disp_drain      (hdec_disp_drain),
      .disp_hdec_drain_ready(disp_hdec_drain_ready),
      .hdec_iter_valid      (hdec_iter_valid),
      .hdec_iter            (hdec_iter),
      .hdec_ct_load_valid   (hdec_ct_load_valid),
      .hdec_ct_load_req     (hdec_ct_load_req),
      .ct_hdec_load_ready   (ct_hdec_load_ready),
      .ct_hdec_beat_valid   (ct_hdec_beat_valid),
      .ct_hdec_beat         (ct_hdec_beat),
      .ct_hdec_rec          (ct_hdec_rec),
      .ct_hdec_inval_valid  (ct_hdec_inval_valid),
      .ct_hdec_inval_bank   (ct_hdec_inval_bank)
  );

  int errors = 0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("ERROR @%0d: %s", cycle, message);
    errors++;
  endfunction

  // codes built by the test: random information part, dual-diagonal parity part

  int code_m[CODES];
  int code_nb[CODES];
  int code_z[CODES];
  int code_shorten[CODES];
  int code_edges[CODES];
  int edge_row[CODES][EDGE_MAX];
  int edge_col[CODES][EDGE_MAX];
  int edge_shift[CODES][EDGE_MAX];
  bit edge_last[CODES][EDGE_MAX];
  code_rec_t code_rec[CODES];

  function automatic void build_code(int id, int m, int nb, bit z512, int shorten, int heavy,
                                     int chan_weight, int iter_max, int thresholds[4],
                                     int bounds[3]);
    int z = z512 ? Z_MAX : Z_HALF;
    int e = 0;
    int mid = m / 2;
    int a = 1 + ($urandom % (z - 1));
    code_m[id] = m;
    code_nb[id] = nb;
    code_z[id] = z;
    code_shorten[id] = shorten;
    for (int c = 0; c < nb; c++) begin
      int rows  [$];
      int shifts[$];
      if (c < nb - m) begin
        int weight = (c < heavy) ? 4 : 3;
        int row_order[$];
        for (int r = 0; r < m; r++) row_order.push_back(r);
        row_order.shuffle();
        for (int k = 0; k < weight; k++) rows.push_back(row_order[k]);
        rows.sort();
        foreach (rows[k]) shifts.push_back($urandom % z);
      end else if (c == nb - m) begin
        rows   = '{0, mid, m - 1};
        shifts = '{a, 0, a};
      end else begin
        rows   = '{c - (nb - m) - 1, c - (nb - m)};
        shifts = '{0, 0};
      end
      foreach (rows[k]) begin
        edge_row[id][e]   = rows[k];
        edge_col[id][e]   = c;
        edge_shift[id][e] = shifts[k];
        edge_last[id][e]  = (k == rows.size() - 1);
        e++;
      end
    end
    code_edges[id] = e;
    code_rec[id] = '0;
    code_rec[id].valid = 1'b1;
    code_rec[id].z512 = z512;
    code_rec[id].m_rows = 4'(m);
    code_rec[id].n_cols = COL_W'(nb);
    code_rec[id].shorten = SHORTEN_W'(shorten);
    code_rec[id].parity_mid = ROW_W'(mid);
    code_rec[id].parity_shift = SHIFT_W'(a);
    code_rec[id].edges = EDGE_CNT_W'(e);
    code_rec[id].hard_iter_max = ITER_W'(iter_max);
    code_rec[id].soft_iter_max = 8'd10;
    code_rec[id].chan_weight = CHAN_WEIGHT_W'(chan_weight);
    for (int b = 0; b < 3; b++) code_rec[id].band_bounds[b] = SYN_WEIGHT_W'(bounds[b]);
    // one threshold per band for every column weight, the weight classes left to test-hdec
    for (int b = 0; b < 4; b++) begin
      for (int k = 0; k < THRESH_CLASSES; k++)
      code_rec[id].thresholds[b][k] = THRESH_W'(thresholds[b]);
    end
  endfunction

  function automatic bit free_lane(int id, int c, int lane);
    return (lane < code_z[id]) && (c * code_z[id] + lane >= code_shorten[id] * Z_HALF);
  endfunction

  function automatic column_t rot(column_t v, int s, int z);
    column_t r = '0;
    for (int j = 0; j < z; j++) r[j] = v[(j+s)%z];
    return r;
  endfunction

  // reference model: the slot schedule step by step, reads of a step before its writes

  class job_c;
    int bank;
    int tag;
    int code;
    column_t y[NB_MAX];
    column_t x[NB_MAX];
    int weights[$];
    bit converged;
    int iterations;
    int corrected;
  endclass

  function automatic int weight_of(column_t s[M_MAX]);
    int w = 0;
    foreach (s[r]) w += $countones(s[r]);
    return w;
  endfunction

  function automatic void model_decode(job_c j);
    int id = j.code;
    int z = code_z[id];
    int e_count = code_edges[id];
    int slots = (e_count + 1) / 2;
    column_t s[M_MAX];
    column_t flips[NB_MAX];
    int unsat[Z_MAX];
    int weight;
    code_rec_t rec = code_rec[id];
    foreach (s[r]) s[r] = '0;
    for (int c = 0; c < code_nb[id]; c++) j.x[c] = j.y[c];
    for (int e = 0; e < e_count; e++) begin
      s[edge_row[id][e]] ^= rot(j.y[edge_col[id][e]], edge_shift[id][e], z);
    end
    weight = weight_of(s);
    j.weights = {weight};
    j.iterations = 0;
    j.converged = (weight == 0);
    for (int i = 1; i <= rec.hard_iter_max && !j.converged; i++) begin
      int band = 0;
      int col_weight[NB_MAX];
      for (int b = 0; b < 3; b++) if (weight >= rec.band_bounds[b]) band++;
      foreach (col_weight[c]) col_weight[c] = 0;
      for (int e = 0; e < e_count; e++) col_weight[edge_col[id][e]]++;
      foreach (unsat[l]) unsat[l] = 0;
      for (int t = 0; t < slots + D; t++) begin
        column_t writes[M_MAX];
        foreach (writes[r]) writes[r] = '0;
        if (t < slots) begin
          for (int e = 2 * t; e < 2 * t + 2 && e < e_count; e++) begin
            int c = edge_col[id][e];
            column_t u = rot(s[edge_row[id][e]], (z - edge_shift[id][e]) % z, z);
            for (int l = 0; l < z; l++) unsat[l] += u[l];
            if (edge_last[id][e]) begin
              flips[c] = '0;
              for (int l = 0; l < z; l++) begin
                int energy = unsat[l] + rec.chan_weight * (j.x[c][l] ^ j.y[c][l]);
                int threshold = rec.thresholds[band][(col_weight[c]>=4)?2 : col_weight[c]-2];
                flips[c][l] = (energy >= threshold) && free_lane(id, c, l);
                unsat[l] = 0;
              end
              j.x[c] ^= flips[c];
            end
          end
        end
        if (t >= D) begin
          for (int e = 2 * (t - D); e < 2 * (t - D) + 2 && e < e_count; e++) begin
            writes[edge_row[id][e]] ^= rot(flips[edge_col[id][e]], edge_shift[id][e], z);
          end
        end
        foreach (s[r]) s[r] ^= writes[r];
      end
      weight = weight_of(s);
      j.weights.push_back(weight);
      j.iterations = i;
      j.converged  = (weight == 0);
    end
    j.corrected = 0;
    for (int c = 0; c < code_nb[id]; c++) j.corrected += $countones(j.x[c] ^ j.y[c]);
  endfunction

  // all-zero codeword with a few errors on unshortened positions
  function automatic job_c make_job(int bank, int tag, int code, int error_count,
                                    bit any_column = 1'b0);
    job_c j = new();
    int   id = code;
    j.bank = bank;
    j.tag  = tag;
    j.code = code;
    for (int c = 0; c < NB_MAX; c++) j.y[c] = '0;
    for (int k = 0; k < error_count; k++) begin
      int c;
      int l;
      do begin
        c = $urandom % (any_column ? code_nb[id] : code_nb[id] - code_m[id]);
        l = $urandom % code_z[id];
      end while (!free_lane(
          id, c, l
      ));
      j.y[c][l] = 1'b1;
    end
    // unused upper lanes at the smaller z carry noise, which the decoder must ignore
    if (code_z[id] == Z_HALF) begin
      for (int c = 0; c < code_nb[id]; c++) j.y[c][Z_MAX-1:Z_HALF] = Z_HALF'({8{$urandom}});
    end
    model_decode(j);
    if (code_z[id] == Z_HALF) begin
      for (int c = 0; c < code_nb[id]; c++) begin
        j.x[c][Z_MAX-1:Z_HALF] = '0;
      end
    end
    return j;
  endfunction

  // a pattern the model corrects, drawn again while it is not
  function automatic job_c make_correctable_job(int bank, int tag, int code, int error_count);
    job_c j;
    for (int k = 0; k < 100; k++) begin
      j = make_job(bank, tag, code, error_count);
      if (j.converged) break;
    end
    return j;
  endfunction

  // code table responder

  int ct_loads = 0;
  bit ct_noise = 1'b1;

  initial begin
    ct_hdec_load_ready = 1'b0;
    ct_hdec_beat_valid = 1'b0;
    ct_hdec_beat = '0;
    ct_hdec_rec = '0;
    ct_hdec_inval_valid = 1'b0;
    ct_hdec_inval_bank = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && hdec_ct_load_valid) begin
        int id;
        repeat ($urandom % 4) @(negedge clk);
        id = int'(hdec_ct_load_req.code.code);
        if (hdec_ct_load_req.list != LIST_COLUMN) fail("code load asks for the layer list");
        if (rst_n && !hdec_ct_load_valid) fail("code load request dropped before ready");
        ct_hdec_load_ready = rst_n;
        @(negedge clk);
        ct_hdec_load_ready = 1'b0;
        ct_loads++;
        repeat (1 + $urandom % 3) @(negedge clk);
        for (int e = 0; e < code_edges[id] && rst_n; e++) begin
          // beats of another client share the bus
          while (ct_noise && $urandom % 4 == 0) begin
            ct_hdec_beat_valid = 1'b1;
            ct_hdec_beat = ct_load_beat_t'({$urandom, $urandom});
            ct_hdec_beat.client = CT_CLIENT_W'(CT_CLIENT_CHK);
            ct_hdec_rec = code_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
            @(negedge clk);
          end
          ct_hdec_beat_valid = 1'b1;
          ct_hdec_beat.client = CT_CLIENT_W'(CT_CLIENT_HDEC);
          ct_hdec_beat.first = (e == 0);
          ct_hdec_beat.last = (e == code_edges[id] - 1);
          ct_hdec_beat.index = EDGE_IDX_W'(e);
          ct_hdec_beat.edge_entry.last = edge_last[id][e];
          ct_hdec_beat.edge_entry.row = ROW_W'(edge_row[id][e]);
          ct_hdec_beat.edge_entry.col = COL_W'(edge_col[id][e]);
          ct_hdec_beat.edge_entry.shift = SHIFT_W'(edge_shift[id][e]);
          ct_hdec_rec = code_rec[id];
          @(negedge clk);
          ct_hdec_beat_valid  = 1'b0;
          ct_hdec_beat.client = CT_CLIENT_W'(CT_CLIENT_CHK);
        end
      end
    end
  end

  task automatic invalidate(bit bank);
    @(negedge clk);
    ct_hdec_inval_valid = 1'b1;
    ct_hdec_inval_bank  = bank;
    @(negedge clk);
    ct_hdec_inval_valid = 1'b0;
  endtask

  // load port, shared by the two banks column by column

  semaphore load_port = new(1);
  int load_gap = 0;

  task automatic load_job(job_c j);
    int id = j.code;
    int first_col = code_shorten[id] * Z_HALF / code_z[id];
    for (int c = first_col; c < code_nb[id] && rst_n; c++) begin
      load_port.get(1);
      @(negedge clk);
      disp_hdec_load_valid = 1'b1;
      disp_hdec_load.bank  = HDEC_BANK_W'(j.bank);
      disp_hdec_load.tag   = TAG_W'(j.tag);
      disp_hdec_load.code  = '{bank: 1'b0, code: CT_CODE_W'(id)};
      disp_hdec_load.first = (c == first_col);
      disp_hdec_load.last  = (c == code_nb[id] - 1);
      disp_hdec_load.col   = COL_W'(c);
      disp_hdec_load.hard  = j.y[c];
      while (!hdec_disp_load_ready && rst_n) @(negedge clk);
      @(negedge clk);
      disp_hdec_load_valid = 1'b0;
      disp_hdec_load = hdec_load_t'({$urandom, $urandom});
      repeat (load_gap) @(negedge clk);
      load_port.put(1);
    end
  endtask

  // commands, done reports, drain and iteration events

  int done_ready_pct = 70;
  int drain_ready_pct = 70;
  hdec_done_t done_log[HDEC_BANKS][$];
  int unsigned done_cycle[HDEC_BANKS][$];
  drain_col_t drain_log[$];
  hdec_iter_t iter_log[HDEC_BANKS][$];

  task automatic send_cmd(int bank, bank_cmd_e cmd);
    @(negedge clk);
    disp_hdec_cmd_valid = 1'b1;
    disp_hdec_cmd.bank  = HDEC_BANK_W'(bank);
    disp_hdec_cmd.cmd   = cmd;
    while (!hdec_disp_cmd_ready) @(negedge clk);
    @(negedge clk);
    disp_hdec_cmd_valid = 1'b0;
  endtask

  initial begin
    disp_hdec_done_ready  = 1'b0;
    disp_hdec_drain_ready = 1'b0;
    forever begin
      @(negedge clk);
      // ready is chosen for the coming edge, and a transfer is logged when it will happen
      disp_hdec_done_ready  = ($urandom % 100) < done_ready_pct;
      disp_hdec_drain_ready = ($urandom % 100) < drain_ready_pct;
      if (rst_n) begin
        if (hdec_disp_done_valid && disp_hdec_done_ready) begin
          done_log[hdec_disp_done.bank].push_back(hdec_disp_done);
          done_cycle[hdec_disp_done.bank].push_back(cycle);
        end
        if (hdec_disp_drain_valid && disp_hdec_drain_ready) begin
          drain_log.push_back(hdec_disp_drain);
        end
        if (hdec_iter_valid) begin
          iter_log[hdec_iter.bank].push_back(hdec_iter);
        end
      end
    end
  end

  task automatic wait_done(int bank, output hdec_done_t d);
    int unsigned start = cycle;
    while (done_log[bank].size() == 0) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("no done from bank %0d", bank));
        $finish;
      end
    end
    d = done_log[bank].pop_front();
    void'(done_cycle[bank].pop_front());
  endtask

  function automatic void check_done(job_c j, hdec_done_t d);
    if (d.bank != j.bank || d.tag != j.tag) fail($sformatf("done bank/tag %0d/%0d", d.bank, d.tag));
    if (d.stopped) fail("unexpected stop");
    if (d.converged != j.converged)
      fail($sformatf("converged %0d, model %0d", d.converged, j.converged));
    if (d.iterations != j.iterations)
      fail($sformatf("iterations %0d, model %0d", d.iterations, j.iterations));
    if (d.initial_weight != j.weights[0])
      fail($sformatf("initial weight %0d, model %0d", d.initial_weight, j.weights[0]));
    if (d.final_weight != j.weights[$])
      fail($sformatf("final weight %0d, model %0d", d.final_weight, j.weights[$]));
    if (iter_log[j.bank].size() != j.weights.size()) begin
      fail($sformatf(
           "bank %0d reported %0d passes, model %0d",
           j.bank,
           iter_log[j.bank].size(),
           j.weights.size()
           ));
    end
    foreach (iter_log[j.bank][k]) begin
      if (k < j.weights.size() && (iter_log[j.bank][k].iteration != k || iter_log[j.bank][k].weight != j.weights[k])) begin
        fail($sformatf(
             "pass %0d: iteration %0d weight %0d, model weight %0d",
             k,
             iter_log[j.bank][k].iteration,
             iter_log[j.bank][k].weight,
             j.weights[k]
             ));
      end
    end
    iter_log[j.bank].delete();
  endfunction

  task automatic drain_and_check(job_c j, bit expect_zero);
    send_cmd(j.bank, BANK_CMD_DRAIN);
    check_drain(j, expect_zero);
  endtask

  task automatic check_drain(job_c j, bit expect_zero);
    int id = j.code;
    for (int c = 0; c < code_nb[id]; c++) begin
      drain_col_t  col;
      int unsigned start = cycle;
      while (drain_log.size() == 0) begin
        @(negedge clk);
        if (cycle - start > 5000) begin
          fail("drain stalled");
          $finish;
        end
      end
      col = drain_log.pop_front();
      if (col.col != c || col.first != (c == 0) || col.last != (c == code_nb[id] - 1)) begin
        fail($sformatf(
             "drain column %0d: col %0d first %0d last %0d", c, col.col, col.first, col.last));
      end
      if (col.tag != j.tag || col.code.code != id || col.geom.n_cols != code_nb[id] ||
          col.geom.z512 != (code_z[id] == Z_MAX) || col.geom.shorten != code_shorten[id] ||
          col.geom.m_rows != code_m[id]) begin
        fail($sformatf("drain column %0d: tag, code or geometry", c));
      end
      if (col.bits != j.x[c])
        fail($sformatf("drain column %0d: decisions differ from the model", c));
      if (expect_zero && col.bits != '0)
        fail($sformatf("drain column %0d: not the all-zero codeword", c));
      if (col.last && col.corrected != j.corrected) begin
        fail($sformatf("corrected %0d, model %0d", col.corrected, j.corrected));
      end
    end
    repeat (2) @(negedge clk);
    if (!hdec_disp_bank_free[j.bank]) fail("bank not free after its drain");
  endtask

  task automatic decode_one(job_c j, bit drain, bit expect_zero);
    hdec_done_t d;
    $display(
        "job %0d: code %0d bank %0d, model: initial weight %0d, %0d iterations, converged %0d, %0d corrected",
        j.tag, j.code, j.bank, j.weights[0], j.iterations, j.converged, j.corrected);
    load_job(j);
    wait_done(j.bank, d);
    check_done(j, d);
    if (expect_zero && !j.converged) fail("model did not converge on a correctable pattern");
    if (drain) begin
      drain_and_check(j, expect_zero);
    end else begin
      send_cmd(j.bank, BANK_CMD_RELEASE);
      repeat (2) @(negedge clk);
      if (!hdec_disp_bank_free[j.bank]) fail("bank not free after release");
    end
  endtask

  // throughput: both banks kept busy, loading and draining around the decodes

  task automatic stream_jobs(int code, int count, int errors_per_job, output int worst_interval);
    job_c jobs[$];
    int unsigned last_done;
    worst_interval = 0;
    for (int k = 0; k < count; k++) begin
      jobs.push_back(make_job(k % 2, 40 + k, code, errors_per_job, 1'b1));
      $display(
          "job %0d: code %0d bank %0d, model: initial weight %0d, %0d iterations, converged %0d",
          jobs[k].tag, code, jobs[k].bank, jobs[k].weights[0], jobs[k].iterations,
          jobs[k].converged);
    end
    fork
      begin
        foreach (jobs[k]) begin
          while (!hdec_disp_bank_free[jobs[k].bank]) @(negedge clk);
          load_job(jobs[k]);
        end
      end
      begin
        foreach (jobs[k]) begin
          hdec_done_t d;
          wait_done(jobs[k].bank, d);
          check_done(jobs[k], d);
          if (k >= 2 && cycle - last_done > worst_interval) worst_interval = cycle - last_done;
          last_done = cycle;
          drain_and_check(jobs[k], 1'b0);
        end
      end
    join
  endtask


  initial begin
    int worst;
    job_c j;
    job_c j0;
    job_c j1;
    hdec_done_t d;
    hdec_done_t d0;
    hdec_done_t d1;

    disp_hdec_load_valid = 1'b0;
    disp_hdec_load = '0;
    disp_hdec_cmd_valid = 1'b0;
    disp_hdec_cmd = '0;

    build_code(0, 4, 12, 1'b1, 0, 2, 1, 8, TH_SMALL, BOUNDS);
    build_code(1, 4, 10, 1'b0, 2, 1, 1, 8, TH_SMALL, BOUNDS);
    build_code(2, 5, 14, 1'b1, 1, 3, 2, 10, TH_BANDED, BOUNDS_LOW);
    build_code(3, 8, 72, 1'b1, 0, 11, 1, 3, TH_NEVER, BOUNDS);
    build_code(4, 8, 72, 1'b1, 0, 11, 1, 10, TH_SMALL, BOUNDS);
    build_code(5, 6, 30, 1'b0, 4, 5, 3, 6, TH_LOW, BOUNDS);
    build_code(6, 4, 16, 1'b1, 0, 0, 1, 8, TH_STEP, BOUNDS_STEP);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // single codewords
    j = make_correctable_job(0, 1, 0, 1);
    decode_one(j, 1'b1, 1'b1);
    j = make_correctable_job(1, 2, 0, 3);
    decode_one(j, 1'b1, 1'b1);
    j = make_correctable_job(0, 3, 0, 0);
    decode_one(j, 1'b1, 1'b1);
    if (ct_loads != 1) fail($sformatf("%0d code loads for one code", ct_loads));
    j = make_correctable_job(1, 4, 1, 2);
    decode_one(j, 1'b1, 1'b1);
    j = make_correctable_job(0, 5, 1, 2);
    decode_one(j, 1'b0, 1'b1);
    j = make_job(1, 6, 2, 4);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(0, 7, 5, 3);
    decode_one(j, 1'b1, 1'b0);
    $display("single codewords done at cycle %0d, %0d code loads", cycle, ct_loads);

    // heavier patterns: several iterations, bands, parity errors, failures
    j = make_job(1, 8, 0, 25, 1'b1);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(0, 9, 1, 12, 1'b1);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(1, 12, 5, 15, 1'b1);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(0, 13, 2, 30, 1'b1);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(1, 14, 2, 10, 1'b1);
    decode_one(j, 1'b0, 1'b0);
    j = make_job(0, 15, 4, 60, 1'b1);
    decode_one(j, 1'b1, 1'b0);

    // a pattern the model corrects only in a later iteration
    for (int k = 0; k < 100; k++) begin
      j = make_job(1, 16, 6, 4 + k % 8);
      if (j.converged && j.iterations >= 2) break;
    end
    if (!j.converged || j.iterations < 2)
      fail("no pattern converging after two or more iterations");
    decode_one(j, 1'b1, 1'b1);

    // two banks loaded column by column, different codes
    j0 = make_correctable_job(0, 10, 4, 6);
    j1 = make_correctable_job(1, 11, 2, 3);
    if (!j0.converged || !j1.converged) fail("model did not converge on a correctable pattern");
    fork
      load_job(j0);
      load_job(j1);
    join
    wait_done(0, d0);
    check_done(j0, d0);
    wait_done(1, d1);
    check_done(j1, d1);
    // the second drain waits for the first
    send_cmd(1, BANK_CMD_DRAIN);
    send_cmd(0, BANK_CMD_DRAIN);
    check_drain(j1, 1'b1);
    check_drain(j0, 1'b1);
    $display("interleaved loads done at cycle %0d", cycle);

    // stop a queued bank and a decoding bank
    j0 = make_job(0, 20, 3, 40);
    j1 = make_job(1, 21, 3, 40);
    load_job(j0);
    load_job(j1);
    send_cmd(1, BANK_CMD_STOP);
    wait_done(1, d1);
    if (!d1.stopped || d1.converged || d1.tag != 21) fail("queued stop not reported as stopped");
    repeat (150) @(negedge clk);
    send_cmd(0, BANK_CMD_STOP);
    wait_done(0, d0);
    if (!d0.stopped || d0.converged || d0.tag != 20) fail("decoding stop not reported as stopped");
    if (d0.initial_weight != j0.weights[0]) fail("stopped decode lost its initial weight");
    foreach (iter_log[0][k]) begin
      if (iter_log[0][k].weight != j0.weights[k])
        fail("stopped decode passes differ from the model");
    end
    iter_log[0].delete();
    iter_log[1].delete();
    // stop of a done bank is ignored
    send_cmd(0, BANK_CMD_STOP);
    repeat (4) @(negedge clk);
    if (hdec_disp_done_valid) fail("stop of a done bank reported again");
    send_cmd(0, BANK_CMD_RELEASE);
    send_cmd(1, BANK_CMD_RELEASE);
    repeat (2) @(negedge clk);
    if (hdec_disp_bank_free != 2'b11) fail("banks not free after release");
    j = make_correctable_job(1, 22, 0, 2);
    decode_one(j, 1'b1, 1'b1);
    $display("stops done at cycle %0d", cycle);

    // invalidation reloads the copy
    begin
      int loads_before;
      loads_before = ct_loads;
      invalidate(1'b0);
      j = make_correctable_job(0, 23, 0, 2);
      decode_one(j, 1'b1, 1'b1);
      if (ct_loads != loads_before + 1) fail("no code load after invalidation");
    end

    // reset in mid-traffic: one bank decoding, the other loading with its code load in flight
    j0 = make_job(0, 30, 4, 60, 1'b1);
    j1 = make_job(1, 31, 1, 3);
    load_job(j0);
    while (iter_log[0].size() < 2) @(negedge clk);
    fork
      load_job(j1);
    join_none
    while (!hdec_ct_load_valid && !ct_hdec_beat_valid) @(negedge clk);
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (hdec_disp_load_ready || hdec_disp_cmd_ready || hdec_disp_done_valid ||
        hdec_disp_drain_valid || hdec_ct_load_valid || hdec_iter_valid) begin
      fail("a port is open during reset");
    end
    wait fork;
    iter_log[0].delete();
    iter_log[1].delete();
    // the first column is offered in the cycle reset ends
    j = make_correctable_job(1, 32, 1, 2);
    rst_n = 1'b1;
    if (hdec_disp_bank_free != 2'b11) fail("banks not free after reset");
    decode_one(j, 1'b1, 1'b1);
    j = make_correctable_job(0, 33, 4, 5);
    decode_one(j, 1'b1, 1'b1);
    if (done_log[0].size() != 0 || done_log[1].size() != 0)
      fail("done report left over from before reset");
    $display("reset in traffic done at cycle %0d", cycle);

    // throughput at three iterations, then with real decoding
    done_ready_pct = 100;
    drain_ready_pct = 100;
    ct_noise = 1'b0;
    load_gap = 1;
    stream_jobs(3, 6, 30, worst);
    $display("default code, three iterations: %0d cycles per codeword back to back (target %0d)",
             worst, CYCLE_TARGET);
    if (worst > CYCLE_TARGET) fail("throughput target missed");
    done_ready_pct  = 60;
    drain_ready_pct = 60;
    stream_jobs(4, 4, 40, worst);

    repeat (20) @(negedge clk);
    if (errors != 0) begin
      $display("FAIL test-hdec-smoke: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-hdec-smoke");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL test-hdec-smoke: timeout");
    $fatal(1);
  end

endmodule
