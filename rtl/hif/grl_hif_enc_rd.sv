module grl_hif_enc_rd
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queued encode jobs
    input  logic       job_valid,
    input  enc_entry_t job,
    output logic       job_pop,

    // accumulator set reservation
    output logic     hif_enc_job_valid,
    output enc_job_t hif_enc_job,
    input  logic     enc_hif_job_ready,

    // write of each reserved job
    output logic       write_push,
    output enc_write_t write_info,
    input  logic       write_room,

    // read stops and errors
    input  logic [ TAGS-1:0] stop_tags,
    output logic             read_error_valid,
    output logic [TAG_W-1:0] read_error_tag,

    // payload reads
    output logic                  ar_valid,
    output logic [AXI_ADDR_W-1:0] ar_addr,
    output logic [ AXI_LEN_W-1:0] ar_len,
    input  logic                  ar_ready,
    input  logic                  r_valid,
    input  logic [AXI_DATA_W-1:0] r_data,
    input  logic [           1:0] r_resp,
    input  logic                  r_last,
    output logic                  r_hold,

    // information columns
    output logic     hif_enc_col_valid,
    output enc_col_t hif_enc_col,
    output logic     busy
);

  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_BEATS_4K);
  localparam int unsigned BURST_DEPTH = AXI_OUTSTANDING;
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_DEPTH + 1);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_CALC,
    RD_REQ
  } rd_state_e;

  rd_state_e state_q;
  logic [TAG_W-1:0] tag_q;
  logic z512_q;
  logic upper_only_q;
  logic [COL_W-1:0] first_col_q;
  logic [BASE_W-1:0] addr_q;
  logic [ENC_BEAT_W-1:0] remaining_q;
  logic [BURST_LEN_W-1:0] len_q;
  logic last_q;

  logic reserve;
  logic [COL_W:0] info_units;
  logic [ENC_BEAT_W-1:0] info_beats;
  logic [PAGE_IDX_W:0] page_end;
  logic [BURST_LEN_W-1:0] len;
  logic stop;
  logic grant;

  logic burst_push;
  enc_burst_t burst_in;
  logic burst_push_ready;
  logic burst_valid;
  enc_burst_t burst;
  logic burst_pop;
  // room checked before every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BURST_COUNT_W-1:0] burst_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // column assembly state
  logic open_q;
  logic half_q;
  logic sent_q;
  logic [Z_HALF-1:0] low_q;
  logic [COL_W-1:0] col_q;
  logic half;
  logic sent;
  logic [Z_HALF-1:0] low;
  logic [COL_W-1:0] col;
  logic beat_error;
  logic job_end;
  logic stop_end;
  logic col_emit;
  logic col_valid_q;
  enc_col_t column_q;

  // reservation and geometry in beats
  assign reserve = job_valid && (state_q == RD_IDLE) && write_room;
  assign hif_enc_job_valid = reserve;
  assign hif_enc_job.tag = job.tag;
  assign hif_enc_job.code = job.code;
  assign job_pop = reserve && enc_hif_job_ready;

  assign info_units = (COL_W + 1)'(job.geom.n_cols - COL_W'(job.geom.m_rows)) << job.geom.z512;
  assign info_beats = ENC_BEAT_W'(info_units) - ENC_BEAT_W'(job.geom.shorten);

  // the crc sits in the last information beat and the parity follows it
  assign write_push = job_pop;
  assign write_info.tag = job.tag;
  assign write_info.z512 = job.geom.z512;
  assign write_info.base = job.buf_base + BASE_W'(info_beats) - 1'b1;
  assign write_info.beats = ENC_BEAT_W'(1) + (ENC_BEAT_W'(job.geom.m_rows) << job.geom.z512);

  // burst length, clipped at 4 KiB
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

  // a stopped job's request is withdrawn, so no read follows its abort or read error
  assign stop = ((state_q == RD_CALC) || (state_q == RD_REQ)) && stop_tags[tag_q];
  assign ar_valid = (state_q == RD_REQ) && burst_push_ready && !stop_tags[tag_q];
  assign ar_addr = {addr_q, {BASE_LSB{1'b0}}};
  assign ar_len = AXI_LEN_W'(len_q - 1'b1);
  assign grant = ar_valid && ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RD_IDLE;
    end else begin
      unique case (state_q)
        RD_IDLE: begin
          if (job_pop) begin
            state_q <= RD_CALC;
          end
        end
        RD_CALC: begin
          if (!stop) begin
            state_q <= RD_REQ;
          end else if (burst_push_ready) begin
            state_q <= RD_IDLE;
          end
        end
        default: begin
          if (grant) begin
            state_q <= last_q ? RD_IDLE : RD_CALC;
          end else if (stop && burst_push_ready) begin
            state_q <= RD_IDLE;
          end
        end
      endcase
    end
  end

  // job tag, burst count and length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      remaining_q <= '0;
      len_q <= '0;
      last_q <= 1'b0;
    end else begin
      if (job_pop) begin
        tag_q <= job.tag;
        remaining_q <= info_beats;
      end
      if ((state_q == RD_CALC) && !stop) begin
        len_q  <= len;
        last_q <= (ENC_BEAT_W'(len) == remaining_q);
      end
      if (grant) begin
        remaining_q <= remaining_q - ENC_BEAT_W'(len_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      z512_q <= job.geom.z512;
      upper_only_q <= job.geom.z512 && job.geom.shorten[0];
      first_col_q <= job.geom.z512 ? COL_W'(job.geom.shorten >> 1) : COL_W'(job.geom.shorten);
      addr_q <= job.buf_base;
    end
    if (grant) begin
      addr_q <= addr_q + BASE_W'(len_q);
    end
  end

  // one entry per burst in issue order, and one for a job stopped before its last burst
  assign burst_push = grant || (stop && burst_push_ready);
  assign burst_in.tag = tag_q;
  assign burst_in.z512 = z512_q;
  assign burst_in.upper_only = upper_only_q;
  assign burst_in.first_col = first_col_q;
  assign burst_in.last = grant && last_q;
  assign burst_in.stop = !grant;

  grl_fifo #(
      .WIDTH($bits(enc_burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_push),
      .push_ready(burst_push_ready),
      .push_data (burst_in),
      .pop_valid (burst_valid),
      .pop_ready (burst_pop),
      .pop_data  (burst),
      .count     (burst_count)
  );

  // column assembly
  // a column takes two beats at z = 512, and the first column only its upper beat when the
  // shortening ends mid-column
  assign half = open_q ? half_q : burst.upper_only;
  assign sent = open_q && sent_q;
  assign low = open_q ? low_q : '0;
  assign col = open_q ? col_q : burst.first_col;

  // a stop entry holds the read data for the cycle it is handed on
  assign stop_end = burst_valid && burst.stop;
  assign r_hold = stop_end;
  assign beat_error = (r_resp != AXI_RESP_OKAY);
  assign job_end = r_valid && burst.last && r_last;
  assign col_emit = r_valid && (!burst.z512 || half);
  assign burst_pop = stop_end || (r_valid && r_last);

  assign read_error_valid = r_valid && beat_error;
  assign read_error_tag = burst.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      half_q <= 1'b0;
      sent_q <= 1'b0;
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= stop_end || col_emit;
      if (stop_end) begin
        open_q <= 1'b0;
      end else if (r_valid) begin
        open_q <= !job_end;
        half_q <= burst.z512 && !half;
        sent_q <= sent || col_emit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && burst.z512 && !half) begin
      low_q <= r_data;
    end
    if (r_valid) begin
      col_q <= col_emit ? col + 1'b1 : col;
    end
    if (stop_end || col_emit) begin
      column_q.first <= !sent;
      column_q.last  <= stop_end || job_end;
      column_q.drop  <= stop_end || (job_end && (stop_tags[burst.tag] || beat_error));
      column_q.col   <= col;
      column_q.bits  <= burst.z512 ? {r_data, low} : {{Z_HALF{1'b0}}, r_data};
    end
  end

  assign hif_enc_col_valid = col_valid_q;
  assign hif_enc_col = column_q;
  assign busy = (state_q != RD_IDLE) || burst_valid || col_valid_q;

endmodule
