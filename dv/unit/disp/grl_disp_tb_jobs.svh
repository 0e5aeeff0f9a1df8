function automatic bit payload_bit(int t, int p);
  int g = j_geom[t];
  int n = g_shorten[g] * Z_HALF + p;
  int c = n / g_z(g);
  int lane = n % g_z(g);
  return j_drained[t][c][lane];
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
  j_stream[t] = s;
  j_geom[t] = g;
  j_soft[t] = ($urandom_range(99) < 45);
  j_error[t] = ($urandom_range(99) < 10);
  r = $urandom_range(99);
  j_plan[t] = r < 50 ? PLAN_NONE : r < 60 ? PLAN_FILL : r < 70 ? PLAN_DECODE :
      r < 80 ? PLAN_DONE : r < 88 ? PLAN_DRAIN : PLAN_CHECKED;
  j_abort_cyc[t] = -1;
  j_abort_req[t] = 0;
  j_early_abort[t] = $urandom_range(1);
  j_abort_in_fill[t] = 0;
  j_abort_decode_cyc[t] = -1;
  j_done_first_cyc[t] = -1;
  j_conv[t] = ($urandom_range(99) < 70);
  j_iter[t] = $urandom_range(1, 40);
  j_iw[t] = $urandom_range(1, 8000);
  j_fw[t] = j_conv[t] ? 0 : $urandom_range(1, 8000);
  j_corr[t] = $urandom_range(0, 65535);
  j_first_col[t] = g_shorten[g] * Z_HALF / g_z(g);
  j_load_next[t] = j_first_col[t];
  j_drain_exp[t] = 0;
  j_write[t] = 0;
  bank_held[t] = 0;
  buf_held[t] = 0;
  j_finished[t] = 0;
  j_chk_next[t] = 0;
  j_fold[t] = '0;
  for (int c = 0; c < COLS; c++) begin
    logic [Z_MAX*LLR_W-1:0] llr_bits;
    for (int k = 0; k < Z_MAX / 32; k++) j_cols[t][c][32*k+:32] = $urandom;
    // filled flat, because a part-select of the lane array counts lanes rather than bits
    if (j_soft[t]) begin
      for (int k = 0; k < Z_MAX * LLR_W / 32; k++) llr_bits[32*k+:32] = $urandom;
      j_llr[t][c] = llr_bits;
    end
  end
  s_tag[s]  = t;
  s_col[s]  = j_first_col[t];
  s_busy[s] = 1;
  cov_geom[g]++;
  jobs_started++;
endtask

function automatic comb_col_t stream_col(int s);
  comb_col_t col;
  int t = s_tag[s];
  int g = j_geom[t];
  col = '0;
  col.tag = TAG_W'(t);
  col.code = '{bank: 1'b0, code: CT_CODE_W'(g)};
  col.is_soft = j_soft[t];
  col.llr = j_soft[t] ? j_llr[t][s_col[s]] : '0;
  col.first = (s_col[s] == j_first_col[t]);
  col.last = (s_col[s] == g_cols[g] - 1);
  col.error = j_error[t] && (s_col[s] == g_cols[g] - 1 || s_col[s] == j_first_col[t] + 1);
  col.col = COL_W'(s_col[s]);
  col.hard = j_cols[t][s_col[s]];
  return col;
endfunction

task automatic request_abort(int t);
  if (j_abort_req[t]) return;
  j_abort_req[t] = 1;
  abort_queue.push_back(t);
endtask

task automatic finish_job(int t);
  j_finished[t] = 1;
  j_finish_wait[t] = 0;
  j_free_delay[t] = $urandom_range(0, 20);
endtask

function automatic bit aborted_by(int t, longint at);
  return j_abort_cyc[t] >= 0 && j_abort_cyc[t] <= at;
endfunction
