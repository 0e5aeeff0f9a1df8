module grl_seq_table
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    parameter bit WIDE_SOFT = 1'b0,
    parameter bit WIDEST    = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input page_cfg_t [PAGE_TYPES-1:0] page_cfg,

    input entry_events_t [TAGS-1:0]                events,
    input logic          [TAGS-1:0][VOFFSET_W-1:0] offset_value,
    // tags are decoded outside, the entry knows whether its read is soft, and pass already
    // sums up the check flags, so some fields of these records are unused
    // verilator lint_off UNUSEDSIGNAL
    input seq_job_t                                job,
    input decode_res_t                             decode_res,
    input check_res_t                              check_res,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                    wr_error,
    input logic                                    outbuf_write,

    output seq_entry_t [TAGS-1:0] entry
);

  seq_entry_t state_q[TAGS];
  seq_entry_t state_next[TAGS];
  logic [TAGS-1:0] update;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      entry[tag] = state_q[tag];
    end
  end

  // the same update runs for every entry, written as a loop so that all
  // events of a cycle land in one pass
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      seq_entry_t state;
      entry_events_t hit;
      logic stopping;
      logic wide;
      logic widest;
      logic [BUDGET_W-1:0] remaining;
      logic widest_fits;
      logic wide_fits;
      logic room;
      logic retry_ok;
      logic soft_ok;
      logic [SENSE_POS_W-1:0] soft_size;
      logic [SENSE_POS_W-1:0] start_size;
      logic start_widest;
      logic start_wide;
      logic [SENSE_POS_W-1:0] picked;
      logic better;
      logic fault_stop;
      logic caught_now;

      state = state_q[tag];
      hit = events[tag];

      // budget rule for the next retry and width of the soft read
      // the two thresholds and the budget constants are compared side by side, and the
      // outcomes are then taken in order of width
      wide = WIDE_SOFT && (state.best_weight > page_cfg[state.page_type].wide_threshold);
      widest = WIDEST && (state.best_weight > page_cfg[state.page_type].widest_threshold);
      remaining = state.budget - state.used;
      widest_fits = widest && (remaining >= NEED_WIDEST);
      wide_fits = wide && (remaining >= NEED_WIDE);
      if (widest_fits) begin
        room = remaining > NEED_WIDEST;
      end else if (wide) begin
        room = remaining > NEED_WIDE;
      end else begin
        room = remaining > NEED_NARROW;
      end
      retry_ok = !state.stop_default && (state.step < state.retries) && room;

      // soft read and its width
      if (widest_fits) begin
        soft_size = GROUP_WIDEST;
      end else if (wide_fits) begin
        soft_size = GROUP_WIDE;
      end else begin
        soft_size = GROUP_NARROW;
      end
      soft_ok = !state.stop_default && (remaining >= NEED_NARROW);

      // start at soft, no threshold compared
      start_widest = WIDEST && job.flag_soft_widest && (job.budget >= NEED_WIDEST);
      start_wide = WIDE_SOFT && (job.flag_soft_wide || (WIDEST && job.flag_soft_widest))
                   && (job.budget >= NEED_WIDE);
      if (start_widest) begin
        start_size = GROUP_WIDEST;
      end else if (start_wide) begin
        start_size = GROUP_WIDE;
      end else begin
        start_size = GROUP_NARROW;
      end
      picked = state.picked + SENSE_POS_W'(hit.sense_pick) - SENSE_POS_W'(hit.sense_cancel);

      // a time-out stops every job that waits on the stream, and catches those it cut
      fault_stop = hit.stream_fault && ((state.phase == PHASE_SENSE) || hit.sense_cancel);
      caught_now = hit.stream_fault && (((state.phase == PHASE_SENSE) && (state.picked != '0))
                                        || hit.sense_cancel || hit.done_error);

      stopping = hit.abort_hit || state.aborted || hit.done_error || state.nand_error || fault_stop;
      better = !state.decoded || (decode_res.initial_weight < state.best_weight);

      update[tag] = (hit != '0) || (state.phase == PHASE_DECIDE);
      state_next[tag] = state;

      if (hit.admit) begin
        state_next[tag] = '0;
        state_next[tag].phase = PHASE_SENSE;
        state_next[tag].stream = job.stream;
        state_next[tag].code = job.code;
        state_next[tag].geom = job.geom;
        state_next[tag].page_type = job.page_type;
        state_next[tag].wl_group = job.wl_group;
        state_next[tag].page_addr = job.page_addr;
        state_next[tag].stop_default = job.flag_stop_default;
        state_next[tag].retries = job.retries;
        state_next[tag].budget = job.budget;
        state_next[tag].step = STEP_DEFAULT;
        state_next[tag].last_step = STEP_NONE;
        state_next[tag].group_size = GROUP_HARD;

        // start at soft, centred on the descriptor's offset
        if (job.flag_start_soft) begin
          state_next[tag].phase = (job.budget >= NEED_NARROW) ? PHASE_SENSE : PHASE_DRAIN;
          state_next[tag].step = STEP_SOFT;
          state_next[tag].is_soft = 1'b1;
          state_next[tag].group_size = start_size;
          state_next[tag].center = job.soft_center;
          state_next[tag].best_offset = job.soft_center;
        end
      end else begin
        // senses, reserved at the pick and counted once offered
        if (hit.sense_issue) begin
          state_next[tag].used = state.used + 1'b1;
          state_next[tag].last_step = state.step;
          state_next[tag].offset = offset_value[tag];
        end
        state_next[tag].picked = picked;
        state_next[tag].outstanding = state.outstanding + OUTSTANDING_W'(hit.sense_pick)
                                      - OUTSTANDING_W'(hit.done)
                                      - OUTSTANDING_W'(hit.sense_cancel);

        // marks
        if (hit.abort_hit) begin
          state_next[tag].aborted = 1'b1;
          state_next[tag].outbuf_write = 1'b0;
        end
        if (hit.done_error || fault_stop) begin
          state_next[tag].nand_error = 1'b1;
        end
        if (caught_now) begin
          state_next[tag].caught = 1'b1;
        end

        // decode result of the current read
        if (hit.decode && (state.phase == PHASE_DECODE)) begin
          if (decode_res.discarded) begin
            state_next[tag].discarded = 1'b1;
          end else begin
            state_next[tag].decoded = 1'b1;
            state_next[tag].check_failed = 1'b0;
            state_next[tag].iterations = decode_res.iterations;
            state_next[tag].final_weight = decode_res.final_weight;
            if (state.is_soft) begin
              state_next[tag].soft_converged = decode_res.converged;
            end else begin
              if (!state.decoded) begin
                state_next[tag].first_weight = decode_res.initial_weight;
              end
              if (better) begin
                state_next[tag].best_weight = decode_res.initial_weight;
                state_next[tag].best_offset = state.offset;
              end
            end
          end
        end

        // check result, an aborted or failed job only frees the buffer
        // a soft read writes its decisions whatever the verdict
        if (hit.check && ((state.phase == PHASE_CHECK) || (state.phase == PHASE_DRAIN))) begin
          state_next[tag].outbuf_pending = 1'b1;
          state_next[tag].out_buf = check_res.out_buf;
          state_next[tag].outbuf_write = (check_res.pass || state.is_soft)
                                         && (state.phase == PHASE_CHECK) && !stopping;
          if (state.phase == PHASE_CHECK) begin
            state_next[tag].final_weight = check_res.weight;
            state_next[tag].corrected = check_res.corrected;
            state_next[tag].passed = check_res.pass;
            state_next[tag].check_failed = !check_res.pass
                                           && (!state.is_soft || state.soft_converged);
          end
        end

        // output buffer command and payload write
        if (hit.outbuf_issue) begin
          state_next[tag].outbuf_pending = 1'b0;
          state_next[tag].write_pending  = outbuf_write;
        end
        if (hit.wr_done) begin
          state_next[tag].write_pending = 1'b0;
          state_next[tag].written = !wr_error;
          state_next[tag].write_error = wr_error;
        end

        // step machine
        unique case (state.phase)
          // a soft group that has begun is issued to its end, because the
          // combiner merges whole groups, unless the stream timed out
          PHASE_SENSE: begin
            if (stopping && ((picked == '0) || fault_stop)) begin
              state_next[tag].phase = PHASE_DRAIN;
            end else if (picked == state.group_size) begin
              state_next[tag].phase = PHASE_DECODE;
            end
          end
          PHASE_DECODE: begin
            if (stopping || (hit.decode && decode_res.discarded)) begin
              state_next[tag].phase = PHASE_DRAIN;
            end else if (hit.decode) begin
              state_next[tag].phase = (decode_res.converged || state.is_soft) ? PHASE_CHECK
                                                                           : PHASE_DECIDE;
            end
          end
          PHASE_CHECK: begin
            if (stopping || (hit.check && (check_res.pass || state.is_soft))) begin
              state_next[tag].phase = PHASE_DRAIN;
            end else if (hit.check) begin
              state_next[tag].phase = PHASE_DECIDE;
            end
          end
          PHASE_DECIDE: begin
            state_next[tag].picked = '0;
            if (stopping) begin
              state_next[tag].phase = PHASE_DRAIN;
            end else if (retry_ok) begin
              state_next[tag].phase = PHASE_SENSE;
              state_next[tag].step  = state.step + 1'b1;
            end else if (soft_ok) begin
              state_next[tag].phase = PHASE_SENSE;
              state_next[tag].step = STEP_SOFT;
              state_next[tag].is_soft = 1'b1;
              state_next[tag].group_size = soft_size;
              state_next[tag].center = state.best_offset;
            end else begin
              state_next[tag].phase = PHASE_DRAIN;
            end
          end
          PHASE_DRAIN: begin
            if (hit.cpl_issue) begin
              state_next[tag].phase = PHASE_CPL;
            end
          end
          PHASE_CPL: begin
            if (hit.cpl_accept) begin
              state_next[tag].phase = PHASE_FREE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        state_q[tag] <= '0;
      end
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (update[tag]) begin
          state_q[tag] <= state_next[tag];
        end
      end
    end
  end

endmodule
