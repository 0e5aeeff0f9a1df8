module grl_hif_tables_sva
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter bit WIDEST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                                                                  regs_tables_valid,
    input logic                                                                  regs_tables_write,
    input logic                                                                  tables_regs_error,
    input logic                                                                  commit,
    input page_cfg_t         [PAGE_TYPES-1:0]                                    hif_seq_page_cfg,
    input llr_table_t        [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    input llr_table_widest_t [PAGE_TYPES-1:0][     WL_GROUPS-1:0]                hif_comb_llr_widest
);

  logic write_accepted;
  logic [$bits(hif_seq_page_cfg)+$bits(hif_comb_llr)+$bits(hif_comb_llr_widest)-1:0] tables;

  assign write_accepted = regs_tables_valid && regs_tables_write && !tables_regs_error;
  assign tables = {hif_seq_page_cfg, hif_comb_llr, hif_comb_llr_widest};

  // one access at a time, each a single wait state
  access_single :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tables_valid |=> !regs_tables_valid);

  // a read or a refused write changes no table, judged by the response and not the write enable
  tables_change_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_accepted |=> $stable(tables));

  // the 15-sense read stays off after reset until SOFT_WIDEST is written
  for (genvar page = 0; page < PAGE_TYPES; page++) begin : g_page
    widest_off_after_reset :
    assert property (@(posedge clk)
      !rst_n ##1 rst_n |->
        hif_seq_page_cfg[page].widest_threshold == WIDEST_THRESHOLD_RESET
          && hif_seq_page_cfg[page].widest_step == '0);
  end

  cover_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_tables_valid && regs_tables_write && tables_regs_error);

  cover_accepted_write :
  cover property (@(posedge clk) disable iff (!rst_n) commit);

endmodule
