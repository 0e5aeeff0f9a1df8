// policy model from the job flow rules
function automatic void add_sense(ref job_rec_t rec, input int read, input int pos, input int size,
                                  input logic [VOFFSET_W-1:0] offset, input int clipped = 0);
  rec.expected_offset[rec.expected_senses] = offset;
  rec.expected_read[rec.expected_senses] = read;
  rec.expected_pos[rec.expected_senses] = pos;
  rec.expected_size[rec.expected_senses] = size;
  rec.expected_clip[rec.expected_senses] = clipped;
  rec.expected_senses++;
endfunction

// 15-sense offsets clip to the signed range, -1 below it and +1 above
function automatic int clip_side(int value);
  if (value < -128) return -1;
  if (value > 127) return 1;
  return 0;
endfunction

// soft group in position order: the center, then +k and -k steps
function automatic void add_soft_read(ref job_rec_t rec, input logic [VOFFSET_W-1:0] center,
                                      input int size);
  logic [VOFFSET_W-1:0] step;
  int widest_step;
  step = hif_seq_page_cfg[rec.job.page_type].soft_step;
  widest_step = int'(hif_seq_page_cfg[rec.job.page_type].widest_step);
  rec.flow.push_back(SOFT_READ);
  rec.soft_size = size;
  for (int pos = 0; pos < size; pos++) begin
    int k;
    int sign;
    int value;
    logic [VOFFSET_W-1:0] offset;
    k = (pos + 1) / 2;
    sign = (pos % 2 == 1) ? 1 : -1;
    if (size == SENSES_WIDEST) begin
      value = int'($signed(center)) + sign * k * widest_step;
      case (clip_side(
          value
      ))
        -1: offset = VOFFSET_W'(-128);
        1: offset = VOFFSET_W'(127);
        default: offset = VOFFSET_W'(value);
      endcase
      add_sense(rec, SOFT_READ, pos, size, offset, clip_side(value));
    end else begin
      value = int'($signed(center)) + sign * k * int'(step);
      offset = (pos == 0) ? center : (sign > 0) ? center + VOFFSET_W'(k * int'(step))
                                                : center - VOFFSET_W'(k * int'(step));
      add_sense(rec, SOFT_READ, pos, size, offset, 2 * clip_side(value));
    end
  end
endfunction

