module grl_enc
  import grl_pkg::*;
  import grl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // jobs, each taking an accumulator set
    input  logic     hif_enc_job_valid,
    input  enc_job_t hif_enc_job,
    output logic     enc_hif_job_ready,

    // information columns of the jobs in order
    input  logic     hif_enc_col_valid,
    input  enc_col_t hif_enc_col,
    output logic     enc_hif_col_ready,

    // crc and parity columns
    output logic     enc_hif_out_valid,
    output enc_out_t enc_hif_out,
    input  logic     hif_enc_out_ready,

    // code table client
    output logic          enc_ct_load_valid,
    output ct_load_req_t  enc_ct_load_req,
    input  logic          ct_enc_load_ready,
    input  logic          ct_enc_beat_valid,
    input  ct_load_beat_t ct_enc_beat,
    input  code_rec_t     ct_enc_rec,
    input  logic          ct_enc_inval_valid,
    input  logic          ct_enc_inval_bank
);

  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'h82F63B78;
  localparam logic [CRC_BITS-1:0] CRC_INIT = '1;
  localparam logic [CRC_BITS-1:0] CRC_XOR_OUT = '1;
  localparam int unsigned TAIL_W = Z_HALF - CRC_BITS;

  // set pointers and copy indexes are one bit
  if (ENC_COPIES != 2 || ENC_SETS != 2) begin : g_sets_check
    $error("grl_enc keeps exactly two code copies and two accumulator sets");
  end

  // sets and copies
  logic [ENC_SETS-1:0] set_busy_q;
  logic [ENC_SETS-1:0] set_filling_q;
  logic [ENC_SETS-1:0] set_full_q;
  logic [ENC_SETS-1:0] set_drop_q;
  logic [ENC_SETS-1:0] set_copy_q;
  logic [ENC_SETS-1:0][TAG_W-1:0] set_tag_q;
  enc_code_t [ENC_SETS-1:0] set_code_q;
  logic [ENC_SETS-1:0][CRC_BITS-1:0] set_crc_q;
  logic reserve_ptr_q;
  logic fill_ptr_q;
  logic parity_ptr_q;

  logic lookup_hit;
  logic lookup_copy;
  logic load_busy;
  logic load_start;
  logic [ENC_COPIES-1:0] copy_in_use;
  enc_code_t [ENC_COPIES-1:0] copy_code;
  logic job_accept;

  // column pipeline
  logic col_accept;
  logic fill_z512;
  logic [SHORTEN_W-1:0] fill_shorten;
  logic [COL_W:0] col_half;
  logic upper_only;
  logic below_start;
  crc_mode_e crc_mode;
  logic [Z_MAX-1:0] col_bits;
  col_edges_t read_edges;

  logic valid_s1;
  logic set_s1;
  logic first_s1;
  logic last_s1;
  logic drop_s1;
  logic z512_s1;
  crc_mode_e mode_s1;
  logic [Z_MAX-1:0] bits_s1;
  logic [CRC_BITS-1:0] crc_q;
  logic [CRC_BITS-1:0] crc_base;
  logic [CRC_BITS-1:0] crc_half;
  logic [CRC_BITS-1:0] crc_full;
  logic [CRC_BITS-1:0] crc_tail_in;
  logic [CRC_BITS-1:0] crc_tail;
  logic [CRC_BITS-1:0] crc_next;
  logic [Z_HALF-1:0] half_bits;
  logic tail_s1;
  logic [Z_MAX-1:0] bits_crc;

  logic valid_s2;
  logic set_s2;
  logic last_s2;
  logic drop_s2;
  logic z512_s2;
  logic [M_MAX-1:0] present_s2;
  logic [M_MAX-1:0][SHIFT_W-1:0] shift_s2;
  logic [Z_MAX-1:0] bits_s2;
  logic valid_s3;
  logic set_s3;
  logic last_s3;
  logic drop_s3;
  logic valid_s4;
  logic set_s4;
  logic last_s4;
  logic drop_s4;
  logic [M_MAX-1:0] rotated_valid;
  logic [M_MAX-1:0][Z_MAX-1:0] rotated;

  // accumulators
  logic [ENC_SETS-1:0][M_MAX-1:0][Z_MAX-1:0] acc_q;
  logic [ENC_SETS-1:0][M_MAX-1:0] fresh_q;
  logic [ENC_SETS-1:0][M_MAX-1:0][Z_MAX-1:0] acc_rows;

  // parity
  logic parity_start;
  logic parity_idle;
  logic parity_done;
  logic parity_done_set;

  // job reservation
  // sets are taken and freed in job order
  always_comb begin
    for (int unsigned copy = 0; copy < ENC_COPIES; copy++) begin
      copy_in_use[copy] = 1'b0;
      for (int unsigned set = 0; set < ENC_SETS; set++) begin
        copy_in_use[copy] |= set_busy_q[set] && (set_copy_q[set] == copy[0]);
      end
    end
  end

  assign enc_hif_job_ready = !set_busy_q[reserve_ptr_q] && lookup_hit;
  assign job_accept = hif_enc_job_valid && enc_hif_job_ready;
  assign load_start = hif_enc_job_valid && !set_busy_q[reserve_ptr_q] && !lookup_hit && !load_busy;

  grl_enc_copies u_copies (
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_code       (hif_enc_job.code),
      .lookup_hit        (lookup_hit),
      .lookup_copy       (lookup_copy),
      .load_start        (load_start),
      .load_busy         (load_busy),
      .use_valid         (job_accept),
      .use_copy          (lookup_copy),
      .copy_in_use       (copy_in_use),
      .copy_code         (copy_code),
      .read_enable       (col_accept),
      .read_copy         (set_copy_q[fill_ptr_q]),
      .read_col          (hif_enc_col.col),
      .read_edges        (read_edges),
      .enc_ct_load_valid (enc_ct_load_valid),
      .enc_ct_load_req   (enc_ct_load_req),
      .ct_enc_load_ready (ct_enc_load_ready),
      .ct_enc_beat_valid (ct_enc_beat_valid),
      .ct_enc_beat       (ct_enc_beat),
      .ct_enc_rec        (ct_enc_rec),
      .ct_enc_inval_valid(ct_enc_inval_valid),
      .ct_enc_inval_bank (ct_enc_inval_bank)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q <= '0;
      set_filling_q <= '0;
      set_full_q <= '0;
      set_drop_q <= '0;
      set_copy_q <= '0;
      reserve_ptr_q <= 1'b0;
      fill_ptr_q <= 1'b0;
      parity_ptr_q <= 1'b0;
    end else begin
      if (job_accept) begin
        reserve_ptr_q <= !reserve_ptr_q;
      end
      if (col_accept && hif_enc_col.last) begin
        fill_ptr_q <= !fill_ptr_q;
      end
      if (parity_start) begin
        parity_ptr_q <= !parity_ptr_q;
      end
      for (int unsigned set = 0; set < ENC_SETS; set++) begin
        if (job_accept && (reserve_ptr_q == set[0])) begin
          set_busy_q[set] <= 1'b1;
          set_filling_q[set] <= 1'b1;
          set_copy_q[set] <= lookup_copy;
        end else if (parity_done && (parity_done_set == set[0])) begin
          set_busy_q[set] <= 1'b0;
        end
        if (col_accept && hif_enc_col.last && (fill_ptr_q == set[0])) begin
          set_filling_q[set] <= 1'b0;
        end
        if (valid_s4 && last_s4 && (set_s4 == set[0])) begin
          set_full_q[set] <= 1'b1;
          set_drop_q[set] <= drop_s4;
        end else if (parity_start && (parity_ptr_q == set[0])) begin
          set_full_q[set] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned set = 0; set < ENC_SETS; set++) begin
      if (job_accept && (reserve_ptr_q == set[0])) begin
        set_tag_q[set]  <= hif_enc_job.tag;
        set_code_q[set] <= copy_code[lookup_copy];
      end
    end
  end

  // column intake
  // lanes above Z and below S are cleared, and the column's crc share is classified
  assign col_accept = hif_enc_col_valid && enc_hif_col_ready;
  assign enc_hif_col_ready = set_filling_q[fill_ptr_q];
  assign fill_z512 = set_code_q[fill_ptr_q].z512;
  assign fill_shorten = set_code_q[fill_ptr_q].shorten;
  assign col_half = {hif_enc_col.col, 1'b0};

  always_comb begin
    col_bits = hif_enc_col.bits;
    upper_only = 1'b0;
    below_start = 1'b0;
    if (!fill_z512) begin
      col_bits[Z_MAX-1:Z_HALF] = '0;
      below_start = (hif_enc_col.col < COL_W'(fill_shorten));
    end else begin
      upper_only  = (col_half + 1'b1 == (COL_W + 1)'(fill_shorten));
      below_start = (col_half + 1'b1 < (COL_W + 1)'(fill_shorten));
    end
    if (upper_only) begin
      col_bits[Z_HALF-1:0] = '0;
    end
    if (below_start) begin
      col_bits = '0;
    end

    if (hif_enc_col.drop || below_start) begin
      crc_mode = CRC_SKIP;
    end else if (hif_enc_col.last) begin
      if (!fill_z512) begin
        crc_mode = CRC_TAIL_LOWER;
      end else begin
        crc_mode = upper_only ? CRC_TAIL_UPPER : CRC_TAIL_FULL;
      end
    end else if (!fill_z512) begin
      crc_mode = CRC_LOWER;
    end else begin
      crc_mode = upper_only ? CRC_UPPER : CRC_FULL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= col_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (col_accept) begin
      set_s1   <= fill_ptr_q;
      first_s1 <= hif_enc_col.first;
      last_s1  <= hif_enc_col.last;
      drop_s1  <= hif_enc_col.drop;
      z512_s1  <= fill_z512;
      mode_s1  <= crc_mode;
      bits_s1  <= col_bits;
    end
  end

  // crc-32c over the payload, with the crc field itself replaced
  assign crc_base = first_s1 ? CRC_INIT : crc_q;
  assign half_bits = (mode_s1 == CRC_UPPER) ? bits_s1[Z_MAX-1:Z_HALF] : bits_s1[Z_HALF-1:0];
  assign crc_tail_in = (mode_s1 == CRC_TAIL_FULL) ? crc_half : crc_base;

  grl_chk_crc_net #(
      .DATA_W(Z_HALF),
      .CRC_W (CRC_BITS),
      .POLY  (CRC_POLY)
  ) u_crc_half (
      .crc_in (crc_base),
      .data   (half_bits),
      .crc_out(crc_half)
  );

  grl_chk_crc_net #(
      .DATA_W(Z_MAX),
      .CRC_W (CRC_BITS),
      .POLY  (CRC_POLY)
  ) u_crc_full (
      .crc_in (crc_base),
      .data   (bits_s1),
      .crc_out(crc_full)
  );

  // at Z_HALF equal to the crc width the last column holds the crc alone, so the tail adds
  // no payload and its net is left out
  if (TAIL_W > 0) begin : g_crc_tail
    logic [TAIL_W-1:0] tail_bits;

    assign tail_bits = (mode_s1 == CRC_TAIL_LOWER) ? bits_s1[TAIL_W-1:0]
                                                   : bits_s1[Z_HALF+TAIL_W-1:Z_HALF];

    grl_chk_crc_net #(
        .DATA_W(TAIL_W),
        .CRC_W (CRC_BITS),
        .POLY  (CRC_POLY)
    ) u_crc_tail (
        .crc_in (crc_tail_in),
        .data   (tail_bits),
        .crc_out(crc_tail)
    );
  end else begin : g_crc_tail_empty
    assign crc_tail = crc_tail_in;
  end

  assign tail_s1 = (mode_s1 == CRC_TAIL_LOWER) || (mode_s1 == CRC_TAIL_UPPER)
      || (mode_s1 == CRC_TAIL_FULL);

  always_comb begin
    unique case (mode_s1)
      CRC_LOWER, CRC_UPPER: crc_next = crc_half;
      CRC_FULL: crc_next = crc_full;
      CRC_TAIL_LOWER, CRC_TAIL_UPPER, CRC_TAIL_FULL: crc_next = crc_tail;
      default: crc_next = crc_base;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
    end else if (valid_s1) begin
      crc_q <= crc_next;
    end
  end

  // the crc field takes the last 32 lanes of the last information column
  always_comb begin
    bits_crc = bits_s1;
    if (tail_s1) begin
      if (z512_s1) begin
        bits_crc[Z_MAX-1:Z_MAX-CRC_BITS] = crc_tail ^ CRC_XOR_OUT;
      end else begin
        bits_crc[Z_HALF-1:Z_HALF-CRC_BITS] = crc_tail ^ CRC_XOR_OUT;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned set = 0; set < ENC_SETS; set++) begin
      if (valid_s1 && tail_s1 && (set_s1 == set[0])) begin
        set_crc_q[set] <= crc_tail ^ CRC_XOR_OUT;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      set_s2 <= set_s1;
      last_s2 <= last_s1;
      drop_s2 <= drop_s1;
      z512_s2 <= z512_s1;
      present_s2 <= drop_s1 ? '0 : read_edges.present;
      shift_s2 <= read_edges.shift;
      bits_s2 <= bits_crc;
    end
    if (valid_s2) begin
      set_s3  <= set_s2;
      last_s3 <= last_s2;
      drop_s3 <= drop_s2;
    end
    if (valid_s3) begin
      set_s4  <= set_s3;
      last_s4 <= last_s3;
      drop_s4 <= drop_s3;
    end
  end

  // one shifter per row into column alignment of the row
  for (genvar row = 0; row < M_MAX; row++) begin : g_row
    grl_cshift u_shift (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_s2 && present_s2[row]),
        .in_z512  (z512_s2),
        .in_amount(shift_s2[row]),
        .in_data  (bits_s2),
        .out_valid(rotated_valid[row]),
        .out_data (rotated[row])
    );
  end

  // accumulators, a fresh row reads as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      for (int unsigned set = 0; set < ENC_SETS; set++) begin
        for (int unsigned row = 0; row < M_MAX; row++) begin
          if (job_accept && (reserve_ptr_q == set[0])) begin
            fresh_q[set][row] <= 1'b1;
          end else if (valid_s4 && rotated_valid[row] && (set_s4 == set[0])) begin
            fresh_q[set][row] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned set = 0; set < ENC_SETS; set++) begin
      for (int unsigned row = 0; row < M_MAX; row++) begin
        if (valid_s4 && rotated_valid[row] && (set_s4 == set[0])) begin
          acc_q[set][row] <= acc_rows[set][row] ^ rotated[row];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < ENC_SETS; set++) begin
      for (int unsigned row = 0; row < M_MAX; row++) begin
        acc_rows[set][row] = fresh_q[set][row] ? '0 : acc_q[set][row];
      end
    end
  end

  // back-substitution of a full set, then its columns leave in order
  assign parity_start = set_full_q[parity_ptr_q] && parity_idle;

  grl_enc_parity u_parity (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (parity_start),
      .start_set        (parity_ptr_q),
      .start_drop       (set_drop_q[parity_ptr_q]),
      .idle             (parity_idle),
      .set_code         (set_code_q),
      .set_tag          (set_tag_q),
      .set_crc          (set_crc_q),
      .acc_rows         (acc_rows),
      .done_valid       (parity_done),
      .done_set         (parity_done_set),
      .enc_hif_out_valid(enc_hif_out_valid),
      .enc_hif_out      (enc_hif_out),
      .hif_enc_out_ready(hif_enc_out_ready)
  );

endmodule
