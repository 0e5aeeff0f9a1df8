function automatic int live_count();
  int n = 0;
  for (int t = 0; t < TAGS; t++) n += live[t];
  return n;
endfunction

task automatic check_reset_outputs();
  if (disp_comb_col_ready != '0 || disp_hdec_load_valid || disp_hdec_done_ready ||
      disp_hdec_cmd_valid || disp_hdec_drain_ready || disp_chk_col_valid ||
      disp_seq_decode_valid || disp_seq_check_valid || disp_seq_outbuf_ready ||
      disp_hif_wr_cmd_valid || disp_hif_wr_beat_valid || disp_seq_tag_busy != '0 ||
      disp_sdec_load_valid != '0 || disp_sdec_done_ready != '0 || disp_sdec_cmd_valid != '0 ||
      disp_sdec_drain_ready != '0) begin
    fail("a port offers or accepts a transfer in reset");
  end
  cov_reset_checked++;
endtask

// everything in flight is lost with the reset, as in the whole block
task automatic clear_models();
  for (int t = 0; t < TAGS; t++) begin
    if (live[t]) jobs_lost++;
    live[t] = 0;
    bank_held[t] = 0;
    buf_held[t] = 0;
  end
  for (int s = 0; s < 2; s++) begin
    s_busy[s] = 0;
    s_gap[s] = 0;
    s_waiting[s] = 0;
  end
  for (int d = 0; d < DECS; d++) begin
    for (int b = 0; b < HDEC_BANKS; b++) begin
      hb_state[d][b]   = HB_FREE;
      done_shown[d][b] = 0;
    end
    decode_queue[d].delete();
    done_queue[d].delete();
    decoding[d] = -1;
  end
  drain_dec  = -1;
  drain_bank = -1;
  verdict_tag.delete();
  verdict_at.delete();
  ob_queue.delete();
  abort_queue.delete();
  decode_exp.delete();
  check_exp.delete();
  wr_tag = -1;
  wr_done_tag.delete();
  wr_done_at.delete();
  hdec_disp_load_ready <= 1'b0;
  hdec_disp_bank_free <= '0;
  hdec_disp_done_valid <= 1'b0;
  hdec_disp_cmd_ready <= 1'b0;
  hdec_disp_drain_valid <= 1'b0;
  sdec_disp_load_ready <= '0;
  sdec_disp_bank_free <= '0;
  sdec_disp_done_valid <= '0;
  sdec_disp_cmd_ready <= '0;
  sdec_disp_drain_valid <= '0;
  chk_disp_col_ready <= 1'b0;
  chk_disp_verdict_valid <= 1'b0;
  seq_disp_outbuf_valid <= 1'b0;
  seq_disp_abort_valid <= 1'b0;
  hif_disp_wr_cmd_ready <= 1'b0;
  hif_disp_wr_beat_ready <= 1'b0;
  hif_wr_done_valid <= 1'b0;
  // a column offered during reset must not be taken
  comb_disp_col_valid <= '1;
  for (int s = 0; s < STREAMS; s++) comb_disp_col[s] <= '{default: '0, first: 1'b1};
endtask

// a tag owning a bank or buffer in the model must read busy
task automatic check_held();
  for (int t = 0; t < TAGS; t++) begin
    if ((bank_held[t] || buf_held[t]) && !disp_seq_tag_busy[t]) begin
      fail($sformatf("tag %0d holds a %s but tag_busy is clear", t, bank_held[t] ? "bank" : "buffer"
           ));
    end
  end
endtask

task automatic sample_and_model();
  // sampled handshakes of this edge, every decoder seen alike
  bit col_take[2];
  bit load_take[DECS];
  bit done_take[DECS];
  bit done_valid[DECS];
  bit cmd_take[DECS];
  bit drain_take[DECS];
  hdec_load_t load[DECS];
  logic [Z_MAX-1:0][LLR_W-1:0] load_llr[DECS];
  hdec_done_t done[DECS];
  hdec_cmd_t cmd[DECS];
  drain_col_t drain[DECS];
  bit chk_take = disp_chk_col_valid && chk_disp_col_ready;
  bit ob_take = seq_disp_outbuf_valid && disp_seq_outbuf_ready;
  bit wr_cmd_take = disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready;
  bit wr_beat_take = disp_hif_wr_beat_valid && hif_disp_wr_beat_ready;
  int waiting = 0;
  int dones = 0;
  int decoding_now = 0;

  load_take[0] = disp_hdec_load_valid && hdec_disp_load_ready;
  done_take[0] = hdec_disp_done_valid && disp_hdec_done_ready;
  done_valid[0] = hdec_disp_done_valid;
  cmd_take[0] = disp_hdec_cmd_valid && hdec_disp_cmd_ready;
  drain_take[0] = hdec_disp_drain_valid && disp_hdec_drain_ready;
  load[0] = disp_hdec_load;
  load_llr[0] = '0;
  done[0] = hdec_disp_done;
  cmd[0] = disp_hdec_cmd;
  drain[0] = hdec_disp_drain;
  for (int k = 0; k < CORES; k++) begin
    load_take[1+k] = disp_sdec_load_valid[k] && sdec_disp_load_ready[k];
    done_take[1+k] = sdec_disp_done_valid[k] && disp_sdec_done_ready[k];
    done_valid[1+k] = sdec_disp_done_valid[k];
    cmd_take[1+k] = disp_sdec_cmd_valid[k] && sdec_disp_cmd_ready[k];
    drain_take[1+k] = sdec_disp_drain_valid[k] && disp_sdec_drain_ready[k];
    load[1+k] = '{
        bank: disp_sdec_load[k].bank,
        tag: disp_sdec_load[k].tag,
        code: disp_sdec_load[k].code,
        first: disp_sdec_load[k].first,
        last: disp_sdec_load[k].last,
        col: disp_sdec_load[k].col,
        hard: '0
    };
    load_llr[1+k] = disp_sdec_load[k].llr;
    done[1+k] = '{
        bank: sdec_disp_done[k].bank,
        tag: sdec_disp_done[k].tag,
        converged: sdec_disp_done[k].converged,
        stopped: sdec_disp_done[k].stopped,
        iterations: sdec_disp_done[k].iterations,
        initial_weight: '0,
        final_weight: sdec_disp_done[k].final_weight
    };
    cmd[1+k] = '{bank: disp_sdec_cmd[k].bank, cmd: disp_sdec_cmd[k].cmd};
    drain[1+k] = sdec_disp_drain[k];
  end

  for (int s = 0; s < 2; s++) col_take[s] = 0;
  for (int s = 0; s < STREAMS; s++) begin
    col_take[s] = comb_disp_col_valid[s] && disp_comb_col_ready[s];
    if (comb_disp_col_valid[s] && !disp_comb_col_ready[s]) waiting++;
    if (comb_disp_col_valid[s] && !disp_comb_col_ready[s] && s_waiting[s] && s_wait_soft[s] &&
        sdec_disp_bank_free == '0) begin
      cov_soft_wait++;
    end
  end
  if (waiting == 2 && hdec_disp_bank_free == '0) cov_both_wait++;

  // every decoder decoding while a drain runs
  for (int d = 0; d < DECS; d++) if (decoding[d] >= 0) decoding_now++;
  if (decoding_now == DECS && drain_dec >= 0) cov_all_busy++;
  if (CORES == 2 && load_take[1] && load_take[DECS-1]) cov_cores_loading++;

  // streams
  for (int s = 0; s < STREAMS; s++) begin
    if (col_take[s]) begin
      int t = s_tag[s];
      last_progress = cyc;
      if (comb_disp_col[s].first) begin
        bank_held[t] = 1;
        cov_stream_grant[s]++;
        s_waiting[s] = 1;
        s_wait_soft[s] = j_soft[t];
        s_passed[s] = 0;
      end
      // abort as the first column is taken, often before a bank is granted, or mid group
      if (j_plan[t] == PLAN_FILL && j_early_abort[t] && comb_disp_col[s].first) request_abort(t);
      if (j_plan[t] == PLAN_FILL && s_col[s] == (j_first_col[t] + g_cols[j_geom[t]]) / 2) begin
        request_abort(t);
      end
      if (comb_disp_col[s].last) begin
        s_busy[s] = 0;
        s_gap[s]  = $urandom_range(0, 6);
      end else begin
        s_col[s]++;
      end
    end
  end

  // decoder load ports
  for (int d = 0; d < DECS; d++) begin
    if (load_take[d]) begin
      int b = load[d].bank;
      int t = load[d].tag;
      if (load[d].first) begin
        if (hb_state[d][b] != HB_FREE) begin
          fail($sformatf("first column into bank %0d of decoder %0d not free", b, d));
        end
        hb_state[d][b] = HB_LOADING;
        hb_tag[d][b] = t;
        hb_stopped[d][b] = 0;
        for (int c = 0; c < COLS; c++) hb_mem[d][b][c] = '0;
        if (d > 0) cov_core_groups[d-1]++;
      end else if (hb_state[d][b] != HB_LOADING || hb_tag[d][b] != t) begin
        fail($sformatf(
             "column of tag %0d into bank %0d of decoder %0d owned by %0d (state %0d)",
             t,
             b,
             d,
             hb_tag[d][b],
             hb_state[d][b]
             ));
      end
      if (!live[t] || j_soft[t] != (d > 0) || load[d].col != COL_W'(j_load_next[t]) ||
          (d == 0 && load[d].hard != j_cols[t][j_load_next[t]]) ||
          (d > 0 && load_llr[d] != j_llr[t][j_load_next[t]]) ||
          load[d].code.code != CT_CODE_W'(j_geom[t]) ||
          load[d].first != (j_load_next[t] == j_first_col[t]) ||
          load[d].last != (j_load_next[t] == g_cols[j_geom[t]] - 1)) begin
        fail($sformatf(
             "load column mismatch on decoder %0d tag %0d col %0d expected %0d",
             d,
             t,
             load[d].col,
             j_load_next[t]
             ));
      end
      // a soft core decides on the llr signs
      if (d == 0) begin
        hb_mem[d][b][load[d].col] = load[d].hard;
      end else begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          hb_mem[d][b][load[d].col][lane] = load_llr[d][lane][LLR_W-1];
        end
      end
      // round robin, a waiting stream seeing at most two groups of the other
      // stream start first on the kind of decoder it waits for
      if (load[d].first && live[t]) begin
        s_waiting[j_stream[t]] = 0;
        for (int o = 0; o < STREAMS; o++) begin
          if (o != j_stream[t] && s_waiting[o] && s_wait_soft[o] == j_soft[t]) begin
            s_passed[o]++;
            if (s_passed[o] > cov_max_passed) cov_max_passed = s_passed[o];
            if (s_passed[o] > 2) fail($sformatf("stream %0d passed over for a bank", o));
          end
        end
      end
      j_load_next[t]++;
      if (load[d].last) begin
        hb_state[d][b] = HB_QUEUED;
        decode_queue[d].push_back(b);
      end
    end
  end

  // decoder commands
  for (int d = 0; d < DECS; d++) begin
    if (cmd_take[d]) begin
      int b = cmd[d].bank;
      int t = hb_tag[d][b];
      case (cmd[d].cmd)
        BANK_CMD_STOP: begin
          cov_stop++;
          if (!(j_error[t] || j_abort_cyc[t] >= 0))
            fail($sformatf("stop for tag %0d never aborted", t));
          case (hb_state[d][b])
            HB_QUEUED: begin
              int index[$] = decode_queue[d].find_first_index(x) with (x == b);
              if (index.size() > 0) decode_queue[d].delete(index[0]);
              hb_stopped[d][b] = 1;
              hb_state[d][b]   = HB_DONE;
              done_queue[d].push_back(b);
            end
            HB_DECODING: begin
              hb_stopped[d][b] = 1;
              decode_timer[d]  = decode_timer[d] > 2 ? 2 : decode_timer[d];
            end
            HB_DONE, HB_DONE_TAKEN: cov_stop_race++;
            default: fail($sformatf("stop for bank %0d in state %0d", b, hb_state[d][b]));
          endcase
        end
        BANK_CMD_RELEASE: begin
          if (hb_state[d][b] != HB_DONE_TAKEN)
            fail($sformatf("release of bank %0d in state %0d", b, hb_state[d][b]));
          if (j_drain_exp[t]) fail($sformatf("release of tag %0d that is to be drained", t));
          if (d > 0) cov_soft_released++;
          hb_state[d][b] = HB_RELEASING;
          hb_timer[d][b] = $urandom_range(0, 2);
          bank_held[t]   = 0;
          finish_job(t);
        end
        BANK_CMD_DRAIN: begin
          if (hb_state[d][b] != HB_DONE_TAKEN)
            fail($sformatf("drain of bank %0d in state %0d", b, hb_state[d][b]));
          if (!j_drain_exp[t]) fail($sformatf("drain of tag %0d that is not to be drained", t));
          if (drain_dec >= 0) fail("second drain while one runs");
          hb_state[d][b] = HB_DRAINING;
          drain_dec = d;
          drain_bank = b;
          drain_col = 0;
          cov_drain_sources[d]++;
        end
        default: fail("unknown bank command");
      endcase
    end
  end

  // decode results, one taken per cycle over all decoders
  for (int d = 0; d < DECS; d++) begin
    if (done_take[d]) begin
      int b = done[d].bank;
      int t = hb_tag[d][b];
      bit discard = done[d].stopped || j_error[t] || aborted_by(t, cyc);
      bit conv = done[d].converged && !discard;
      // a soft decode that ran to its end is drained whatever its outcome
      bit drained = (d > 0) ? !discard : conv;
      dones++;
      if (j_abort_cyc[t] == cyc && done[d].converged) cov_same_edge_abort++;
      last_progress = cyc;
      if (done_queue[d].size() == 0 || done_queue[d][0] != b) fail("done taken out of order");
      void'(done_queue[d].pop_front());
      if (j_error[t] && !done[d].stopped) fail($sformatf("error group tag %0d was decoded", t));
      if (j_abort_in_fill[t] && !done[d].stopped) begin
        fail($sformatf("group of tag %0d aborted while filling was decoded", t));
      end
      if (j_abort_decode_cyc[t] >= 0 && j_done_first_cyc[t] - j_abort_decode_cyc[t] > 30 &&
          !done[d].stopped) begin
        fail($sformatf("decode of aborted tag %0d was not stopped", t));
      end
      hb_state[d][b]   = HB_DONE_TAKEN;
      done_shown[d][b] = 0;
      j_drain_exp[t]   = drained;
      if (drained) begin
        buf_held[t] = 1;
        cov_converged++;
        if (d > 0 && conv) cov_soft_drained_conv++;
        if (d > 0 && !conv) cov_soft_drained_limit++;
      end else begin
        cov_failed++;
        if (discard) cov_plan_discard[j_plan[t]]++;
        if (discard && d > 0) cov_soft_plan_discard[j_plan[t]]++;
      end
      if (j_error[t]) cov_error++;
      if (j_error[t] && d > 0) cov_soft_error++;
      decode_exp.push_back('{tag: t, is_soft: d > 0, converged: conv, discarded: discard,
                           iterations: done[d].iterations, initial_weight: done[d].initial_weight,
                           final_weight: done[d].final_weight, at: cyc});
    end else if (done_valid[d]) begin
      int t = hb_tag[d][done[d].bank];
      cov_done_held++;
      if (j_plan[t] == PLAN_DONE) request_abort(t);
    end
  end
  if (dones > 1) fail("two decode results taken in one cycle");

  // drain to the dispatcher, only from the decoder that was told to drain
  for (int d = 0; d < DECS; d++) begin
    if (drain_take[d]) begin
      int b = drain_bank;
      int t = hb_tag[d][b];
      if (d != drain_dec) fail($sformatf("drain column taken from decoder %0d", d));
      if (drain[d].last) begin
        hb_state[d][b] = HB_FREE;
        drain_dec = -1;
        drain_bank = -1;
        bank_held[t] = 0;
      end else begin
        if (drain_col == 1 && j_plan[t] == PLAN_DRAIN) request_abort(t);
        drain_col++;
      end
    end
  end

  // checker
  if (chk_take) begin
    int t = disp_chk_col.tag;
    int c = j_chk_next[t];
    int g = j_geom[t];
    if (!live[t] || disp_chk_col.col != COL_W'(c) || disp_chk_col.bits != j_drained[t][c] ||
        disp_chk_col.first != (c == 0) || disp_chk_col.last != (c == g_cols[g] - 1) ||
        disp_chk_col.geom.n_cols != COL_W'(g_cols[g])) begin
      fail($sformatf("checker column mismatch tag %0d col %0d expected %0d", t, disp_chk_col.col, c
           ));
    end
    j_fold[t] = fold_col(j_fold[t], disp_chk_col.bits, c);
    j_chk_next[t]++;
    if (disp_chk_col.last) begin
      verdict_tag.push_back(t);
      verdict_at.push_back(cyc + $urandom_range(1, 8));
    end
  end

  // dispatcher reports
  if (disp_seq_decode_valid) begin
    if (decode_exp.size() == 0) begin
      fail("unexpected decode report");
    end else begin
      decode_exp_s e = decode_exp.pop_front();
      if (disp_seq_decode.tag != TAG_W'(e.tag) || disp_seq_decode.converged != e.converged ||
          disp_seq_decode.discarded != e.discarded || disp_seq_decode.is_soft != e.is_soft ||
          disp_seq_decode.iterations != ITER_W'(e.iterations) ||
          disp_seq_decode.initial_weight != SYN_WEIGHT_W'(e.initial_weight) ||
          disp_seq_decode.final_weight != SYN_WEIGHT_W'(e.final_weight) || cyc - e.at > 3) begin
        fail($sformatf(
             "decode report tag %0d conv %0d disc %0d, expected tag %0d conv %0d disc %0d",
             disp_seq_decode.tag,
             disp_seq_decode.converged,
             disp_seq_decode.discarded,
             e.tag,
             e.converged,
             e.discarded
             ));
      end
    end
  end
  foreach (decode_exp[i]) if (cyc - decode_exp[i].at > 3) fail("decode report missing");

  if (disp_seq_check_valid) begin
    if (check_exp.size() == 0) begin
      fail("unexpected check report");
    end else begin
      check_exp_s e = check_exp.pop_front();
      int t = e.tag;
      if (disp_seq_check.tag != TAG_W'(t) || disp_seq_check.syn_zero != e.syn_zero ||
          disp_seq_check.crc_ok != e.crc_ok || disp_seq_check.pass != (e.syn_zero && e.crc_ok) ||
          disp_seq_check.weight != SYN_WEIGHT_W'(e.weight) ||
          disp_seq_check.corrected != CORRECTED_W'(e.corrected) || cyc - e.at > 3) begin
        fail($sformatf("check report mismatch tag %0d", t));
      end
      if (j_plan[t] == PLAN_CHECKED) request_abort(t);
      ob_queue.push_back('{tag: t, buffer: disp_seq_check.out_buf, write: 0,
                         at: cyc + $urandom_range(1, 12)});
    end
  end
  foreach (check_exp[i]) if (cyc - check_exp[i].at > 3) fail("check report missing");

  // sequencer output buffer command
  if (ob_take) begin
    int t = seq_disp_outbuf.tag;
    void'(ob_queue.pop_front());
    last_progress = cyc;
    if (seq_disp_outbuf.write) begin
      j_write[t] = 1;
      cov_writes++;
    end else begin
      cov_free_cmd++;
      buf_held[t] = 0;
      finish_job(t);
    end
  end

  // host write side
  if (wr_cmd_take) begin
    int t = disp_hif_wr_cmd.tag;
    if (wr_tag >= 0) fail("write command before the last beat of the previous one");
    if (!j_write[t]) fail($sformatf("write command for tag %0d not commanded", t));
    if (disp_hif_wr_cmd.beats != OUT_BEAT_W'(info_bits(j_geom[t]) / AXI_DATA_W)) begin
      fail($sformatf(
           "write of tag %0d has %0d beats, expected %0d",
           t,
           disp_hif_wr_cmd.beats,
           info_bits(
               j_geom[t]
           ) / AXI_DATA_W
           ));
    end
    wr_tag = t;
    wr_beats_left = info_bits(j_geom[t]) / AXI_DATA_W;
    wr_beat_index = 0;
  end else if (wr_beat_take) begin
    if (wr_tag < 0) begin
      fail("write beat without a command");
    end else begin
      last_progress = cyc;
      if (disp_hif_wr_beat.data != payload_beat(wr_tag, wr_beat_index)) begin
        fail($sformatf("payload beat %0d of tag %0d differs", wr_beat_index, wr_tag));
      end
      if (disp_hif_wr_beat.last != (wr_beats_left == 1)) begin
        fail($sformatf("last flag wrong on beat %0d of tag %0d", wr_beat_index, wr_tag));
      end
      wr_beat_index++;
      wr_beats_left--;
      if (wr_beats_left == 0) begin
        wr_done_tag.push_back(wr_tag);
        // long write responses let both buffers wait for their done
        wr_done_at.push_back(cyc + ($urandom_range(99) < 70 ? $urandom_range(1, 25
                             ) : $urandom_range(50, 300)));
        wr_tag = -1;
      end
    end
  end
  if (wr_cmd_take && wr_beat_take) fail("beat offered together with its command");

  // finished jobs must drop tag_busy within a few cycles
  for (int t = 0; t < TAGS; t++) begin
    if (live[t] && j_finished[t]) begin
      if (disp_seq_tag_busy[t]) begin
        j_finish_wait[t]++;
        if (j_finish_wait[t] > 4) begin
          fail($sformatf("tag %0d still busy after all its resources were released", t));
          j_finish_wait[t] = -1000;
        end
      end else if (j_free_delay[t] > 0) begin
        j_free_delay[t]--;
      end else begin
        live[t] = 0;
        jobs_done++;
        last_progress = cyc;
      end
    end
  end

  drive();
endtask
