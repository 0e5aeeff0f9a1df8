function automatic plan_t plan_of(plan_e kind, int page, int budget, int retries, int weight,
                                  int asked, bit asked_wide, int center);
  plan_t plan;
  plan.kind = kind;
  plan.page = page;
  plan.budget = budget;
  plan.retries = retries;
  plan.weight = weight;
  plan.asked = asked;
  plan.asked_wide = asked_wide;
  plan.center = center;
  return plan;
endfunction

// plan lines: page, budget, retries, weight, senses asked and the soft wide flag beside a
// request of 15, one job each, a request of 0 taking the hard steps
function automatic void read_plan(ref plan_t list[$]);
  int file;
  int fields[6];
  plan_e kind;
  file = $fopen(grid_plan, "r");
  if (file == 0) $fatal(1, "cannot read plan %s", grid_plan);
  while ($fscanf(
      file, "%d %d %d %d %d %d", fields[0], fields[1], fields[2], fields[3], fields[4], fields[5]
  ) == 6) begin
    kind = (fields[4] == 0) ? PLAN_GRID : PLAN_START;
    list.push_back(
        plan_of(
        kind, fields[0], fields[1], fields[2], fields[3], fields[4], fields[5] != 0, pick(-128, 127)
        ));
  end
  if (!$feof(file)) $fatal(1, "unparsed line in plan %s", grid_plan);
  $fclose(file);
endfunction

// directed jobs, shuffled within each kind
function automatic void make_directed();
  plan_t list[$];
  // weights below, at, between and above the two thresholds of pages 0 and 1
  int weights[2][7] = '{'{0, 150, 151, 400, 600, 601, 8191}, '{0, 300, 301, 350, 400, 401, 8191}};
  int budgets[11] = '{1, 2, 3, 4, 6, 7, 8, 14, 15, 16, 31};
  int asks[4] = '{3, 7, 15, 15};

  directed = {};
  if (grid_run) begin
    read_plan(list);
    list.shuffle();
    directed = list;
    foreach (directed[index]) directed_count[directed[index].kind]++;
    return;
  end

  for (int page = 0; page < 2; page++) begin
    for (int budget = 7; budget <= 24; budget++) begin
      for (int retries = 0; retries <= RETRY_MAX; retries++) begin
        foreach (weights[page][index]) begin
          list.push_back(plan_of(PLAN_GRID, page, budget, retries, weights[page][index], 0, 0, 0));
        end
      end
    end
  end
  list.shuffle();
  directed = {directed, list};

  list = {};
  for (int page = 0; page < PAGE_TYPES; page++) begin
    foreach (budgets[index]) begin
      foreach (asks[ask]) begin
        list.push_back(
            plan_of(PLAN_START, page, budgets[index], 0, 0, asks[ask], ask == 3, pick(-128, 127)));
      end
    end
  end
  list.shuffle();
  directed = {directed, list};

  // centers and steps that clip at both ends, and the same centers with 3 and 7 senses
  list = {};
  foreach (asks[ask]) begin
    foreach (budgets[index]) begin
      list.push_back(plan_of(PLAN_SATURATE, 0, budgets[index], 0, 0, asks[ask], ask == 3, 120));
      list.push_back(plan_of(PLAN_SATURATE, 0, budgets[index], 0, 0, asks[ask], ask == 3, 30));
      list.push_back(plan_of(PLAN_SATURATE, 1, budgets[index], 0, 0, asks[ask], ask == 3, -128));
      list.push_back(plan_of(PLAN_SATURATE, 1, budgets[index], 0, 0, asks[ask], ask == 3, 127));
    end
  end
  list.shuffle();
  directed = {directed, list};

  // 15-sense groups cut by an abort, a nand error or a time-out, after hard steps on page 3
  // or started at soft
  list = {};
  for (int index = 0; index < 40; index++) begin
    list.push_back(plan_of(PLAN_ABORT, 3, pick(16, 31), pick(0, RETRY_MAX), pick(1, 900), 0, 0, 0));
    list.push_back(plan_of(PLAN_NAND, 3, pick(16, 31), pick(0, RETRY_MAX), pick(1, 900), 0, 0, 0));
    list.push_back(plan_of(PLAN_TIMEOUT, 3, pick(16, 31), pick(0, RETRY_MAX), pick(1, 900), 0, 0, 0
                   ));
    list.push_back(plan_of(PLAN_ABORT, pick(0, 3), pick(15, 31), 0, 0, 15, 0, pick(-128, 127)));
    list.push_back(plan_of(PLAN_NAND, pick(0, 3), pick(15, 31), 0, 0, 15, 0, pick(-128, 127)));
    list.push_back(plan_of(PLAN_TIMEOUT, pick(0, 3), pick(15, 31), 0, 0, 15, 0, pick(-128, 127)));
  end
  list.shuffle();
  directed = {directed, list};

  foreach (directed[index]) directed_count[directed[index].kind]++;
endfunction