// width after the hard steps, each rule tried alone in order
function automatic int soft_group(int weight, int page, int left);
  if (ENTERPRISE && weight > int'(hif_seq_page_cfg[page].widest_threshold)
      && left >= SENSES_WIDEST) begin
    return SENSES_WIDEST;
  end
  if (ENTERPRISE && weight > int'(hif_seq_page_cfg[page].wide_threshold) && left >= SENSES_WIDE) begin
    return SENSES_WIDE;
  end
  if (left >= SENSES_NARROW) return SENSES_NARROW;
  return 0;
endfunction

// senses a retry must leave for the soft read
function automatic int retry_need(int weight, int page, int left);
  if (ENTERPRISE && weight > int'(hif_seq_page_cfg[page].widest_threshold)
      && left >= SENSES_WIDEST) begin
    return SENSES_WIDEST;
  end
  if (ENTERPRISE && weight > int'(hif_seq_page_cfg[page].wide_threshold)) return SENSES_WIDE;
  return SENSES_NARROW;
endfunction

function automatic int soft_asked(seq_job_t job);
  if (job.flag_soft_widest) return SENSES_WIDEST;
  if (job.flag_soft_wide) return SENSES_WIDE;
  return SENSES_NARROW;
endfunction

// start at soft: no threshold, the request and the budget alone
function automatic int start_soft_group(int asked, int budget);
  if (asked == SENSES_WIDEST && ENTERPRISE && budget >= SENSES_WIDEST) return SENSES_WIDEST;
  if (asked >= SENSES_WIDE && ENTERPRISE && budget >= SENSES_WIDE) return SENSES_WIDE;
  if (budget >= SENSES_NARROW) return SENSES_NARROW;
  return 0;
endfunction

// completion of a soft read that ran to its end
function automatic void finish_soft(ref job_rec_t rec, ref cpl_req_t expected);
  expected.step = STEP_SOFT;
  if (rec.soft_error_pos >= 0 && rec.soft_error_pos < rec.soft_size) begin
    expected.status = ST_NAND_ERROR;
    expected.corrected = '0;
    return;
  end
  expected.iterations = ITER_W'(rec.iterations[SOFT_READ]);
  expected.final_weight = 16'(rec.check_weight[SOFT_READ]);
  expected.corrected = '0;
  if (rec.write_error) begin
    expected.status = ST_HOST_WRITE_ERR;
  end else if (rec.outcome[SOFT_READ] inside {PASS, LIMIT_PASS}) begin
    expected.status = ST_OK;
    expected.corrected = CORRECTED_W'(rec.corrected[SOFT_READ]);
  end else if (rec.outcome[SOFT_READ] == MISCORRECT) begin
    expected.status = ST_CHECK_MISMATCH;
  end else begin
    expected.status = ST_UNCORRECTABLE;
  end
endfunction

function automatic void policy(int tag);
  job_rec_t rec;
  int used;
  int best;
  int first;
  int iterations;
  int final_weight;
  bit have;
  bit mismatch;
  bit soft_next;
  int need;
  int k;
  int size;
  int page;
  logic [VOFFSET_W-1:0] best_offset;
  logic [VOFFSET_W-1:0] offset;
  cpl_req_t expected;

  rec = jobs[tag];
  page = int'(rec.job.page_type);
  rec.cut = 0;
  expected = '0;
  expected.tag = TAG_W'(tag);
  rec.expected_senses = 0;
  rec.flow = {};
  rec.soft_size = 0;
  rec.soft_wide_by_weight = 1'b0;
  rec.soft_widest_by_weight = 1'b0;
  used = 0;
  best = 0;
  first = 0;
  iterations = 0;
  final_weight = 0;
  have = 1'b0;
  mismatch = 1'b0;
  soft_next = 1'b0;
  best_offset = '0;
  k = 0;

  if (rec.job.flag_start_soft) begin
    expected.status = ST_UNCORRECTABLE;
    expected.step = STEP_NONE;
    expected.best_offset = rec.job.soft_center;
    size = start_soft_group(soft_asked(rec.job), int'(rec.job.budget));
    if (size != 0) begin
      add_soft_read(rec, rec.job.soft_center, size);
      finish_soft(rec, expected);
    end
    expected.senses = 8'(size);
    rec.expected = expected;
    jobs[tag] = rec;
    return;
  end

  forever begin
    offset = hif_seq_page_cfg[page].offsets[k];
    rec.flow.push_back(k);
    add_sense(rec, k, 0, 1, offset);
    used++;
    soft_next = 1'b0;
    expected.step = STEP_W'(k);
    if (rec.outcome[k] == NAND_ERR) begin
      expected.status = ST_NAND_ERROR;
      break;
    end
    if (!have) begin
      first = rec.initial_weight[k];
    end
    if (!have || rec.initial_weight[k] < best) begin
      best = rec.initial_weight[k];
      best_offset = offset;
    end
    have = 1'b1;
    iterations = rec.iterations[k];
    final_weight = rec.final_weight[k];
    if (rec.outcome[k] == PASS || rec.outcome[k] == MISCORRECT) begin
      final_weight = rec.check_weight[k];
    end
    if (rec.outcome[k] == PASS) begin
      expected.status = rec.write_error ? ST_HOST_WRITE_ERR : ST_OK;
      expected.corrected = rec.write_error ? '0 : CORRECTED_W'(rec.corrected[k]);
      break;
    end
    mismatch = (rec.outcome[k] == MISCORRECT);
    expected.status = mismatch ? ST_CHECK_MISMATCH : ST_UNCORRECTABLE;
    if (rec.job.flag_stop_default) begin
      break;
    end
    soft_next = 1'b1;
    if (k + 1 > int'(rec.job.retries)) begin
      break;
    end
    need = retry_need(best, page, int'(rec.job.budget) - used);
    if (int'(rec.job.budget) - used - 1 < need) begin
      rec.cut = need;
      break;
    end
    k++;
  end

  expected.iterations = ITER_W'(iterations);
  expected.initial_weight = 16'(first);
  expected.final_weight = 16'(final_weight);
  expected.best_offset = best_offset;

  // soft read after the hard steps
  if (soft_next) begin
    size = soft_group(best, page, int'(rec.job.budget) - used);
    if (size != 0) begin
      rec.soft_wide_by_weight = ENTERPRISE && best > int'(hif_seq_page_cfg[page].wide_threshold);
      rec.soft_widest_by_weight = ENTERPRISE
          && best > int'(hif_seq_page_cfg[page].widest_threshold);
      add_soft_read(rec, best_offset, size);
      used += size;
      finish_soft(rec, expected);
    end
  end

  expected.senses = 8'(used);
  rec.expected = expected;
  jobs[tag] = rec;
endfunction

// read that follows one in the flow, -1 at the end
function automatic int next_read(int tag, int read);
  for (int index = 0; index + 1 < jobs[tag].flow.size(); index++) begin
    if (jobs[tag].flow[index] == read) return jobs[tag].flow[index+1];
  end
  return -1;
endfunction

function automatic int step_of(int read);
  return (read == SOFT_READ) ? int'(STEP_SOFT) : read;
endfunction
