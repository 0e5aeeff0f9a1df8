module grl_sdec_smoke_tb;
  import grl_pkg::*;

  localparam int unsigned CODES = 8;
  localparam int unsigned TIMEOUT = 2000000;
  localparam int unsigned CYCLE_TARGET = 1700;
  localparam int OFFSETS[16] = '{2, 2, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0};

  typedef bit [Z_MAX-1:0] column_t;
  typedef int llr_column_t[Z_MAX];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // dut ports
  logic disp_sdec_load_valid;
  sdec_load_t disp_sdec_load;
  logic sdec_disp_load_ready;
  logic [SDEC_BANKS-1:0] sdec_disp_bank_free;
  logic sdec_disp_done_valid;
  sdec_done_t sdec_disp_done;
  logic disp_sdec_done_ready;
  logic disp_sdec_cmd_valid;
  sdec_cmd_t disp_sdec_cmd;
  logic sdec_disp_cmd_ready;
  logic sdec_disp_drain_valid;
  drain_col_t sdec_disp_drain;
  logic disp_sdec_drain_ready;
  logic sdec_iter_valid;
  sdec_iter_t sdec_iter;
  logic sdec_ct_load_valid;
  ct_load_req_t sdec_ct_load_req;
  logic ct_sdec_load_ready;
  logic ct_sdec_beat_valid;
  ct_load_beat_t ct_sdec_beat;
  code_rec_t ct_sdec_rec;
  logic ct_sdec_inval_valid;
  logic ct_sdec_inval_bank;

  grl_sdec #(
      .CORE(1)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .disp_sdec_load_valid (disp_sdec_load_valid),
      .disp_sdec_load       (disp_sdec_load),
      .sdec_disp_load_ready (sdec_disp_load_ready),
      .sdec_disp_bank_free  (sdec_disp_bank_free),
      .sdec_disp_done_valid (sdec_disp_done_valid),
      .sdec_disp_done       (sdec_disp_done),
      .disp_sdec_done_ready (disp_sdec_done_ready),
      .disp_sdec_cmd_valid  (disp_sdec_cmd_valid),
      .disp_sdec_cmd        (disp_sdec_cmd),
      .sdec_disp_cmd_ready  (sdec_disp_cmd_ready),
      .sdec_disp_drain_valid(sdec_disp_drain_valid),
      .sdec_disp_drain      (sdec_disp_drain),
      .disp_sdec_drain_ready(disp_sdec_drain_ready),
      .sdec_iter_valid      (sdec_iter_valid),
      .sdec_iter            (sdec_iter),
      .sdec_ct_load_valid   (sdec_ct_load_valid),
      .sdec_ct_load_req     (sdec_ct_load_req),
      .ct_sdec_load_ready   (ct_sdec_load_ready),
      .ct_sdec_beat_valid   (ct_sdec_beat_valid),
      .ct_sdec_beat         (ct_sdec_beat),
      .ct_sdec_rec          (ct_sdec_rec),
      .ct_sdec_inval_valid  (ct_sdec_inval_valid),
      .ct_sdec_inval_bank   (ct_sdec_inval_bank)
  );

  int errors = 0;
  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("ERROR @%0d: %s", cycle, message);
    errors++;
  endfunction

  // codes built by the test: random information part, dual-diagonal parity part, rows ordered
  // with the columns shared with the next row first and those shared with the previous row last

  int code_m[CODES];
  int code_nb[CODES];
  int code_z[CODES];
  int code_shorten[CODES];
  int code_edges[CODES];
  int code_a[CODES];
  int code_mid[CODES];
  int base_shift[CODES][M_MAX][NB_MAX];
  int edge_row[CODES][EDGE_MAX];
  int edge_col[CODES][EDGE_MAX];
  int edge_shift[CODES][EDGE_MAX];
  bit edge_last[CODES][EDGE_MAX];
  code_rec_t code_rec[CODES];

  function automatic void build_code(int id, int m, int nb, bit z512, int shorten, int heavy,
                                     int iter_max);
    int z = z512 ? Z_MAX : Z_HALF;
    int mid = m / 2;
    int a = 1 + ($urandom % (z - 1));
    int e = 0;
    code_m[id] = m;
    code_nb[id] = nb;
    code_z[id] = z;
    code_shorten[id] = shorten;
    code_a[id] = a;
    code_mid[id] = mid;
    for (int r = 0; r < M_MAX; r++) for (int c = 0; c < NB_MAX; c++) base_shift[id][r][c] = -1;
    for (int c = 0; c < nb; c++) begin
      if (c < nb - m) begin
        int weight = (c < heavy) ? 4 : 3;
        int row_order[$];
        for (int r = 0; r < m; r++) row_order.push_back(r);
        row_order.shuffle();
        for (int k = 0; k < weight; k++) base_shift[id][row_order[k]][c] = $urandom % z;
      end else if (c == nb - m) begin
        base_shift[id][0][c]   = a;
        base_shift[id][mid][c] = 0;
        base_shift[id][m-1][c] = a;
      end else begin
        base_shift[id][c-(nb-m)-1][c] = 0;
        base_shift[id][c-(nb-m)][c]   = 0;
      end
    end
    for (int r = 0; r < m; r++) begin
      int order[$];
      for (int key = 0; key < 3; key++) begin
        for (int c = 0; c < nb; c++) begin
          bit next;
          bit previous;
          int column_key;
          if (base_shift[id][r][c] < 0) continue;
          next = base_shift[id][(r+1)%m][c] >= 0;
          previous = base_shift[id][(r+m-1)%m][c] >= 0;
          column_key = (next && !previous) ? 0 : (previous && !next) ? 2 : 1;
          if (column_key == key) order.push_back(c);
        end
      end
      foreach (order[k]) begin
        edge_row[id][e]   = r;
        edge_col[id][e]   = order[k];
        edge_shift[id][e] = base_shift[id][r][order[k]];
        edge_last[id][e]  = (k == order.size() - 1);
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
    code_rec[id].soft_iter_max = ITER_W'(iter_max);
    code_rec[id].hard_iter_max = 8'd8;
    for (int i = 0; i < 16; i++) code_rec[id].offsets[i] = OFFSET_W'(OFFSETS[i]);
  endfunction

  function automatic column_t rot(column_t v, int s, int z);
    column_t r = '0;
    for (int j = 0; j < z; j++) r[j] = v[(j+s)%z];
    return r;
  endfunction

  function automatic int syndrome_weight(int id, column_t x[NB_MAX]);
    int w = 0;
    for (int r = 0; r < code_m[id]; r++) begin
      column_t s = '0;
      for (int c = 0; c < code_nb[id]; c++) begin
        if (base_shift[id][r][c] >= 0) s ^= rot(x[c], base_shift[id][r][c], code_z[id]);
      end
      w += $countones(s);
    end
    return w;
  endfunction

  function automatic bit pinned(int id, int c, int lane);
    return c * code_z[id] + lane < code_shorten[id] * Z_HALF;
  endfunction

  // reference layered offset min-sum

  class job_c;
    int bank;
    int tag;
    int code;
    column_t codeword[NB_MAX];
    int llr[NB_MAX][Z_MAX];
    column_t x[NB_MAX];
    int checks[$];
    int changes[$];
    bit converged;
    int iterations;
    int corrected;
  endclass

  // systematic encoding through the dual-diagonal parity part
  function automatic void encode(job_c j);
    int id = j.code;
    int m = code_m[id];
    int z = code_z[id];
    int info = code_nb[id] - m;
    column_t lambda[M_MAX];
    column_t p0;
    for (int r = 0; r < m; r++) begin
      lambda[r] = '0;
      for (int c = 0; c < info; c++) begin
        if (base_shift[id][r][c] >= 0) lambda[r] ^= rot(j.codeword[c], base_shift[id][r][c], z);
      end
    end
    p0 = '0;
    for (int r = 0; r < m; r++) p0 ^= lambda[r];
    j.codeword[info]   = p0;
    j.codeword[info+1] = lambda[0] ^ rot(p0, code_a[id], z);
    for (int r = 1; r < m - 1; r++) begin
      j.codeword[info+r+1] = lambda[r] ^ j.codeword[info+r] ^ ((r == code_mid[id]) ? p0 : '0);
    end
  endfunction

  function automatic int sat(int v, int bits);
    int limit = (1 << (bits - 1)) - 1;
    return (v > limit) ? limit : (v < -limit) ? -limit : v;
  endfunction

  function automatic void model_decode(job_c j);
    int id = j.code;
    int z = code_z[id];
    int nb = code_nb[id];
    int e_count = code_edges[id];
    int limit = (code_rec[id].soft_iter_max == 0) ? 1 : int'(code_rec[id].soft_iter_max);
    int post[NB_MAX][Z_MAX];
    int message[EDGE_MAX][Z_MAX];
    int q[EDGE_MAX][Z_MAX];
    bit h[EDGE_MAX][Z_MAX];
    for (int c = 0; c < nb; c++) begin
      for (int l = 0; l < z; l++) post[c][l] = pinned(id, c, l) ? 127 : j.llr[c][l];
    end
    for (int e = 0; e < e_count; e++) for (int l = 0; l < z; l++) message[e][l] = 0;
    j.checks = {};
    j.changes = {};
    j.converged = 1'b0;
    j.iterations = 0;
    for (int i = 1; i <= limit; i++) begin
      int beta = OFFSETS[((i<16)?i : 16)-1];
      int check_weight = 0;
      int change_count = 0;
      int e0 = 0;
      while (e0 < e_count) begin
        int e1 = e0;
        while (!edge_last[id][e1]) e1++;
        for (int l = 0; l < z; l++) begin
          int min1 = 1000;
          int min2 = 1000;
          int idx = -1;
          bit sigma = 0;
          bit check = 0;
          for (int e = e0; e <= e1; e++) begin
            int c = edge_col[id][e];
            int n = (l + edge_shift[id][e]) % z;
            int q_magnitude;
            q[e][l] = sat(post[c][n] - message[e][l], 8);
            h[e][l] = post[c][n] < 0;
            check ^= h[e][l];
            q_magnitude = (q[e][l] < 0) ? -q[e][l] : q[e][l];
            if (q_magnitude > 31) q_magnitude = 31;
            sigma ^= (q[e][l] < 0);
            if (q_magnitude < min1) begin
              min2 = min1;
              min1 = q_magnitude;
              idx  = e;
            end else if (q_magnitude < min2) begin
              min2 = q_magnitude;
            end
          end
          check_weight += check;
          for (int e = e0; e <= e1; e++) begin
            int c = edge_col[id][e];
            int n = (l + edge_shift[id][e]) % z;
            int m = (e == idx) ? min2 : min1;
            int q_magnitude = (m > beta) ? m - beta : 0;
            message[e][l] = (sigma ^ (q[e][l] < 0)) ? -q_magnitude : q_magnitude;
            post[c][n] = pinned(id, c, n) ? 127 : sat(q[e][l] + message[e][l], 8);
            change_count += ((post[c][n] < 0) != h[e][l]);
          end
        end
        e0 = e1 + 1;
      end
      j.checks.push_back(check_weight);
      j.changes.push_back(change_count);
      j.iterations = i;
      if (check_weight == 0 && change_count == 0) begin
        j.converged = 1'b1;
        break;
      end
    end
    j.corrected = 0;
    for (int c = 0; c < nb; c++) begin
      j.x[c] = '0;
      for (int l = 0; l < z; l++) begin
        j.x[c][l] = !pinned(id, c, l) && (post[c][l] < 0);
        if (!pinned(id, c, l)) j.corrected += (j.x[c][l] != (j.llr[c][l] < 0));
      end
    end
  endfunction

  // a codeword with strong llrs, some of them flipped or weakened
  function automatic job_c make_job(int bank, int tag, int code, bit random_word, int flips,
                                    int weakened, int noise = 0);
    job_c j = new();
    int   id = code;
    int   z = code_z[id];
    j.bank = bank;
    j.tag  = tag;
    j.code = code;
    for (int c = 0; c < NB_MAX; c++) j.codeword[c] = '0;
    if (random_word) begin
      for (int c = 0; c < code_nb[id] - code_m[id]; c++) begin
        for (int l = 0; l < z; l++) j.codeword[c][l] = !pinned(id, c, l) && ($urandom % 2);
      end
      encode(j);
      if (syndrome_weight(id, j.codeword) != 0)
        fail("test encoder made a word that is no codeword");
    end
    for (int c = 0; c < NB_MAX; c++) begin
      for (int l = 0; l < Z_MAX; l++) begin
        int magnitude = 12 + $urandom % 4;
        bit wrong = 1'b0;
        if (noise > 0) begin
          magnitude = 1 + $urandom % 8;
          wrong = ($urandom % 1000) < noise;
        end
        j.llr[c][l] = (l >= z || c >= code_nb[id]) ? int'($urandom % 32) - 16 :
            pinned(id, c, l) ? 15 : (j.codeword[c][l] ^ wrong) ? -magnitude : magnitude;
      end
    end
    for (int k = 0; k < flips + weakened; k++) begin
      int c;
      int l;
      do begin
        c = $urandom % code_nb[id];
        l = $urandom % z;
      end while (pinned(
          id, c, l
      ));
      j.llr[c][l] = (k < flips) ? -j.llr[c][l] : (j.llr[c][l] < 0 ? -1 : 1) * int'($urandom % 3);
    end
    model_decode(j);
    return j;
  endfunction

  // code table responder

  int ct_loads = 0;
  bit ct_noise = 1'b1;

  initial begin
    ct_sdec_load_ready = 1'b0;
    ct_sdec_beat_valid = 1'b0;
    ct_sdec_beat = '0;
    ct_sdec_rec = '0;
    ct_sdec_inval_valid = 1'b0;
    ct_sdec_inval_bank = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && sdec_ct_load_valid) begin
        int id;
        repeat ($urandom % 4) @(negedge clk);
        id = int'(sdec_ct_load_req.code.code);
        if (sdec_ct_load_req.list != LIST_LAYER) fail("code load asks for the column list");
        ct_sdec_load_ready = rst_n;
        @(negedge clk);
        ct_sdec_load_ready = 1'b0;
        ct_loads++;
        repeat (1 + $urandom % 3) @(negedge clk);
        for (int e = 0; e < code_edges[id] && rst_n; e++) begin
          // beats of another client share the bus
          while (ct_noise && $urandom % 4 == 0) begin
            ct_sdec_beat_valid = 1'b1;
            ct_sdec_beat = ct_load_beat_t'({$urandom, $urandom});
            ct_sdec_beat.client = CT_CLIENT_W'(CT_CLIENT_SDEC);
            @(negedge clk);
          end
          ct_sdec_beat_valid = 1'b1;
          ct_sdec_beat.client = CT_CLIENT_W'(CT_CLIENT_SDEC + 1);
          ct_sdec_beat.first = (e == 0);
          ct_sdec_beat.last = (e == code_edges[id] - 1);
          ct_sdec_beat.index = EDGE_IDX_W'(e);
          ct_sdec_beat.edge_entry.last = edge_last[id][e];
          ct_sdec_beat.edge_entry.row = ROW_W'(edge_row[id][e]);
          ct_sdec_beat.edge_entry.col = COL_W'(edge_col[id][e]);
          ct_sdec_beat.edge_entry.shift = SHIFT_W'(edge_shift[id][e]);
          ct_sdec_rec = code_rec[id];
          @(negedge clk);
          ct_sdec_beat_valid  = 1'b0;
          ct_sdec_beat.client = CT_CLIENT_W'(CT_CLIENT_HDEC);
        end
      end
    end
  end

  // load port

  semaphore load_port = new(1);
  int load_gap = 0;

  task automatic load_job(job_c j);
    int id = j.code;
    int first_col = code_shorten[id] * Z_HALF / code_z[id];
    for (int c = first_col; c < code_nb[id] && rst_n; c++) begin
      load_port.get(1);
      @(negedge clk);
      disp_sdec_load_valid = 1'b1;
      disp_sdec_load.bank  = SDEC_BANK_W'(j.bank);
      disp_sdec_load.tag   = TAG_W'(j.tag);
      disp_sdec_load.code  = '{bank: 1'b0, code: CT_CODE_W'(id)};
      disp_sdec_load.first = (c == first_col);
      disp_sdec_load.last  = (c == code_nb[id] - 1);
      disp_sdec_load.col   = COL_W'(c);
      for (int l = 0; l < Z_MAX; l++) disp_sdec_load.llr[l] = LLR_W'(j.llr[c][l]);
      while (!sdec_disp_load_ready && rst_n) @(negedge clk);
      @(negedge clk);
      disp_sdec_load_valid = 1'b0;
      repeat (load_gap) @(negedge clk);
      load_port.put(1);
    end
  endtask

  // commands, done reports, drain and iteration events

  int done_ready_pct = 70;
  int drain_ready_pct = 70;
  sdec_done_t done_log[SDEC_BANKS][$];
  drain_col_t drain_log[$];
  sdec_iter_t iter_log[SDEC_BANKS][$];

  task automatic send_cmd(int bank, bank_cmd_e cmd);
    @(negedge clk);
    disp_sdec_cmd_valid = 1'b1;
    disp_sdec_cmd.bank  = SDEC_BANK_W'(bank);
    disp_sdec_cmd.cmd   = cmd;
    while (!sdec_disp_cmd_ready) @(negedge clk);
    @(negedge clk);
    disp_sdec_cmd_valid = 1'b0;
  endtask

  initial begin
    disp_sdec_done_ready  = 1'b0;
    disp_sdec_drain_ready = 1'b0;
    forever begin
      @(negedge clk);
      disp_sdec_done_ready  = ($urandom % 100) < done_ready_pct;
      disp_sdec_drain_ready = ($urandom % 100) < drain_ready_pct;
      if (rst_n) begin
        if (sdec_disp_done_valid && disp_sdec_done_ready) begin
          done_log[sdec_disp_done.bank].push_back(sdec_disp_done);
        end
        if (sdec_disp_drain_valid && disp_sdec_drain_ready) begin
          drain_log.push_back(sdec_disp_drain);
        end
        if (sdec_iter_valid) begin
          iter_log[sdec_iter.bank].push_back(sdec_iter);
        end
      end
    end
  end

  task automatic wait_done(int bank, output sdec_done_t d);
    int unsigned start = cycle;
    while (done_log[bank].size() == 0) begin
      @(negedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf("no done from bank %0d", bank));
        $finish;
      end
    end
    d = done_log[bank].pop_front();
  endtask

  function automatic void check_done(job_c j, sdec_done_t d);
    if (d.bank != j.bank || d.tag != j.tag) fail($sformatf("done bank/tag %0d/%0d", d.bank, d.tag));
    if (d.stopped) fail("unexpected stop");
    if (d.converged != j.converged)
      fail($sformatf("converged %0d, model %0d", d.converged, j.converged));
    if (d.iterations != j.iterations)
      fail($sformatf("iterations %0d, model %0d", d.iterations, j.iterations));
    if (d.final_weight != j.checks[$])
      fail($sformatf("final weight %0d, model %0d", d.final_weight, j.checks[$]));
    if (iter_log[j.bank].size() != j.checks.size()) begin
      fail($sformatf(
           "bank %0d reported %0d iterations, model %0d",
           j.bank,
           iter_log[j.bank].size(),
           j.checks.size()
           ));
    end
    foreach (iter_log[j.bank][k]) begin
      if (k < j.checks.size() && (iter_log[j.bank][k].iteration != k + 1 ||
          iter_log[j.bank][k].tag != j.tag ||
          iter_log[j.bank][k].check_weight != j.checks[k] ||
          iter_log[j.bank][k].sign_changes != j.changes[k])) begin
        fail($sformatf(
             "iteration %0d: reported %0d C %0d D %0d, model C %0d D %0d",
             k + 1,
             iter_log[j.bank][k].iteration,
             iter_log[j.bank][k].check_weight,
             iter_log[j.bank][k].sign_changes,
             j.checks[k],
             j.changes[k]
             ));
      end
    end
    iter_log[j.bank].delete();
  endfunction

  task automatic check_drain(job_c j, bit expect_codeword);
    int id = j.code;
    for (int c = 0; c < code_nb[id]; c++) begin
      drain_col_t col;
      column_t expected;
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
      expected = j.codeword[c];
      for (int l = 0; l < Z_MAX; l++) if (l >= code_z[id] || pinned(id, c, l)) expected[l] = 1'b0;
      if (expect_codeword && col.bits != expected)
        fail($sformatf("drain column %0d: not the codeword", c));
      if (col.last && col.corrected != j.corrected) begin
        fail($sformatf("corrected %0d, model %0d", col.corrected, j.corrected));
      end
    end
    repeat (2) @(negedge clk);
    if (!sdec_disp_bank_free[j.bank]) fail("bank not free after its drain");
  endtask

  task automatic decode_one(job_c j, bit drain, bit expect_codeword, int expect_iterations = 0);
    sdec_done_t d;
    $display("job %0d: code %0d bank %0d, model: %0d iterations, converged %0d, C %p, D %p", j.tag,
             j.code, j.bank, j.iterations, j.converged, j.checks, j.changes);
    if (expect_codeword && !j.converged) fail("model did not converge on a correctable word");
    if (expect_iterations != 0 && j.iterations != expect_iterations)
      fail($sformatf("model took %0d iterations, expected %0d", j.iterations, expect_iterations));
    load_job(j);
    wait_done(j.bank, d);
    check_done(j, d);
    if (drain) begin
      send_cmd(j.bank, BANK_CMD_DRAIN);
      check_drain(j, expect_codeword);
    end else begin
      send_cmd(j.bank, BANK_CMD_RELEASE);
      repeat (2) @(negedge clk);
      if (!sdec_disp_bank_free[j.bank]) fail("bank not free after release");
    end
  endtask

  // throughput: both banks kept busy, loading and draining around the decodes

  task automatic stream_jobs(int code, int count, int noise, output int worst_interval);
    job_c jobs[$];
    int unsigned last_done;
    worst_interval = 0;
    for (int k = 0; k < count; k++) begin
      jobs.push_back(make_job(k % 2, 40 + k, code, 1'b1, 0, 0, noise));
      $display("job %0d: code %0d bank %0d, model: %0d iterations, converged %0d", jobs[k].tag,
               code, jobs[k].bank, jobs[k].iterations, jobs[k].converged);
    end
    fork
      begin
        foreach (jobs[k]) begin
          while (!sdec_disp_bank_free[jobs[k].bank]) @(negedge clk);
          load_job(jobs[k]);
        end
      end
      begin
        foreach (jobs[k]) begin
          sdec_done_t d;
          wait_done(jobs[k].bank, d);
          check_done(jobs[k], d);
          if (k >= 2 && cycle - last_done > worst_interval) worst_interval = cycle - last_done;
          last_done = cycle;
          send_cmd(jobs[k].bank, BANK_CMD_DRAIN);
          check_drain(jobs[k], 1'b0);
        end
      end
    join
  endtask

  initial begin
    int worst;
    job_c j;
    job_c j0;
    job_c j1;
    sdec_done_t d;
    sdec_done_t d0;
    sdec_done_t d1;

    disp_sdec_load_valid = 1'b0;
    disp_sdec_load = '0;
    disp_sdec_cmd_valid = 1'b0;
    disp_sdec_cmd = '0;

    build_code(0, 4, 12, 1'b1, 0, 2, 10);
    build_code(1, 4, 10, 1'b0, 2, 1, 10);
    build_code(2, 6, 24, 1'b1, 3, 3, 10);
    build_code(3, 8, 72, 1'b1, 0, 11, 5);
    build_code(4, 5, 20, 1'b0, 0, 4, 0);
    build_code(5, 8, 72, 1'b1, 0, 11, 20);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // a codeword with strong llrs converges in one iteration with nothing to count
    j = make_job(0, 1, 0, 1'b1, 0, 0);
    if (j.checks[0] != 0 || j.changes[0] != 0) fail("model counts on a clean codeword");
    decode_one(j, 1'b1, 1'b1, 1);
    j = make_job(1, 2, 2, 1'b1, 0, 0);
    decode_one(j, 1'b1, 1'b1, 1);
    if (ct_loads != 2) fail($sformatf("%0d code loads for two codes", ct_loads));

    // a few flipped strong llrs are corrected
    j = make_job(0, 3, 0, 1'b1, 3, 0);
    decode_one(j, 1'b1, 1'b1);
    j = make_job(1, 4, 1, 1'b1, 2, 4);
    decode_one(j, 1'b1, 1'b1);
    j = make_job(0, 5, 2, 1'b1, 6, 10);
    decode_one(j, 1'b1, 1'b1);
    j = make_job(1, 6, 4, 1'b1, 2, 3);
    decode_one(j, 1'b1, 1'b0);
    $display("single codewords done at cycle %0d, %0d code loads", cycle, ct_loads);

    // noisy words: several iterations, failures, the limit
    j = make_job(0, 7, 0, 1'b1, 0, 0, 5);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(1, 8, 2, 1'b1, 0, 0, 10);
    decode_one(j, 1'b1, 1'b0);
    j = make_job(0, 9, 1, 1'b1, 0, 0, 40);
    decode_one(j, 1'b0, 1'b0);
    j = make_job(1, 10, 5, 1'b1, 0, 0, 8);
    decode_one(j, 1'b1, 1'b0);

    // two banks loaded column by column, different codes
    j0 = make_job(0, 11, 2, 1'b1, 4, 4);
    j1 = make_job(1, 12, 0, 1'b1, 2, 2);
    fork
      load_job(j0);
      load_job(j1);
    join
    wait_done(0, d0);
    check_done(j0, d0);
    wait_done(1, d1);
    check_done(j1, d1);
    send_cmd(1, BANK_CMD_DRAIN);
    send_cmd(0, BANK_CMD_DRAIN);
    check_drain(j1, 1'b1);
    check_drain(j0, 1'b1);
    $display("interleaved loads done at cycle %0d", cycle);

    // stop a queued bank and a decoding bank
    j0 = make_job(0, 20, 5, 1'b1, 0, 0, 80);
    j1 = make_job(1, 21, 5, 1'b1, 0, 0, 80);
    load_job(j0);
    load_job(j1);
    send_cmd(1, BANK_CMD_STOP);
    wait_done(1, d1);
    if (!d1.stopped || d1.converged || d1.tag != 21 || d1.iterations != 0)
      fail("queued stop not reported as stopped");
    while (iter_log[0].size() < 2) @(negedge clk);
    repeat (100) @(negedge clk);
    send_cmd(0, BANK_CMD_STOP);
    wait_done(0, d0);
    if (!d0.stopped || d0.converged || d0.tag != 20) fail("decoding stop not reported as stopped");
    if (d0.iterations != iter_log[0].size())
      fail($sformatf("stopped after %0d iterations, %0d reported", d0.iterations, iter_log[0].size()
           ));
    foreach (iter_log[0][k]) begin
      if (k < j0.checks.size() && (iter_log[0][k].check_weight != j0.checks[k] ||
          iter_log[0][k].sign_changes != j0.changes[k]))
        fail("stopped decode iterations differ from the model");
    end
    begin
      int completed;
      int expected_weight;
      completed = int'(d0.iterations);
      expected_weight = (completed > 0) ? j0.checks[completed-1] : 0;
      if (int'(d0.final_weight) != expected_weight)
        fail($sformatf(
             "stopped after %0d iterations with final weight %0d, model %0d",
             completed,
             d0.final_weight,
             expected_weight
             ));
    end
    iter_log[0].delete();
    iter_log[1].delete();
    send_cmd(0, BANK_CMD_STOP);
    repeat (4) @(negedge clk);
    if (sdec_disp_done_valid) fail("stop of a done bank reported again");
    send_cmd(0, BANK_CMD_RELEASE);
    send_cmd(1, BANK_CMD_RELEASE);
    repeat (2) @(negedge clk);
    if (sdec_disp_bank_free != 2'b11) fail("banks not free after release");
    j = make_job(1, 22, 0, 1'b1, 2, 0);
    decode_one(j, 1'b1, 1'b1);
    $display("stops done at cycle %0d", cycle);

    // throughput at five iterations, then with real decoding
    done_ready_pct = 100;
    drain_ready_pct = 100;
    ct_noise = 1'b0;
    stream_jobs(3, 6, 60, worst);
    $display("8 x 72 code, five iterations: %0d cycles per codeword back to back (target %0d)",
             worst, CYCLE_TARGET);
    if (worst > CYCLE_TARGET) fail("throughput target missed");
    done_ready_pct  = 60;
    drain_ready_pct = 60;
    stream_jobs(5, 4, 6, worst);

    repeat (20) @(negedge clk);
    if (errors != 0) begin
      $display("FAIL test-sdec-smoke: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS test-sdec-smoke");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL test-sdec-smoke: timeout");
    $fatal(1);
  end

endmodule
