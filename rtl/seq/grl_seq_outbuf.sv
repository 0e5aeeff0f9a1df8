module grl_seq_outbuf
  import grl_pkg::*;
  import grl_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_entry_t [TAGS-1:0] entry,
    input logic       [TAGS-1:0] abort_now,

    output logic [TAGS-1:0] outbuf_issue,
    output logic            outbuf_issue_write,

    output logic        seq_disp_outbuf_valid,
    output outbuf_cmd_t seq_disp_outbuf,
    input  logic        disp_seq_outbuf_ready
);

  logic [TAGS-1:0] pending;
  logic [TAGS-1:0] buffer_bit;
  logic [TAGS-1:0] write_bit;
  logic [TAGS-1:0] grant;
  logic [TAG_W-1:0] grant_index;
  logic grant_valid;
  logic load;
  logic cmd_valid_q;
  outbuf_cmd_t cmd_q;
  outbuf_cmd_t built;

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      pending[tag] = entry[tag].outbuf_pending;
      buffer_bit[tag] = entry[tag].out_buf;
      write_bit[tag] = entry[tag].outbuf_write && !abort_now[tag];
    end
  end

  assign load = !cmd_valid_q || disp_seq_outbuf_ready;
  assign outbuf_issue = grant & {TAGS{load}};

  grl_seq_rr #(
      .WIDTH(TAGS)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pending),
      .advance    (load),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // one-hot select of the two command bits
  // an abort on its way into the table turns a write into a free, so no
  // payload write starts after the abort
  always_comb begin
    built = '0;
    built.tag = grant_index;
    built.out_buf = |(grant & buffer_bit);
    built.write = |(grant & write_bit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (load) begin
      cmd_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && grant_valid) begin
      cmd_q <= built;
    end
  end

  assign outbuf_issue_write = built.write;
  assign seq_disp_outbuf_valid = cmd_valid_q;
  assign seq_disp_outbuf = cmd_q;

endmodule
