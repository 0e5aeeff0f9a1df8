// one process drives every model, reading the values of the cycle that ends
always @(posedge clk) begin
  int sources;
  if (!rst_n) begin
    // flops leave their random power-up state at the first edge of reset
    if (cycle != 0 && (seq_hif_job_ready || seq_hif_cpl_valid || seq_disp_outbuf_valid || seq_disp_abort_valid
        || (seq_comb_sense_valid != '0))) begin
      fail("port active in reset");
    end
    clear_models();
    hif_seq_job_valid <= 1'b0;
    abort_req_valid <= 1'b0;
    comb_seq_done_valid <= '0;
    disp_seq_decode_valid <= 1'b0;
    disp_seq_check_valid <= 1'b0;
    hif_wr_done_valid <= 1'b0;
    disp_seq_tag_busy <= '0;
    in_flight <= '0;
    comb_seq_fault <= '0;
    comb_seq_cutting <= '0;
  end else begin
    // events driven in this cycle, for coverage
    sources = int'(disp_seq_decode_valid) + int'(disp_seq_check_valid) + int'(hif_wr_done_valid)
              + int'(hif_seq_abort_valid) + int'(hif_seq_job_valid && seq_hif_job_ready)
              + $countones(comb_seq_done_valid);
    if (sources >= 4) cover_busy_sources++;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (comb_seq_done_valid[stream] && disp_seq_decode_valid
          && comb_seq_done[stream].tag == disp_seq_decode.tag) begin
        cover_done_decode_same_job++;
      end
    end
    if (hif_seq_abort_valid && ((disp_seq_decode_valid && disp_seq_decode.tag == hif_seq_abort_tag)
        || (disp_seq_check_valid && disp_seq_check.tag == hif_seq_abort_tag)
        || (hif_wr_done_valid && hif_wr_done.tag == hif_seq_abort_tag))) begin
      cover_abort_same_job++;
    end

    // admission
    if (hif_seq_job_valid && seq_hif_job_ready) begin
      int tag;
      tag = int'(hif_seq_job.tag);
      submitted++;
      jobs[tag].admitted = 1'b1;
      hif_seq_job_valid <= 1'b0;
      if (jobs[tag].flow.size() != 0) trigger_abort(tag, STAGE_WAIT, jobs[tag].flow[0], 1);
      if (jobs[tag].abort_armed && jobs[tag].abort_stage == STAGE_ANY) begin
        plan_abort(tag, pick(0, 300));
      end
    end

    // aborts as the host interface passed them on
    if (abort_req_valid) begin
      if (hif_seq_abort_valid) begin
        jobs[abort_req_tag].aborted = 1'b1;
        jobs[abort_req_tag].abort_cycle = cycle;
      end else begin
        cover_abort_ignored++;
      end
    end
    // every abort reaches the dispatcher in the next cycle
    if (seq_disp_abort_valid != abort_passed
        || (abort_passed && seq_disp_abort_tag != abort_passed_tag)) begin
      fail($sformatf("abort of tag %0d not passed on as requested", abort_passed_tag));
    end
    abort_passed = hif_seq_abort_valid;
    abort_passed_tag = hif_seq_abort_tag;

    // sense requests
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (seq_comb_sense_valid[stream] && request_rise[stream] < 0) begin
        request_rise[stream] = cycle;
      end
      if (seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]) begin
        item_t item;
        int tag;
        tag = int'(seq_comb_sense[stream].req.tag);
        check_request(stream, seq_comb_sense[stream]);
        if (last_fire[stream]) begin
          cover_back_to_back[stream]++;
        end
        request_rise[stream] = -1;
        item.tag = tag;
        item.read = jobs[tag].expected_read[jobs[tag].issued];
        item.pos = jobs[tag].expected_pos[jobs[tag].issued];
        item.last = (item.pos + 1 == jobs[tag].expected_size[jobs[tag].issued]);
        item.due = cycle + pick(2, 25);
        item.cut = 1'b0;
        sensing[stream].push_back(item);
        trigger_abort(tag, STAGE_SENSE, item.read, 3);
        if (jobs[tag].fault_at_sense == jobs[tag].issued) fault_force[stream] = 1'b1;
        jobs[tag].issued++;
        jobs[tag].outstanding++;
        jobs[tag].busy++;
        last_progress = cycle;
      end
    end

    for (int stream = 0; stream < STREAMS; stream++) begin
      last_fire[stream] = seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream];
    end

    // output buffer commands
    if (seq_disp_outbuf_valid && outbuf_rise < 0) begin
      outbuf_rise = cycle;
    end
    if (seq_disp_outbuf_valid && disp_seq_outbuf_ready) begin
      int tag;
      tag = int'(seq_disp_outbuf.tag);
      if (seq_disp_outbuf.write && jobs[tag].aborted && outbuf_rise > jobs[tag].abort_cycle) begin
        fail($sformatf("tag %0d offered a payload write after its abort", tag));
      end
      outbuf_rise = -1;
      if (!jobs[tag].outbuf_pending || jobs[tag].outbuf != seq_disp_outbuf.out_buf) begin
        fail($sformatf(
             "tag %0d outbuf command for buffer %0d not held", tag, seq_disp_outbuf.out_buf));
      end else if (seq_disp_outbuf.write && !jobs[tag].outbuf_write) begin
        fail($sformatf("tag %0d writes a payload that failed the check", tag));
      end else if (!jobs[tag].aborted && seq_disp_outbuf.write != jobs[tag].outbuf_write) begin
        fail($sformatf("tag %0d frees a payload that is to be written", tag));
      end else if (seq_disp_outbuf.write) begin
        item_t item;
        item.tag  = tag;
        item.read = 0;
        item.due  = cycle + pick(3, 40);
        writing.push_back(item);
        jobs[tag].write_pending = 1'b1;
        trigger_abort(tag, STAGE_WRITE, jobs[tag].expected_read[jobs[tag].issued-1], 4);
      end else begin
        outbuf_busy[seq_disp_outbuf.out_buf] = 1'b0;
        release_later(tag, pick(0, 3));
      end
      jobs[tag].outbuf_pending = 1'b0;
    end

    // completions
    if (seq_hif_cpl_valid) begin
      jobs[seq_hif_cpl.tag].cpl_offered = 1'b1;
    end
    if (seq_hif_cpl_valid && hif_seq_cpl_ready) begin
      check_completion(seq_hif_cpl);
    end

    // next cycle: combiner done events, in request order per stream
    for (int stream = 0; stream < STREAMS; stream++) begin
      comb_seq_done_valid[stream] <= 1'b0;
      done_cut_now[stream] = 1'b0;
      if (sensing[stream].size() != 0 && sensing[stream][0].due <= cycle + 1) begin
        item_t item;
        sense_done_t done;
        item = sensing[stream].pop_front();
        done = '0;
        done.tag = TAG_W'(item.tag);
        done.group_last = item.last;
        done.error = (item.read == SOFT_READ) ? (item.pos == jobs[item.tag].soft_error_pos)
                                              : (jobs[item.tag].outcome[item.read] == NAND_ERR);
        done.error = done.error || item.cut;
        done_cut_now[stream] = item.cut;
        done.ones = 16'($urandom);
        comb_seq_done[stream] <= done;
        comb_seq_done_valid[stream] <= 1'b1;
        jobs[item.tag].outstanding--;
        // one decode per group after its last sense, none for a cut page that never reached
        // a bank
        if (item.last && item.cut && chance(50)) begin
          release_later(item.tag, pick(0, 3));
        end else if (item.last) begin
          trigger_abort(item.tag, STAGE_DECODE, item.read, 1);
          item.due = cycle + 1 + (chance(15) ? 0 : pick(1, 30));
          decoding.push_back(item);
        end else begin
          jobs[item.tag].busy--;
        end
      end
    end

    // next cycle: decode results
    disp_seq_decode_valid <= 1'b0;
    foreach (decoding[index]) begin
      if (decoding[index].due <= cycle + 1) begin
        item_t item;
        decode_res_t result;
        outcome_e outcome;
        bit soft_read;
        bit error;
        item = decoding[index];
        decoding.delete(index);
        outcome = jobs[item.tag].outcome[item.read];
        soft_read = (item.read == SOFT_READ);
        error = soft_read ? (jobs[item.tag].soft_error_pos >= 0
                        && jobs[item.tag].soft_error_pos < jobs[item.tag].soft_size)
                     : (outcome == NAND_ERR);
        result = '0;
        result.tag = TAG_W'(item.tag);
        result.is_soft = soft_read;
        result.discarded = error || item.cut || (jobs[item.tag].aborted && chance(50));
        result.converged = !result.discarded && (outcome inside {PASS, MISCORRECT});
        result.iterations = ITER_W'(jobs[item.tag].iterations[item.read]);
        result.initial_weight = SYN_WEIGHT_W'(jobs[item.tag].initial_weight[item.read]);
        result.final_weight = SYN_WEIGHT_W'(jobs[item.tag].final_weight[item.read]);
        disp_seq_decode <= result;
        disp_seq_decode_valid <= 1'b1;
        // every soft decode that ran to its end is checked
        if (result.converged || (soft_read && !result.discarded)) begin
          item.due = cycle + 1 + pick(1, 20);
          checking.push_back(item);
        end else begin
          release_later(item.tag, pick(0, 3));
          if (!result.discarded) begin
            trigger_abort(item.tag, STAGE_WAIT, next_read(item.tag, item.read), 1);
          end
        end
        break;
      end
    end

    // next cycle: check results, each holding an output buffer
    disp_seq_check_valid <= 1'b0;
    if (outbuf_busy != '1) begin
      foreach (checking[index]) begin
        if (checking[index].due <= cycle + 1) begin
          item_t item;
          check_res_t result;
          outcome_e outcome;
          item = checking[index];
          checking.delete(index);
          outcome = jobs[item.tag].outcome[item.read];
          result = '0;
          result.tag = TAG_W'(item.tag);
          result.pass = (outcome inside {PASS, LIMIT_PASS});
          result.syn_zero = result.pass || (jobs[item.tag].check_weight[item.read] == 0);
          result.crc_ok = result.pass || !result.syn_zero;
          result.weight = SYN_WEIGHT_W'(jobs[item.tag].check_weight[item.read]);
          result.corrected = CORRECTED_W'(jobs[item.tag].corrected[item.read]);
          result.out_buf = outbuf_busy[0] ? 1'b1 : 1'b0;
          outbuf_busy[result.out_buf] = 1'b1;
          disp_seq_check <= result;
          disp_seq_check_valid <= 1'b1;
          jobs[item.tag].outbuf_pending = 1'b1;
          jobs[item.tag].outbuf = result.out_buf;
          jobs[item.tag].outbuf_pass = result.pass;
          jobs[item.tag].outbuf_write = result.pass || (item.read == SOFT_READ);
          trigger_abort(item.tag, STAGE_CHECKED, item.read, 1);
          if (!result.pass) begin
            trigger_abort(item.tag, STAGE_WAIT, next_read(item.tag, item.read), 1);
          end
          break;
        end
      end
    end

    // next cycle: payload write responses
    hif_wr_done_valid <= 1'b0;
    foreach (writing[index]) begin
      if (writing[index].due <= cycle + 1) begin
        item_t item;
        wr_done_t done;
        item = writing[index];
        writing.delete(index);
        done.tag   = TAG_W'(item.tag);
        done.error = jobs[item.tag].write_error;
        hif_wr_done <= done;
        hif_wr_done_valid <= 1'b1;
        jobs[item.tag].write_pending = 1'b0;
        outbuf_busy[jobs[item.tag].outbuf] = 1'b0;
        release_later(item.tag, pick(0, 1));
        break;
      end
    end

    // busy releases
    foreach (releases[index]) begin
      if (releases[index].due <= cycle + 1) begin
        jobs[releases[index].tag].busy--;
        releases[index].due = -1;
      end
    end
    releases = releases.find(entry) with (entry.due >= 0);

    // next cycle: firmware aborts, one per cycle
    abort_req_valid <= 1'b0;
    foreach (aborts[index]) begin
      if (aborts[index].due <= cycle + 1) begin
        abort_req_valid <= 1'b1;
        abort_req_tag   <= TAG_W'(aborts[index].tag);
        aborts.delete(index);
        break;
      end
    end

    // next cycle: new job into a free tag
    if ((!hif_seq_job_valid || seq_hif_job_ready) && submitted < job_total && chance(60)) begin
      int start;
      start = pick(0, TAGS - 1);
      for (int offset = 0; offset < TAGS; offset++) begin
        int tag;
        tag = (start + offset) % TAGS;
        if (!jobs[tag].active && tag_free_at[tag] <= cycle + 1
            && !(hif_seq_job_valid && !seq_hif_job_ready)) begin
          new_job(tag);
          hif_seq_job <= jobs[tag].job;
          hif_seq_job_valid <= 1'b1;
          break;
        end
      end
    end

    // ready patterns
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (cycle % 256 == 0) begin
        ready_percent[stream] = pick(0, 2) == 0 ? 10 : (chance(50) ? 80 : 100);
      end
      comb_seq_sense_ready[stream] <= !fault_on[stream] && chance(ready_percent[stream]);
    end

    // time-out of a stream
    // the combiner cuts every sense it holds and reports each as done with an error, and
    // firmware clears the fault once no caught job is pending
    for (int stream = 0; stream < STREAMS; stream++) begin
      bit pending_cut;
      if (seq_hif_fault[stream] != fault_on_seen[stream]) begin
        fail($sformatf(
             "stream %0d fault seen as %0b, driven %0b a cycle before",
             stream,
             seq_hif_fault[stream],
             fault_on_seen[stream]
             ));
      end
      fault_on_seen[stream] = comb_seq_fault[stream];
      if (fault_on[stream]) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if (jobs[tag].active && int'(jobs[tag].job.stream) == stream) begin
            jobs[tag].fault_overlap = 1'b1;
          end
        end
        if (seq_hif_fault[stream] && !seq_hif_caught[stream]) begin
          for (int tag = 0; tag < TAGS; tag++) begin
            if (jobs[tag].active && jobs[tag].admitted && jobs[tag].fault_cut
                && !jobs[tag].cpl_offered && int'(jobs[tag].job.stream) == stream) begin
              fail($sformatf("stream %0d shows no caught job while tag %0d is caught", stream, tag
                   ));
            end
          end
        end
        if (seq_hif_fault[stream] && seq_hif_caught[stream]) cover_fault_refused++;
        pending_cut = 1'b0;
        foreach (sensing[stream][index]) pending_cut = pending_cut || sensing[stream][index].cut;
        comb_seq_cutting[stream] <= pending_cut || done_cut_now[stream];
        if (seq_hif_fault[stream] && !seq_hif_caught[stream] && !pending_cut
            && !comb_seq_cutting[stream] && cycle - fault_since[stream] > 20 && chance(
                20
            )) begin
          fault_on[stream] = 1'b0;
          comb_seq_fault[stream] <= 1'b0;
        end
      end else if (fault_force[stream] || (!grid_run && cycle > 100 && pick(
              0, sensing[stream].size() != 0 ? 1499 : 7999
          ) == 0)) begin
        fault_force[stream] = 1'b0;
        fault_on[stream] = 1'b1;
        fault_since[stream] = cycle;
        cover_fault_entries++;
        comb_seq_fault[stream] <= 1'b1;
        comb_seq_sense_ready[stream] <= 1'b0;
        foreach (sensing[stream][index]) begin
          sensing[stream][index].cut = 1'b1;
          sensing[stream][index].due = cycle + 1 + index;
          jobs[sensing[stream][index].tag].fault_cut = 1'b1;
          jobs[sensing[stream][index].tag].fault_read = sensing[stream][index].read;
        end
        comb_seq_cutting[stream] <= (sensing[stream].size() != 0);
      end
    end
    hif_seq_cpl_ready <= chance(cycle % 1024 < 100 ? 5 : 75);
    disp_seq_outbuf_ready <= chance(70);

    // busy and in-flight change on the clock like any other input
    for (int tag = 0; tag < TAGS; tag++) begin
      disp_seq_tag_busy[tag] <= (jobs[tag].busy != 0);
      in_flight[tag] <= jobs[tag].active && jobs[tag].admitted;
    end

    if (cycle - last_progress > HANG_LIMIT) begin
      $fatal(1, "no progress for %0d cycles", HANG_LIMIT);
    end
  end
  cycle++;
end
