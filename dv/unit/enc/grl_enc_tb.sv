module grl_enc_tb;
  import grl_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_WORDS = 8 + EDGE_MAX;
  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned JOB_WORDS = 7;
  localparam int unsigned MAX_COLUMNS = MAX_JOBS * NB_MAX;
  localparam int unsigned EXPECT_WORDS = 1 + M_MAX;
  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned CYCLE_SKIP = 3;
  localparam logic [31:0] NO_DROP = 32'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic hif_enc_job_valid = 1'b0;
  enc_job_t hif_enc_job = '0;
  logic enc_hif_job_ready;
  logic hif_enc_col_valid = 1'b0;
  enc_col_t hif_enc_col = '0;
  logic enc_hif_col_ready;
  logic enc_hif_out_valid;
  enc_out_t enc_hif_out;
  logic hif_enc_out_ready = 1'b0;
  logic enc_ct_load_valid;
  ct_load_req_t enc_ct_load_req;
  logic ct_enc_load_ready = 1'b0;
  logic ct_enc_beat_valid = 1'b0;
  ct_load_beat_t ct_enc_beat = '0;
  code_rec_t ct_enc_rec = '0;
  logic ct_enc_inval_valid = 1'b0;
  logic ct_enc_inval_bank = 1'b0;

  grl_enc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .hif_enc_job_valid (hif_enc_job_valid),
      .hif_enc_job       (hif_enc_job),
      .enc_hif_job_ready (enc_hif_job_ready),
      .hif_enc_col_valid (hif_enc_col_valid),
      .hif_enc_col       (hif_enc_col),
      .enc_hif_col_ready (enc_hif_col_ready),
      .enc_hif_out_valid (enc_hif_out_valid),
      .enc_hif_out       (enc_hif_out),
      .hif_enc_out_ready (hif_enc_out_ready),
      .enc_ct_load_valid (enc_ct_load_valid),
      .enc_ct_load_req   (enc_ct_load_req),
      .ct_enc_load_ready (ct_enc_load_ready),
      .ct_enc_beat_valid (ct_enc_beat_valid),
      .ct_enc_beat       (ct_enc_beat),
      .ct_enc_rec        (ct_enc_rec),
      .ct_enc_inval_valid(ct_enc_inval_valid),
      .ct_enc_inval_bank (ct_enc_inval_bank)
  );

  always #5 clk = ~clk;

  logic [31:0] code_mem[SLOTS*SLOT_WORDS];
  logic [31:0] job_mem[2+JOB_WORDS*MAX_JOBS];
  logic [Z_MAX-1:0] col_mem[MAX_COLUMNS];
  logic [Z_MAX-1:0] expect_mem[EXPECT_WORDS*MAX_JOBS];

  int jobs;
  int slots;
  int job_slot[MAX_JOBS];
  code_ref_t job_code[MAX_JOBS];
  logic [TAG_W-1:0] job_tag[MAX_JOBS];
  logic [31:0] job_drop_at[MAX_JOBS];
  int job_first_col[MAX_JOBS];
  int job_cols[MAX_JOBS];
  bit job_cycle_run[MAX_JOBS];
  int job_col_base[MAX_JOBS];
  int code_slot[16];

  int unsigned cycle = 0;
  int job_next = 0;
  int jobs_taken = 0;
  int col_job = 0;
  int col_index = 0;
  int out_job = 0;
  int out_index = 0;
  int unsigned errors = 0;
  int unsigned loads = 0;
  int unsigned decoy_beats = 0;
  int unsigned codewords = 0;
  int unsigned dropped = 0;
  int unsigned stalls = 0;
  int unsigned out_stalls = 0;
  int cycle_times[$];
  string dump_dir;
  int dump_fd[SLOTS];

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

  always @(posedge clk) begin
    if ($test$plusargs("trace") && cycle < 400) begin
      $display("%0d: job %b/%b load %b/%b beat %b c%0d l%b state %0d hit %b busy %b", cycle,
               hif_enc_job_valid, enc_hif_job_ready, enc_ct_load_valid, ct_enc_load_ready,
               ct_enc_beat_valid, ct_enc_beat.client, ct_enc_beat.last,
               u_dut.u_copies.load_state_q, u_dut.lookup_hit, u_dut.set_busy_q);
    end
  end

  initial begin
    string vectors;
    int base;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL test-enc: +vectors=<dir> missing");
      $fatal(1);
    end
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = "";
    $readmemh({vectors, "/codes.hex"}, code_mem);
    $readmemh({vectors, "/jobs.hex"}, job_mem);
    $readmemh({vectors, "/cols.hex"}, col_mem);
    $readmemh({vectors, "/expect.hex"}, expect_mem);
    jobs  = int'(job_mem[0]);
    slots = int'(job_mem[1]);
    if (jobs <= 0 || jobs > MAX_JOBS) begin
      $display("FAIL test-enc: job count %0d unreadable", jobs);
      $fatal(1);
    end
    foreach (code_slot[i]) code_slot[i] = -1;
    base = 0;
    for (int j = 0; j < jobs; j++) begin
      job_slot[j] = int'(job_mem[2+JOB_WORDS*j]);
      job_code[j] = code_ref_t'(job_mem[3+JOB_WORDS*j]);
      job_tag[j] = TAG_W'(job_mem[4+JOB_WORDS*j]);
      job_drop_at[j] = job_mem[5+JOB_WORDS*j];
      job_first_col[j] = int'(job_mem[6+JOB_WORDS*j]);
      job_cols[j] = int'(job_mem[7+JOB_WORDS*j]);
      job_cycle_run[j] = job_mem[8+JOB_WORDS*j][0];
      job_col_base[j] = base;
      base += job_cols[j];
      code_slot[job_code[j]] = job_slot[j];
    end
    if (slots <= 0 || slots > SLOTS) begin
      $display("FAIL test-enc: slot count %0d unreadable", slots);
      $fatal(1);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      dump_fd[slot] = 0;
      if (dump_dir != "" && slot < slots) begin
        dump_fd[slot] = $fopen($sformatf("%s/cw_slot%0d.txt", dump_dir, slot), "w");
        if (dump_fd[slot] == 0) begin
          $display("FAIL test-enc: cannot write codewords to %s", dump_dir);
          $fatal(1);
        end
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    #(64'd10 * TIMEOUT_CYCLES);
    $display(
        "FAIL test-enc: time-out at cycle %0d, jobs taken %0d, columns of job %0d, outputs of job %0d",
        cycle, jobs_taken, col_job, out_job);
    $fatal(1);
  end

  // code table: one load at a time, beats back to back, other clients' beats between loads
  initial begin
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      ct_enc_load_ready <= 1'b0;
      ct_enc_beat_valid <= 1'b0;
      if (enc_ct_load_valid) begin
        int slot;
        int edges;
        code_rec_t rec;
        ct_load_req_t request;
        repeat ($urandom % 4) @(posedge clk);
        request = enc_ct_load_req;
        ct_enc_load_ready <= 1'b1;
        @(posedge clk);
        ct_enc_load_ready <= 1'b0;
        if (request.list != LIST_COLUMN) fail("load asks for the layer list");
        slot = code_slot[request.code];
        if (slot < 0) begin
          fail($sformatf("load of unknown code %0d", request.code));
          slot = 0;
        end
        loads++;
        rec   = record_of(slot);
        edges = int'(rec.edges);
        repeat (2 + $urandom % 3) @(posedge clk);
        for (int e = 0; e < edges; e++) begin
          ct_enc_beat_valid <= 1'b1;
          ct_enc_beat.client <= CT_CLIENT_W'(CT_CLIENT_ENC);
          ct_enc_beat.first <= (e == 0);
          ct_enc_beat.last <= (e == edges - 1);
          ct_enc_beat.index <= EDGE_IDX_W'(e);
          ct_enc_beat.edge_entry <= edge_of(code_mem[slot*SLOT_WORDS+8+e]);
          ct_enc_rec <= rec;
          @(posedge clk);
        end
        ct_enc_beat_valid <= 1'b0;
      end else if (chance(5)) begin
        ct_enc_beat_valid <= 1'b1;
        ct_enc_beat.client <= CT_CLIENT_W'(CT_CLIENT_HDEC);
        ct_enc_beat.first <= 1'($urandom);
        ct_enc_beat.last <= 1'($urandom);
        ct_enc_beat.index <= EDGE_IDX_W'($urandom);
        ct_enc_beat.edge_entry <= edge_t'($urandom);
        ct_enc_rec <= record_of($urandom % slots);
        decoy_beats++;
      end
    end
  end

  // job, column and output ports in one process, so every decision sees one state
  int inval_at;
  bit inval_done = 1'b0;
  logic [M_MAX-1:0][Z_MAX-1:0] parity_seen;
  logic [CRC_BITS-1:0] crc_seen;

  function automatic int sends_of(int j);
    return (job_drop_at[j] == NO_DROP) ? job_cols[j] : int'(job_drop_at[j]) + 1;
  endfunction

  function automatic logic [Z_MAX-1:0] stored_column(int j, int col, logic [CRC_BITS-1:0] crc);
    code_rec_t rec = record_of(job_slot[j]);
    int z = rec.z512 ? Z_MAX : Z_HALF;
    int info_cols = int'(rec.n_cols) - int'(rec.m_rows);
    int shorten = int'(rec.shorten) * Z_HALF;
    logic [Z_MAX-1:0] bits = '0;
    if (col >= job_first_col[j]) bits = col_mem[job_col_base[j]+col-job_first_col[j]];
    for (int lane = 0; lane < Z_MAX; lane++) begin
      if (lane >= z || col * z + lane < shorten) bits[lane] = 1'b0;
    end
    if (col == info_cols - 1) begin
      for (int i = 0; i < CRC_BITS; i++) bits[z-CRC_BITS+i] = crc[i];
    end
    return bits;
  endfunction

  task automatic dump_codeword(int j);
    code_rec_t rec = record_of(job_slot[j]);
    int info_cols = int'(rec.n_cols) - int'(rec.m_rows);
    logic [Z_MAX-1:0] bits;
    if (dump_fd[job_slot[j]] == 0) return;
    for (int col = int'(rec.n_cols) - 1; col >= 0; col--) begin
      bits = (col >= info_cols) ? parity_seen[col-info_cols] : stored_column(j, col, crc_seen);
      if (rec.z512) $fwrite(dump_fd[job_slot[j]], "%h", bits);
      else $fwrite(dump_fd[job_slot[j]], "%h", bits[Z_HALF-1:0]);
    end
    $fwrite(dump_fd[job_slot[j]], "\n");
  endtask

  task automatic check_output(enc_out_t out);
    code_rec_t rec;
    int m;
    bit dropping;
    if (out_job >= jobs) begin
      fail("output after the last job");
      return;
    end
    rec = record_of(job_slot[out_job]);
    m = int'(rec.m_rows);
    dropping = (job_drop_at[out_job] != NO_DROP);
    if (out.tag != job_tag[out_job]) begin
      fail($sformatf("job %0d: tag %0d, expected %0d", out_job, out.tag, job_tag[out_job]));
    end
    if (dropping) begin
      if (!out.drop || !out.first || !out.last) begin
        fail($sformatf(
             "job %0d: dropped job gives drop %0b first %0b last %0b",
             out_job,
             out.drop,
             out.first,
             out.last
             ));
      end
      dropped++;
      out_job++;
      out_index = 0;
      return;
    end
    if (out.drop) fail($sformatf("job %0d: drop flag on a whole job", out_job));
    if (out.first != (out_index == 0) || out.last != (out_index == m - 1)) begin
      fail($sformatf(
           "job %0d column %0d: first %0b last %0b", out_job, out_index, out.first, out.last));
    end
    if (out.crc != expect_mem[EXPECT_WORDS*out_job][CRC_BITS-1:0]) begin
      fail($sformatf(
           "job %0d: crc %08x, expected %08x",
           out_job,
           out.crc,
           expect_mem[EXPECT_WORDS*out_job][CRC_BITS-1:0]
           ));
    end
    if (out.bits != expect_mem[EXPECT_WORDS*out_job+1+out_index]) begin
      fail($sformatf("job %0d: parity column %0d differs from the model", out_job, out_index));
    end
    parity_seen[out_index] = out.bits;
    crc_seen = out.crc;
    if (out_index == m - 1) begin
      dump_codeword(out_job);
      codewords++;
      if (job_cycle_run[out_job]) cycle_times.push_back(int'(cycle));
      out_job++;
      out_index = 0;
    end else begin
      out_index++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      bit run;
      // outputs
      if (enc_hif_out_valid && hif_enc_out_ready) check_output(enc_hif_out);
      if (enc_hif_out_valid && !hif_enc_out_ready) out_stalls++;
      run = (out_job < jobs) && job_cycle_run[out_job];
      hif_enc_out_ready <= run || !chance(30);

      // jobs, every copy invalidated halfway while the encoder is idle
      if (hif_enc_job_valid && enc_hif_job_ready) begin
        job_next++;
        jobs_taken++;
      end
      if (!hif_enc_job_valid || enc_hif_job_ready) begin
        bit hold;
        hold = (job_next == inval_at) && !inval_done;
        run  = (job_next < jobs) && job_cycle_run[job_next];
        if (job_next < jobs && !hold && (run || !chance(30))) begin
          hif_enc_job_valid <= 1'b1;
          hif_enc_job.tag   <= job_tag[job_next];
          hif_enc_job.code  <= job_code[job_next];
        end else begin
          hif_enc_job_valid <= 1'b0;
        end
      end
      ct_enc_inval_valid <= 1'b0;
      if (job_next == inval_at && !inval_done && out_job == inval_at && !hif_enc_job_valid) begin
        ct_enc_inval_valid <= 1'b1;
        ct_enc_inval_bank  <= 1'(cycle);
        inval_done = 1'b1;
      end

      // columns follow their job's acceptance and must never wait
      if (hif_enc_col_valid && !enc_hif_col_ready) stalls++;
      if (hif_enc_col_valid && enc_hif_col_ready) begin
        if (col_index == sends_of(col_job) - 1) begin
          col_job++;
          col_index = 0;
        end else begin
          col_index++;
        end
      end
      if (!hif_enc_col_valid || enc_hif_col_ready) begin
        run = (col_job < jobs) && job_cycle_run[col_job];
        if (col_job < jobs_taken && (run || !chance(20))) begin
          bit is_drop;
          is_drop = (job_drop_at[col_job] != NO_DROP) && (col_index == int'(job_drop_at[col_job]));
          hif_enc_col_valid <= 1'b1;
          hif_enc_col.first <= (col_index == 0);
          hif_enc_col.last  <= is_drop || (col_index == job_cols[col_job] - 1);
          hif_enc_col.drop  <= is_drop;
          hif_enc_col.col   <= COL_W'(job_first_col[col_job] + col_index);
          hif_enc_col.bits  <= is_drop ? {16{$urandom}} : col_mem[job_col_base[col_job]+col_index];
        end else begin
          hif_enc_col_valid <= 1'b0;
        end
      end
    end
  end

  // verdict
  initial begin
    int span;
    int figure;
    code_rec_t rec;
    inval_at = 0;
    @(posedge rst_n);
    inval_at = jobs / 3;
    wait (out_job == jobs);
    repeat (20) @(posedge clk);
    if (enc_hif_out_valid) fail("output beyond the last job");
    if (stalls != 0) fail($sformatf("the input waited %0d times inside a job", stalls));
    if (!inval_done) fail("the invalidation never ran");
    for (int slot = 0; slot < SLOTS; slot++) if (dump_fd[slot] != 0) $fclose(dump_fd[slot]);
    rec = record_of(job_slot[jobs-1]);
    if (cycle_times.size() < CYCLE_SKIP + 2) begin
      fail("cycle run too short");
    end else begin
      span = cycle_times[cycle_times.size()-1] - cycle_times[CYCLE_SKIP];
      figure = (span + cycle_times.size() - CYCLE_SKIP - 2) / (cycle_times.size() - CYCLE_SKIP - 1);
      $display("enc-cycles: %0d", figure);
      if (figure > int'(rec.n_cols) - int'(rec.m_rows)) begin
        fail($sformatf(
             "%0d cycles per codeword, above one column per cycle (%0d)",
             figure,
             int'(rec.n_cols) - int'(rec.m_rows)
             ));
      end
    end
    $display("%0d codewords, %0d dropped, %0d loads, %0d decoy beats, %0d output stalls",
             codewords, dropped, loads, decoy_beats, out_stalls);
    if (codewords + dropped != jobs) fail("not every job came out");
    if (errors == 0) $display("PASS");
    else $display("FAIL test-enc: %0d errors", errors);
    $finish;
  end

endmodule
