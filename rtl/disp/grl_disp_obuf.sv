module grl_disp_obuf
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input logic                 alloc_valid,
    input logic [OUT_BUF_W-1:0] alloc_buf,
    input logic [    TAG_W-1:0] alloc_tag,

    input logic                   obuf_write_valid,
    input logic [  OUT_BUF_W-1:0] obuf_write_buf,
    input logic [OBUF_ADDR_W-1:0] obuf_write_addr,
    input logic [OBUF_WORD_W-1:0] obuf_write_data,

    input logic                  obuf_beats_valid,
    input logic [ OUT_BUF_W-1:0] obuf_beats_buf,
    input logic [OUT_BEAT_W-1:0] obuf_beats,

    input logic                 obuf_checked_valid,
    input logic [OUT_BUF_W-1:0] obuf_checked_buf,

    input  logic        seq_disp_outbuf_valid,
    // the command's tag and the done's error flag are for the checker and the sequencer
    // verilator lint_off UNUSEDSIGNAL
    input  outbuf_cmd_t seq_disp_outbuf,
    output logic        disp_seq_outbuf_ready,

    output logic    disp_hif_wr_cmd_valid,
    output wr_cmd_t disp_hif_wr_cmd,
    input  logic    hif_disp_wr_cmd_ready,

    output logic     disp_hif_wr_beat_valid,
    output wr_beat_t disp_hif_wr_beat,
    input  logic     hif_disp_wr_beat_ready,

    input logic     hif_wr_done_valid,
    input wr_done_t hif_wr_done,
    // verilator lint_on UNUSEDSIGNAL

    output obuf_state_e [OUT_BUFS-1:0]            obuf_state,
    output logic        [OUT_BUFS-1:0][TAG_W-1:0] obuf_tag,
    output logic        [OUT_BUFS-1:0]            obuf_free
);

  obuf_state_e [OUT_BUFS-1:0] state_q;
  logic [OUT_BUFS-1:0][TAG_W-1:0] tag_q;
  logic [OUT_BUFS-1:0][OUT_BEAT_W-1:0] beats_q;

  logic cmd_take;
  logic [OUT_BUFS-1:0] queued;
  logic queued_any;
  logic [OUT_BUF_W-1:0] queued_pick;

  eng_state_e eng_state_q;
  logic [OUT_BUF_W-1:0] eng_buf_q;
  logic [OBUF_ADDR_W-1:0] read_addr_q;
  logic [OBUF_ADDR_W-1:0] read_last_addr_q;
  logic read_issue;
  logic read_last;
  logic read_valid_s1;
  logic read_last_s1;

  logic wr_cmd_valid_q;
  wr_cmd_t wr_cmd_q;

  logic [OUT_BUFS-1:0][OBUF_WORD_W-1:0] ram_read_data;
  wr_beat_t beat_push_data;
  // reads are issued only against free slots, so push_ready is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic beat_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [BEAT_COUNT_W-1:0] beat_count;

  assign obuf_state = state_q;
  assign obuf_tag = tag_q;

  assign disp_seq_outbuf_ready = port_enable;
  assign cmd_take = seq_disp_outbuf_valid && disp_seq_outbuf_ready;

  // buffer table
  for (genvar i = 0; i < OUT_BUFS; i++) begin : g_buf
    logic alloc_hit;
    logic checked_hit;
    logic cmd_hit;
    logic start_hit;
    logic done_hit;

    assign obuf_free[i] = state_q[i] == OBUF_FREE;
    assign queued[i] = state_q[i] == OBUF_QUEUED;
    assign alloc_hit = alloc_valid && alloc_buf == OUT_BUF_W'(i);
    assign checked_hit = obuf_checked_valid && obuf_checked_buf == OUT_BUF_W'(i);
    assign cmd_hit = cmd_take && seq_disp_outbuf.out_buf == OUT_BUF_W'(i);
    assign start_hit = eng_state_q == ENG_IDLE && queued_any && queued_pick == OUT_BUF_W'(i);
    assign done_hit = hif_wr_done_valid && hif_wr_done.tag == tag_q[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[i] <= OBUF_FREE;
        tag_q[i]   <= '0;
      end else begin
        unique case (state_q[i])
          OBUF_FREE: begin
            if (alloc_hit) begin
              state_q[i] <= OBUF_FILL;
              tag_q[i]   <= alloc_tag;
            end
          end
          OBUF_FILL: begin
            if (checked_hit) begin
              state_q[i] <= OBUF_CHECKED;
            end
          end
          OBUF_CHECKED: begin
            if (cmd_hit) begin
              state_q[i] <= seq_disp_outbuf.write ? OBUF_QUEUED : OBUF_FREE;
            end
          end
          OBUF_QUEUED: begin
            if (start_hit) begin
              state_q[i] <= OBUF_WRITE;
            end
          end
          OBUF_WRITE: begin
            if (read_issue && read_last && eng_buf_q == OUT_BUF_W'(i)) begin
              state_q[i] <= OBUF_WAIT;
            end
          end
          OBUF_WAIT: begin
            if (done_hit) begin
              state_q[i] <= OBUF_FREE;
            end
          end
          default: begin
            state_q[i] <= OBUF_FREE;
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (obuf_beats_valid && obuf_beats_buf == OUT_BUF_W'(i)) begin
        beats_q[i] <= obuf_beats;
      end
    end

    grl_ram_1r1w #(
        .WIDTH(OBUF_WORD_W),
        .DEPTH(OBUF_DEPTH)
    ) u_ram (
        .clk         (clk),
        .write_enable(obuf_write_valid && obuf_write_buf == OUT_BUF_W'(i)),
        .write_addr  (obuf_write_addr),
        .write_data  (obuf_write_data),
        .read_enable (read_issue && eng_buf_q == OUT_BUF_W'(i)),
        .read_addr   (read_addr_q),
        .read_data   (ram_read_data[i])
    );
  end

  always_comb begin
    queued_any  = 1'b0;
    queued_pick = '0;
    for (int i = OUT_BUFS - 1; i >= 0; i--) begin
      if (queued[i]) begin
        queued_any  = 1'b1;
        queued_pick = OUT_BUF_W'(i);
      end
    end
  end

  // write engine
  // reads are issued against free beat fifo slots, counting the one in the
  // ram, so host backpressure never reaches the ram read enable
  assign read_issue = eng_state_q == ENG_READ &&
      ((BEAT_COUNT_W + 1)'(beat_count) + (BEAT_COUNT_W + 1)'(read_valid_s1)) <
      (BEAT_COUNT_W + 1)'(BEAT_FIFO_DEPTH);
  assign read_last = read_addr_q == read_last_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q <= ENG_IDLE;
      eng_buf_q <= '0;
      read_addr_q <= '0;
      read_last_addr_q <= '0;
      wr_cmd_valid_q <= 1'b0;
      wr_cmd_q <= '0;
    end else begin
      unique case (eng_state_q)
        ENG_IDLE: begin
          if (queued_any) begin
            eng_state_q <= ENG_CMD;
            eng_buf_q <= queued_pick;
            read_addr_q <= '0;
            read_last_addr_q <= OBUF_ADDR_W'(beats_q[queued_pick] - 1'b1);
            wr_cmd_valid_q <= 1'b1;
            wr_cmd_q <= '{tag: tag_q[queued_pick], beats: beats_q[queued_pick]};
          end
        end
        ENG_CMD: begin
          if (hif_disp_wr_cmd_ready) begin
            eng_state_q <= ENG_READ;
            wr_cmd_valid_q <= 1'b0;
          end
        end
        ENG_READ: begin
          if (read_issue) begin
            read_addr_q <= read_addr_q + 1'b1;
            if (read_last) begin
              eng_state_q <= ENG_FLUSH;
            end
          end
        end
        ENG_FLUSH: begin
          if (beat_count == '0 && !read_valid_s1) begin
            eng_state_q <= ENG_IDLE;
          end
        end
        default: begin
          eng_state_q <= ENG_IDLE;
        end
      endcase
    end
  end

  assign disp_hif_wr_cmd_valid = wr_cmd_valid_q;
  assign disp_hif_wr_cmd = wr_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_last_s1  <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue;
      read_last_s1  <= read_issue && read_last;
    end
  end

  // beat skid
  assign beat_push_data = '{last: read_last_s1, data: ram_read_data[eng_buf_q]};

  grl_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_s1),
      .push_ready(beat_push_ready),
      .push_data (beat_push_data),
      .pop_valid (disp_hif_wr_beat_valid),
      .pop_ready (hif_disp_wr_beat_ready),
      .pop_data  (disp_hif_wr_beat),
      .count     (beat_count)
  );

endmodule
