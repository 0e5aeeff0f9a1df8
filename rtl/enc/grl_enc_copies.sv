module grl_enc_copies
  import grl_pkg::*;
  import grl_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lookup, and load of a missing code into a copy that no set uses
    input  code_ref_t                  lookup_code,
    output logic                       lookup_hit,
    output logic                       lookup_copy,
    input  logic                       load_start,
    output logic                       load_busy,
    input  logic                       use_valid,
    input  logic                       use_copy,
    input  logic      [ENC_COPIES-1:0] copy_in_use,
    output enc_code_t [ENC_COPIES-1:0] copy_code,

    // column table, data one cycle after the enable
    input  logic                   read_enable,
    input  logic                   read_copy,
    input  logic       [COL_W-1:0] read_col,
    output col_edges_t             read_edges,

    // code table client
    output logic          enc_ct_load_valid,
    output ct_load_req_t  enc_ct_load_req,
    input  logic          ct_enc_load_ready,
    input  logic          ct_enc_beat_valid,
    // edges are placed by column and row, so the beat's index and first flag are unused
    // only the fields an encode needs are read from the record
    // verilator lint_off UNUSEDSIGNAL
    input  ct_load_beat_t ct_enc_beat,
    input  code_rec_t     ct_enc_rec,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          ct_enc_inval_valid,
    input  logic          ct_enc_inval_bank
);

  localparam int unsigned RAM_DEPTH = ENC_COPIES * COL_SLOTS;

  localparam int unsigned LOAD_STATE_W = 2;

  typedef enum logic [LOAD_STATE_W-1:0] {
    LOAD_IDLE,
    LOAD_REQUEST,
    LOAD_BEATS
  } load_state_e;

  typedef struct packed {
    logic valid;
    code_ref_t code;
  } copy_tag_t;

  copy_tag_t [ENC_COPIES-1:0] tag_q;
  logic [ENC_COPIES-1:0] hit;
  logic recent_q;
  logic victim;

  load_state_e load_state_q;
  logic load_copy_q;
  code_ref_t load_code_q;
  logic load_stale_q;
  logic beat_take;
  logic load_done;
  logic load_invalidated;
  edge_t beat_edge;
  col_edges_t column_q;
  col_edges_t column_next;

  // lookup
  always_comb begin
    for (int unsigned copy = 0; copy < ENC_COPIES; copy++) begin
      hit[copy] = tag_q[copy].valid && (tag_q[copy].code == lookup_code);
    end
  end

  assign lookup_hit  = |hit;
  assign lookup_copy = hit[1];
  assign load_busy   = (load_state_q != LOAD_IDLE);

  // victim choice
  // a copy in use is never chosen, and an empty copy goes before the older one
  always_comb begin
    if (copy_in_use[0]) begin
      victim = 1'b1;
    end else if (copy_in_use[1]) begin
      victim = 1'b0;
    end else if (!tag_q[0].valid) begin
      victim = 1'b0;
    end else if (!tag_q[1].valid) begin
      victim = 1'b1;
    end else begin
      victim = !recent_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_q <= 1'b0;
    end else if (use_valid) begin
      recent_q <= use_copy;
    end
  end

  // load sequence
  assign beat_take = ct_enc_beat_valid && (ct_enc_beat.client == CT_CLIENT_W'(CT_CLIENT_ENC))
      && (load_state_q != LOAD_IDLE);
  assign load_done = beat_take && ct_enc_beat.last;
  assign load_invalidated = ct_enc_inval_valid && (ct_enc_inval_bank == load_code_q.bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_IDLE: begin
          if (load_start) begin
            load_state_q <= LOAD_REQUEST;
          end
        end
        LOAD_REQUEST: begin
          if (load_done) begin
            load_state_q <= LOAD_IDLE;
          end else if (ct_enc_load_ready) begin
            load_state_q <= LOAD_BEATS;
          end
        end
        default: begin
          if (load_done) begin
            load_state_q <= LOAD_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_copy_q  <= 1'b0;
      load_code_q  <= '0;
      load_stale_q <= 1'b0;
    end else if (load_start && !load_busy) begin
      load_copy_q  <= victim;
      load_code_q  <= lookup_code;
      load_stale_q <= 1'b0;
    end else if (load_invalidated) begin
      load_stale_q <= 1'b1;
    end
  end

  assign enc_ct_load_valid = (load_state_q == LOAD_REQUEST);
  assign enc_ct_load_req   = '{code: load_code_q, list: LIST_COLUMN};

  // copy tags
  // a bank write invalidates its copies, and a load that saw one stays invalid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      for (int unsigned copy = 0; copy < ENC_COPIES; copy++) begin
        if (load_start && !load_busy && (victim == copy[0])) begin
          tag_q[copy].valid <= 1'b0;
        end else if (load_done && (load_copy_q == copy[0])) begin
          tag_q[copy].valid <= !load_stale_q && !load_invalidated;
          tag_q[copy].code  <= load_code_q;
        end else if (ct_enc_inval_valid && (tag_q[copy].code.bank == ct_enc_inval_bank)) begin
          tag_q[copy].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned copy = 0; copy < ENC_COPIES; copy++) begin
      if (load_done && (load_copy_q == copy[0])) begin
        copy_code[copy].z512 <= ct_enc_rec.z512;
        copy_code[copy].m_rows <= ct_enc_rec.m_rows;
        copy_code[copy].n_cols <= ct_enc_rec.n_cols;
        copy_code[copy].shorten <= ct_enc_rec.shorten;
        copy_code[copy].parity_mid <= ct_enc_rec.parity_mid;
        copy_code[copy].parity_shift <= ct_enc_rec.parity_shift;
      end
    end
  end

  // edges of a column gather by row and are written at the column's last edge
  assign beat_edge = ct_enc_beat.edge_entry;

  always_comb begin
    column_next = column_q;
    column_next.present[beat_edge.row] = 1'b1;
    column_next.shift[beat_edge.row] = beat_edge.shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
    end else if (load_start && !load_busy) begin
      column_q <= '0;
    end else if (beat_take) begin
      column_q <= beat_edge.last ? '0 : column_next;
    end
  end

  grl_ram_1r1w #(
      .WIDTH($bits(col_edges_t)),
      .DEPTH(RAM_DEPTH)
  ) u_column_ram (
      .clk         (clk),
      .write_enable(beat_take && beat_edge.last),
      .write_addr  ({load_copy_q, beat_edge.col}),
      .write_data  (column_next),
      .read_enable (read_enable),
      .read_addr   ({read_copy, read_col}),
      .read_data   (read_edges)
  );

endmodule
