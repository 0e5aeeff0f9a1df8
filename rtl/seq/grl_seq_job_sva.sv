module grl_seq_job_sva
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    parameter  int unsigned STREAMS = 1,
    localparam int unsigned COUNT_W = OUTSTANDING_W + 1,
    localparam int unsigned WAIT_W  = 32,
    localparam int unsigned TIME_W  = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_take,
    input logic        [   TAG_W-1:0] job_tag,
    input logic        [BUDGET_W-1:0] job_budget,
    input logic        [ STREAMS-1:0] sense_valid,
    input logic        [ STREAMS-1:0] sense_take,
    input sense_req_t  [ STREAMS-1:0] sense,
    input logic        [ STREAMS-1:0] done_valid,
    input sense_done_t [ STREAMS-1:0] done,
    input logic                       decode_valid,
    input decode_res_t                decode,
    input logic                       check_valid,
    input logic        [   TAG_W-1:0] check_tag,
    input logic                       outbuf_valid,
    input logic                       outbuf_take,
    input outbuf_cmd_t                outbuf,
    input logic                       wr_done_valid,
    input logic        [   TAG_W-1:0] wr_done_tag,
    input logic        [    TAGS-1:0] tag_busy,
    input seq_entry_t  [    TAGS-1:0] entry,
    input logic                       cpl_valid,
    input logic                       cpl_take,
    input logic        [   TAG_W-1:0] cpl_tag
);

  // groups of the widest soft read that a stream can merge
  localparam int unsigned GROUP_MAX = (STREAMS > 1) ? SENSES_WIDEST : SENSES_NARROW;

  // each job as its neighbours see it, from its acceptance
  logic [TAGS-1:0] in_flight_q;
  logic [TAGS-1:0][BUDGET_W:0] senses_q;
  logic [TAGS-1:0][BUDGET_W-1:0] budget_q;
  logic [TAGS-1:0][COUNT_W-1:0] outstanding_q;
  logic [TAGS-1:0] decode_owed_q;
  logic [TAGS-1:0] read_failed_q;
  logic [TAGS-1:0] check_due_q;
  logic [TAGS-1:0] buffer_held_q;
  logic [TAGS-1:0] write_held_q;
  logic [TAGS-1:0][TIME_W-1:0] age_q;
  logic [TAGS-1:0][TIME_W-1:0] gap_q;

  // per-tag events and waits
  logic [TAGS-1:0][COUNT_W-1:0] issued;
  logic [TAGS-1:0][COUNT_W-1:0] returned;
  logic [TAGS-1:0] group_failed;
  logic [TAGS-1:0] group_done;
  logic [TAGS-1:0] held;
  logic [TAGS-1:0] decode_hit;
  logic [TAGS-1:0] decode_awaited;
  logic [TAGS-1:0] check_open;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      issued[tag] = '0;
      returned[tag] = '0;
      group_failed[tag] = 1'b0;
      group_done[tag] = 1'b0;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        issued[tag] = issued[tag]
            + COUNT_W'(sense_take[stream] && sense[stream].req.tag == TAG_W'(tag));
        returned[tag] = returned[tag]
            + COUNT_W'(done_valid[stream] && done[stream].tag == TAG_W'(tag));
        group_failed[tag] = group_failed[tag] || (done_valid[stream]
            && done[stream].tag == TAG_W'(tag) && done[stream].error);
        group_done[tag] = group_done[tag] || (done_valid[stream]
            && done[stream].tag == TAG_W'(tag) && done[stream].group_last);
      end
      held[tag] = decode_owed_q[tag] || check_due_q[tag] || buffer_held_q[tag] || write_held_q[tag];
      decode_hit[tag] = decode_valid && decode.tag == TAG_W'(tag);
      decode_awaited[tag] = decode_owed_q[tag] && outstanding_q[tag] == '0
          && entry[tag].outstanding == '0
          && (entry[tag].phase == PHASE_DECODE || entry[tag].phase == PHASE_DRAIN);
      check_open[tag] = decode_hit[tag] && entry[tag].phase == PHASE_DECODE && !decode.discarded
          && (decode.converged || entry[tag].is_soft);
    end
  end

  // the records below reset like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      senses_q <= '0;
      budget_q <= '0;
      outstanding_q <= '0;
      decode_owed_q <= '0;
      read_failed_q <= '0;
      check_due_q <= '0;
      buffer_held_q <= '0;
      write_held_q <= '0;
      age_q <= '0;
      gap_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (job_take && job_tag == TAG_W'(tag)) begin
          in_flight_q[tag] <= 1'b1;
          senses_q[tag] <= '0;
          budget_q[tag] <= job_budget;
          age_q[tag] <= '0;
          gap_q[tag] <= '0;
        end else begin
          senses_q[tag] <= senses_q[tag] + (BUDGET_W + 1)'(issued[tag]);
          if (in_flight_q[tag]) begin
            age_q[tag] <= age_q[tag] + 1'b1;
          end
          if (issued[tag] != '0) begin
            gap_q[tag] <= '0;
          end else if (in_flight_q[tag]) begin
            gap_q[tag] <= gap_q[tag] + 1'b1;
          end
          if (cpl_take && cpl_tag == TAG_W'(tag)) begin
            in_flight_q[tag] <= 1'b0;
          end
        end
        outstanding_q[tag] <= outstanding_q[tag] + issued[tag] - returned[tag];
        // a decode report is owed from the done event of a group's last sense, and may come in
        // its cycle; a read cut short or with a failed sense may end without one
        if (group_failed[tag] || decode_hit[tag]) begin
          decode_owed_q[tag] <= 1'b0;
        end else if (group_done[tag] && !read_failed_q[tag]) begin
          decode_owed_q[tag] <= 1'b1;
        end
        if (group_failed[tag]) begin
          read_failed_q[tag] <= 1'b1;
        end else if (decode_hit[tag] || (job_take && job_tag == TAG_W'(tag))) begin
          read_failed_q[tag] <= 1'b0;
        end
        if (check_open[tag]) begin
          check_due_q[tag] <= 1'b1;
        end else if (check_valid && check_tag == TAG_W'(tag)) begin
          check_due_q[tag] <= 1'b0;
        end
        if (check_valid && check_tag == TAG_W'(tag)) begin
          buffer_held_q[tag] <= 1'b1;
        end else if (outbuf_take && outbuf.tag == TAG_W'(tag)) begin
          buffer_held_q[tag] <= 1'b0;
        end
        if (outbuf_take && outbuf.tag == TAG_W'(tag) && outbuf.write) begin
          write_held_q[tag] <= 1'b1;
        end else if (wr_done_valid && wr_done_tag == TAG_W'(tag)) begin
          write_held_q[tag] <= 1'b0;
        end
      end
    end
  end

  // longest waits seen since reset
  // the completion bound is the formal proof's, with these waits in place of its fixed ones
  localparam int unsigned WAIT_NAND = 0;
  localparam int unsigned WAIT_DECODE = 1;
  localparam int unsigned WAIT_CHECK = 2;
  localparam int unsigned WAIT_WRITE = 3;
  localparam int unsigned WAIT_BUSY = 4;
  localparam int unsigned WAITS = 5;

  logic [STREAMS-1:0][WAIT_W-1:0] sense_run_q;
  logic [WAIT_W-1:0] outbuf_run_q;
  logic [WAIT_W-1:0] cpl_run_q;
  logic [WAIT_W-1:0] sense_max_q;
  logic [WAIT_W-1:0] outbuf_max_q;
  logic [WAIT_W-1:0] cpl_max_q;
  logic [WAITS-1:0][TAGS-1:0] waiting;
  logic [WAITS-1:0][TAGS-1:0][WAIT_W-1:0] wait_run_q;
  logic [WAITS-1:0][WAIT_W-1:0] wait_max_q;

  function automatic logic [WAIT_W-1:0] longer(input logic [WAIT_W-1:0] run,
                                               input logic [WAIT_W-1:0] longest);
    return (run > longest) ? run : longest;
  endfunction

  // per-tag answers awaited
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      waiting[WAIT_NAND][tag] = outstanding_q[tag] != '0 && returned[tag] == '0;
      waiting[WAIT_DECODE][tag] = decode_awaited[tag] && !decode_hit[tag];
      waiting[WAIT_CHECK][tag] = check_due_q[tag] && !(check_valid && check_tag == TAG_W'(tag));
      waiting[WAIT_WRITE][tag] = write_held_q[tag]
          && !(wr_done_valid && wr_done_tag == TAG_W'(tag));
      waiting[WAIT_BUSY][tag] = tag_busy[tag] && !held[tag];
    end
  end

  for (genvar kind = 0; kind < WAITS; kind++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_run_q[kind] <= '0;
        wait_max_q[kind] <= '0;
      end else begin
        logic [WAIT_W-1:0] longest;
        longest = wait_max_q[kind];
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          if (waiting[kind][tag]) begin
            wait_run_q[kind][tag] <= wait_run_q[kind][tag] + 1'b1;
            longest = longer(wait_run_q[kind][tag] + 1'b1, longest);
          end else begin
            wait_run_q[kind][tag] <= '0;
          end
        end
        wait_max_q[kind] <= longest;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_run_q <= '0;
      outbuf_run_q <= '0;
      cpl_run_q <= '0;
      sense_max_q <= '0;
      outbuf_max_q <= '0;
      cpl_max_q <= '0;
    end else begin
      logic [WAIT_W-1:0] sense_max;
      sense_max = sense_max_q;
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        if (sense_valid[stream] && !sense_take[stream]) begin
          sense_run_q[stream] <= sense_run_q[stream] + 1'b1;
          sense_max = longer(sense_run_q[stream] + 1'b1, sense_max);
        end else begin
          sense_run_q[stream] <= '0;
        end
      end
      if (outbuf_valid && !outbuf_take) begin
        outbuf_run_q <= outbuf_run_q + 1'b1;
        outbuf_max_q <= longer(outbuf_run_q + 1'b1, outbuf_max_q);
      end else begin
        outbuf_run_q <= '0;
      end
      if (cpl_valid && !cpl_take) begin
        cpl_run_q <= cpl_run_q + 1'b1;
        cpl_max_q <= longer(cpl_run_q + 1'b1, cpl_max_q);
      end else begin
        cpl_run_q <= '0;
      end
      sense_max_q <= sense_max;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // bound of the formal proof, with the waits seen
  logic [TIME_W-1:0] sense_slot;
  logic [TIME_W-1:0] sense_time;
  logic [TIME_W-1:0] finish_time;

  assign sense_slot = TIME_W'(sense_max_q) + 1;
  assign sense_time = TIME_W'((TAGS - 1) * GROUP_MAX) * sense_slot + 2 * sense_slot
      + TIME_W'(wait_max_q[WAIT_NAND]) + TIME_W'(wait_max_q[WAIT_DECODE])
      + TIME_W'(wait_max_q[WAIT_CHECK]) + TIME_W'(TAGS - 1) * (TIME_W'(outbuf_max_q) + 1) + 8;
  assign finish_time = TIME_W'(GROUP_MAX) * (sense_slot + TIME_W'(wait_max_q[WAIT_NAND]))
      + TIME_W'(wait_max_q[WAIT_DECODE]) + TIME_W'(wait_max_q[WAIT_CHECK])
      + TIME_W'(TAGS) * (TIME_W'(outbuf_max_q) + 1) + TIME_W'(wait_max_q[WAIT_WRITE])
      + TIME_W'(TAGS) * (TIME_W'(cpl_max_q) + 1) + TIME_W'(cpl_max_q)
      + TIME_W'(wait_max_q[WAIT_BUSY]) + 14;

  completion_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> in_flight_q[cpl_tag]);

  completion_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> outstanding_q[cpl_tag] == '0 && !held[cpl_tag]);

  // the job's entry holds one buffer command, so a tag's next check must wait for the command
  // that frees or writes out its buffer
  check_of_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> !buffer_held_q[check_tag]);

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    senses_within_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_q[tag] |-> senses_q[tag] <= (BUDGET_W + 1)'(budget_q[tag]));

    sense_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      issued[tag] != '0 |-> gap_q[tag] < sense_time);

    finish_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_q[tag] |-> gap_q[tag] < sense_time + finish_time);

    completion_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_q[tag] |-> age_q[tag] < (TIME_W'(budget_q[tag]) + 1) * sense_time + finish_time);
  end

endmodule
