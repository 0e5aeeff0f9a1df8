module grl_sdec_issue_sva
  import grl_pkg::*;
  import grl_sdec_pkg::*;
#(
    parameter  int unsigned PREFETCH = 4,
    localparam int unsigned COUNT_W  = $clog2(PREFETCH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic                     push,
    input sdec_edge_t               push_edge,
    input logic                     pop,
    input sdec_edge_t               pop_edge,
    input logic       [COUNT_W-1:0] count
);

  // prefetch queue limits
  prefetch_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(PREFETCH));

  prefetch_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != COUNT_W'(PREFETCH));

  prefetch_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  prefetch_count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == ($past(
      restart
  ) ? '0 : $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  ))));

  // model queue, oldest edge first, emptied by a start or a squash
  logic       [COUNT_W-1:0] held_q;
  sdec_edge_t               model_q[PREFETCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (restart) begin
      held_q <= '0;
    end else if (push != pop) begin
      held_q <= push ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PREFETCH; slot++) begin
      if (push && 32'(held_q) - 32'(pop) == slot) begin
        model_q[slot] <= push_edge;
      end else if (pop && slot + 1 < PREFETCH) begin
        model_q[slot] <= model_q[slot+1];
      end
    end
  end

  // every fetched edge is issued once and in fetch order
  prefetch_edges_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held_q != '0 && pop_edge == model_q[0]);

  cover_prefetch_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(PREFETCH));

endmodule
