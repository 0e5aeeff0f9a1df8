module grl_hif_wr
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands from the dispatcher
    input  logic    disp_hif_wr_cmd_valid,
    input  wr_cmd_t disp_hif_wr_cmd,
    output logic    hif_disp_wr_cmd_ready,

    // tag buffer address
    output logic              buf_read,
    output logic [ TAG_W-1:0] buf_read_tag,
    input  logic [BASE_W-1:0] buf_read_data,

    // bursts
    output logic                  aw_valid,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [ AXI_LEN_W-1:0] aw_len,
    input  logic                  aw_ready,
    input  logic                  b_valid,
    input  logic [           1:0] b_resp,

    output logic     hif_wr_done_valid,
    output wr_done_t hif_wr_done,
    output logic     busy
);

  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_BEATS_4K);
  localparam int unsigned TRACK_COUNT_W = $clog2(AXI_OUTSTANDING + 1);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDR,
    WR_CALC,
    WR_REQ
  } wr_state_e;

  wr_state_e state_q;
  logic run_q;
  logic [TAG_W-1:0] tag_q;
  logic [OUT_BEAT_W-1:0] remaining_q;
  logic [BASE_W-1:0] addr_q;
  logic [BURST_LEN_W-1:0] len_q;
  logic last_q;

  logic cmd_accept;
  logic [PAGE_IDX_W:0] page_end;
  logic [BURST_LEN_W-1:0] len;
  logic grant;

  logic track_push_ready;
  logic track_valid;
  wr_track_t track_push;
  wr_track_t track_head;
  // the count duplicates track_valid here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRACK_COUNT_W-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic error_acc_q;
  logic done_valid_q;
  wr_done_t done_q;

  assign hif_disp_wr_cmd_ready = run_q && (state_q == WR_IDLE);
  assign cmd_accept = disp_hif_wr_cmd_valid && hif_disp_wr_cmd_ready;
  assign buf_read = cmd_accept;
  assign buf_read_tag = disp_hif_wr_cmd.tag;

  // burst length
  assign page_end = (PAGE_IDX_W + 1)'(PAGE_BEATS_4K) - (PAGE_IDX_W + 1)'(addr_q[PAGE_IDX_W-1:0]);

  always_comb begin
    len = BURST_LEN_W'(AXI_BURST_MAX);
    if ((PAGE_IDX_W + 1)'(len) > page_end) begin
      len = BURST_LEN_W'(page_end);
    end
    if (OUT_BEAT_W'(len) > remaining_q) begin
      len = BURST_LEN_W'(remaining_q);
    end
  end

  assign aw_valid = (state_q == WR_REQ) && track_push_ready;
  assign aw_addr = {addr_q, {BASE_LSB{1'b0}}};
  assign aw_len = AXI_LEN_W'(len_q - 1'b1);
  assign grant = aw_valid && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WR_IDLE;
      run_q   <= 1'b0;
    end else begin
      run_q <= 1'b1;
      unique case (state_q)
        WR_IDLE: begin
          if (cmd_accept) begin
            state_q <= WR_ADDR;
          end
        end
        WR_ADDR: state_q <= WR_CALC;
        WR_CALC: state_q <= WR_REQ;
        default: begin
          if (grant) begin
            state_q <= last_q ? WR_IDLE : WR_CALC;
          end
        end
      endcase
    end
  end

  // burst count and length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      len_q <= '0;
      last_q <= 1'b0;
    end else begin
      if (cmd_accept) begin
        remaining_q <= disp_hif_wr_cmd.beats;
      end
      if (state_q == WR_CALC) begin
        len_q  <= len;
        last_q <= (OUT_BEAT_W'(len) == remaining_q);
      end
      if (grant) begin
        remaining_q <= remaining_q - OUT_BEAT_W'(len_q);
      end
    end
  end

  // datapath qualified by state_q
  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      tag_q <= disp_hif_wr_cmd.tag;
    end
    if (state_q == WR_ADDR) begin
      addr_q <= buf_read_data;
    end
    if (grant) begin
      addr_q <= addr_q + BASE_W'(len_q);
    end
  end

  assign track_push.tag = tag_q;
  assign track_push.cmd_last = last_q;

  grl_fifo #(
      .WIDTH($bits(wr_track_t)),
      .DEPTH(AXI_OUTSTANDING)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant),
      .push_ready(track_push_ready),
      .push_data (track_push),
      .pop_valid (track_valid),
      .pop_ready (b_valid),
      .pop_data  (track_head),
      .count     (track_count)
  );

  // command done and error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_acc_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= b_valid && track_head.cmd_last;
      if (b_valid) begin
        error_acc_q <= track_head.cmd_last ? 1'b0 : error_acc_q || (b_resp != AXI_RESP_OKAY);
      end
      if (b_valid && track_head.cmd_last) begin
        done_q.tag   <= track_head.tag;
        done_q.error <= error_acc_q || (b_resp != AXI_RESP_OKAY);
      end
    end
  end

  assign hif_wr_done_valid = done_valid_q;
  assign hif_wr_done = done_q;
  assign busy = (state_q != WR_IDLE) || track_valid;

endmodule
