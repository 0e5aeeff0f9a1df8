module grl_stats_stream
  import grl_pkg::*;
#(
    parameter  bit          WIDEST         = 1'b0,
    localparam int unsigned GROUPS_MAX     = 32,
    localparam int unsigned RECORD_REGIONS = WIDEST ? REGIONS : REGIONS_NARROW
) (
    input logic clk,
    input logic rst_n,

    // sense requests taken by the stream's combiner, and their ends
    input logic        sense_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the request's address, tag, size and code are not needed, nor a sense's ones count
    input sense_req_t  sense,
    input logic        done_valid,
    input sense_done_t done,
    // verilator lint_on UNUSEDSIGNAL

    // a soft read group that ended without a sense in error
    output logic                                          record_valid,
    output logic [   PAGE_TYPE_W-1:0]                     record_page_type,
    output logic [RECORD_REGIONS-1:0][REGION_COUNT_W-1:0] record_regions,
    output logic [   SENSE_POS_W-1:0]                     record_senses,
    output logic [     VOFFSET_W-1:0]                     record_offset,

    output logic groups_full
);

  typedef struct packed {
    logic is_soft;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [SENSE_POS_W-1:0] senses;
    logic [VOFFSET_W-1:0] center;
    logic [VOFFSET_W-1:0] step;
  } group_t;

  // weakest regions of a center one and a center zero, {h, a} = {1, 0} and {0, 0}, in record order
  localparam int unsigned RECORD_WEAK_ONE = REGIONS_NARROW / 2;
  localparam int unsigned RECORD_WEAK_ZERO = 0;

  // group being requested
  logic [VOFFSET_W-1:0] center_q;
  logic [VOFFSET_W-1:0] step_q;
  logic [VOFFSET_W-1:0] step_now;
  logic group_end;
  group_t group_push;

  // groups waiting for their ends
  logic group_push_ready;
  logic group_pop_valid;
  group_t group_head;
  logic group_pop;

  logic error_seen_q;
  logic record_take;
  logic head_widest;
  logic [RECORD_REGIONS-1:0][REGION_COUNT_W-1:0] ordered_regions;

  // request side
  assign step_now = (sense.req.position == SENSE_POS_W'(1)) ? sense.req.voffset - center_q : step_q;
  assign group_end = sense_valid && (sense.req.position == sense.req.group_size - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_q <= '0;
      step_q   <= '0;
    end else if (sense_valid) begin
      if (sense.req.position == '0) begin
        center_q <= sense.req.voffset;
      end
      if (sense.req.position == SENSE_POS_W'(1)) begin
        step_q <= step_now;
      end
    end
  end

  assign group_push = '{
          is_soft: sense.is_soft,
          page_type: sense.req.page_type,
          senses: WIDEST ? sense.req.group_size : '0,
          center: (sense.req.position == '0) ? sense.req.voffset : center_q,
          step: step_now
      };

  grl_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(GROUPS_MAX)
  ) u_groups (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(group_end),
      .push_ready(group_push_ready),
      .push_data (group_push),
      .pop_valid (group_pop_valid),
      .pop_ready (group_pop),
      .pop_data  (group_head),
      // verilator lint_off PINCONNECTEMPTY
      // only groups_full is needed, the occupancy is not
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign groups_full = !group_push_ready;

  // end side
  assign group_pop   = done_valid && done.group_last && group_pop_valid;
  assign record_take = group_pop && group_head.is_soft && !error_seen_q && !done.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
    end else if (done_valid) begin
      error_seen_q <= done.group_last ? 1'b0 : (error_seen_q || done.error);
    end
  end

  // record of a clean soft group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= record_take;
    end
  end

  function automatic logic [REGION_W-1:0] widest_index(input logic [REGION_W-1:0] place);
    return {place[2], place[3], place[1:0]};
  endfunction

  // record order r holds a = 0 to 3 at 4h + a and a = 4 to 7 at 8 + 4h + a - 4, which puts a
  // 15-sense index e = 8h + a at r = {e[2], e[3], e[1:0]}. A 3- or 7-sense index keeps its place.
  assign head_widest = WIDEST && (group_head.senses == SENSE_POS_W'(SENSES_WIDEST));

  always_comb begin
    for (int unsigned r = 0; r < RECORD_REGIONS; r++) begin
      if (head_widest) begin
        ordered_regions[r] = done.regions[widest_index(REGION_W'(r))];
      end else if (r < REGIONS_NARROW) begin
        ordered_regions[r] = done.regions[r];
      end else begin
        ordered_regions[r] = '0;
      end
    end
  end

  // weak bits above and below the center decide the direction
  always_ff @(posedge clk) begin
    if (record_take) begin
      record_page_type <= group_head.page_type;
      record_regions   <= ordered_regions;
      record_senses    <= group_head.senses;
      if (ordered_regions[RECORD_WEAK_ONE] > ordered_regions[RECORD_WEAK_ZERO]) begin
        record_offset <= group_head.center + group_head.step;
      end else if (ordered_regions[RECORD_WEAK_ONE] < ordered_regions[RECORD_WEAK_ZERO]) begin
        record_offset <= group_head.center - group_head.step;
      end else begin
        record_offset <= group_head.center;
      end
    end
  end

endmodule
