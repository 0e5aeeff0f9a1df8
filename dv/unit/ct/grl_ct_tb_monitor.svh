// cycle monitor: the model is updated in the order the design updates its state
always @(posedge clk) begin
  cycle <= cycle + 1;
  reset_seen <= !rst_n;
  if (!rst_n) begin
    model_reset();
    lookup_armed = 1'b0;
    if (reset_seen && (ct_hif_reg_ready !== 1'b0 || ct_client_beat_valid !== 1'b0
        || ct_client_load_ready !== '0 || ct_client_inval_valid !== 1'b0)) begin
      fail("output active in reset");
    end
  end else begin
    // a record write reaches the lookup from the cycle after its response
    if (lookup_armed && lookup_known) begin
      check_record_words(ct_hif_rec, lookup_words, lookup_ref.bank, int'(lookup_ref.code),
                         "ct_hif_rec");
    end
    lookup_armed = 1'b1;
    lookup_ref   = hif_ct_rec_ref;
    lookup_known = record_known(hif_ct_rec_ref.bank, int'(hif_ct_rec_ref.code));
    for (int word = 0; word < CT_REC_WORDS; word++) begin
      lookup_words[word] = model_record[hif_ct_rec_ref.bank][hif_ct_rec_ref.code][word];
    end

    if (hif_ct_reg_valid && ct_hif_reg_ready) begin
      model_access(hif_ct_reg_write, hif_ct_reg_addr, hif_ct_reg_wdata, ct_hif_reg_rdata,
                   ct_hif_reg_error);
    end
    if (ct_hif_reg_ready && !hif_ct_reg_valid) begin
      fail("register ready without a request");
    end

    if (ct_client_inval_valid) begin
      inval_pulses++;
      if (inval_expected.size() == 0) begin
        fail("invalidation without an accepted write");
      end else if (inval_expected.pop_front() != ct_client_inval_bank) begin
        fail("invalidation of the wrong bank");
      end
    end
    if (inval_expected.size() > 1) begin
      fail("invalidation pulses fall behind the writes");
    end

    if (ct_hif_active_bank !== (model_active ^ (model_pending && hif_ct_sq_head == model_point))) begin
      fail($sformatf(
           "active bank %b, expected %b",
           ct_hif_active_bank,
           model_active ^ (model_pending && hif_ct_sq_head == model_point)
           ));
    end

    // loads
    for (int client = 0; client < CT_CLIENTS; client++) begin
      if (ct_client_load_ready[client]) begin
        if (!client_ct_load_valid[client]) begin
          fail("load ready without a request");
        end
        if (load_open[client]) begin
          fail("second load granted before the last beat");
        end
        load_open[client] = 1'b1;
        load_code[client] = client_ct_load_req[client].code;
        load_list[client] = client_ct_load_req[client].list;
        load_next[client] = 0;
        load_edges[client] = record_edges(client_ct_load_req[client].code.bank,
                                          int'(client_ct_load_req[client].code.code));
        grant_order.push_back(client);
        passed_over[client] = 0;
        for (int other = 0; other < CT_CLIENTS; other++) begin
          if (other != client && client_ct_load_valid[other]) begin
            passed_over[other]++;
            if (passed_over[other] >= CT_CLIENTS) begin
              fail($sformatf("client %0d passed over %0d times", other, passed_over[other]));
            end
          end
        end
      end
    end
    if (ct_client_beat_valid) begin
      automatic int client = int'(ct_client_beat.client);
      beat_cycles_busy++;
      last_beat_cycle = cycle;
      if (span_armed) begin
        span_armed = 1'b0;
        span_start = cycle;
        span_beats = beats;
      end
      if (client >= CT_CLIENTS || !load_open[client]) begin
        fail("beat for a client without a load");
      end else begin
        automatic int slot = edge_slot(load_code[client], load_list[client], load_next[client]);
        beats++;
        if (int'(ct_client_beat.index) != load_next[client]) begin
          fail($sformatf("beat index %0d, expected %0d", ct_client_beat.index, load_next[client]));
        end
        if (ct_client_beat.first != (load_next[client] == 0)) begin
          fail("beat first flag wrong");
        end
        if (ct_client_beat.last != (load_next[client] == load_edges[client] - 1)) begin
          fail("beat last flag wrong");
        end
        if (model_edge_known[load_code[client].bank][slot]
            && ct_client_beat.edge_entry !== model_edge[load_code[client].bank][slot]) begin
          fail($sformatf(
               "beat %0d of client %0d: edge 0x%05x, expected 0x%05x",
               load_next[client],
               client,
               ct_client_beat.edge_entry,
               model_edge[load_code[client].bank][slot]
               ));
        end
        check_record(ct_client_rec, load_code[client].bank, int'(load_code[client].code),
                     "ct_client_rec");
        load_next[client]++;
        if (ct_client_beat.last) begin
          load_open[client] = 1'b0;
          loads_done[client]++;
        end
      end
    end

    if (hif_ct_reg_valid && !ct_hif_reg_ready) begin
      reg_wait++;
      if (reg_wait > reg_wait_max) begin
        reg_wait_max = reg_wait;
      end
      if (reg_wait == REG_WAIT_LIMIT) begin
        fail("register access starved");
      end
    end else begin
      reg_wait = 0;
    end

    // state that changes at this edge
    for (int bank = 0; bank < CT_BANKS; bank++) begin
      model_count[bank] += int'(hif_ct_job_start_valid && hif_ct_job_start_bank == 1'(bank));
      model_count[bank] -= int'(hif_ct_job_end_valid && hif_ct_job_end_bank == 1'(bank));
    end
    // a ring size write abandons the ring, so a pending flip moves to the cleared head
    if (model_pending && hif_ct_sq_head == model_point) begin
      model_active  = !model_active;
      model_pending = 1'b0;
    end else if (model_pending && model_ring_cleared) begin
      model_point = '0;
    end
    model_ring_cleared = 1'b0;
  end
end
