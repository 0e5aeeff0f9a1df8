package grl_sdec_pkg;

  import grl_pkg::*;

  // lanes and slices
  // a build with fewer lanes than a slice has one slice of all its lanes
  localparam int unsigned SLICE_LANES = (Z_MAX < 64) ? Z_MAX : 64;
  localparam int unsigned SLICES = Z_MAX / SLICE_LANES;
  localparam int unsigned POST_READ_COPIES = 8;

  // message and state widths
  localparam int unsigned MAG_W = C2V_W - 1;
  localparam int unsigned MAG_MAX = (1 << MAG_W) - 1;
  localparam int unsigned K_W = $clog2(ROW_WEIGHT_MAX);
  // the slots are used in turn by a one-bit pointer, so there are exactly two
  localparam int unsigned LAYER_SLOTS = 2;
  localparam int unsigned OPEN_LAYERS_MAX = LAYER_SLOTS + 1;
  localparam int unsigned OPEN_W = $clog2(OPEN_LAYERS_MAX + 1);

  // cycles from the issue of a layer's last edge to its first pop (a1 to a4, move, commit)
  localparam int unsigned PHASE_A_CYCLES = 6;

  // message fifo, as deep as the largest layer plus the words issued behind it in those cycles;
  // a word holds its column until its posterior write, so more than NB_MAX are never held
  localparam int unsigned MSG_LAYER_DEPTH = ROW_WEIGHT_MAX + PHASE_A_CYCLES;
  localparam int unsigned MSG_DEPTH = (MSG_LAYER_DEPTH < NB_MAX) ? MSG_LAYER_DEPTH : NB_MAX;
  localparam int unsigned MSG_PTR_W = $clog2(MSG_DEPTH);
  localparam int unsigned MSG_COUNT_W = $clog2(MSG_DEPTH + 1);
  localparam int unsigned MSG_LANE_W = POST_W + 1;

  // pinned lanes of a column: none, all, or natural lanes 0 to 255 of a z = 512 column
  typedef enum logic [1:0] {
    PIN_NONE = 2'd0,
    PIN_ALL  = 2'd1,
    PIN_LOW  = 2'd2
  } pin_e;

  // row state per lane, magnitudes after the offset
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [K_W-1:0]   idx;
    logic             sign;
  } row_state_t;

  localparam int unsigned ROW_STATE_W = $bits(row_state_t);

  // layer pipeline edge
  typedef struct packed {
    logic [ITER_W-1:0]     iter;
    logic                  iter_first;
    logic                  iter_last;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [SHIFT_W-1:0]    shift;
    pin_e                  pin;
    logic [EDGE_IDX_W-1:0] index;
    logic [K_W-1:0]        k;
    logic                  first;
    logic                  last;
  } sdec_edge_t;

  localparam int unsigned EDGE_META_W = $bits(sdec_edge_t);

  // fifo edge fields in slices of eight bits of flops
  localparam int unsigned META_SLICE_W = 8;
  localparam int unsigned META_SLICES = (EDGE_META_W + META_SLICE_W - 1) / META_SLICE_W;

  // phase b layer
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic              iter_first;
    logic [ROW_W-1:0]  row;
    logic [K_W:0]      edges;
    logic              check_any;
  } sdec_layer_t;

endpackage
