function automatic bit payload_bit(int t, int p);
  int g = job_geom[t];
  int n = geom_shorten[g] * Z_HALF + p;
  int c = n / geom_z(g);
  int lane = n % geom_z(g);
  return job_drained[t][c][lane];
endfunction

function automatic logic [AXI_DATA_W-1:0] payload_beat(int t, int beat);
  logic [AXI_DATA_W-1:0] value;
  for (int k = 0; k < AXI_DATA_W; k++) value[k] = payload_bit(t, beat * AXI_DATA_W + k);
  return value;
endfunction

function automatic logic [15:0] fold_col(logic [15:0] acc, logic [Z_MAX-1:0] bits, int c);
  logic [15:0] x = acc;
  for (int k = 0; k < Z_MAX / 16; k++) x ^= bits[16*k+:16];
  return {x[14:0], x[15]} ^ 16'(c);
endfunction

function automatic int pick_free_tag();
  int start = $urandom_range(TAGS - 1);
  for (int k = 0; k < TAGS; k++) begin
    int t = (start + k) % TAGS;
    if (!live[t]) return t;
  end
  return -1;
endfunction

task automatic start_job(int s);
  int t = pick_free_tag();
  int g;
  int r;
  if (t < 0) return;
  g = $urandom_range(GEOMS - 1);
  live[t] = 1;
  job_stream[t] = s;
  job_geom[t] = g;
  job_soft[t] = ($urandom_range(99) < 45);
  job_error[t] = ($urandom_range(99) < 10);
  r = $urandom_range(99);
  job_plan[t] = r < 50 ? PLAN_NONE : r < 60 ? PLAN_FILL : r < 70 ? PLAN_DECODE :
      r < 80 ? PLAN_DONE : r < 88 ? PLAN_DRAIN : PLAN_CHECKED;
  job_abort_cycle[t] = -1;
  job_abort_request[t] = 0;
  job_early_abort[t] = $urandom_range(1);
  job_abort_in_fill[t] = 0;
  job_abort_decode_cycle[t] = -1;
  job_done_first_cycle[t] = -1;
  job_converged[t] = ($urandom_range(99) < 70);
  job_iterations[t] = $urandom_range(1, 40);
  job_initial_weight[t] = $urandom_range(1, 8000);
  job_final_weight[t] = job_converged[t] ? 0 : $urandom_range(1, 8000);
  job_corrected[t] = $urandom_range(0, 65535);
  job_first_column[t] = geom_shorten[g] * Z_HALF / geom_z(g);
  job_load_next[t] = job_first_column[t];
  job_drain_expected[t] = 0;
  job_write[t] = 0;
  bank_held[t] = 0;
  buffer_held[t] = 0;
  job_finished[t] = 0;
  job_check_next[t] = 0;
  job_fold[t] = '0;
  for (int c = 0; c < COLUMNS; c++) begin
    logic [Z_MAX*LLR_W-1:0] llr_bits;
    for (int k = 0; k < Z_MAX / 32; k++) job_columns[t][c][32*k+:32] = $urandom;
    // filled flat, because a part-select of the lane array counts lanes rather than bits
    if (job_soft[t]) begin
      for (int k = 0; k < Z_MAX * LLR_W / 32; k++) llr_bits[32*k+:32] = $urandom;
      job_llr[t][c] = llr_bits;
    end
  end
  stream_tag[s] = t;
  stream_column[s] = job_first_column[t];
  stream_busy[s] = 1;
  cov_geom[g]++;
  jobs_started++;
endtask

function automatic comb_col_t stream_col(int s);
  comb_col_t col;
  int t = stream_tag[s];
  int g = job_geom[t];
  col = '0;
  col.tag = TAG_W'(t);
  col.code = '{bank: 1'b0, code: CT_CODE_W'(g)};
  col.is_soft = job_soft[t];
  col.llr = job_soft[t] ? job_llr[t][stream_column[s]] : '0;
  col.first = (stream_column[s] == job_first_column[t]);
  col.last = (stream_column[s] == geom_columns[g] - 1);
  col.error = job_error[t] && (stream_column[s] == geom_columns[g] - 1 || stream_column[s] == job_first_column[t] + 1);
  col.col = COL_W'(stream_column[s]);
  col.hard = job_columns[t][stream_column[s]];
  return col;
endfunction

task automatic request_abort(int t);
  if (job_abort_request[t]) return;
  job_abort_request[t] = 1;
  abort_queue.push_back(t);
endtask

task automatic finish_job(int t);
  job_finished[t] = 1;
  job_finish_wait[t] = 0;
  job_free_delay[t] = $urandom_range(0, 20);
endtask

function automatic bit aborted_by(int t, longint at);
  return job_abort_cycle[t] >= 0 && job_abort_cycle[t] <= at;
endfunction
