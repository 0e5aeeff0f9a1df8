// verilator lint_off SYNCASYNCNET
// disable iff reads rst_n outside a flop, the design itself only resets asynchronously
// verilator lint_off UNUSEDSIGNAL
// the checker takes whole structs and looks at a few fields
module grl_comb_sva
  import grl_pkg::*;
#(
    parameter  bit          WIDEST        = 1'b0,
    parameter  int unsigned QUEUE_DEPTH   = 16,
    parameter  int unsigned DONE_LATENCY  = 6,
    parameter  int unsigned TABLE_ENTRIES = REGIONS_NARROW,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        seq_comb_sense_valid,
    input sense_req_t  seq_comb_sense,
    input logic        comb_seq_sense_ready,
    input logic        comb_seq_done_valid,
    input sense_done_t comb_seq_done,
    input logic        nand_req_valid,
    input logic        nand_req_ready,
    input nand_req_t   nand_req,
    input logic        nand_data_valid,
    input logic        nand_data_ready,
    input nand_data_t  nand_data,
    input logic        comb_disp_col_valid,
    input comb_col_t   comb_disp_col,
    input logic        disp_comb_col_ready,

    input logic [QUEUE_COUNT_W-1:0]            queue_count,
    input logic [        TAG_W-1:0]            head_tag,
    input logic [  PAGE_BEAT_W-1:0]            head_beats,
    input logic [  SENSE_POS_W-1:0]            head_position,
    input logic [  SENSE_POS_W-1:0]            head_group_size,
    input logic [  PAGE_TYPE_W-1:0]            head_page_type,
    input logic [   WL_GROUP_W-1:0]            head_wl_group,
    input logic [  PAGE_BEAT_W-1:0]            beat_count,
    input logic                                head_is_soft,
    input logic [TABLE_ENTRIES-1:0][LLR_W-1:0] table_latched,
    input logic                                col_push_valid,
    input logic                                col_push_ready,

    input llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    input llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest,

    // time-out
    input logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    input logic                      hif_comb_fault_clear,
    input logic                      comb_seq_fault,
    input logic                      comb_seq_cutting,
    input logic [NAND_TIMEOUT_W-1:0] stall_count,
    input logic                      limit_reached,
    input logic                      req_offered,
    input logic                      cut_fill_take,
    input logic                      cut_drop
);

  localparam logic [LLR_W-1:0] LLR_REFUSED = 5'b10000;
  localparam int unsigned HALF_NARROW = REGIONS_NARROW / 2;
  localparam int unsigned HALF_LATCHED = TABLE_ENTRIES / 2;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic group_last;
    logic widest;
    logic error;
    logic [31:0] positions;
  } ended_t;

  logic sense_take;
  logic beat_take;
  logic beat_final;
  logic head_center;
  logic head_final;
  logic head_widest;
  logic beat_fault;
  logic sense_fault_q;
  logic group_fault_q;
  logic expected_error;
  logic in_group_q;
  logic table_latch;
  logic prev_valid_q;
  logic prev_soft_q;
  logic [TAG_W-1:0] prev_tag_q;
  logic [SENSE_POS_W-1:0] prev_position_q;
  logic [SENSE_POS_W-1:0] prev_group_size_q;
  logic [31:0] region_sum;
  logic llr_refused_seen;
  logic cut_end;
  ended_t ended_now;
  ended_t [DONE_LATENCY-1:0] ended;
  logic group_widest;
  logic sense_set;
  llr_table_t source_narrow;
  llr_table_t other_narrow;
  llr_table_widest_t source_widest;
  logic [TABLE_ENTRIES-1:0][LLR_W-1:0] table_expected;

  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;
  // beats taken in fault are discarded and belong to no page
  assign beat_take = nand_data_valid && nand_data_ready && !comb_seq_fault;
  assign beat_final = beat_take && (beat_count == head_beats - PAGE_BEAT_W'(1));
  assign head_center = head_is_soft && (head_position == '0);
  assign head_final = !head_is_soft || (head_position == head_group_size - SENSE_POS_W'(1));
  assign head_widest = head_is_soft && (head_group_size == SENSE_POS_W'(SENSES_WIDEST));
  assign table_latch = beat_take && head_center && (beat_count == '0);
  assign cut_end = cut_drop || (cut_fill_take && (beat_count == head_beats - PAGE_BEAT_W'(1)));

  // fault view of the data port, from the port alone
  assign beat_fault = nand_data.error || (nand_data.tag != head_tag)
      || (nand_data.last != (beat_count == head_beats - PAGE_BEAT_W'(1)));
  assign expected_error = beat_fault || sense_fault_q
      || (head_is_soft && (head_position != '0) && group_fault_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_fault_q <= 1'b0;
      group_fault_q <= 1'b0;
      in_group_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_soft_q <= 1'b0;
      prev_tag_q <= '0;
      prev_position_q <= '0;
      prev_group_size_q <= '0;
    end else begin
      if (comb_seq_fault) begin
        sense_fault_q <= 1'b0;
      end else if (beat_take) begin
        sense_fault_q <= !beat_final && (sense_fault_q || beat_fault);
      end
      if (comb_seq_fault) begin
        group_fault_q <= 1'b0;
      end else if (beat_final) begin
        group_fault_q <= !head_final && expected_error;
      end
      if (table_latch) begin
        in_group_q <= 1'b1;
      end else if ((beat_final && head_final) || comb_seq_fault) begin
        in_group_q <= 1'b0;
      end
      if (sense_take) begin
        prev_valid_q <= 1'b1;
        prev_soft_q <= seq_comb_sense.is_soft;
        prev_tag_q <= seq_comb_sense.req.tag;
        prev_position_q <= seq_comb_sense.req.position;
        prev_group_size_q <= seq_comb_sense.req.group_size;
      end
    end
  end

  // sense ends seen at the data port, and the ends of a cut, delayed to the done event
  assign ended_now = '{
          valid: beat_final || cut_end,
          tag: head_tag,
          group_last: head_final || (cut_drop && queue_count == QUEUE_COUNT_W'(1)),
          widest: head_widest,
          error: expected_error || comb_seq_fault,
          positions: (head_is_soft && head_final && !cut_drop) ? 32'(head_beats) * NAND_BEAT_W : '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= '0;
    end else begin
      ended <= {ended[DONE_LATENCY-2:0], ended_now};
    end
  end

  always_comb begin
    region_sum = '0;
    for (int unsigned region = 0; region < REGIONS; region++) begin
      region_sum = region_sum + 32'(comb_seq_done.regions[region]);
    end
    llr_refused_seen = 1'b0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (comb_disp_col.llr[lane] == LLR_REFUSED) begin
        llr_refused_seen = 1'b1;
      end
    end
  end

  // source of the latched table
  // an 8-entry table holds 4h + a and is latched at 8h + a in the enterprise build, which leaves
  // a = 4 to 7 zero
  assign group_widest = WIDEST && (head_group_size == SENSE_POS_W'(SENSES_WIDEST));
  assign sense_set = (head_group_size == SENSE_POS_W'(SENSES_WIDE));
  assign source_narrow = hif_comb_llr[head_page_type][sense_set][head_wl_group];
  assign other_narrow = hif_comb_llr[head_page_type][!sense_set][head_wl_group];
  assign source_widest = hif_comb_llr_widest[head_page_type][head_wl_group];

  always_comb begin
    table_expected = '0;
    if (group_widest) begin
      for (int unsigned entry = 0; entry < TABLE_ENTRIES; entry++) begin
        table_expected[entry] = source_widest[entry];
      end
    end else begin
      for (int unsigned center = 0; center < 2; center++) begin
        for (int unsigned agree = 0; agree < HALF_NARROW; agree++) begin
          table_expected[center*HALF_LATCHED+agree] = source_narrow[center*HALF_NARROW+agree];
        end
      end
    end
  end

  // handshakes
  grl_hs_sva #(
      .WIDTH($bits(nand_data_t))
  ) u_nand_data_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (nand_data_valid),
      .ready  (nand_data_ready),
      .payload(nand_data)
  );

  grl_hs_sva #(
      .WIDTH($bits(comb_col_t))
  ) u_col_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (comb_disp_col_valid),
      .ready  (disp_comb_col_ready),
      .payload(comb_disp_col)
  );

  // sense requests
  hard_sense_alone_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && !seq_comb_sense.is_soft
    |-> seq_comb_sense.req.group_size == SENSE_POS_W'(1)
        && seq_comb_sense.req.position == '0);

  soft_group_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && seq_comb_sense.is_soft
    |-> (seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_NARROW)
         || seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_WIDE)
         || (WIDEST && seq_comb_sense.req.group_size == SENSE_POS_W'(SENSES_WIDEST)))
        && seq_comb_sense.req.position < seq_comb_sense.req.group_size);

  // a group may be cut short by an abort, but never interleaved or reordered
  soft_group_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sense_take && seq_comb_sense.is_soft && seq_comb_sense.req.position != '0
    |-> prev_valid_q && prev_soft_q && prev_tag_q == seq_comb_sense.req.tag
        && prev_group_size_q == seq_comb_sense.req.group_size
        && prev_position_q == seq_comb_sense.req.position - SENSE_POS_W'(1));

  // the region buffer is written one cycle after its read, so a pass needs two beats
  soft_sense_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && seq_comb_sense.is_soft
    |-> seq_comb_sense.req.beats >= PAGE_BEAT_W'(2));

  sense_beats_match_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid
    |-> 32'(seq_comb_sense.req.beats)
        == 32'(seq_comb_sense.geom.n_cols) * (seq_comb_sense.geom.z512 ? 2 : 1)
           - 32'(seq_comb_sense.geom.shorten));

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    sense_take |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  // page data
  data_only_when_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    nand_data_valid && !comb_seq_fault |-> queue_count != '0);

  // every sense ends a fixed time after its final beat, with every fault of it or of its group
  done_after_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid == ended[DONE_LATENCY-1].valid);

  done_reports_faults :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid
    |-> comb_seq_done.error == ended[DONE_LATENCY-1].error
        && comb_seq_done.tag == ended[DONE_LATENCY-1].tag
        && comb_seq_done.group_last == ended[DONE_LATENCY-1].group_last);

  regions_cover_final_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid |-> region_sum == ended[DONE_LATENCY-1].positions);

  // a 3- or 7-sense group has indices 0 to 7 only
  regions_narrow_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid && !ended[DONE_LATENCY-1].widest
    |-> comb_seq_done.regions[REGIONS-1:REGIONS_NARROW] == '0);

  done_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(comb_seq_done_valid));

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) comb_seq_done_valid |-> !$isunknown(
      comb_seq_done
  ));

  // table and columns
  table_stable_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) in_group_q && !table_latch |=> $stable(
      table_latched
  ));

  // a register write in the latch cycle belongs to the next group, so the source is taken in
  // the latch cycle and compared one cycle later
  table_latched_from_source :
  assert property (@(posedge clk) disable iff (!rst_n) table_latch |=> table_latched == $past(
      table_expected
  ));

  column_room :
  assert property (@(posedge clk) disable iff (!rst_n) col_push_valid |-> col_push_ready);

  column_llr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) comb_disp_col_valid |-> !llr_refused_seen);

  // cover points
  cover_comb_nand_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    nand_data_valid && nand_data_ready && nand_data.error);

  cover_comb_sense_error :
  cover property (@(posedge clk) disable iff (!rst_n) comb_seq_done_valid && comb_seq_done.error);

  cover_comb_column_stall :
  cover property (@(posedge clk) disable iff (!rst_n) comb_disp_col_valid && !disp_comb_col_ready);

  cover_comb_group_widest :
  cover property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid && comb_seq_done.group_last && !comb_seq_done.error
    && ended[DONE_LATENCY-1].widest);

  cover_comb_widest_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    comb_seq_done_valid && comb_seq_done.error && ended[DONE_LATENCY-1].widest);

  cover_comb_table_sets_differ :
  cover property (@(posedge clk) disable iff (!rst_n)
    table_latch && !group_widest && source_narrow != other_narrow);

  // request handshakes with their withdrawals
  // the request port may drop an offered request only in the cycle its stream enters fault, and
  // the sequencer may drop an offered sense only while the stream is in fault or, for a group's
  // first sense, when its job is aborted
  nand_req_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    nand_req_valid && !nand_req_ready |=> nand_req_valid || $rose(
      comb_seq_fault
  ));

  nand_req_stable_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    nand_req_valid && !nand_req_ready |=> $stable(
      nand_req
  ) || $rose(
      comb_seq_fault
  ));

  nand_req_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(nand_req_valid));

  nand_req_known_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) nand_req_valid |-> !$isunknown(nand_req));

  // the abort is not seen here, so any first sense may go
  sense_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && !comb_seq_sense_ready && !comb_seq_fault
    && (seq_comb_sense.req.position != '0) |=> seq_comb_sense_valid);

  sense_stable_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_comb_sense_valid && !comb_seq_sense_ready && !comb_seq_fault |=> $stable(
      seq_comb_sense
  ));

  sense_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seq_comb_sense_valid));

  sense_known_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) seq_comb_sense_valid |-> !$isunknown(
      seq_comb_sense
  ));

  // time-out, counted again from the ports
  logic stall_shadow_counted;
  logic [NAND_TIMEOUT_W:0] stall_shadow_q;
  logic shadow_at_limit;

  assign stall_shadow_counted = !comb_seq_fault && nand_data_ready
      && !(nand_req_valid && nand_req_ready) && !nand_data_valid
      && ((nand_req_valid && !nand_req_ready) || (queue_count > QUEUE_COUNT_W'(req_offered)));
  assign shadow_at_limit = !comb_seq_fault
      && (stall_shadow_q >= (NAND_TIMEOUT_W + 1)'(hif_comb_timeout));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_shadow_q <= '0;
    end else if (!stall_shadow_counted) begin
      stall_shadow_q <= '0;
    end else if (stall_shadow_q != '1) begin
      stall_shadow_q <= stall_shadow_q + 1'b1;
    end
  end

  timeout_limit_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) hif_comb_timeout != '0);

  fault_not_before_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      comb_seq_fault
  ) |-> $past(
      shadow_at_limit, 2
  ));

  fault_soon_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      shadow_at_limit, 2
  ) |-> comb_seq_fault);

  counter_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !comb_seq_fault && !limit_reached && $stable(
      hif_comb_timeout
  ) |-> stall_count <= hif_comb_timeout);

  counter_idle_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_fault |=> stall_count == '0 || !comb_seq_fault);

  no_request_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n) comb_seq_fault |-> !nand_req_valid);

  no_sense_taken_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_fault || limit_reached |-> !comb_seq_sense_ready);

  data_ready_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n) comb_seq_fault |-> nand_data_ready);

  clear_only_when_cut_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    hif_comb_fault_clear && comb_seq_fault |-> !comb_seq_cutting);

  fault_left_only_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_fault && !hif_comb_fault_clear |=> comb_seq_fault);

  cut_leaves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    comb_seq_fault && !comb_seq_cutting |-> queue_count == '0 && beat_count == '0);

  cover_comb_fault_offered :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      comb_seq_fault
  ) && $past(
      nand_req_valid
  ));

  cover_comb_fault_fill :
  cover property (@(posedge clk) disable iff (!rst_n) cut_fill_take);

  cover_comb_fault_clear :
  cover property (@(posedge clk) disable iff (!rst_n) hif_comb_fault_clear && comb_seq_fault);

endmodule
// verilator lint_on SYNCASYNCNET
// verilator lint_on UNUSEDSIGNAL
