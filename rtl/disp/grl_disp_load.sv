module grl_disp_load
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    parameter int unsigned STREAMS = 1,
    parameter int unsigned CORES = 1,
    localparam int unsigned DECODERS = 1 + CORES,
    localparam int unsigned DEC_W = $clog2(DECODERS),
    localparam int unsigned CORE_W = (CORES > 1) ? $clog2(CORES) : 1,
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

    output logic       [CORES-1:0] disp_sdec_load_valid,
    output sdec_load_t [CORES-1:0] disp_sdec_load,
    input  logic       [CORES-1:0] sdec_disp_load_ready,

    input logic             seq_disp_abort_valid,
    input logic [TAG_W-1:0] seq_disp_abort_tag,

    input logic [DECODERS-1:0][DEC_BANKS-1:0] bank_grantable,

    output logic                  load_grant_valid,
    output logic [     DEC_W-1:0] load_grant_dec,
    output logic [DEC_BANK_W-1:0] load_grant_bank,
    output logic [     TAG_W-1:0] load_grant_tag,
    output logic                  load_grant_abort,

    output logic [DECODERS-1:0]                 load_sent_valid,
    output logic [DECODERS-1:0][DEC_BANK_W-1:0] load_sent_bank,
    output logic [DECODERS-1:0]                 load_sent_last,
    output logic [DECODERS-1:0]                 load_sent_error,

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
  // the load fifo counts are read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [DECODERS-1:0][LOAD_COUNT_W-1:0] load_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [STREAMS-1:0] active_q;
  logic [STREAMS-1:0][DEC_W-1:0] dec_q;
  logic [STREAMS-1:0][DEC_BANK_W-1:0] bank_q;
  logic [STREAMS-1:0][TAG_W-1:0] tail_tag_q;
  logic [STREAMS-1:0] ungranted_q;
  logic [STREAMS-1:0] abort_ungranted;
  logic [STREAMS-1:0] abort_pending_q;
  logic [STREAMS-1:0][TAG_W-1:0] abort_pending_tag_q;

  logic [STREAMS-1:0] grant_req;
  logic [STREAMS-1:0] grant_hit;
  logic grant_any;
  logic [STREAM_IDX_W-1:0] grant_pick;
  logic [STREAM_IDX_W-1:0] grant_ptr_q;
  logic grant_fire;
  logic grant_soft;

  logic hard_any;
  logic [DEC_BANK_W-1:0] hard_bank;
  logic [CORES-1:0] core_free;
  logic soft_any;
  logic [CORE_W-1:0] soft_core;
  logic [DEC_BANK_W-1:0] soft_bank;
  logic [CORE_W-1:0] core_ptr_q;

  logic [DECODERS-1:0][STREAMS-1:0] fwd_elig;
  logic [DECODERS-1:0] fwd_any;
  logic [DECODERS-1:0][STREAM_IDX_W-1:0] fwd_pick;
  logic [DECODERS-1:0][STREAM_IDX_W-1:0] fwd_ptr_q;
  logic [DECODERS-1:0] fwd_fire;
  logic [DECODERS-1:0] push_ready;

  load_entry_t hard_push_data;
  logic hard_pop_valid;
  load_entry_t hard_pop_data;
  soft_entry_t [CORES-1:0] soft_push_data;
  logic [CORES-1:0] soft_pop_valid;
  soft_entry_t [CORES-1:0] soft_pop_data;

  function automatic logic [STREAM_IDX_W-1:0] next_stream(input logic [STREAM_IDX_W-1:0] index);
    return (index == STREAM_IDX_W'(STREAMS - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [CORE_W-1:0] next_core(input logic [CORE_W-1:0] index);
    return (index == CORE_W'(CORES - 1)) ? '0 : index + 1'b1;
  endfunction

  // stream intake
  for (genvar s = 0; s < STREAMS; s++) begin : g_in
    logic [COL_DATA_W-1:0] data;

    always_comb begin
      data = comb_disp_col[s].llr;
      if (!comb_disp_col[s].is_soft) begin
        data[Z_MAX-1:0] = comb_disp_col[s].hard;
      end
    end

    assign in_push_data[s] = '{
            tag: comb_disp_col[s].tag,
            code: comb_disp_col[s].code,
            is_soft: comb_disp_col[s].is_soft,
            first: comb_disp_col[s].first,
            last: comb_disp_col[s].last,
            error: comb_disp_col[s].error,
            col: comb_disp_col[s].col,
            data: data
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

    // an abort that meets a group waiting here for a bank is kept for that
    // group only and handed to its bank at the grant, so it cannot reach a
    // later job that reuses the tag
    assign abort_ungranted[s] = seq_disp_abort_valid &&
        ((ungranted_q[s] && !grant_hit[s] && tail_tag_q[s] == seq_disp_abort_tag) ||
         (in_push[s] && in_push_data[s].first && in_push_data[s].tag == seq_disp_abort_tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_pending_q[s] <= 1'b0;
        abort_pending_tag_q[s] <= '0;
      end else if (abort_ungranted[s]) begin
        abort_pending_q[s] <= 1'b1;
        abort_pending_tag_q[s] <= seq_disp_abort_tag;
      end else if (grant_hit[s]) begin
        abort_pending_q[s] <= 1'b0;
      end
    end

    // a group asks only for the kind of bank it needs
    assign grant_req[s] = in_pop_valid[s] && in_pop_data[s].first && !active_q[s] &&
        (in_pop_data[s].is_soft ? soft_any : hard_any);
    assign grant_hit[s] = grant_fire && grant_pick == STREAM_IDX_W'(s);

    always_comb begin
      in_pop_ready[s] = 1'b0;
      for (int d = 0; d < DECODERS; d++) begin
        if (fwd_fire[d] && fwd_pick[d] == STREAM_IDX_W'(s)) begin
          in_pop_ready[s] = 1'b1;
        end
      end
    end

    assign stream_head_valid[s] = in_pop_valid[s];
    assign stream_head_tag[s]   = in_pop_data[s].tag;
    assign stream_tail_valid[s] = in_count[s] != '0;
    assign stream_tail_tag[s]   = tail_tag_q[s];
  end

  // free banks, lowest first
  always_comb begin
    hard_any  = 1'b0;
    hard_bank = '0;
    for (int b = DEC_BANKS - 1; b >= 0; b--) begin
      if (bank_grantable[DEC_HARD][b]) begin
        hard_any  = 1'b1;
        hard_bank = DEC_BANK_W'(b);
      end
    end
  end

  for (genvar k = 0; k < CORES; k++) begin : g_core_free
    assign core_free[k] = bank_grantable[DEC_SOFT+k] != '0;
  end

  // soft core with a free bank, round robin over the cores
  always_comb begin
    logic [CORE_W-1:0] index;
    soft_any = 1'b0;
    soft_core = core_ptr_q;
    index = core_ptr_q;
    for (int k = 0; k < CORES; k++) begin
      if (!soft_any && core_free[index]) begin
        soft_any  = 1'b1;
        soft_core = index;
      end
      index = next_core(index);
    end
    soft_bank = '0;
    for (int b = DEC_BANKS - 1; b >= 0; b--) begin
      if (bank_grantable[DEC_SOFT+32'(soft_core)][b]) begin
        soft_bank = DEC_BANK_W'(b);
      end
    end
  end

  // bank grant, one per cycle, streams in turn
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

  assign grant_fire = grant_any;
  assign grant_soft = in_pop_data[grant_pick].is_soft;

  assign load_grant_valid = grant_fire;
  assign load_grant_dec = grant_soft ? DEC_W'(DEC_SOFT + 32'(soft_core)) : DEC_W'(DEC_HARD);
  assign load_grant_bank = grant_soft ? soft_bank : hard_bank;
  assign load_grant_tag = in_pop_data[grant_pick].tag;
  assign load_grant_abort = abort_pending_q[grant_pick] &&
      abort_pending_tag_q[grant_pick] == in_pop_data[grant_pick].tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr_q <= '0;
      core_ptr_q  <= '0;
    end else if (grant_fire) begin
      grant_ptr_q <= next_stream(grant_pick);
      if (grant_soft) begin
        core_ptr_q <= next_core(soft_core);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      dec_q    <= '0;
      bank_q   <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (grant_hit[s]) begin
          active_q[s] <= 1'b1;
          dec_q[s]    <= load_grant_dec;
          bank_q[s]   <= load_grant_bank;
        end else if (in_pop_ready[s] && in_pop_data[s].last) begin
          active_q[s] <= 1'b0;
        end
      end
    end
  end

  // column interleave onto each decoder's load port
  for (genvar d = 0; d < DECODERS; d++) begin : g_fwd
    for (genvar s = 0; s < STREAMS; s++) begin : g_elig
      assign fwd_elig[d][s] = in_pop_valid[s] && active_q[s] && dec_q[s] == DEC_W'(d);
    end

    always_comb begin
      logic [STREAM_IDX_W-1:0] index;
      fwd_any[d] = 1'b0;
      fwd_pick[d] = fwd_ptr_q[d];
      index = fwd_ptr_q[d];
      for (int k = 0; k < STREAMS; k++) begin
        if (!fwd_any[d] && fwd_elig[d][index]) begin
          fwd_any[d]  = 1'b1;
          fwd_pick[d] = index;
        end
        index = next_stream(index);
      end
    end

    assign fwd_fire[d] = fwd_any[d] && push_ready[d];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fwd_ptr_q[d] <= '0;
      end else if (fwd_fire[d]) begin
        fwd_ptr_q[d] <= next_stream(fwd_pick[d]);
      end
    end
  end

  // hard decoder load
  assign hard_push_data = '{
          load: '{
              bank: bank_q[fwd_pick[DEC_HARD]],
              tag: in_pop_data[fwd_pick[DEC_HARD]].tag,
              code: in_pop_data[fwd_pick[DEC_HARD]].code,
              first: in_pop_data[fwd_pick[DEC_HARD]].first,
              last: in_pop_data[fwd_pick[DEC_HARD]].last,
              col: in_pop_data[fwd_pick[DEC_HARD]].col,
              hard: in_pop_data[fwd_pick[DEC_HARD]].data[Z_MAX-1:0]
          },
          error: in_pop_data[fwd_pick[DEC_HARD]].error
      };

  grl_fifo #(
      .WIDTH($bits(load_entry_t)),
      .DEPTH(LOAD_FIFO_DEPTH)
  ) u_load_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fwd_any[DEC_HARD]),
      .push_ready(push_ready[DEC_HARD]),
      .push_data (hard_push_data),
      .pop_valid (hard_pop_valid),
      .pop_ready (hdec_disp_load_ready),
      .pop_data  (hard_pop_data),
      .count     (load_count[DEC_HARD])
  );

  assign disp_hdec_load_valid = hard_pop_valid;
  assign disp_hdec_load = hard_pop_data.load;

  assign load_sent_valid[DEC_HARD] = hard_pop_valid && hdec_disp_load_ready;
  assign load_sent_bank[DEC_HARD] = hard_pop_data.load.bank;
  assign load_sent_last[DEC_HARD] = hard_pop_data.load.last;
  assign load_sent_error[DEC_HARD] = hard_pop_data.error;

  // soft core loads
  for (genvar k = 0; k < CORES; k++) begin : g_soft
    localparam int unsigned D = DEC_SOFT + k;

    assign soft_push_data[k] = '{
            load: '{
                bank: bank_q[fwd_pick[D]],
                tag: in_pop_data[fwd_pick[D]].tag,
                code: in_pop_data[fwd_pick[D]].code,
                first: in_pop_data[fwd_pick[D]].first,
                last: in_pop_data[fwd_pick[D]].last,
                col: in_pop_data[fwd_pick[D]].col,
                llr: in_pop_data[fwd_pick[D]].data
            },
            error: in_pop_data[fwd_pick[D]].error
        };

    grl_fifo #(
        .WIDTH($bits(soft_entry_t)),
        .DEPTH(LOAD_FIFO_DEPTH)
    ) u_soft_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(fwd_any[D]),
        .push_ready(push_ready[D]),
        .push_data (soft_push_data[k]),
        .pop_valid (soft_pop_valid[k]),
        .pop_ready (sdec_disp_load_ready[k]),
        .pop_data  (soft_pop_data[k]),
        .count     (load_count[D])
    );

    assign disp_sdec_load_valid[k] = soft_pop_valid[k];
    assign disp_sdec_load[k] = soft_pop_data[k].load;

    assign load_sent_valid[D] = soft_pop_valid[k] && sdec_disp_load_ready[k];
    assign load_sent_bank[D] = soft_pop_data[k].load.bank;
    assign load_sent_last[D] = soft_pop_data[k].load.last;
    assign load_sent_error[D] = soft_pop_data[k].error;
  end

endmodule
