module grl_disp_drain
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    localparam int unsigned CHK_COUNT_W = $clog2(CHK_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input logic                 drain_start_valid,
    input logic [OUT_BUF_W-1:0] drain_start_buf,

    input  logic       dec_drain_valid,
    input  drain_col_t dec_drain,
    output logic       dec_drain_ready,

    output logic       disp_chk_col_valid,
    output drain_col_t disp_chk_col,
    input  logic       chk_disp_col_ready,

    input logic         chk_disp_verdict_valid,
    input chk_verdict_t chk_disp_verdict,

    output logic       disp_seq_check_valid,
    output check_res_t disp_seq_check,

    output logic drain_busy,
    output logic drain_end_valid,

    output logic                   obuf_write_valid,
    output logic [  OUT_BUF_W-1:0] obuf_write_buf,
    output logic [OBUF_ADDR_W-1:0] obuf_write_addr,
    output logic [OBUF_WORD_W-1:0] obuf_write_data,

    output logic                  obuf_beats_valid,
    output logic [ OUT_BUF_W-1:0] obuf_beats_buf,
    output logic [OUT_BEAT_W-1:0] obuf_beats,

    output logic                 obuf_checked_valid,
    output logic [OUT_BUF_W-1:0] obuf_checked_buf
);

  localparam int unsigned RAW_W = COL_W + 1;

  logic busy_q;
  logic cols_done_q;
  logic [OUT_BUF_W-1:0] buf_q;
  logic [CORRECTED_W-1:0] corrected_q;

  logic chk_push_ready;
  // read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [CHK_COUNT_W-1:0] chk_count;
  // verilator lint_on UNUSEDSIGNAL
  logic take;

  logic [COL_W-1:0] info_cols;
  logic is_info;
  logic [RAW_W-1:0] raw_lo;
  logic [RAW_W-1:0] raw_hi;
  logic [RAW_W-1:0] shorten;
  logic write_lo;
  logic write_hi;
  logic [RAW_W-1:0] addr_lo;
  logic [RAW_W-1:0] addr_hi;
  logic [OUT_BEAT_W-1:0] beats;

  logic pending_valid_q;
  logic [OBUF_ADDR_W-1:0] pending_addr_q;
  logic [OBUF_WORD_W-1:0] pending_data_q;

  logic write_valid_s1;
  logic [OBUF_ADDR_W-1:0] write_addr_s1;
  logic [OBUF_WORD_W-1:0] write_data_s1;
  logic beats_valid_s1;
  logic [OUT_BEAT_W-1:0] beats_s1;
  logic end_valid_s1;

  logic check_valid_q;
  check_res_t check_q;

  // a column with both halves to keep holds the upper one back a cycle,
  // because the output buffer takes one 256-bit word per cycle
  assign dec_drain_ready = port_enable && busy_q && !cols_done_q && chk_push_ready && !pending_valid_q;
  assign take = dec_drain_valid && dec_drain_ready;

  grl_fifo #(
      .WIDTH($bits(drain_col_t)),
      .DEPTH(CHK_FIFO_DEPTH)
  ) u_chk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(chk_push_ready),
      .push_data (dec_drain),
      .pop_valid (disp_chk_col_valid),
      .pop_ready (chk_disp_col_ready),
      .pop_data  (disp_chk_col),
      .count     (chk_count)
  );

  // payload word index
  assign info_cols = dec_drain.geom.n_cols - COL_W'(dec_drain.geom.m_rows);
  assign is_info = dec_drain.col < info_cols;
  assign raw_lo = dec_drain.geom.z512 ? {dec_drain.col, 1'b0} : {1'b0, dec_drain.col};
  assign raw_hi = {raw_lo[RAW_W-1:1], 1'b1};
  assign shorten = RAW_W'(dec_drain.geom.shorten);
  assign write_lo = is_info && raw_lo >= shorten;
  assign write_hi = is_info && dec_drain.geom.z512 && raw_hi >= shorten;
  assign addr_lo = raw_lo - shorten;
  assign addr_hi = raw_hi - shorten;
  assign beats = dec_drain.geom.z512 ?
      OUT_BEAT_W'({info_cols, 1'b0}) - OUT_BEAT_W'(dec_drain.geom.shorten) :
      OUT_BEAT_W'(info_cols) - OUT_BEAT_W'(dec_drain.geom.shorten);

  // drain control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      cols_done_q <= 1'b0;
      buf_q <= '0;
    end else if (drain_start_valid) begin
      busy_q <= 1'b1;
      cols_done_q <= 1'b0;
      buf_q <= drain_start_buf;
    end else begin
      if (chk_disp_verdict_valid) begin
        busy_q <= 1'b0;
      end
      if (take && dec_drain.last) begin
        cols_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && dec_drain.last) begin
      corrected_q <= dec_drain.corrected;
    end
  end

  // buffer writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      write_valid_s1  <= 1'b0;
    end else begin
      pending_valid_q <= take && write_lo && write_hi;
      write_valid_s1  <= pending_valid_q || (take && (write_lo || write_hi));
    end
  end

  always_ff @(posedge clk) begin
    if (take && write_lo && write_hi) begin
      pending_addr_q <= addr_hi[OBUF_ADDR_W-1:0];
      pending_data_q <= dec_drain.bits[Z_HALF+:Z_HALF];
    end
    if (pending_valid_q) begin
      write_addr_s1 <= pending_addr_q;
      write_data_s1 <= pending_data_q;
    end else if (take && write_lo) begin
      write_addr_s1 <= addr_lo[OBUF_ADDR_W-1:0];
      write_data_s1 <= dec_drain.bits[0+:Z_HALF];
    end else if (take && write_hi) begin
      write_addr_s1 <= addr_hi[OBUF_ADDR_W-1:0];
      write_data_s1 <= dec_drain.bits[Z_HALF+:Z_HALF];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_valid_s1 <= 1'b0;
      end_valid_s1   <= 1'b0;
    end else begin
      beats_valid_s1 <= take && dec_drain.first;
      end_valid_s1   <= take && dec_drain.last;
    end
  end

  always_ff @(posedge clk) begin
    if (take && dec_drain.first) begin
      beats_s1 <= beats;
    end
  end

  assign obuf_write_valid = write_valid_s1;
  assign obuf_write_buf = buf_q;
  assign obuf_write_addr = write_addr_s1;
  assign obuf_write_data = write_data_s1;
  assign obuf_beats_valid = beats_valid_s1;
  assign obuf_beats_buf = buf_q;
  assign obuf_beats = beats_s1;
  assign drain_busy = busy_q;
  assign drain_end_valid = end_valid_s1;

  // check report
  assign obuf_checked_valid = chk_disp_verdict_valid;
  assign obuf_checked_buf = buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= chk_disp_verdict_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chk_disp_verdict_valid) begin
      check_q <= '{
          tag: chk_disp_verdict.tag,
          pass: chk_disp_verdict.syn_zero && chk_disp_verdict.crc_ok,
          syn_zero: chk_disp_verdict.syn_zero,
          crc_ok: chk_disp_verdict.crc_ok,
          weight: chk_disp_verdict.weight,
          corrected: corrected_q,
          out_buf: buf_q
      };
    end
  end

  assign disp_seq_check_valid = check_valid_q;
  assign disp_seq_check = check_q;

endmodule
