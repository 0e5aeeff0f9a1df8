// random job with its scripted outcomes
function automatic void new_job(int tag);
  job_rec_t rec;
  int profile;
  int eligible[$];

  rec = jobs[tag];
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
  rec.soft_error_pos = chance(6) ? pick(0, 6) : -1;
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
  rec.cpl_offered = 1'b0;
  jobs[tag] = rec;
  policy(tag);
  rec = jobs[tag];

  // abort plan on a stage the script reaches, the soft read more often
  if (chance(16) || (rec.soft_size != 0 && chance(20))) begin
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
