// sequencer stand-in
typedef struct {
  logic [TAG_W-1:0] tag;
  longint unsigned due;
  bit aborted;
  int unsigned payload_state;
} running_t;
running_t running[$];
bit seq_active[TAGS];
bit seq_hold = 0;
int unsigned job_ready_pct = 60;
int unsigned cpl_delay_max = 200;
int unsigned payload_pct = 50;
int unsigned aborts_seen = 0;
int unsigned abort_expected_queue[$];
int unsigned cpl_index = 0;
bit cpl_driving = 0;
logic [TAG_W-1:0] sync_tag;
bit sync_armed = 0;
bit sync_hit = 0;
bit cpl_accept_now;
logic [TAG_W-1:0] cpl_accept_tag;
int unsigned abort_expect = 0;
logic [TAG_W-1:0] abort_expect_tag;
int unsigned model_abort_ignored = 0;
int unsigned abort_same_cycle = 0;
bit held[TAGS];

typedef struct {
  logic [TAG_W-1:0] tag;
  int unsigned beats;
  longint unsigned addr;
  bit error;
  int unsigned serial;
} payload_t;
payload_t payload_cmd_queue[$];
payload_t payload_done_queue[$];
bit payload_finished[TAGS];
int unsigned payload_serial = 0;

function automatic bit payload_error(longint unsigned addr, int unsigned beats);
  for (int unsigned i = 0; i < beats; i++) begin
    if (range_resp(addr + 32 * i, 1'b1) != AXI_RESP_OKAY) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic logic [AXI_DATA_W-1:0] payload_data(int unsigned serial, int unsigned beat);
  return {8{serial[15:0], beat[15:0]}};
endfunction

assign cpl_accept_now = seq_hif_cpl_valid && hif_seq_cpl_ready;
assign cpl_accept_tag = seq_hif_cpl.tag;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    seq_hif_job_ready <= 1'b0;
    seq_hif_cpl_valid <= 1'b0;
    running.delete();
    cpl_driving = 0;
    foreach (seq_active[i]) seq_active[i] = 0;
    abort_expect = 0;
    model_abort_ignored = 0;
  end else begin
    // abort rule, decided in the cycle the abort write completes
    if (hif_seq_abort_valid) begin
      if (abort_expect == 0 || hif_seq_abort_tag != abort_expect_tag) begin
        fail($sformatf("unexpected abort event for tag %0d", hif_seq_abort_tag));
      end
      abort_expect = 0;
    end else if (abort_expect != 0) begin
      abort_expect--;
      if (abort_expect == 0) fail("abort event missing");
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == A_ABORT
        && !apb_pslverr) begin
      logic [TAG_W-1:0] tag;
      tag = apb_pwdata[TAG_W-1:0];
      if (seq_active[tag] && !(cpl_accept_now && cpl_accept_tag == tag)) begin
        abort_expect = 3;
        abort_expect_tag = tag;
      end else if (hif_seq_job_valid && hif_seq_job.tag == tag) begin
        // still offered, so forwarded once the sequencer takes the job
        abort_expect = 100000;
        abort_expect_tag = tag;
      end else begin
        model_abort_ignored++;
        if (cpl_accept_now && cpl_accept_tag == tag) abort_same_cycle++;
      end
    end

    // jobs
    if (hif_seq_job_valid && seq_hif_job_ready) begin
      running_t entry;
      if (expected_jobs.size() == 0) begin
        fail("unexpected job");
      end else begin
        seq_job_t job;
        job = expected_jobs.pop_front();
        if (job != hif_seq_job) begin
          fail($sformatf(
               "job mismatch tag %0d: got %h expected %h", hif_seq_job.tag, hif_seq_job, job));
        end
      end
      if (seq_active[hif_seq_job.tag]) fail("job for an active tag");
      seq_active[hif_seq_job.tag] = 1;
      entry.tag = hif_seq_job.tag;
      entry.due = cycle + random_range(2, cpl_delay_max);
      entry.aborted = 0;
      entry.payload_state = chance(payload_pct) ? 1 : 0;
      running.push_back(entry);
    end
    seq_hif_job_ready <= chance(job_ready_pct);

    // aborts forwarded by the host interface
    if (hif_seq_abort_valid) begin
      bit found;
      found = 0;
      aborts_seen++;
      foreach (running[i]) begin
        if (running[i].tag == hif_seq_abort_tag && !(cpl_driving && cpl_index == i)) begin
          running[i].aborted = 1;
          found = 1;
        end
      end
      if (!found && !(cpl_driving && running[cpl_index].tag == hif_seq_abort_tag)) begin
        fail($sformatf("abort for tag %0d not at the sequencer", hif_seq_abort_tag));
      end
    end

    // completions
    if (cpl_accept_now) begin
      cpl_t entry;
      running_t done;
      done = running[cpl_index];
      running.delete(cpl_index);
      seq_active[done.tag] = 0;
      cpl_driving = 0;
      entry = '0;
      entry.tag = seq_hif_cpl.tag;
      entry.status = seq_hif_cpl.status;
      entry.step = seq_hif_cpl.step;
      entry.iterations = seq_hif_cpl.iterations;
      entry.senses = seq_hif_cpl.senses;
      entry.corrected = seq_hif_cpl.corrected;
      entry.initial_weight = seq_hif_cpl.initial_weight;
      entry.final_weight = seq_hif_cpl.final_weight;
      entry.best_offset = seq_hif_cpl.best_offset;
      entry.cookie = desc_of_tag[seq_hif_cpl.tag].cookie;
      expected_seq_cpl.push_back(entry);
      seq_hif_cpl_valid <= 1'b0;
    end
    if (!cpl_driving && !cpl_accept_now && !seq_hold) begin
      int unsigned picks[$];
      picks.delete();
      foreach (running[i]) begin
        if (((running[i].due <= cycle && !held[running[i].tag]) || running[i].aborted)
            && (running[i].payload_state == 0 || running[i].payload_state == 3)) begin
          picks.push_back(i);
        end
      end
      if (sync_armed) begin
        picks.delete();
        if (apb_psel && apb_penable && !apb_pready && apb_pwrite && apb_paddr == A_ABORT) begin
          foreach (running[i]) if (running[i].tag == sync_tag) picks.push_back(i);
          sync_armed = 0;
          sync_hit   = 1;
        end
      end
      if (picks.size() != 0) begin
        cpl_req_t req;
        cpl_index = picks[random_range(0, picks.size()-1)];
        req.tag = running[cpl_index].tag;
        req.status = running[cpl_index].aborted ? ST_ABORTED : status_e'(random_range(0, 6));
        req.step = STEP_W'($urandom);
        req.iterations = ITER_W'($urandom);
        req.senses = 8'($urandom);
        req.corrected = CORRECTED_W'($urandom);
        req.initial_weight = 16'($urandom);
        req.final_weight = 16'($urandom);
        req.best_offset = VOFFSET_W'($urandom);
        seq_hif_cpl <= req;
        seq_hif_cpl_valid <= 1'b1;
        cpl_driving = 1;
      end
    end

    // payload requests of running jobs
    foreach (running[i]) begin
      if (running[i].payload_state == 1) begin
        payload_t cmd;
        cmd.tag = running[i].tag;
        cmd.beats = chance(20) ? random_range(1, 160) : random_range(1, 24);
        cmd.addr = desc_of_tag[cmd.tag].buf_addr;
        cmd.error = payload_error(cmd.addr, cmd.beats);
        cmd.serial = payload_serial++;
        payload_cmd_queue.push_back(cmd);
        payload_finished[cmd.tag] = 0;
        running[i].payload_state  = 2;
      end else if (running[i].payload_state == 2 && payload_finished[running[i].tag]) begin
        running[i].payload_state = 3;
      end
    end
  end
end

// payload stand-in
int unsigned payload_beat_index = 0;
int unsigned payload_cmds_sent = 0;
int unsigned beat_valid_pct = 80;
int unsigned write_done_seen = 0;
int unsigned write_error_seen = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    disp_hif_wr_cmd_valid  <= 1'b0;
    disp_hif_wr_beat_valid <= 1'b0;
    payload_cmd_queue.delete();
    payload_done_queue.delete();
    payload_beat_index = 0;
    payload_cmds_sent  = 0;
  end else begin
    if (disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready) begin
      disp_hif_wr_cmd_valid <= 1'b0;
      payload_cmds_sent++;
    end
    if (disp_hif_wr_beat_valid && hif_disp_wr_beat_ready) begin
      payload_beat_index++;
      disp_hif_wr_beat_valid <= 1'b0;
      if (payload_beat_index == payload_cmd_queue[0].beats) begin
        payload_done_queue.push_back(payload_cmd_queue.pop_front());
        payload_beat_index = 0;
        payload_cmds_sent--;
      end
    end
    if (payload_cmd_queue.size() > payload_cmds_sent && !disp_hif_wr_cmd_valid && chance(50)) begin
      disp_hif_wr_cmd_valid <= 1'b1;
      disp_hif_wr_cmd.tag   <= payload_cmd_queue[payload_cmds_sent].tag;
      disp_hif_wr_cmd.beats <= OUT_BEAT_W'(payload_cmd_queue[payload_cmds_sent].beats);
    end
    if (payload_cmd_queue.size() != 0) begin
      if ((!disp_hif_wr_beat_valid || hif_disp_wr_beat_ready) && chance(
              beat_valid_pct
          ) && payload_cmds_sent != 0 && payload_beat_index < payload_cmd_queue[0].beats) begin
        disp_hif_wr_beat_valid <= 1'b1;
        disp_hif_wr_beat.data  <= payload_data(payload_cmd_queue[0].serial, payload_beat_index);
        disp_hif_wr_beat.last  <= (payload_beat_index == payload_cmd_queue[0].beats - 1);
      end
    end
    if (hif_wr_done_valid) begin
      payload_t cmd;
      write_done_seen++;
      if (payload_done_queue.size() == 0) begin
        fail("write done without a command");
      end else begin
        cmd = payload_done_queue.pop_front();
        if (hif_wr_done.tag != cmd.tag || hif_wr_done.error != cmd.error) begin
          fail($sformatf(
               "write done tag %0d err %0d, expected tag %0d err %0d",
               hif_wr_done.tag,
               hif_wr_done.error,
               cmd.tag,
               cmd.error
               ));
        end
        if (cmd.error) write_error_seen++;
        if (!cmd.error) begin
          for (int unsigned i = 0; i < cmd.beats; i++) begin
            if (mem_read(cmd.addr + 32 * i) != payload_data(cmd.serial, i)) begin
              fail($sformatf("payload beat %0d of tag %0d wrong", i, cmd.tag));
              break;
            end
          end
        end
        payload_finished[cmd.tag] = 1;
      end
    end
  end
end
