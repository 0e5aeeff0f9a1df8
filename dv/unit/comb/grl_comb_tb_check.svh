// column sink and scoreboard
always @(posedge clk) begin
  disp_comb_col_ready <= !in_reset && chance(col_ready_pct);
end

always @(negedge clk) begin
  if (!in_reset && comb_disp_col_valid && disp_comb_col_ready) begin
    check_column();
  end
end

task automatic check_column();
  logic [Z_MAX-1:0] hard;
  logic [Z_MAX-1:0][LLR_W-1:0] llr;
  bit error;
  bit first;
  bit last;
  sense_c s;
  if (col_q.size() == 0) begin
    fail("column without a sense");
    return;
  end
  s = col_q[0];
  expected_column(s, s.next_col, hard, llr, error, first, last);
  // columns from the cut on carry the error flag and no defined data
  if (s.cut && ((s.next_col + 1) * z_of(s) - 1 - s_of(s)) / NAND_BEAT_W >= s.served) begin
    error = 1'b1;
    hard  = comb_disp_col.hard;
    llr   = comb_disp_col.llr;
  end
  if (comb_disp_col.tag != s.sense.req.tag || comb_disp_col.code != s.sense.code
      || comb_disp_col.is_soft != s.sense.is_soft || comb_disp_col.col != COL_W'(s.next_col)
      || comb_disp_col.first != first || comb_disp_col.last != last
      || comb_disp_col.error != error) begin
    fail($sformatf(
         "column %0d of tag %0d soft %0b: got col %0d first %0b last %0b error %0b, expected first %0b last %0b error %0b",
         s.next_col,
         s.sense.req.tag,
         s.sense.is_soft,
         comb_disp_col.col,
         comb_disp_col.first,
         comb_disp_col.last,
         comb_disp_col.error,
         first,
         last,
         error
         ));
  end
  if (comb_disp_col.hard !== hard) begin
    fail($sformatf("column %0d of tag %0d: hard bits differ", s.next_col, s.sense.req.tag));
  end
  for (int lane = 0; lane < Z_MAX; lane++) begin
    if (comb_disp_col.llr[lane] !== llr[lane]) begin
      fail($sformatf(
           "column %0d of tag %0d soft %0b: llr of lane %0d is %b, expected %b",
           s.next_col,
           s.sense.req.tag,
           s.sense.is_soft,
           lane,
           comb_disp_col.llr[lane],
           llr[lane]
           ));
      break;
    end
  end
  if (error) error_cols_seen++;
  if (s.sense.is_soft) soft_cols_checked++;
  cols_checked++;
  if (last) s.last_col_cycle = cycle;
  if (last && s.group != null && s.group.g == SENSES_WIDEST) begin
    s.last_col_seen = 1'b1;
    if (s.done_seen) count_widest_error(s);
  end
  if (last) void'(col_q.pop_front());
  else s.next_col++;
endtask

always @(negedge clk) begin
  if (!in_reset && comb_seq_done_valid) begin
    if (done_q.size() == 0) begin
      fail("done without a sense");
    end else begin
      sense_c s;
      bit error;
      bit regions_ok;
      int bad_region;
      int bad_expected;
      s = done_q.pop_front();
      error = s.prior_fault || s.any_fault() || s.cut;
      regions_ok = 1'b1;
      bad_region = 0;
      bad_expected = 0;
      for (int e = 0; e < REGIONS; e++) begin
        int expected;
        expected = (s.group != null && s.final_sense) ? s.group.regions[e] : 0;
        // a soft page filled after its cut counts regions of undefined data
        if (s.cut && (s.served == 0 || !s.final_sense)) expected = 0;
        if (int'(comb_seq_done.regions[e]) != expected
            && !(s.cut && s.served > 0 && s.final_sense) && regions_ok) begin
          regions_ok   = 1'b0;
          bad_region   = e;
          bad_expected = expected;
        end
      end
      if (comb_seq_done.tag != s.sense.req.tag
          || comb_seq_done.group_last != (s.final_sense || s.cut_last)
          || comb_seq_done.error != error || int'(comb_seq_done.ones) != ones_of(
              s
          ) || !regions_ok) begin
        fail($sformatf(
             "done of tag %0d position %0d: got group_last %0b error %0b ones %0d region %0d count %0d, expected group_last %0b error %0b ones %0d region count %0d",
             s.sense.req.tag,
             s.sense.req.position,
             comb_seq_done.group_last,
             comb_seq_done.error,
             comb_seq_done.ones,
             bad_region,
             comb_seq_done.regions[bad_region],
             s.final_sense,
             error,
             ones_of(
                 s
             ),
             bad_expected
             ));
      end
      if (s.group != null && s.final_sense) begin
        soft_groups_checked[s.group.set_index()]++;
        if (error) soft_error_groups++;
        if (s.group.g == SENSES_WIDEST && error) widest_error_groups++;
        if (s.group.g == SENSES_WIDEST && s.group.shape.shorten != 0) widest_short_checked++;
        if (s.group.g == SENSES_WIDEST && !s.group.shape.z512) widest_z256_checked++;
        if (s.group.g == SENSES_WIDEST) begin
          s.done_seen = 1'b1;
          if (s.last_col_seen) count_widest_error(s);
        end
      end
      s.done_cycle = cycle;
      dones_checked++;
    end
  end
