function automatic int signed_offset(logic [VOFFSET_W-1:0] offset);
  return int'($signed(offset));
endfunction

function automatic string describe(job_rec_t rec);
  string weights;
  weights = "";
  for (int k = 0; k <= int'(rec.job.retries) && k < READS; k++) begin
    weights = {weights, $sformatf(" %0d", rec.initial_weight[k])};
  end
  return $sformatf(
      "[plan %0d page %0d budget %0d retries %0d start %0b wide %0b widest %0b center %0d weights%s]",
      int'(rec.kind),
      rec.job.page_type,
      rec.job.budget,
      rec.job.retries,
      rec.job.flag_start_soft,
      rec.job.flag_soft_wide,
      rec.job.flag_soft_widest,
      signed_offset(
          rec.job.soft_center
      ),
      weights
  );
endfunction

// the sense request fields follow from the job and the expected offset
function automatic void check_request(int stream, sense_req_t request);
  int tag;
  int k;
  logic [PAGE_BEAT_W-1:0] beats;
  job_rec_t rec;
  tag = int'(request.req.tag);
  rec = jobs[tag];
  k   = rec.issued;
  if (!rec.admitted) begin
    fail($sformatf("sense for tag %0d not in flight", tag));
    return;
  end
  if (k < SENSE_SLOTS) begin
    jobs[tag].seen_offset[k] = request.req.voffset;
    jobs[tag].seen_pos[k] = int'(request.req.position);
    jobs[tag].seen_size[k] = int'(request.req.group_size);
    jobs[tag].seen_soft[k] = request.is_soft;
  end
  if (k >= rec.expected_senses) begin
    fail($sformatf("tag %0d sense %0d beyond the %0d expected", tag, k, rec.expected_senses));
    return;
  end
  // a soft group that has begun runs to its end
  if (rec.aborted && request_rise[stream] > rec.abort_cycle) begin
    if (rec.expected_pos[k] == 0) begin
      fail($sformatf(
           "tag %0d offered a sense %0d cycles after its abort",
           tag,
           request_rise[stream] - rec.abort_cycle
           ));
    end else begin
      cover_soft_abort_mid_group++;
      if (rec.expected_size[k] == SENSES_WIDEST) cover_widest_abort_mid_group++;
    end
  end
  beats = PAGE_BEAT_W'(int'(rec.job.geom.n_cols) * (rec.job.geom.z512 ? 2 : 1)
                       - int'(rec.job.geom.shorten));
  if (int'(rec.job.stream) != stream
      || request.req.page_addr != rec.job.page_addr
      || request.req.page_type != rec.job.page_type
      || request.req.wl_group != rec.job.wl_group
      || request.req.voffset != rec.expected_offset[k]
      || request.req.position != SENSE_POS_W'(rec.expected_pos[k])
      || request.req.group_size != SENSE_POS_W'(rec.expected_size[k])
      || request.req.beats != beats
      || request.code != rec.job.code
      || request.geom != rec.job.geom
      || request.is_soft != (rec.expected_read[k] == SOFT_READ)) begin
    fail($sformatf(
         "tag %0d %s sense %0d on stream %0d: got offset %0d position %0d of %0d beats %0d, want offset %0d position %0d of %0d beats %0d",
         tag,
         describe(
             rec
         ),
         k,
         stream,
         signed_offset(
             request.req.voffset
         ),
         request.req.position,
         request.req.group_size,
         request.req.beats,
         signed_offset(
             rec.expected_offset[k]
         ),
         rec.expected_pos[k],
         rec.expected_size[k],
         beats
         ));
  end
  case (rec.expected_clip[k])
    -1: cover_clip_low++;
    1: cover_clip_high++;
    -2, 2: cover_wrap++;
    default: ;
  endcase
endfunction

function automatic string show(cpl_req_t entry);
  return $sformatf(
      "status %0d step %0d iter %0d senses %0d corr %0d iw %0d fw %0d best %0d",
      int'(entry.status),
      int'(entry.step),
      int'(entry.iterations),
      int'(entry.senses),
      int'(entry.corrected),
      int'(entry.initial_weight),
      int'(entry.final_weight),
      int'(entry.best_offset)
  );
endfunction

// completion of a job stopped by a time-out at the given read: the policy with a nand error
// there, reporting the senses the job issued and the step of its last read
function automatic cpl_req_t fault_expected(int tag, int read);
  job_rec_t saved;
  cpl_req_t want;
  saved = jobs[tag];
  if (read == SOFT_READ) begin
    jobs[tag].soft_error_pos = 0;
  end else begin
    jobs[tag].outcome[read] = NAND_ERR;
  end
  policy(tag);
  want = jobs[tag].expected;
  jobs[tag] = saved;
  want.status = ST_NAND_ERROR;
  want.corrected = '0;
  want.senses = 8'(saved.issued);
  want.step = (saved.issued == 0) ? STEP_NONE :
      STEP_W'(step_of(saved.expected_read[saved.issued-1]));
  return want;
endfunction

function automatic void check_completion(cpl_req_t got);
  int tag;
  job_rec_t rec;
  cpl_req_t want;
  bit fault_form;
  tag = int'(got.tag);
  rec = jobs[tag];
  want = rec.expected;
  fault_form = 1'b0;
  // a job cut by a time-out ends there, and one in flight during a fault may have been
  // stopped before its next sense
  if (!rec.aborted && rec.fault_cut) begin
    int soft_issued;
    want = fault_expected(tag, rec.fault_read);
    fault_form = 1'b1;
    cover_fault_cut++;
    soft_issued = rec.issued - (rec.expected_senses - rec.soft_size);
    if (rec.fault_read == SOFT_READ && soft_issued > 0 && soft_issued < rec.soft_size) begin
      cover_fault_mid_group[rec.soft_size]++;
    end
  end else if (!rec.aborted && rec.fault_overlap && got != want
               && rec.issued < rec.expected_senses) begin
    want = fault_expected(tag, rec.expected_read[rec.issued]);
    fault_form = 1'b1;
    cover_fault_stopped++;
  end
  if (rec.aborted && rec.fault_cut) cover_fault_aborted++;
  if (!rec.admitted) begin
    fail($sformatf("completion of tag %0d not in flight", tag));
    return;
  end
  if (rec.outstanding != 0 || rec.busy != 0 || rec.outbuf_pending || rec.write_pending) begin
    fail($sformatf(
         "tag %0d completed with %0d senses out, busy %0d, outbuf %0d, write %0d",
         tag,
         rec.outstanding,
         rec.busy,
         rec.outbuf_pending,
         rec.write_pending
         ));
  end
  if (got.senses != 8'(rec.issued)) begin
    fail($sformatf("tag %0d reports %0d senses, %0d were issued", tag, got.senses, rec.issued));
  end
  if (rec.aborted) begin
    if (got.status != ST_ABORTED || got.corrected != '0
        || got.step != (rec.issued == 0 ? STEP_NONE
                                        : STEP_W'(step_of(
            rec.expected_read[rec.issued-1]
        )))) begin
      fail($sformatf("tag %0d aborted: status %0d step %0d", tag, int'(got.status), got.step));
    end
    if (rec.abort_stage != STAGE_NONE && rec.abort_read == SOFT_READ) begin
      cover_soft_abort_stage[int'(rec.abort_stage)]++;
    end
    if (rec.issued != 0 && rec.expected_read[rec.issued-1] == SOFT_READ && !rec.fault_overlap) begin
      if (rec.expected_pos[rec.issued-1] + 1 != rec.soft_size) begin
        fail($sformatf("tag %0d aborted with its soft group cut short", tag));
      end
    end
  end else begin
    if (rec.issued != rec.expected_senses && !fault_form) begin
      fail($sformatf("tag %0d issued %0d senses, expected %0d", tag, rec.issued, rec.expected_senses
           ));
    end
    if (got != want) begin
      fail($sformatf("tag %0d %s completion %s, want %s", tag, describe(rec), show(got), show(want)
           ));
    end
    if (!fault_form) dump_job(rec, got);
    if (want.status == ST_OK && want.step != STEP_DEFAULT) cover_retry_pass++;
    if (want.status == ST_OK && rec.outcome[0] == MISCORRECT) cover_miscorrect_then_pass++;
    if (rec.job.flag_stop_default) cover_stop_default++;
    if (rec.job.flag_start_soft) cover_start_soft++;
    if (rec.cut == 7) cover_cut_wide++;
    if (rec.cut == 3) cover_cut_narrow++;
    if (rec.cut == 15) cover_cut_widest++;
    cover_plan_checked[rec.kind]++;
    if (rec.job.flag_start_soft && rec.job.flag_soft_widest) begin
      cover_start_widest[rec.soft_size]++;
    end
    if (rec.soft_size != 0) begin
      int left;
      left = int'(rec.job.budget) - (rec.expected_senses - rec.soft_size);
      cover_soft_size[rec.soft_size]++;
      cover_soft_status[got.status]++;
      if (rec.job.flag_start_soft) cover_start_soft_size[rec.soft_size]++;
      if (rec.soft_wide_by_weight && rec.soft_size == 7) cover_soft_wide_weight++;
      if (rec.soft_wide_by_weight && rec.soft_size == 3) cover_soft_narrow_budget++;
      if (rec.soft_widest_by_weight && rec.soft_size == 15) cover_widest_weight++;
      if (rec.soft_widest_by_weight && rec.soft_size == 7) cover_widest_to_wide++;
      if (rec.soft_widest_by_weight && rec.soft_size == 3) cover_widest_to_narrow++;
      if (rec.soft_widest_by_weight && !rec.soft_wide_by_weight && rec.soft_size == 3
          && left >= SENSES_WIDE) begin
        cover_between_to_narrow++;
      end
      if (got.status == ST_NAND_ERROR) cover_soft_nand++;
      if (rec.soft_size == 15 && got.status == ST_NAND_ERROR && rec.soft_error_pos > 0
          && rec.soft_error_pos < 14 && rec.issued == rec.expected_senses) begin
        cover_widest_nand_mid_group++;
      end
    end else if (rec.job.flag_start_soft) begin
      cover_start_soft_size[0]++;
    end
  end
  cover_status[got.status]++;
  jobs[tag].active = 1'b0;
  tag_free_at[tag] = cycle + 1 + (chance(30) ? 0 : pick(1, 40));
  completed++;
  last_progress = cycle;
endfunction

function automatic void clear_models();
  for (int tag = 0; tag < TAGS; tag++) begin
    if (jobs[tag].active && jobs[tag].admitted) begin
      dropped++;
    end
    jobs[tag].active = 1'b0;
    jobs[tag].busy   = 0;
    tag_free_at[tag] = 0;
  end
  for (int stream = 0; stream < STREAMS; stream++) begin
    sensing[stream].delete();
    request_rise[stream] = -1;
    last_fire[stream] = 1'b0;
  end
  decoding.delete();
  checking.delete();
  writing.delete();
  releases.delete();
  aborts.delete();
  outbuf_busy = '0;
  outbuf_rise = -1;
  abort_passed = 1'b0;
  fault_on = '0;
  fault_on_seen = '0;
  fault_force = '0;
endfunction

// dump for the reference model's check after the run
function automatic void open_dump();
  string path;
  dump_file = 0;
  dumped = 0;
  if (!$value$plusargs("seq_dump=%s", path)) return;
  if (ENTERPRISE) path = {path, ".enterprise.txt"};
  else path = {path, ".client.txt"};
  dump_file = $fopen(path, "w");
  if (dump_file == 0) $fatal(1, "cannot write %s", path);
endfunction

function automatic void dump_page_cfg();
  string line;
  if (dump_file == 0) return;
  for (int page = 0; page < PAGE_TYPES; page++) begin
    line = $sformatf("cfg %0d", page);
    for (int k = 0; k < READS; k++) begin
      line = {line, $sformatf(" %0d", signed_offset(hif_seq_page_cfg[page].offsets[k]))};
    end
    line = {
      line,
      $sformatf(
          " %0d %0d %0d %0d",
          hif_seq_page_cfg[page].soft_step,
          hif_seq_page_cfg[page].wide_threshold,
          hif_seq_page_cfg[page].widest_step,
          hif_seq_page_cfg[page].widest_threshold
      )
    };
    $fdisplay(dump_file, "%s", line);
  end
endfunction

// a directed job that ran its whole flow: its plan, descriptor, scripted hard reads, the
// completion and every sense request seen
function automatic void dump_job(job_rec_t rec, cpl_req_t got);
  string line;
  if (dump_file == 0 || !(rec.kind inside {PLAN_GRID, PLAN_START, PLAN_SATURATE})) return;
  line = $sformatf(
      "job %0d %0d %0d %0d %0d %0d %0d ;",
      int'(rec.kind),
      rec.plan.page,
      rec.plan.budget,
      rec.plan.retries,
      rec.plan.weight,
      rec.plan.asked,
      rec.plan.asked_wide
  );
  line = {
    line,
    $sformatf(
        " %0d %0d %0d %0d %0d %0d %0d %0d ;",
        rec.job.page_type,
        rec.job.budget,
        rec.job.retries,
        rec.job.flag_stop_default,
        rec.job.flag_start_soft,
        rec.job.flag_soft_wide,
        rec.job.flag_soft_widest,
        signed_offset(
            rec.job.soft_center
        )
    )
  };
  for (int k = 0; k < READS; k++) begin
    line = {line, $sformatf(" %0d %0d", rec.initial_weight[k], int'(rec.outcome[k]))};
  end
  line = {
    line,
    $sformatf(
        " ; %0d %0d %0d %0d %0d ;",
        got.senses,
        got.step,
        signed_offset(
            got.best_offset
        ),
        got.initial_weight,
        int'(got.status)
    )
  };
  for (int k = 0; k < rec.issued && k < SENSE_SLOTS; k++) begin
    line = {
      line,
      $sformatf(
          " %0d %0d %0d %0d",
          signed_offset(
              rec.seen_offset[k]
          ),
          rec.seen_pos[k],
          rec.seen_size[k],
          rec.seen_soft[k]
      )
    };
  end
  $fdisplay(dump_file, "%s", line);
  dumped++;
endfunction

// grid run: every job of the plan checked, none lost
function automatic void check_plan();
  $display("plan jobs checked: grid %0d of %0d, start %0d of %0d, dumped %0d",
           cover_plan_checked[PLAN_GRID], directed_count[PLAN_GRID],
           cover_plan_checked[PLAN_START], directed_count[PLAN_START], dumped);
  if (directed_total == 0) fail("empty plan");
  for (int kind = int'(PLAN_GRID); kind < int'(PLAN_KINDS); kind++) begin
    if (cover_plan_checked[kind] != directed_count[kind]) begin
      fail($sformatf(
           "plan jobs of kind %0d: %0d of %0d checked",
           kind,
           cover_plan_checked[kind],
           directed_count[kind]
           ));
    end
  end
  if (dump_file != 0 && dumped != directed_total) begin
    fail($sformatf("%0d of %0d plan jobs dumped", dumped, directed_total));
  end
endfunction
