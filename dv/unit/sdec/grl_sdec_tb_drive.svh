always @(posedge clk) begin
  if (!rst_n) begin
    disp_sdec_load <= '0;
    disp_sdec_cmd <= '0;
    ct_sdec_beat <= '0;
    ct_sdec_rec <= '0;
    ct_sdec_inval_bank <= 1'b0;
    disp_sdec_load_valid <= 1'b0;
    disp_sdec_done_ready <= 1'b0;
    disp_sdec_cmd_valid <= 1'b0;
    disp_sdec_drain_ready <= 1'b0;
    ct_sdec_load_ready <= 1'b0;
    ct_sdec_beat_valid <= 1'b0;
    ct_sdec_inval_valid <= 1'b0;
    // the first edge of the reset held from time zero may still see flops before their reset
    reset_edges++;
    if ((cycle != 0 || reset_edges > 1) && (sdec_disp_load_ready || sdec_disp_cmd_ready ||
        sdec_disp_done_valid || sdec_disp_drain_valid || sdec_iter_valid || sdec_ct_load_valid)) begin
      $display("%t ERROR handshake active in reset", $time);
      failures++;
    end
    if (reset_pending) abandon_in_flight();
  end else begin
    cycle++;

    // payloads held while not taken
    if (done_held && sdec_disp_done_valid && sdec_disp_done != done_before)
      fail(bank_case[done_before.bank], "done changed while offered", 0, 1);
    if (done_held && !sdec_disp_done_valid)
      fail(bank_case[done_before.bank], "done withdrawn", 1, 0);
    if (drain_held && (!sdec_disp_drain_valid || sdec_disp_drain != drain_before))
      fail(bank_case[drain_bank], "drain column changed while offered", 0, 1);
    if (ct_req_held && (!sdec_ct_load_valid || sdec_ct_load_req != ct_req_before))
      fail(0, "code load request changed while offered", 0, 1);
    done_held = sdec_disp_done_valid && !disp_sdec_done_ready;
    done_before = sdec_disp_done;
    drain_held = sdec_disp_drain_valid && !disp_sdec_drain_ready;
    drain_before = sdec_disp_drain;
    ct_req_held = sdec_ct_load_valid && !ct_sdec_load_ready;
    ct_req_before = sdec_ct_load_req;

    // both banks free after reset, and banks in use never shown free
    if (after_reset && !(&sdec_disp_bank_free)) begin
      fail(next_case, "banks free in the first cycle after reset", 3, int'(sdec_disp_bank_free));
      after_reset = 1'b0;
    end
    for (int b = 0; b < SDEC_BANKS; b++) begin
      if (sdec_disp_bank_free[b] && (bank_state[b] == BANK_DECODING || bank_state[b] == BANK_DONE ||
          bank_state[b] == BANK_DRAINING || (bank_state[b] == BANK_LOADING && bank_accepted[b] > 1)))
        fail(bank_case[b], $sformatf("bank %0d free in state %0d", b, bank_state[b]), 0, 1);
    end

    // iteration summaries
    if (sdec_iter_valid) check_iter(sdec_iter);

    // done results
    if (sdec_disp_done_valid && disp_sdec_done_ready) begin
      int unsigned b;
      b = int'(sdec_disp_done.bank);
      if (bank_state[b] != BANK_DECODING) begin
        fail(bank_case[b], $sformatf("done on bank %0d in state %0d", b, bank_state[b]), 0, 1);
      end else begin
        if (!sdec_disp_done.stopped && (order_q.size() == 0 || order_q[0] != b))
          fail(bank_case[b], "done out of load order", 0, 1);
        remove_order(b);
        check_done(b, sdec_disp_done);
        done_cycles.push_back(cycle);
        bank_state[b] = BANK_DONE;
        cmd_queue_valid[b] = 1'b1;
        cmd_queue[b] = sdec_disp_done.stopped || case_stop[bank_case[b]] == RELEASE_ONLY ?
            BANK_CMD_RELEASE : BANK_CMD_DRAIN;
        bank_stop_first[b] = case_stop[bank_case[b]] == STOP_REPORTED;
        bank_hold_done[b] = 1'b0;
        last_progress = cycle;
      end
    end

    // drained columns
    if (sdec_disp_drain_valid && disp_sdec_drain_ready) begin
      if (!drain_busy || bank_state[drain_bank] != BANK_DRAINING)
        fail(0, "drain column without a drain command", 0, 1);
      else check_drain(sdec_disp_drain);
    end

    // commands
    if (disp_sdec_cmd_valid && sdec_disp_cmd_ready) begin
      int unsigned b;
      b = int'(disp_sdec_cmd.bank);
      disp_sdec_cmd_valid <= 1'b0;
      cmd_pending = 1'b0;
      unique case (disp_sdec_cmd.cmd)
        BANK_CMD_DRAIN: begin
          bank_state[b] = BANK_DRAINING;
          drain_bank = b;
          drain_active = 1'b0;
        end
        BANK_CMD_RELEASE: begin
          bank_state[b] = BANK_RELEASED;
          released_count++;
          if (case_stop[bank_case[b]] == RELEASE_ONLY) release_only_count++;
          finish_case(b);
        end
        default: begin
          if (bank_state[b] == BANK_DECODING) begin
            bank_stop_taken[b] = 1'b1;
            bank_stop_cycle[b] = cycle;
            bank_stop_seen[b] = bank_iter_seen[b];
            // the bank is queued when an earlier load still decodes
            bank_stop_queued[b] = order_q.size() > 1 && order_q[0] != b &&
                !(sdec_disp_done_valid && sdec_disp_done.bank == SDEC_BANK_W'(order_q[0]));
            if (bank_stop_queued[b]) stop_queued_count++;
            bank_hold_until[b] = cycle + 2 + rand32() % 10;
          end
        end
      endcase
    end

    // released banks come back once the core shows them free
    for (int b = 0; b < SDEC_BANKS; b++) begin
      if (bank_state[b] == BANK_RELEASED && sdec_disp_bank_free[b]) bank_state[b] = BANK_IDLE;
    end

    // load columns
    if (disp_sdec_load_valid && !sdec_disp_load_ready) load_refused++;
    if (disp_sdec_load_valid && sdec_disp_load_ready) begin
      int unsigned b;
      b = int'(disp_sdec_load.bank);
      disp_sdec_load_valid <= 1'b0;
      bank_accepted[b]++;
      load_columns++;
      if (disp_sdec_load.last) begin
        bank_state[b] = BANK_DECODING;
        order_q.push_back(b);
        if (case_stop[bank_case[b]] == STOP_QUEUED) bank_stop_due[b] = int'(cycle);
      end
      bank_col[b]++;
    end

    // table bank by phase
    if (!cycle_mode && next_case % PHASE_CASES == 0 && next_case != 0 &&
        ct_phase_bank != bit'((next_case / PHASE_CASES) % 2)) begin
      ct_phase_bank = bit'((next_case / PHASE_CASES) % 2);
      ct_inval_done = 1'b0;
    end

    // start loads, now and then held until both banks are free so that two loads interleave
    if (gather && bank_state[0] == BANK_IDLE && bank_state[1] == BANK_IDLE && (&sdec_disp_bank_free))
      gather = 1'b0;
    start_now = chance(50);
    if (!cycle_mode && next_case % PHASE_CASES == PHASE_CASES / 2 && next_case != stale_case) begin
      stale_pending = 1'b1;
      stale_case = next_case;
    end
    stale_hold = stale_pending && next_case > 0 && next_case < case_count &&
        case_code[next_case] != case_code[next_case-1];
    for (int b = 0; b < SDEC_BANKS; b++) begin
      if (next_case < case_count && bank_state[b] == BANK_IDLE && sdec_disp_bank_free[b] &&
          !gather && !stale_hold && (cycle_mode || after_reset || start_now)) begin
        after_reset = 1'b0;
        bank_state[b] = BANK_LOADING;
        bank_case[b] = next_case;
        bank_col[b] = code_first_col(case_code[next_case]);
        bank_table[b] = ct_phase_bank;
        bank_accepted[b] = 0;
        bank_iter_seen[b] = 0;
        bank_stop_due[b] = -1;
        bank_stop_sent[b] = 1'b0;
        bank_stop_taken[b] = 1'b0;
        bank_stop_queued[b] = 1'b0;
        bank_hold_done[b] = case_stop[next_case] == STOP_OFFERED;
        bank_stop_first[b] = 1'b0;
        bank_compare[b] = 1'b0;
        ct_bank_users[ct_phase_bank]++;
        if (bank_state[1-b] == BANK_LOADING) interleaved_count++;
        next_case++;
        if (!cycle_mode && chance(5)) gather = 1'b1;
      end
    end

    if (!disp_sdec_load_valid || sdec_disp_load_ready) begin
      int pick;
      pick = -1;
      if (bank_state[0] == BANK_LOADING && bank_state[1] == BANK_LOADING)
        pick = (chance(50) || cycle_mode) ? int'(load_turn) : 1 - int'(load_turn);
      else if (bank_state[0] == BANK_LOADING) pick = 0;
      else if (bank_state[1] == BANK_LOADING) pick = 1;
      if (pick >= 0 && pace(80)) begin
        sdec_load_t  load;
        int unsigned case_number;
        int unsigned code;
        case_number = bank_case[pick];
        code = case_code[case_number];
        load.bank = SDEC_BANK_W'(pick);
        load.tag = TAG_W'(case_number);
        load.code.bank = bank_table[pick];
        load.code.code = CT_CODE_W'(slot_of(bank_table[pick], code));
        load.first = bank_col[pick] == code_first_col(code);
        load.last = bank_col[pick] == int'(code_rec[code].n_cols) - 1;
        load.col = COL_W'(bank_col[pick]);
        load.llr = llr_mem[case_llr_base[case_number]+bank_col[pick]-code_first_col(code)];
        // lanes above Z carry no data and are filled with noise
        if (code_z(code) == Z_HALF)
          for (int j = Z_HALF; j < Z_MAX; j++) load.llr[j] = LLR_W'(rand32());
        disp_sdec_load <= load;
        disp_sdec_load_valid <= 1'b1;
        load_turn = 1 - pick;
      end
    end

    // stops first, then drain and release commands
    if (!cmd_pending) begin
      bit issued;
      issued = 1'b0;
      for (int b = 0; b < SDEC_BANKS && !issued; b++) begin
        bit due;
        due = !bank_stop_sent[b] && (
            (bank_state[b] == BANK_DECODING && bank_stop_due[b] >= 0 && cycle >= bank_stop_due[b]) ||
            (bank_state[b] == BANK_DECODING && case_stop[bank_case[b]] == STOP_OFFERED &&
             sdec_disp_done_valid && sdec_disp_done.bank == SDEC_BANK_W'(b)) ||
            (bank_state[b] == BANK_DONE && bank_stop_first[b]));
        if (due) begin
          disp_sdec_cmd <= '{bank: SDEC_BANK_W'(b), cmd: BANK_CMD_STOP};
          disp_sdec_cmd_valid <= 1'b1;
          bank_stop_sent[b]  = 1'b1;
          bank_stop_first[b] = 1'b0;
          stop_sent_count[case_stop[bank_case[b]]]++;
          cmd_pending = 1'b1;
          issued = 1'b1;
        end
      end
      for (int b = 0; b < SDEC_BANKS && !issued; b++) begin
        if (cmd_queue_valid[b] && !bank_stop_first[b] && pace(
                60
            ) && !(cmd_queue[b] == BANK_CMD_DRAIN && drain_busy)) begin
          disp_sdec_cmd <= '{bank: SDEC_BANK_W'(b), cmd: cmd_queue[b]};
          disp_sdec_cmd_valid <= 1'b1;
          cmd_queue_valid[b] = 1'b0;
          if (cmd_queue[b] == BANK_CMD_DRAIN) drain_busy = 1'b1;
          cmd_pending = 1'b1;
          issued = 1'b1;
        end
      end
    end

    // a result held back until its stop has been taken, letting through a stopped result of
    // the other bank that is offered first
    begin
      bit hold;
      hold = 1'b0;
      for (int b = 0; b < SDEC_BANKS; b++)
      if (bank_hold_done[b] && order_q.size() > 0 && order_q[0] == b &&
            (!bank_stop_taken[b] || cycle < bank_hold_until[b]) &&
            !(sdec_disp_done_valid && sdec_disp_done.bank != SDEC_BANK_W'(b) && !disp_sdec_done_ready))
        hold = 1'b1;
      disp_sdec_done_ready <= !hold && pace(60);
    end
    disp_sdec_drain_ready <= pace(70);

    // code table loads
    ct_sdec_beat_valid <= 1'b0;
    ct_sdec_inval_valid <= 1'b0;
    if (ct_sdec_load_ready && sdec_ct_load_valid) begin
      if (sdec_ct_load_req.list != LIST_LAYER)
        fail(0, "code load list", int'(LIST_LAYER), int'(sdec_ct_load_req.list));
      ct_busy = 1'b1;
      ct_client = CLIENT;
      ct_code = (int'(sdec_ct_load_req.code.code) + ct_rotation[sdec_ct_load_req.code.bank]) % CODES;
      ct_index = 0;
      ct_wait = cycle_mode ? 0 : rand32() % 4;
      reload_count++;
    end else if (!ct_busy && !cycle_mode && chance(1)) begin
      // a load for another client, which the core must ignore
      ct_busy   = 1'b1;
      ct_client = rand32() % CT_CLIENTS;
      if (ct_client == CLIENT) ct_client = CT_CLIENT_SDEC + 1 - CORE;
      ct_code  = rand32() % CODES;
      ct_index = 0;
      ct_wait  = rand32() % 3;
    end
    if (ct_busy && ct_wait > 0) begin
      ct_wait--;
    end else if (ct_busy) begin
      ct_load_beat_t beat;
      logic [CT_WORD_W-1:0] word;
      word = code_list[ct_code][ct_index];
      beat.client = CT_CLIENT_W'(ct_client);
      beat.first = ct_index == 0;
      beat.last = ct_index == code_edges[ct_code] - 1;
      beat.index = EDGE_IDX_W'(ct_index);
      beat.edge_entry = '{
          last: word[19],
          row: word[18:16],
          col: word[15:9],
          shift: SHIFT_W'(word[8:0])
      };
      ct_sdec_beat <= beat;
      ct_sdec_beat_valid <= 1'b1;
      ct_sdec_rec <= code_rec[ct_code];
      ct_index++;
      if (beat.last) ct_busy = 1'b0;
    end else begin
      logic [63:0] noise;
      noise = {rand32(), rand32()};
      ct_sdec_rec  <= code_rec[rand32()%CODES];
      ct_sdec_beat <= noise[$bits(ct_load_beat_t)-1:0];
    end
    ct_sdec_load_ready <= !ct_busy && pace(50);

    // invalidate and remap the table bank out of use
    if (!cycle_mode && !ct_inval_done && !ct_busy && next_case >= PHASE_CASES &&
        ct_bank_users[!ct_phase_bank] == 0 && chance(
            10
        )) begin
      ct_sdec_inval_valid <= 1'b1;
      ct_sdec_inval_bank  <= !ct_phase_bank;
      ct_rotation[!ct_phase_bank] = (ct_rotation[!ct_phase_bank] + 1) % CODES;
      ct_inval_done = 1'b1;
      inval_count++;
    end else if (stale_hold && !ct_busy && bank_state[0] == BANK_IDLE &&
                 bank_state[1] == BANK_IDLE && ct_bank_users[ct_phase_bank] == 0) begin
      // the next code is remapped to the slot of the previous one, which the core still holds
      // in a local copy, so only the invalidation makes it load the new content
      int unsigned slot;
      slot = slot_of(ct_phase_bank, case_code[next_case-1]);
      ct_sdec_inval_valid <= 1'b1;
      ct_sdec_inval_bank  <= ct_phase_bank;
      ct_rotation[ct_phase_bank] = (case_code[next_case] + CODES - slot) % CODES;
      stale_pending = 1'b0;
      stale_count++;
      inval_count++;
    end

    // one reset in mid-decode, then a load in the first cycle after it
    if (!cycle_mode && !reset_done && next_case >= case_count / 2) begin
      for (int b = 0; b < SDEC_BANKS; b++)
      if (bank_state[b] == BANK_DECODING && bank_iter_seen[b] > 0 && !reset_done) begin
        reset_done = 1'b1;
        reset_pending = 1'b1;
      end
    end

    if (cycle - last_progress > STALL_LIMIT) begin
      $display("ERROR no progress for %0d cycles: next case %0d, finished %0d", STALL_LIMIT,
               next_case, cases_finished);
      for (int b = 0; b < SDEC_BANKS; b++)
      $display(
          "  bank %0d: state %0d, case %0d, %0d summaries, stop phase %0d sent %0b taken %0b due %0d, last summary at %0d",
          b,
          bank_state[b],
          bank_case[b],
          bank_iter_seen[b],
          case_stop[bank_case[b]],
          bank_stop_sent[b],
          bank_stop_taken[b],
          bank_stop_due[b],
          bank_last_iter[b]
      );
      $display(
          "  done valid %0b, command valid %0b ready %0b, code load valid %0b, code table busy %0b",
          sdec_disp_done_valid, disp_sdec_cmd_valid, sdec_disp_cmd_ready, sdec_ct_load_valid,
          ct_busy);
      failures++;
      // the watchdog fails the test, then a reset clears the core so the remaining cases still run
      stall_count++;
      if (stall_count >= STALLS_MAX) report();
      reset_pending = 1'b1;
      last_progress = cycle;
    end
    if (cases_finished == case_count) report();
  end
end