// hard steps that all fail, the lowest initial weight on one of them
function automatic void script_hard(ref job_rec_t rec, input int weight, input int retries);
  int best_read;
  best_read = pick(0, retries);
  for (int k = 0; k < READS; k++) begin
    if (k == best_read || chance(20)) begin
      rec.initial_weight[k] = weight;
    end else begin
      // cap at 8191, because the test and the value take separate draws and a weight of 8152 to
      // 8190 could pass it and reach the port truncated; both draws stay to keep the stimulus
      rec.initial_weight[k] = (weight + pick(1, 40) > 8191) ? 8191 : weight + pick(1, 40);
      if (rec.initial_weight[k] > 8191) rec.initial_weight[k] = 8191;
    end
    rec.outcome[k] = (rec.initial_weight[k] == 0 || chance(20)) ? MISCORRECT : NOT_CONVERGED;
    rec.iterations[k] = pick(1, 30);
    rec.final_weight[k] = (rec.outcome[k] == NOT_CONVERGED) ? pick(1, 900) : 0;
    rec.check_weight[k] = (rec.outcome[k] == MISCORRECT) ? pick(0, 300) : 0;
  end
endfunction

// random job with its scripted outcomes, shaped by the next directed plan if any is left
function automatic void new_job(int tag);
  job_rec_t rec;
  plan_t plan;
  int profile;
  int eligible[$];

  if (directed.size() != 0) begin
    plan = directed.pop_front();
  end else begin
    plan.kind = PLAN_RANDOM;
  end
  rec = jobs[tag];
  rec.kind = plan.kind;
  rec.plan = plan;
  rec.active = 1'b1;
  rec.admitted = 1'b0;
  rec.job = '0;
  rec.job.tag = TAG_W'(tag);
  rec.job.code.bank = 1'($urandom);
  rec.job.code.code = CT_CODE_W'($urandom);
  rec.job.stream = STREAM_W'(ENTERPRISE ? $urandom % 2 : 0);
  rec.job.page_type = PAGE_TYPE_W'($urandom);
  rec.job.wl_group = WL_GROUP_W'($urandom);
  rec.job.flag_stop_default = chance(8);
  rec.job.flag_start_soft = chance(6);
  rec.job.flag_soft_wide = 1'($urandom);
  rec.job.flag_soft_widest = chance(40);
  rec.job.page_addr = $urandom;
  rec.job.retries = RETRY_W'(pick(0, RETRY_MAX));
  rec.job.budget = BUDGET_W'(chance(50) ? pick(1, 10) : pick(11, 31));
  rec.job.soft_center = VOFFSET_W'($urandom);
  rec.job.geom.z512 = 1'($urandom);
  rec.job.geom.n_cols = COL_W'(pick(10, NB_MAX));
  rec.job.geom.m_rows = 4'(pick(4, M_MAX));
  rec.job.geom.shorten = SHORTEN_W'(pick(0, 8));

  // profiles: pass at once, fail then pass, miscorrect then pass, all fail, random
  profile = pick(0, 4);
  for (int k = 0; k < READS; k++) begin
    case (profile)
      0: rec.outcome[k] = PASS;
      1: rec.outcome[k] = (k < pick(1, 4)) ? NOT_CONVERGED : PASS;
      2: rec.outcome[k] = (k == 0) ? MISCORRECT : (chance(40) ? PASS : NOT_CONVERGED);
      3: rec.outcome[k] = chance(20) ? MISCORRECT : NOT_CONVERGED;
      default: begin
        case (pick(
            0, 9
        ))
          0: rec.outcome[k] = NAND_ERR;
          1, 2: rec.outcome[k] = MISCORRECT;
          3, 4: rec.outcome[k] = PASS;
          default: rec.outcome[k] = NOT_CONVERGED;
        endcase
      end
    endcase
    if (chance(3)) begin
      rec.outcome[k] = NAND_ERR;
    end
    rec.initial_weight[k] = chance(10) ? 0 : pick(1, 900);
    rec.iterations[k] = (rec.initial_weight[k] == 0) ? 0 : pick(1, 30);
    if (rec.initial_weight[k] == 0 && rec.outcome[k] == NOT_CONVERGED) begin
      rec.outcome[k] = PASS;
    end
    rec.final_weight[k] = (rec.outcome[k] == NOT_CONVERGED) ? pick(1, 900) : 0;
    rec.check_weight[k] = (rec.outcome[k] == MISCORRECT) ? pick(0, 300) : 0;
    rec.corrected[k] = pick(0, 65535);
  end

  // the soft read: converged and passed, converged to a wrong word, at
  // its limit, or at its limit with decisions that pass the check
  case (pick(
      0, 9
  ))
    0, 1, 2, 3: rec.outcome[SOFT_READ] = PASS;
    4, 5: rec.outcome[SOFT_READ] = MISCORRECT;
    6, 7, 8: rec.outcome[SOFT_READ] = NOT_CONVERGED;
    default: rec.outcome[SOFT_READ] = LIMIT_PASS;
  endcase
  rec.soft_error_pos = chance(6) ? pick(0, SENSES_MAX - 1) : -1;
  rec.iterations[SOFT_READ] = pick(1, 50);
  rec.initial_weight[SOFT_READ] = 0;
  rec.final_weight[SOFT_READ] = (rec.outcome[SOFT_READ] inside {PASS, MISCORRECT}) ? 0 :
      pick(1, 900);
  rec.check_weight[SOFT_READ] = (rec.outcome[SOFT_READ] inside {PASS, LIMIT_PASS}) ? 0 :
      pick(0, 900);
  rec.corrected[SOFT_READ] = pick(0, 65535);
  rec.write_error = chance(5);
  rec.issued = 0;
  rec.outstanding = 0;
  rec.busy = 0;
  rec.aborted = 1'b0;
  rec.abort_armed = 1'b0;
  rec.abort_stage = STAGE_NONE;
  rec.abort_read = 0;
  rec.outbuf_pending = 1'b0;
  rec.write_pending = 1'b0;
  rec.fault_cut = 1'b0;
  rec.fault_read = 0;
  rec.fault_overlap = 1'b0;
  rec.fault_at_sense = -1;
  rec.cpl_offered = 1'b0;

  // directed shape
  if (plan.kind != PLAN_RANDOM) begin
    rec.job.stream = STREAM_W'(ENTERPRISE ? $urandom % 2 : 0);
    rec.job.page_type = PAGE_TYPE_W'(plan.page);
    rec.job.budget = BUDGET_W'(plan.budget);
    rec.job.retries = RETRY_W'(plan.retries);
    rec.job.flag_stop_default = 1'b0;
    rec.job.flag_start_soft = (plan.asked != 0);
    rec.job.flag_soft_widest = (plan.asked == SENSES_WIDEST);
    rec.job.flag_soft_wide = (plan.asked == SENSES_WIDE) || plan.asked_wide;
    rec.job.soft_center = VOFFSET_W'(plan.center);
    if (plan.asked != 0) rec.job.flag_stop_default = chance(20);
    rec.soft_error_pos = -1;
    rec.write_error = 1'b0;
    if (plan.asked == 0) script_hard(rec, plan.weight, plan.retries);
  end
  jobs[tag] = rec;
  policy(tag);
  rec = jobs[tag];

  // a nand error or a time-out inside the soft group, off its ends
  if (plan.kind inside {PLAN_NAND, PLAN_TIMEOUT} && rec.soft_size != 0) begin
    int pos;
    pos = pick(1, rec.soft_size - 2);
    if (plan.kind == PLAN_NAND) begin
      rec.soft_error_pos = pos;
      jobs[tag] = rec;
      policy(tag);
      rec = jobs[tag];
    end else begin
      rec.fault_at_sense = rec.expected_senses - rec.soft_size + pos;
    end
  end

  // abort plan on a stage the script reaches, the soft read more often
  if (plan.kind == PLAN_ABORT && rec.soft_size != 0) begin
    rec.abort_stage = STAGE_SENSE;
    rec.abort_read  = SOFT_READ;
    rec.abort_armed = 1'b1;
  end else if (plan.kind == PLAN_RANDOM && (chance(16) || (rec.soft_size != 0 && chance(20)))) begin
    rec.abort_stage = stage_e'(pick(int'(STAGE_WAIT), int'(STAGE_ANY)));
    foreach (rec.flow[index]) begin
      int k;
      bit soft_ok;
      k = rec.flow[index];
      soft_ok = (k == SOFT_READ) && (rec.soft_error_pos < 0 || rec.soft_error_pos >= rec.soft_size);
      case (rec.abort_stage)
        STAGE_DECODE:
        if (k == SOFT_READ ? soft_ok : rec.outcome[k] != NAND_ERR) eligible.push_back(k);
        STAGE_CHECKED:
        if (k == SOFT_READ ? soft_ok : rec.outcome[k] inside {PASS, MISCORRECT})
          eligible.push_back(k);
        STAGE_WRITE: if (k == SOFT_READ ? soft_ok : rec.outcome[k] == PASS) eligible.push_back(k);
        default: eligible.push_back(k);
      endcase
    end
    if (eligible.size() == 0) begin
      rec.abort_stage = STAGE_NONE;
    end else begin
      rec.abort_read  = eligible[pick(0, eligible.size()-1)];
      rec.abort_armed = 1'b1;
    end
  end
  jobs[tag] = rec;
endfunction

function automatic void plan_abort(int tag, int delay);
  item_t item;
  item.tag  = tag;
  item.read = 0;
  item.due  = cycle + 1 + delay;
  aborts.push_back(item);
  cover_stage[int'(jobs[tag].abort_stage)]++;
  jobs[tag].abort_armed = 1'b0;
endfunction

function automatic void trigger_abort(int tag, stage_e stage, int read, int max_delay);
  if (jobs[tag].abort_armed && jobs[tag].abort_stage == stage && jobs[tag].abort_read == read) begin
    plan_abort(tag, pick(0, max_delay));
  end
endfunction

function automatic void release_later(int tag, int delay);
  item_t item;
  item.tag  = tag;
  item.read = 0;
  item.due  = cycle + 1 + delay;
  releases.push_back(item);
endfunction
