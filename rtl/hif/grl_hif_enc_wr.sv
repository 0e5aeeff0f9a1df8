module grl_hif_enc_wr
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // writes due in job order
    input  logic                  write_push,
    input  enc_write_t            write_info,
    output logic                  write_room,
    input  logic       [TAGS-1:0] abort_tags,

    // crc and parity columns, whose tag and first flag the bound checker holds to the job order
    input  logic     enc_hif_out_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_out_t enc_hif_out,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     hif_enc_out_ready,

    // bursts, beats and responses
    output logic                  aw_valid,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [ AXI_LEN_W-1:0] aw_len,
    input  logic                  aw_ready,
    output logic                  w_valid,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    input  logic                  w_ready,
    input  logic                  w_skid,
    input  logic                  w_port_fire,
    input  logic                  b_valid,
    input  logic [           1:0] b_resp,

    // ended jobs in order
    output logic             done_valid,
    output logic [TAG_W-1:0] done_tag,
    output logic             done_write_error,
    input  logic             done_ready,
    output logic             busy
);

  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_BEATS_4K);
  localparam int unsigned INFO_DEPTH = 2;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam int unsigned TRACK_COUNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned CRC_BYTE = (AXI_DATA_W - CRC_BITS) / 8;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_WRITE,
    WR_DISCARD,
    WR_FINISH
  } wr_state_e;

  typedef enum logic [1:0] {
    AW_IDLE,
    AW_CALC,
    AW_REQ
  } aw_state_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic job_last;
  } track_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic write_error;
  } done_t;

  logic info_valid;
  enc_write_t info;
  logic start;
  logic [DONE_COUNT_W-1:0] pending_q;
  wr_state_e state_q;
  logic [TAG_W-1:0] tag_q;
  logic z512_q;

  aw_state_e aw_state_q;
  logic [BASE_W-1:0] addr_q;
  logic [ENC_BEAT_W-1:0] remaining_q;
  logic [BURST_LEN_W-1:0] len_q;
  logic aw_last_q;
  logic [PAGE_IDX_W:0] page_end;
  logic [BURST_LEN_W-1:0] len;
  logic grant;

  logic crc_due_q;
  logic half_q;
  logic w_done_q;
  logic tail_q;
  logic tail_skid_q;
  logic tail_sent_q;
  logic w_fire;
  logic column_end;

  logic track_push_ready;
  logic track_valid;
  track_t track_in;
  track_t track_head;
  logic error_acc_q;
  logic done_push;
  done_t done_in;
  done_t done_head;
  // room reserved by pending_q
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_push_ready;
  logic [DONE_COUNT_W-1:0] done_count;
  logic [INFO_COUNT_W-1:0] info_count;
  logic [TRACK_COUNT_W-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */

  grl_fifo #(
      .WIDTH($bits(enc_write_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_ready(write_room),
      .push_data (write_info),
      .pop_valid (info_valid),
      .pop_ready (start),
      .pop_data  (info),
      .count     (info_count)
  );

  // job start at its first column
  // a dropped or aborted job writes nothing
  assign start = (state_q == WR_IDLE) && enc_hif_out_valid && info_valid
      && (pending_q != DONE_COUNT_W'(DONE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= WR_IDLE;
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + DONE_COUNT_W'(start) - DONE_COUNT_W'(done_valid && done_ready);
      unique case (state_q)
        WR_IDLE: begin
          if (start) begin
            if (enc_hif_out.drop) begin
              state_q <= WR_FINISH;
            end else if (abort_tags[info.tag]) begin
              state_q <= WR_DISCARD;
            end else begin
              state_q <= WR_WRITE;
            end
          end
        end
        WR_WRITE: begin
          if (w_done_q && !tail_q && (aw_state_q == AW_IDLE)) begin
            state_q <= WR_IDLE;
          end
        end
        WR_DISCARD: begin
          if (enc_hif_out_valid && enc_hif_out.last) begin
            state_q <= WR_FINISH;
          end
        end
        default: begin
          if (!track_valid) begin
            state_q <= WR_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag_q  <= info.tag;
      z512_q <= info.z512;
    end
  end

  // bursts from the crc beat
  assign page_end = (PAGE_IDX_W + 1)'(PAGE_BEATS_4K) - (PAGE_IDX_W + 1)'(addr_q[PAGE_IDX_W-1:0]);

  always_comb begin
    len = BURST_LEN_W'(AXI_BURST_MAX);
    if ((PAGE_IDX_W + 1)'(len) > page_end) begin
      len = BURST_LEN_W'(page_end);
    end
    if (ENC_BEAT_W'(len) > remaining_q) begin
      len = BURST_LEN_W'(remaining_q);
    end
  end

  assign aw_valid = (aw_state_q == AW_REQ) && track_push_ready;
  assign aw_addr = {addr_q, {BASE_LSB{1'b0}}};
  assign aw_len = AXI_LEN_W'(len_q - 1'b1);
  assign grant = aw_valid && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_state_q <= AW_IDLE;
    end else begin
      unique case (aw_state_q)
        AW_IDLE: begin
          if (start && !enc_hif_out.drop && !abort_tags[info.tag]) begin
            aw_state_q <= AW_CALC;
          end
        end
        AW_CALC: aw_state_q <= AW_REQ;
        default: begin
          if (grant) begin
            aw_state_q <= aw_last_q ? AW_IDLE : AW_CALC;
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
      aw_last_q <= 1'b0;
    end else begin
      if (start) begin
        remaining_q <= info.beats;
      end
      if (aw_state_q == AW_CALC) begin
        len_q <= len;
        aw_last_q <= (ENC_BEAT_W'(len) == remaining_q);
      end
      if (grant) begin
        remaining_q <= remaining_q - ENC_BEAT_W'(len_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr_q <= info.base;
    end
    if (grant) begin
      addr_q <= addr_q + BASE_W'(len_q);
    end
  end

  // crc beat, then column halves
  assign w_valid = (state_q == WR_WRITE) && !w_done_q && enc_hif_out_valid;
  assign w_fire = w_valid && w_ready;
  assign column_end = w_fire && !crc_due_q && (!z512_q || half_q);

  always_comb begin
    w_strb = '1;
    if (crc_due_q) begin
      w_data = {enc_hif_out.crc, {(AXI_DATA_W - CRC_BITS) {1'b0}}};
      w_strb = {{(AXI_STRB_W - CRC_BYTE) {1'b1}}, {CRC_BYTE{1'b0}}};
    end else if (half_q) begin
      w_data = enc_hif_out.bits[Z_MAX-1:Z_HALF];
    end else begin
      w_data = enc_hif_out.bits[Z_HALF-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_due_q <= 1'b0;
      half_q <= 1'b0;
      w_done_q <= 1'b0;
      tail_q <= 1'b0;
      tail_skid_q <= 1'b0;
    end else if (start) begin
      crc_due_q <= 1'b1;
      half_q <= 1'b0;
      w_done_q <= 1'b0;
    end else if (w_fire) begin
      crc_due_q <= 1'b0;
      if (!crc_due_q) begin
        half_q <= z512_q && !half_q;
      end
      if (column_end && enc_hif_out.last) begin
        w_done_q <= 1'b1;
        tail_q <= 1'b1;
        tail_skid_q <= w_skid;
      end
    end else if (w_port_fire) begin
      tail_skid_q <= 1'b0;
      tail_q <= tail_skid_q;
    end
  end

  // the last column is taken, and its set freed, the cycle after its last beat leaves on the
  // write channel, so wready never reaches the encoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_sent_q <= 1'b0;
    end else begin
      tail_sent_q <= tail_q && !tail_skid_q && w_port_fire;
    end
  end

  assign hif_enc_out_ready = (column_end && !enc_hif_out.last) || tail_sent_q
      || (state_q == WR_DISCARD) || (start && enc_hif_out.drop);

  // burst responses
  assign track_in.tag = tag_q;
  assign track_in.job_last = aw_last_q;

  grl_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(AXI_OUTSTANDING)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant),
      .push_ready(track_push_ready),
      .push_data (track_in),
      .pop_valid (track_valid),
      .pop_ready (b_valid),
      .pop_data  (track_head),
      .count     (track_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_acc_q <= 1'b0;
    end else if (b_valid) begin
      error_acc_q <= track_head.job_last ? 1'b0 : error_acc_q || (b_resp != AXI_RESP_OKAY);
    end
  end

  // a job without writes ends once the writes before it have all answered
  always_comb begin
    done_push = 1'b0;
    done_in   = '0;
    if (b_valid && track_head.job_last) begin
      done_push = 1'b1;
      done_in.tag = track_head.tag;
      done_in.write_error = error_acc_q || (b_resp != AXI_RESP_OKAY);
    end else if ((state_q == WR_FINISH) && !track_valid) begin
      done_push   = 1'b1;
      done_in.tag = tag_q;
    end
  end

  grl_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(done_push),
      .push_ready(done_push_ready),
      .push_data (done_in),
      .pop_valid (done_valid),
      .pop_ready (done_ready),
      .pop_data  (done_head),
      .count     (done_count)
  );

  assign done_tag = done_head.tag;
  assign done_write_error = done_head.write_error;
  assign busy = (state_q != WR_IDLE) || info_valid || track_valid || done_valid;

endmodule
