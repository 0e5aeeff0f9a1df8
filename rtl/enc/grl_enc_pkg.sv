package grl_enc_pkg;

  import grl_pkg::*;

  localparam int unsigned ENC_SETS = 2;
  localparam int unsigned ENC_COPIES = 2;
  localparam int unsigned COL_SLOTS = 1 << COL_W;

  // code fields an encode needs, kept per copy and per accumulator set
  typedef struct packed {
    logic z512;
    logic [M_ROWS_W-1:0] m_rows;
    logic [COL_W-1:0] n_cols;
    logic [SHORTEN_W-1:0] shorten;
    logic [ROW_W-1:0] parity_mid;
    logic [SHIFT_W-1:0] parity_shift;
  } enc_code_t;

  // circulants of one block column, indexed by base row
  typedef struct packed {
    logic [M_MAX-1:0] present;
    logic [M_MAX-1:0][SHIFT_W-1:0] shift;
  } col_edges_t;

  // crc share of an input column
  localparam int unsigned CRC_MODE_W = 3;

  typedef enum logic [CRC_MODE_W-1:0] {
    CRC_SKIP,
    CRC_LOWER,
    CRC_UPPER,
    CRC_FULL,
    CRC_TAIL_LOWER,
    CRC_TAIL_UPPER,
    CRC_TAIL_FULL
  } crc_mode_e;

endpackage
