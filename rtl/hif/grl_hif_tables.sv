module grl_hif_tables
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter  int unsigned STREAMS = 1,
    localparam bit          WIDEST  = (STREAMS > 1)
) (
    input logic clk,
    input logic rst_n,

    // word access from the register block, one cycle after its decode
    input  logic                             regs_tables_valid,
    input  logic                             regs_tables_write,
    input  logic [APB_ADDR_W-REG_BYTE_W-1:0] regs_tables_addr,
    input  logic [           APB_DATA_W-1:0] regs_tables_wdata,
    output logic [           APB_DATA_W-1:0] tables_regs_rdata,
    output logic                             tables_regs_error,

    output page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,
    output llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    output llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest
);

  localparam logic [REG_CFG_INDEX_W-1:0] PAGE_CFG_SOFT = 4'd9;
  localparam logic [REG_CFG_INDEX_W-1:0] PAGE_CFG_WIDEST = 4'd10;
  localparam logic [LLR_W-1:0] LLR_REFUSED = 5'b10000;
  localparam int unsigned LLR_WORD_ENTRIES = 4;
  localparam int unsigned LLR_ENTRY_STRIDE = 8;
  // the client build keeps one table per page type and sense count, seen by every wordline group
  localparam int unsigned WL_TABLES = (STREAMS > 1) ? WL_GROUPS : 1;
  localparam int unsigned WL_TABLE_W = (WL_TABLES > 1) ? $clog2(WL_TABLES) : 1;

  // table contents
  logic [PAGE_TYPES-1:0][RETRY_MAX:0][VOFFSET_W-1:0] offsets_q;
  logic [PAGE_TYPES-1:0][VOFFSET_W-1:0] soft_step_q;
  logic [PAGE_TYPES-1:0][SYN_WEIGHT_W-1:0] wide_threshold_q;
  llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_TABLES-1:0] llr_q;
  logic [PAGE_TYPES-1:0][VOFFSET_W-1:0] widest_step;
  logic [PAGE_TYPES-1:0][SYN_WEIGHT_W-1:0] widest_threshold;
  llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] llr_widest;

  // address fields
  reg_cfg_addr_t cfg_addr;
  reg_llr_addr_t llr_addr;
  reg_llr_widest_addr_t widest_addr;
  logic is_page_cfg;
  logic is_llr;
  logic is_llr_widest;
  logic [PAGE_TYPE_W-1:0] cfg_page;
  logic [REG_CFG_INDEX_W-1:0] cfg_index;
  logic [WL_TABLE_W-1:0] llr_table;

  // decode and read
  logic llr_value_refused;
  logic mapped;
  logic refused;
  logic commit;
  logic [APB_DATA_W-1:0] read_value;
  reg_soft_cfg_t soft_cfg_value;
  reg_soft_widest_t soft_widest_value;
  // reserved bits of a written word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg_soft_cfg_t soft_cfg_wdata;
  reg_soft_widest_t soft_widest_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_addr = regs_tables_addr;
  assign llr_addr = regs_tables_addr;
  assign widest_addr = regs_tables_addr;
  assign is_page_cfg = (cfg_addr.page == REG_PAGE_CFG);
  assign is_llr = (llr_addr.page == REG_PAGE_LLR);
  assign is_llr_widest = (widest_addr.page == REG_PAGE_LLR_WIDEST);
  assign cfg_page = cfg_addr.page_type;
  assign cfg_index = cfg_addr.index;
  assign llr_table = WL_TABLE_W'(llr_addr.wl_group);
  assign soft_cfg_wdata = regs_tables_wdata;
  assign soft_widest_wdata = regs_tables_wdata;

  // both table layouts refuse -16 in any entry
  always_comb begin
    llr_value_refused = 1'b0;
    for (int unsigned entry = 0; entry < LLR_WORD_ENTRIES; entry++) begin
      if (regs_tables_wdata[LLR_ENTRY_STRIDE*entry+:LLR_W] == LLR_REFUSED) begin
        llr_value_refused = 1'b1;
      end
    end
  end

  always_comb begin
    soft_cfg_value = '0;
    soft_cfg_value.step = soft_step_q[cfg_page];
    soft_cfg_value.wide_threshold = wide_threshold_q[cfg_page];
    soft_widest_value = '0;
    soft_widest_value.step = widest_step[cfg_page];
    soft_widest_value.widest_threshold = widest_threshold[cfg_page];
  end

  always_comb begin
    mapped = 1'b1;
    refused = 1'b0;
    read_value = '0;
    if (is_page_cfg) begin
      if (cfg_index <= REG_CFG_INDEX_W'(RETRY_MAX)) begin
        read_value = APB_DATA_W'(offsets_q[cfg_page][cfg_index]);
      end else if (cfg_index == PAGE_CFG_SOFT) begin
        read_value = soft_cfg_value;
      end else if (WIDEST && (cfg_index == PAGE_CFG_WIDEST)) begin
        read_value = soft_widest_value;
      end else begin
        mapped = 1'b0;
      end
    end else if (is_llr && ((WL_TABLES > 1) || (llr_addr.wl_group == '0))) begin
      refused = llr_value_refused;
      for (int unsigned entry = 0; entry < LLR_WORD_ENTRIES; entry++) begin
        read_value[LLR_ENTRY_STRIDE*entry+:LLR_W] =
            llr_q[llr_addr.page_type][llr_addr.set][llr_table][LLR_WORD_ENTRIES*llr_addr.word+entry];
      end
    end else if (WIDEST && is_llr_widest) begin
      refused = llr_value_refused;
      for (int unsigned entry = 0; entry < LLR_WORD_ENTRIES; entry++) begin
        read_value[LLR_ENTRY_STRIDE*entry+:LLR_W] =
            llr_widest[widest_addr.page_type][widest_addr.wl_group]
                      [LLR_WORD_ENTRIES*widest_addr.word+entry];
      end
    end else begin
      mapped = 1'b0;
    end
  end

  assign commit = regs_tables_valid && regs_tables_write && mapped && !refused;
  assign tables_regs_rdata = read_value;
  assign tables_regs_error = !mapped || (regs_tables_write && refused);

  // retry and soft tables
  // kept through reset like the code table, so firmware need not write them again
  always_ff @(posedge clk) begin
    if (commit && is_page_cfg && (cfg_index <= REG_CFG_INDEX_W'(RETRY_MAX))) begin
      offsets_q[cfg_page][cfg_index] <= regs_tables_wdata[VOFFSET_W-1:0];
    end
    if (commit && is_page_cfg && (cfg_index == PAGE_CFG_SOFT)) begin
      soft_step_q[cfg_page] <= soft_cfg_wdata.step;
      wide_threshold_q[cfg_page] <= soft_cfg_wdata.wide_threshold;
    end
  end

  // llr tables, kept through reset
  always_ff @(posedge clk) begin
    if (commit && is_llr) begin
      for (int unsigned entry = 0; entry < LLR_WORD_ENTRIES; entry++) begin
        llr_q[llr_addr.page_type][llr_addr.set][llr_table][LLR_WORD_ENTRIES*llr_addr.word+entry] <=
            regs_tables_wdata[LLR_ENTRY_STRIDE*entry+:LLR_W];
      end
    end
  end

  // 15-sense settings and tables
  if (WIDEST) begin : g_widest
    logic [PAGE_TYPES-1:0][VOFFSET_W-1:0] widest_step_q;
    logic [PAGE_TYPES-1:0][SYN_WEIGHT_W-1:0] widest_threshold_q;
    llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] llr_widest_q;

    // unlike SOFT_CFG these reset, so the 15-sense read is off until firmware enables it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        widest_step_q <= '0;
        widest_threshold_q <= {PAGE_TYPES{WIDEST_THRESHOLD_RESET}};
      end else if (commit && is_page_cfg && (cfg_index == PAGE_CFG_WIDEST)) begin
        widest_step_q[cfg_page] <= soft_widest_wdata.step;
        widest_threshold_q[cfg_page] <= soft_widest_wdata.widest_threshold;
      end
    end

    always_ff @(posedge clk) begin
      if (commit && is_llr_widest) begin
        for (int unsigned entry = 0; entry < LLR_WORD_ENTRIES; entry++) begin
          llr_widest_q[widest_addr.page_type][widest_addr.wl_group]
              [LLR_WORD_ENTRIES*widest_addr.word+entry] <=
              regs_tables_wdata[LLR_ENTRY_STRIDE*entry+:LLR_W];
        end
      end
    end

    assign widest_step = widest_step_q;
    assign widest_threshold = widest_threshold_q;
    assign llr_widest = llr_widest_q;
  end else begin : g_client
    // reset is unused without the reset flops of the 15-sense settings
    logic unused_rst_n;
    assign unused_rst_n = rst_n;
    assign widest_step = '0;
    assign widest_threshold = {PAGE_TYPES{WIDEST_THRESHOLD_RESET}};
    assign llr_widest = '0;
  end

  // table outputs
  always_comb begin
    for (int unsigned page = 0; page < PAGE_TYPES; page++) begin
      hif_seq_page_cfg[page].offsets = offsets_q[page];
      hif_seq_page_cfg[page].soft_step = soft_step_q[page];
      hif_seq_page_cfg[page].wide_threshold = wide_threshold_q[page];
      hif_seq_page_cfg[page].widest_step = widest_step[page];
      hif_seq_page_cfg[page].widest_threshold = widest_threshold[page];
    end
  end

  for (genvar page = 0; page < PAGE_TYPES; page++) begin : g_llr_page
    for (genvar set = 0; set < LLR_SENSE_SETS; set++) begin : g_llr_set
      for (genvar group = 0; group < WL_GROUPS; group++) begin : g_llr_group
        assign hif_comb_llr[page][set][group] = llr_q[page][set][group%WL_TABLES];
      end
    end
  end

  assign hif_comb_llr_widest = llr_widest;

endmodule
