module grl_stats_stream
  import grl_pkg::*;
#(
    localparam int unsigned GROUPS_MAX = 32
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
    output logic                                       record_valid,
    output logic [PAGE_TYPE_W-1:0]                     record_page_type,
    output logic [    REGIONS-1:0][REGION_COUNT_W-1:0] record_regions,
    output logic [  VOFFSET_W-1:0]                     record_offset,

    output logic groups_full
);

  typedef struct packed {
    logic is_soft;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [VOFFSET_W-1:0] center;
    logic [VOFFSET_W-1:0] step;
  } group_t;

  // weakest regions of a center one and a center zero
  localparam int unsigned REGION_WEAK_ONE = REGIONS / 2;
  localparam int unsigned REGION_WEAK_ZERO = 0;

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

  // weak bits above and below the center decide the direction
  always_ff @(posedge clk) begin
    if (record_take) begin
      record_page_type <= group_head.page_type;
      record_regions   <= done.regions;
      if (done.regions[REGION_WEAK_ONE] > done.regions[REGION_WEAK_ZERO]) begin
        record_offset <= group_head.center + group_head.step;
      end else if (done.regions[REGION_WEAK_ONE] < done.regions[REGION_WEAK_ZERO]) begin
        record_offset <= group_head.center - group_head.step;
      end else begin
        record_offset <= group_head.center;
      end
    end
  end

endmodule