end

// a 15-sense group whose one fault is a single error flag, counted by the sense and beat it fell
// on once the final sense's done and last column have both been checked
function automatic void count_widest_error(sense_c s);
  sense_c faulty;
  int faulty_senses = 0;
  int error_beats = 0;
  int beats;
  int position;
  foreach (s.group_senses[p]) begin
    if (s.group_senses[p].any_fault()) begin
      faulty = s.group_senses[p];
      faulty_senses++;
    end
  end
  if (s.cut || faulty_senses != 1) return;
  beats = faulty.beat.size();
  foreach (faulty.beat[b]) begin
    if (faulty.tag_bad[b] || faulty.last_bad[b]) return;
    if (faulty.error[b]) error_beats++;
  end
  if (error_beats != 1 || faulty.served != beats) return;
  position = int'(faulty.sense.req.position);
  if (position == SENSES_WIDEST - 1) begin
    if (faulty.error[beats-1]) widest_final_last++;
    else widest_final_one++;
  end else if (position != 0) begin
    if (faulty.error[beats-1]) widest_middle_last++;
    else widest_middle_one++;
  end
endfunction

// time-out monitor
// every sense taken whose last beat was not taken before the fault is cut, and a final sense
// that has started still delivers its remaining columns, in error
function automatic void cut_model();
  sense_c cut[$];
  foreach (serve_q[i]) cut.push_back(serve_q[i]);
  foreach (nand_q[i]) cut.push_back(nand_q[i]);
  foreach (cut[i]) begin
    $display("cut at cycle %0d: tag %0d position %0d, %0d of %0d beats", cycle,
             cut[i].sense.req.tag, cut[i].sense.req.position, cut[i].served, cut[i].beat.size());
    cut[i].cut = 1'b1;
    cut_senses++;
    if (cut[i].final_sense && cut[i].served > 0) cut_fills++;
  end
  if (cut.size() > 0) cut[cut.size()-1].cut_last = 1'b1;
  for (int i = col_q.size() - 1; i >= 0; i--) begin
    if (col_q[i].cut && col_q[i].served == 0) col_q.delete(i);
  end
  serve_q.delete();
  nand_q.delete();
  outstanding = 0;
endfunction

function automatic bit cut_pending();
  foreach (done_q[i]) if (done_q[i].cut) return 1'b1;
  foreach (col_q[i]) if (col_q[i].cut) return 1'b1;
  return 1'b0;
endfunction

always @(negedge clk) begin
  if (!rst_n || in_reset) begin
    stall_run   = 0;
    limit_cycle = -1;
  end else if (!comb_seq_fault) begin
    bit counted;
    counted = nand_data_ready && !(nand_req_valid && nand_req_ready)
        && !(nand_data_valid && nand_data_ready)
        && ((nand_req_valid && !nand_req_ready) || (serve_q.size() > 0 && !nand_data_valid));
    stall_run = counted ? stall_run + 1 : 0;
    if (stall_run == int'(hif_comb_timeout) && limit_cycle < 0) limit_cycle = cycle;
    if (limit_cycle >= 0 && cycle - limit_cycle > 4) begin
      fail("no fault within 4 cycles of the limit");
      limit_cycle = -1;
    end
  end else begin
    if (!fault_seen) begin
      if (!fault_expected) fail("fault entered where none was expected");
      if (limit_cycle < 0 || cycle - limit_cycle < 1 || cycle - limit_cycle > 4) begin
        fail($sformatf("fault entered %0d cycles after the limit", cycle - limit_cycle));
      end
      fault_seen  = 1'b1;
      limit_cycle = -1;
      stall_run   = 0;
      cut_model();
    end
    if (nand_req_valid) fail("request offered in fault");
    if (!nand_data_ready) fail("data channel not ready in fault");
    if (comb_seq_sense_ready) fail("sense taken in fault");
  end
end
