// handshakes are sampled mid-cycle, where every signal has settled
bit sense_hs = 1'b0;
bit sense_full = 1'b0;
bit req_hs = 1'b0;
nand_req_t req_seen;

always @(negedge clk) begin
  sense_hs = seq_comb_sense_valid && comb_seq_sense_ready;
  sense_full = seq_comb_sense_valid && !comb_seq_sense_ready
               && u_dut.queue_count == 5'(QUEUE_DEPTH);
  req_hs = nand_req_valid && nand_req_ready;
  req_seen = nand_req;
end

// sequencer side
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (in_reset) begin
    seq_comb_sense_valid <= 1'b0;
  end else begin
    if (sense_hs) begin
      sense_c s;
      s = plan_q.pop_front();
      nand_q.push_back(s);
      if (s.final_sense) col_q.push_back(s);
      done_q.push_back(s);
      senses_taken++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      seq_comb_sense_valid <= 1'b0;
    end
    if (sense_full) begin
      full_seen++;
    end
    if (sense_hs) begin
      nand_q[nand_q.size()-1].taken_cycle = cycle;
    end
    if ((!seq_comb_sense_valid || sense_hs) && plan_q.size() > 0 && !chance(sense_gap_pct)) begin
      seq_comb_sense_valid <= 1'b1;
      seq_comb_sense <= plan_q[0].sense;
    end
  end
end

// nand request channel
always @(posedge clk) begin
  if (in_reset) begin
    nand_req_ready <= 1'b0;
  end else begin
    if (req_hs) begin
      if (nand_q.size() == 0) begin
        fail("nand request without a sense");
      end else begin
        sense_c s;
        s = nand_q.pop_front();
        if (req_seen != s.sense.req) begin
          fail($sformatf("nand request %h, expected %h", req_seen, s.sense.req));
        end
        serve_q.push_back(s);
      end
    end
    nand_req_ready <= !req_stuck && chance(req_ready_pct);
  end
end

// llr tables: random writes at any time, except to the slot whose center beat is on offer
always @(posedge clk) begin
  if (!in_reset && chance(table_churn_pct)) begin
    int page;
    int set;
    int group;
    page  = $urandom % PAGE_TYPES;
    set   = $urandom % SETS;
    group = $urandom % WL_GROUPS;
    if (!(pin_valid && page == pin_page && set == pin_set && group == pin_group)) begin
      write_table(page, set, group, random_table());
    end
  end
end

// nand data channel: serves each request's beats in order, with an idle cycle between pages as
// often as page_gap_pct asks
initial begin
  @(posedge clk);
  forever begin
    if (in_reset) begin
      nand_data_valid <= 1'b0;
      @(posedge clk);
    end else if (fault_seen) begin
      // anything the die sends in fault is taken and dropped
      if (late_beats && chance(50)) begin
        nand_data_valid <= 1'b1;
        nand_data.tag   <= TAG_W'($urandom);
        nand_data.last  <= 1'($urandom);
        nand_data.error <= 1'($urandom);
        nand_data.data  <= {8{$urandom}};
        late_taken++;
      end else begin
        nand_data_valid <= 1'b0;
      end
      @(posedge clk);
    end else if (serve_q.size() > 0 && serve_limit != 0
                 && (!hold_data_until_full || full_seen >= 3)) begin
      sense_c s;
      int b;
      bit taken;
      bit paused;
      realtime start;
      start = $realtime;
      s = serve_q[0];
      b = s.served;
      paused = 1'b0;
      hold_data_until_full = 1'b0;
      while (b < s.beat.size() && !in_reset && !fault_seen && serve_limit != 0) begin
        if (chance(data_gap_pct)) begin
          nand_data_valid <= 1'b0;
          @(posedge clk);
        end else if (!paused && chance(long_gap_pct)) begin
          // a pause a few cycles short of the limit, never two without a beat between
          nand_data_valid <= 1'b0;
          repeat (int'(hif_comb_timeout) - 4) @(posedge clk);
          long_gaps++;
          paused = 1'b1;
        end else begin
          bit center_first;
          paused = 1'b0;
          center_first = (s.group != null) && (s.sense.req.position == '0) && (b == 0);
          if (center_first) begin
            // the group's table is written no later than its first beat is offered
            pin_valid = 1'b1;
            pin_page  = s.group.page_type;
            pin_set   = s.group.set_index();
            pin_group = s.group.wl_group;
            write_table(pin_page, pin_set, pin_group, s.group.entries);
          end else if (s.group != null && s.write_during && chance(10)) begin
            write_table(s.group.page_type, s.group.set_index(), s.group.wl_group, random_table());
            group_writes++;
            if (s.group.g == SENSES_WIDEST) widest_group_writes++;
          end
          nand_data_valid <= 1'b1;
          nand_data.tag   <= s.tag_bad[b] ? s.sense.req.tag ^ TAG_FLIP : s.sense.req.tag;
          nand_data.last  <= (b == s.beat.size() - 1) ^ s.last_bad[b];
          nand_data.error <= s.error[b];
          nand_data.data  <= s.beat[b];
          do begin
            @(negedge clk);
            taken = nand_data_ready && !comb_seq_fault;
            if (!taken && data_gap_pct == 0 && col_ready_pct == 100) begin
              stall_cycles++;
            end
            @(posedge clk);
          end while (!taken && !in_reset && !fault_seen);
          pin_valid = 1'b0;
          if (!taken) break;
          // a write in the cycle the center beat is taken must wait for the next group
          if (center_first && chance(write_after_take_pct)) begin
            write_table(s.group.page_type, s.group.set_index(), s.group.wl_group, random_table());
            group_writes++;
            if (s.group.g == SENSES_WIDEST) widest_writes_after_take++;
          end
          s.served = b + 1;
          if (serve_limit > 0) serve_limit--;
          if (s.error[b]) faults_served[FAULT_ERROR_ONE]++;
          if (s.tag_bad[b]) faults_served[FAULT_TAG]++;
          if (s.last_bad[b] && b < s.beat.size() - 1) faults_served[FAULT_LAST_EARLY]++;
          if (s.last_bad[b] && b == s.beat.size() - 1) faults_served[FAULT_LAST_MISSING]++;
          b++;
        end
      end
      if (!in_reset && !fault_seen && s.served == s.beat.size()) begin
        void'(serve_q.pop_front());
        outstanding--;
      end
      // valid is lowered only where no beat follows in the same step, because this simulator
      // may commit two nonblocking writes of one process in one step out of order
      if ($realtime == start || chance(page_gap_pct)) begin
        nand_data_valid <= 1'b0;
        @(posedge clk);
      end
    end else begin
      nand_data_valid <= 1'b0;
      @(posedge clk);
    end
  end
end
