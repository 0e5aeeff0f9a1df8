module grl_enc_parity
  import grl_pkg::*;
  import grl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // a full set to emit
    input  logic start_valid,
    input  logic start_set,
    input  logic start_drop,
    output logic idle,

    input enc_code_t [ENC_SETS-1:0]                          set_code,
    input logic      [ENC_SETS-1:0][   TAG_W-1:0]            set_tag,
    input logic      [ENC_SETS-1:0][CRC_BITS-1:0]            set_crc,
    input logic      [ENC_SETS-1:0][   M_MAX-1:0][Z_MAX-1:0] acc_rows,

    // the set is free once its last column is taken
    output logic done_valid,
    output logic done_set,

    output logic     enc_hif_out_valid,
    output enc_out_t enc_hif_out,
    input  logic     hif_enc_out_ready
);

  logic busy_q;
  logic set_q;
  logic drop_q;
  logic current_valid_q;
  logic [ROW_W-1:0] index_q;
  logic [Z_MAX-1:0] current_q;
  logic [Z_MAX-1:0] p0_q;
  logic rotate_start_q;
  logic rotate_ready_q;
  logic rotate_valid;
  logic [Z_MAX-1:0] rotate_data;

  logic out_valid_q;
  logic out_set_q;
  enc_out_t out_q;

  logic code_z512;
  logic [M_ROWS_W-1:0] code_m_rows;
  logic [ROW_W-1:0] code_mid;
  logic [SHIFT_W-1:0] code_shift;
  logic [Z_MAX-1:0] sum;
  logic [Z_MAX-1:0] p1;
  logic [Z_MAX-1:0] row_next;
  logic p1_ready;
  logic out_slot;
  logic advance;
  logic current_last;

  assign code_z512 = set_code[set_q].z512;
  assign code_m_rows = set_code[set_q].m_rows;
  assign code_mid = set_code[set_q].parity_mid;
  assign code_shift = set_code[set_q].parity_shift;

  // p0 is the sum of every row
  always_comb begin
    sum = '0;
    for (int unsigned row = 0; row < M_MAX; row++) begin
      sum ^= acc_rows[start_set][row];
    end
  end

  // p1 from row 0 and p0 rotated by a, then each column from its neighbour
  assign p1 = acc_rows[set_q][0] ^ rotate_data;
  assign row_next = acc_rows[set_q][index_q] ^ current_q ^ ((index_q == code_mid) ? p0_q : '0);
  assign p1_ready = rotate_ready_q || rotate_valid;

  grl_cshift u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rotate_start_q),
      .in_z512  (code_z512),
      .in_amount(code_shift),
      .in_data  (p0_q),
      .out_valid(rotate_valid),
      .out_data (rotate_data)
  );

  assign idle = !busy_q;
  assign out_slot = !out_valid_q || hif_enc_out_ready;
  assign advance = current_valid_q && out_slot;
  assign current_last = drop_q || (index_q == ROW_W'(code_m_rows - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      current_valid_q <= 1'b0;
      index_q <= '0;
      rotate_start_q <= 1'b0;
      rotate_ready_q <= 1'b0;
    end else begin
      rotate_start_q <= start_valid && !start_drop;
      if (start_valid) begin
        busy_q <= 1'b1;
        current_valid_q <= 1'b1;
        index_q <= '0;
        rotate_ready_q <= 1'b0;
      end else begin
        if (rotate_valid) begin
          rotate_ready_q <= 1'b1;
        end
        if (advance) begin
          if (current_last) begin
            busy_q <= 1'b0;
            current_valid_q <= 1'b0;
          end else begin
            index_q <= index_q + 1'b1;
            current_valid_q <= (index_q != '0) || p1_ready;
          end
        end else if (busy_q && !current_valid_q && p1_ready) begin
          current_valid_q <= 1'b1;
        end
      end
    end
  end

  // accumulator set and drop of the job in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q  <= 1'b0;
      drop_q <= 1'b0;
    end else if (start_valid) begin
      set_q  <= start_set;
      drop_q <= start_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      p0_q <= sum;
      current_q <= sum;
    end else if (advance && !current_last) begin
      current_q <= (index_q == '0) ? p1 : row_next;
    end else if (busy_q && !current_valid_q) begin
      current_q <= p1;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_slot) begin
      out_valid_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_set_q   <= set_q;
      out_q.tag   <= set_tag[set_q];
      out_q.first <= (index_q == '0);
      out_q.last  <= current_last;
      out_q.drop  <= drop_q;
      out_q.crc   <= set_crc[set_q];
      out_q.bits  <= drop_q ? '0 : current_q;
    end
  end

  assign done_valid = out_valid_q && hif_enc_out_ready && out_q.last;
  assign done_set = out_set_q;
  assign enc_hif_out_valid = out_valid_q;
  assign enc_hif_out = out_q;

endmodule
