module grl_disp_load
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
  parameter int unsigned STREAMS = 1,
  localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1,
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_FIFO_DEPTH + 1),
  localparam int unsigned LOAD_COUNT_W = $clog2(LOAD_FIFO_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,
  input logic port_enable,

  input  logic      [STREAMS-1:0] comb_disp_col_valid,
  input  comb_col_t [STREAMS-1:0] comb_disp_col,
  output logic      [STREAMS-1:0] disp_comb_col_ready,

  output logic       disp_hdec_load_valid,
  output hdec_load_t disp_hdec_load,
  input  logic       hdec_disp_load_ready,

  input logic             seq_disp_abort_valid,
  input logic [TAG_W-1:0] seq_disp_abort_tag,

  input logic [HDEC_BANKS-1:0] bank_grantable,

  output logic                   load_grant_valid,
  output logic [HDEC_BANK_W-1:0] load_grant_bank,
  output logic [      TAG_W-1:0] load_grant_tag,
  output logic                   load_grant_abort,

  output logic                   load_sent_valid,
  output logic [HDEC_BANK_W-1:0] load_sent_bank,
  output logic                   load_sent_last,
  output logic                   load_sent_error,

  output logic [STREAMS-1:0]            stream_head_valid,
  output logic [STREAMS-1:0][TAG_W-1:0] stream_head_tag,
  output logic [STREAMS-1:0]            stream_tail_valid,
  output logic [STREAMS-1:0][TAG_W-1:0] stream_tail_tag
);

  stream_col_t [STREAMS-1:0] in_push_data;
  logic [STREAMS-1:0] in_push_valid;
  logic [STREAMS-1:0] in_push_ready;
  logic [STREAMS-1:0] in_push;
  logic [STREAMS-1:0] in_pop_valid;
  logic [STREAMS-1:0] in_pop_ready;
  stream_col_t [STREAMS-1:0] in_pop_data;
  logic [STREAMS-1:0][STREAM_COUNT_W-1:0] in_count;
  // the load fifo count is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [LOAD_COUNT_W-1:0] load_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [STREAMS-1:0] active_q;
  logic [STREAMS-1:0][HDEC_BANK_W-1:0] bank_q;
  logic [STREAMS-1:0][TAG_W-1:0] tail_tag_q;
  logic [STREAMS-1:0] ungranted_q;
  logic [STREAMS-1:0] abort_ungranted;
  logic [STREAMS-1:0] abort_pend_q;
  logic [STREAMS-1:0][TAG_W-1:0] abort_pend_tag_q;

  logic [STREAMS-1:0] grant_req;
  logic [STREAMS-1:0] grant_hit;
  logic grant_any;
  logic [STREAM_IDX_W-1:0] grant_pick;
  logic [STREAM_IDX_W-1:0] grant_ptr_q;
  logic bank_any;
  logic [HDEC_BANK_W-1:0] bank_pick;
  logic grant_fire;

  logic [STREAMS-1:0] fwd_elig;
  logic fwd_any;
  logic [STREAM_IDX_W-1:0] fwd_pick;
  logic [STREAM_IDX_W-1:0] fwd_ptr_q;
  logic fwd_fire;

  load_entry_t load_push_data;
  logic load_push_ready;
  logic load_pop_valid;
  load_entry_t load_pop_data;

  function automatic logic [STREAM_IDX_W-1:0] next_stream(input logic [STREAM_IDX_W-1:0] index);
    return (index == STREAM_IDX_W'(STREAMS - 1)) ? '0 : index + 1'b1;
  endfunction

  // stream intake
  for (genvar s = 0; s < STREAMS; s++) begin : g_in
    assign in_push_data[s] = '{
            tag: comb_disp_col[s].tag,
            code: comb_disp_col[s].code,
            first: comb_disp_col[s].first,
            last: comb_disp_col[s].last,
            error: comb_disp_col[s].error,
            col: comb_disp_col[s].col,
            hard: comb_disp_col[s].hard
        };
    assign in_push_valid[s] = comb_disp_col_valid[s] && port_enable;
    assign disp_comb_col_ready[s] = in_push_ready[s] && port_enable;
    assign in_push[s] = in_push_valid[s] && in_push_ready[s];

    grl_fifo #(
        .WIDTH($bits(stream_col_t)),
        .DEPTH(STREAM_FIFO_DEPTH)
    ) u_in_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(in_push_valid[s]),
        .push_ready(in_push_ready[s]),
        .push_data (in_push_data[s]),
        .pop_valid (in_pop_valid[s]),
        .pop_ready (in_pop_ready[s]),
        .pop_data  (in_pop_data[s]),
        .count     (in_count[s])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_tag_q[s] <= '0;
      end else if (in_push[s]) begin
        tail_tag_q[s] <= in_push_data[s].tag;
      end
    end

    // the newest group has columns here but no bank yet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ungranted_q[s] <= 1'b0;
      end else if (in_push[s] && in_push_data[s].first) begin
        ungranted_q[s] <= 1'b1;
      end else if (grant_hit[s]) begin
        ungranted_q[s] <= 1'b0;
      end
    end

    // An abort can meet a group that waits here for a bank. It is kept for
    // that group only and handed to its bank at the grant, so it cannot
    // reach a later job that reuses the tag.
    assign abort_ungranted[s] = seq_disp_abort_valid &&
        ((ungranted_q[s] && !grant_hit[s] && tail_tag_q[s] == seq_disp_abort_tag) ||
         (in_push[s] && in_push_data[s].first && in_push_data[s].tag == seq_disp_abort_tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_pend_q[s] <= 1'b0;
        abort_pend_tag_q[s] <= '0;
      end else if (abort_ungranted[s]) begin
        abort_pend_q[s] <= 1'b1;
        abort_pend_tag_q[s] <= seq_disp_abort_tag;
      end else if (grant_hit[s]) begin
        abort_pend_q[s] <= 1'b0;
      end
    end

    assign grant_req[s] = in_pop_valid[s] && in_pop_data[s].first && !active_q[s];
    assign grant_hit[s] = grant_fire && grant_pick == STREAM_IDX_W'(s);
    assign fwd_elig[s] = in_pop_valid[s] && active_q[s];
    assign in_pop_ready[s] = fwd_fire && fwd_pick == STREAM_IDX_W'(s);

    assign stream_head_valid[s] = in_pop_valid[s];
    assign stream_head_tag[s] = in_pop_data[s].tag;
    assign stream_tail_valid[s] = in_count[s] != '0;
    assign stream_tail_tag[s] = tail_tag_q[s];
  end

  // bank grant, one per cycle
  always_comb begin
    bank_any  = 1'b0;
    bank_pick = '0;
    for (int b = HDEC_BANKS - 1; b >= 0; b--) begin
      if (bank_grantable[b]) begin
        bank_any  = 1'b1;
        bank_pick = HDEC_BANK_W'(b);
      end
    end
  end

  always_comb begin
    logic [STREAM_IDX_W-1:0] index;
    grant_any = 1'b0;
    grant_pick = grant_ptr_q;
    index = grant_ptr_q;
    for (int k = 0; k < STREAMS; k++) begin
      if (!grant_any && grant_req[index]) begin
        grant_any  = 1'b1;
        grant_pick = index;
      end
      index = next_stream(index);
    end
  end

  assign grant_fire = grant_any && bank_any;

  assign load_grant_valid = grant_fire;
  assign load_grant_bank = bank_pick;
  assign load_grant_tag = in_pop_data[grant_pick].tag;
  assign load_grant_abort = abort_pend_q[grant_pick] &&
      abort_pend_tag_q[grant_pick] == in_pop_data[grant_pick].tag;

  // column interleave onto the load port
  always_comb begin
    logic [STREAM_IDX_W-1:0] index;
    fwd_any = 1'b0;
    fwd_pick = fwd_ptr_q;
    index = fwd_ptr_q;
    for (int k = 0; k < STREAMS; k++) begin
      if (!fwd_any && fwd_elig[index]) begin
        fwd_any  = 1'b1;
        fwd_pick = index;
      end
      index = next_stream(index);
    end
  end

  assign fwd_fire = fwd_any && load_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      bank_q   <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (grant_hit[s]) begin
          active_q[s] <= 1'b1;
          bank_q[s]   <= bank_pick;
        end else if (in_pop_ready[s] && in_pop_data[s].last) begin
          active_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr_q <= '0;
    end else if (grant_fire) begin
      grant_ptr_q <= next_stream(grant_pick);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_ptr_q <= '0;
    end else if (fwd_fire) begin
      fwd_ptr_q <= next_stream(fwd_pick);
    end
  end

  assign load_push_data = '{
          load: '{
              bank: bank_q[fwd_pick],
              tag: in_pop_data[fwd_pick].tag,
              code: in_pop_data[fwd_pick].code,
              first: in_pop_data[fwd_pick].first,
              last: in_pop_data[fwd_pick].last,
              col: in_pop_data[fwd_pick].col,
              hard: in_pop_data[fwd_pick].hard
          },
          error: in_pop_data[fwd_pick].error
      };

  grl_fifo #(
      .WIDTH($bits(load_entry_t)),
      .DEPTH(LOAD_FIFO_DEPTH)
  ) u_load_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fwd_any),
      .push_ready(load_push_ready),
      .push_data (load_push_data),
      .pop_valid (load_pop_valid),
      .pop_ready (hdec_disp_load_ready),
      .pop_data  (load_pop_data),
      .count     (load_count)
  );

  assign disp_hdec_load_valid = load_pop_valid;
  assign disp_hdec_load = load_pop_data.load;

  assign load_sent_valid = load_pop_valid && hdec_disp_load_ready;
  assign load_sent_bank = load_pop_data.load.bank;
  assign load_sent_last = load_pop_data.load.last;
  assign load_sent_error = load_pop_data.error;

endmodule
