package grl_comb_pkg;

  import grl_pkg::*;

  localparam int unsigned REGION_ADDR_W = $clog2(PAGE_BEATS_MAX);

  // agreeing pairs of a 7-sense group and of a 15-sense group
  localparam int unsigned AGREE_NARROW_W = $clog2(REGIONS_NARROW / 2);
  localparam int unsigned AGREE_WIDEST_W = $clog2(REGIONS / 2);

  // beat register, shared by the mapper and the counts
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    code_ref_t code;
    logic [COL_W-1:0] col;
    logic [REGION_ADDR_W-1:0] addr;
    logic first;
    logic last;
    logic upper;
    logic lower_shortened;
    logic complete;
    logic soft_read;
    logic widest;
    logic center;
    logic pair_open;
    logic final_pass;
    logic group_last;
    logic fault;
    logic sense_fault;
    logic group_fault;
  } beat_meta_t;

endpackage
