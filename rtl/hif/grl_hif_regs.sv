module grl_hif_regs
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // code table register bus
    output logic                  hif_ct_reg_valid,
    output logic                  hif_ct_reg_write,
    output logic [APB_ADDR_W-1:0] hif_ct_reg_addr,
    output logic [APB_DATA_W-1:0] hif_ct_reg_wdata,
    input  logic                  ct_hif_reg_ready,
    input  logic [APB_DATA_W-1:0] ct_hif_reg_rdata,
    input  logic                  ct_hif_reg_error,

    // statistics register bus
    output logic                  hif_stats_reg_valid,
    output logic                  hif_stats_reg_write,
    output logic [APB_ADDR_W-1:0] hif_stats_reg_addr,
    output logic [APB_DATA_W-1:0] hif_stats_reg_wdata,
    input  logic                  stats_hif_reg_ready,
    input  logic [APB_DATA_W-1:0] stats_hif_reg_rdata,
    input  logic                  stats_hif_reg_error,

    // unit status inputs
    input logic                  status_busy,
    input logic [    JOBS_W-1:0] status_jobs,
    input logic [RING_IDX_W-1:0] sq_head,
    input logic [RING_IDX_W-1:0] cq_tail,
    input logic                  cq_phase,
    input logic                  fetch_error_set,
    input logic                  cpl_error_set,
    input logic                  cpl_int_set,
    input logic                  abort_ignored_inc,
    input logic [   STREAMS-1:0] nand_fault,
    input logic [   STREAMS-1:0] nand_caught,

    // configuration
    output logic                      ctrl_enable,
    output logic                      fatal,
    output logic [        BASE_W-1:0] sq_base,
    output logic [    RING_IDX_W-1:0] sq_mask,
    output logic [    RING_IDX_W-1:0] sq_tail,
    output logic                      sq_clear,
    output logic [        BASE_W-1:0] cq_base,
    output logic [    RING_IDX_W-1:0] cq_mask,
    output logic [    RING_IDX_W-1:0] cq_head,
    output logic                      cq_clear,
    output logic                      abort_valid,
    output logic [         TAG_W-1:0] abort_tag,
    output logic [NAND_TIMEOUT_W-1:0] nand_timeout,
    output logic [       STREAMS-1:0] nand_fault_clear,

    output page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg,
    output llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] hif_comb_llr,
    output llr_table_widest_t [PAGE_TYPES-1:0][WL_GROUPS-1:0] hif_comb_llr_widest,
    output logic irq
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SQ_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SQ_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SQ_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SQ_TAIL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SQ_HEAD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CQ_TAIL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT_IGNORED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CT_FIRST = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CT_LAST = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_NAND_TIMEOUT = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_NAND_FAULT = 12'h094;
  localparam int unsigned NAND_CAUGHT_LSB = 8;
  // statistics window 0x400 to 0x7ff
  localparam int unsigned STATS_WINDOW_W = 10;
  localparam logic [APB_ADDR_W-STATS_WINDOW_W-1:0] STATS_WINDOW = 2'b01;
  localparam int unsigned RING_ORDER_W = 4;
  localparam logic [RING_ORDER_W-1:0] RING_ORDER_MAX = 4'd12;
  localparam int unsigned INT_W = 3;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_EXT,
    APB_TABLE,
    APB_DONE
  } apb_state_e;

  apb_state_e apb_state_q;
  logic apb_pready_q;
  logic apb_pslverr_q;
  logic [APB_DATA_W-1:0] apb_prdata_q;

  logic ext_valid_q;
  logic ext_stats_q;
  logic ext_ready;
  logic ext_error;
  logic [APB_DATA_W-1:0] ext_rdata;
  logic ext_write_q;
  logic [APB_ADDR_W-1:0] ext_addr_q;
  logic [APB_DATA_W-1:0] ext_wdata_q;

  logic ctrl_enable_q;
  logic [INT_W-1:0] int_status_q;
  logic [INT_W-1:0] int_enable_q;
  logic fetch_error_q;
  logic cpl_error_q;
  logic [BASE_W-1:0] sq_base_q;
  logic [RING_ORDER_W-1:0] sq_order_q;
  logic [RING_IDX_W-1:0] sq_mask_q;
  logic [RING_IDX_W-1:0] sq_tail_q;
  logic [BASE_W-1:0] cq_base_q;
  logic [RING_ORDER_W-1:0] cq_order_q;
  logic [RING_IDX_W-1:0] cq_mask_q;
  logic [RING_IDX_W-1:0] cq_head_q;
  logic [APB_DATA_W-1:0] abort_ignored_q;
  logic abort_valid_q;
  logic [TAG_W-1:0] abort_tag_q;
  logic [NAND_TIMEOUT_W-1:0] nand_timeout_q;
  logic [STREAMS-1:0] nand_fault_seen_q;
  logic [STREAMS-1:0] nand_fault_clear_q;
  logic nand_fault_int_set;
  logic table_valid;
  logic [APB_DATA_W-1:0] table_rdata;
  logic table_error;

  // access decode
  logic access_start;
  logic addr_aligned;
  logic is_ct;
  logic is_stats;
  logic is_table;
  logic is_forwarded;
  logic full_strobes;
  logic mapped;
  logic read_only;
  logic refused;
  logic config_locked;
  logic order_ok;
  logic [APB_DATA_W-1:0] read_value;
  reg_id_t id_value;
  reg_status_t status_value;
  reg_base_lo_t sq_base_lo_value;
  reg_base_lo_t cq_base_lo_value;
  reg_cq_tail_t cq_tail_value;
  // reserved bits of a written word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  reg_base_lo_t base_lo_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_ok;
  logic access_error;

  assign access_start = (apb_state_q == APB_IDLE) && apb_psel && apb_penable;
  assign full_strobes = (apb_pstrb == '1);
  assign addr_aligned = (apb_paddr[REG_BYTE_W-1:0] == '0);
  assign is_ct = (apb_paddr >= REG_CT_FIRST) && (apb_paddr <= REG_CT_LAST) && addr_aligned;
  assign is_stats = (apb_paddr[APB_ADDR_W-1:STATS_WINDOW_W] == STATS_WINDOW) && addr_aligned;
  assign is_table = (apb_paddr[APB_ADDR_W-1-:REG_PAGE_W] >= REG_PAGE_CFG)
      && (apb_paddr[APB_ADDR_W-1-:REG_PAGE_W] <= REG_PAGE_LLR_WIDEST) && addr_aligned;
  assign is_forwarded = is_ct || is_stats || is_table;

  // external register buses
  assign ext_ready = ext_stats_q ? stats_hif_reg_ready : ct_hif_reg_ready;
  assign ext_error = ext_stats_q ? stats_hif_reg_error : ct_hif_reg_error;
  assign ext_rdata = ext_stats_q ? stats_hif_reg_rdata : ct_hif_reg_rdata;

  assign config_locked = ctrl_enable_q || status_busy;
  assign order_ok = (apb_pwdata[APB_DATA_W-1:RING_ORDER_W] == '0) && (apb_pwdata[RING_ORDER_W-1:0] != '0)
      && (apb_pwdata[RING_ORDER_W-1:0] <= RING_ORDER_MAX);

  function automatic logic [RING_IDX_W-1:0] order_mask(input logic [RING_ORDER_W-1:0] order);
    logic [RING_IDX_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < RING_IDX_W; bit_index++) begin
      mask[bit_index] = (order > RING_ORDER_W'(bit_index));
    end
    return mask;
  endfunction

  // register read values
  always_comb begin
    id_value = '0;
    id_value.magic = ID_MAGIC;
    id_value.version = (STREAMS > 1) ? VERSION_ENTERPRISE : VERSION;
    id_value.streams = ID_STREAMS_W'(STREAMS);
    id_value.soft_cores = ID_SOFT_CORES_W'(STREAMS);
    id_value.enterprise = (STREAMS > 1);

    status_value = '0;
    status_value.fatal = fetch_error_q || cpl_error_q;
    status_value.fetch_error = fetch_error_q;
    status_value.cpl_error = cpl_error_q;
    status_value.jobs = status_jobs;

    sq_base_lo_value = '0;
    sq_base_lo_value.base = sq_base_q[BASE_LO_W-1:0];
    cq_base_lo_value = '0;
    cq_base_lo_value.base = cq_base_q[BASE_LO_W-1:0];

    cq_tail_value = '0;
    cq_tail_value.tail = cq_tail;
    cq_tail_value.phase = cq_phase;
  end

  assign base_lo_wdata = apb_pwdata;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    refused = 1'b0;
    read_value = '0;
    if (!addr_aligned) begin
      mapped = 1'b0;
    end else begin
      unique case (apb_paddr)
        REG_ID: begin
          read_only  = 1'b1;
          read_value = id_value;
        end
        REG_CTRL: read_value[0] = ctrl_enable_q;
        REG_STATUS: begin
          read_only  = 1'b1;
          read_value = status_value;
        end
        REG_INT_STATUS: read_value[INT_W-1:0] = int_status_q;
        REG_INT_ENABLE: read_value[INT_W-1:0] = int_enable_q;
        REG_SQ_BASE_LO: begin
          refused = config_locked;
          read_value = sq_base_lo_value;
        end
        REG_SQ_BASE_HI: begin
          refused = config_locked;
          read_value = sq_base_q[BASE_W-1:BASE_LO_W];
        end
        REG_SQ_SIZE: begin
          refused = config_locked || !order_ok;
          read_value[RING_ORDER_W-1:0] = sq_order_q;
        end
        REG_SQ_TAIL: begin
          refused = ((apb_pwdata & ~APB_DATA_W'(sq_mask_q)) != '0);
          read_value[RING_IDX_W-1:0] = sq_tail_q;
        end
        REG_SQ_HEAD: begin
          read_only = 1'b1;
          read_value[RING_IDX_W-1:0] = sq_head;
        end
        REG_CQ_BASE_LO: begin
          refused = config_locked;
          read_value = cq_base_lo_value;
        end
        REG_CQ_BASE_HI: begin
          refused = config_locked;
          read_value = cq_base_q[BASE_W-1:BASE_LO_W];
        end
        REG_CQ_SIZE: begin
          refused = config_locked || !order_ok;
          read_value[RING_ORDER_W-1:0] = cq_order_q;
        end
        REG_CQ_HEAD: begin
          refused = ((apb_pwdata & ~APB_DATA_W'(cq_mask_q)) != '0);
          read_value[RING_IDX_W-1:0] = cq_head_q;
        end
        REG_CQ_TAIL: begin
          read_only  = 1'b1;
          read_value = cq_tail_value;
        end
        REG_ABORT: read_value = '0;
        REG_ABORT_IGNORED: begin
          read_only  = 1'b1;
          read_value = abort_ignored_q;
        end
        REG_NAND_TIMEOUT: begin
          refused = (apb_pwdata[NAND_TIMEOUT_W-1:0] == '0);
          read_value[NAND_TIMEOUT_W-1:0] = nand_timeout_q;
        end
        REG_NAND_FAULT: begin
          refused = ((apb_pwdata[STREAMS-1:0] & nand_caught) != '0);
          read_value[STREAMS-1:0] = nand_fault;
          read_value[NAND_CAUGHT_LSB+:STREAMS] = nand_caught;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  assign access_error = !mapped || (apb_pwrite && (!full_strobes || read_only || refused));
  assign write_ok = access_start && !is_forwarded && apb_pwrite && !access_error;

  // apb sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q   <= APB_IDLE;
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
      ext_valid_q   <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (access_start) begin
            if (is_table && !(apb_pwrite && !full_strobes)) begin
              apb_state_q <= APB_TABLE;
            end else if ((is_ct || is_stats) && !(apb_pwrite && !full_strobes)) begin
              apb_state_q <= APB_EXT;
              ext_valid_q <= 1'b1;
            end else begin
              apb_state_q   <= APB_DONE;
              apb_pready_q  <= 1'b1;
              apb_pslverr_q <= is_forwarded || access_error;
            end
          end
        end
        APB_TABLE: begin
          apb_state_q   <= APB_DONE;
          apb_pready_q  <= 1'b1;
          apb_pslverr_q <= table_error;
        end
        APB_EXT: begin
          if (ext_ready) begin
            apb_state_q   <= APB_DONE;
            ext_valid_q   <= 1'b0;
            apb_pready_q  <= 1'b1;
            apb_pslverr_q <= ext_error;
          end
        end
        default: begin
          apb_state_q   <= APB_IDLE;
          apb_pready_q  <= 1'b0;
          apb_pslverr_q <= 1'b0;
        end
      endcase
    end
  end

  // read data and the external request are qualified by pready and ext_valid_q
  always_ff @(posedge clk) begin
    if (access_start) begin
      apb_prdata_q <= (apb_pwrite || access_error || is_forwarded) ? '0 : read_value;
      ext_stats_q  <= is_stats;
      ext_write_q  <= apb_pwrite;
      ext_addr_q   <= apb_paddr;
      ext_wdata_q  <= apb_pwdata;
    end else if ((apb_state_q == APB_EXT) && ext_ready) begin
      apb_prdata_q <= ext_write_q ? '0 : ext_rdata;
    end else if (apb_state_q == APB_TABLE) begin
      apb_prdata_q <= (ext_write_q || table_error) ? '0 : table_rdata;
    end
  end

  // control and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      int_status_q <= '0;
      int_enable_q <= '0;
      fetch_error_q <= 1'b0;
      cpl_error_q <= 1'b0;
      abort_ignored_q <= '0;
      abort_valid_q <= 1'b0;
      abort_tag_q <= '0;
    end else begin
      if (write_ok && (apb_paddr == REG_CTRL)) begin
        ctrl_enable_q <= apb_pwdata[0];
      end
      if (write_ok && (apb_paddr == REG_INT_ENABLE)) begin
        int_enable_q <= apb_pwdata[INT_W-1:0];
      end
      if ((write_ok && (apb_paddr == REG_INT_STATUS)) || cpl_int_set || fetch_error_set
          || cpl_error_set || nand_fault_int_set) begin
        int_status_q <= (int_status_q
            & ~((write_ok && (apb_paddr == REG_INT_STATUS)) ? apb_pwdata[INT_W-1:0] : '0))
            | {nand_fault_int_set, fetch_error_set || cpl_error_set, cpl_int_set};
      end
      if (fetch_error_set) begin
        fetch_error_q <= 1'b1;
      end
      if (cpl_error_set) begin
        cpl_error_q <= 1'b1;
      end
      if (abort_ignored_inc) begin
        abort_ignored_q <= abort_ignored_q + 1'b1;
      end
      abort_valid_q <= write_ok && (apb_paddr == REG_ABORT);
      if (write_ok && (apb_paddr == REG_ABORT)) begin
        abort_tag_q <= apb_pwdata[TAG_W-1:0];
      end
    end
  end

  // nand channel time-out
  // a clear is passed on only for a stream in fault, one cycle after the write
  assign nand_fault_int_set = ((nand_fault & ~nand_fault_seen_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nand_timeout_q <= NAND_TIMEOUT_RESET;
      nand_fault_seen_q <= '0;
      nand_fault_clear_q <= '0;
    end else begin
      if (write_ok && (apb_paddr == REG_NAND_TIMEOUT)) begin
        nand_timeout_q <= apb_pwdata[NAND_TIMEOUT_W-1:0];
      end
      nand_fault_seen_q <= nand_fault;
      nand_fault_clear_q <= (write_ok && (apb_paddr == REG_NAND_FAULT))
          ? (apb_pwdata[STREAMS-1:0] & nand_fault) : '0;
    end
  end

  assign nand_timeout = nand_timeout_q;
  assign nand_fault_clear = nand_fault_clear_q;

  // ring configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_q  <= '0;
      sq_order_q <= '0;
      sq_mask_q  <= '0;
      sq_tail_q  <= '0;
      cq_base_q  <= '0;
      cq_order_q <= '0;
      cq_mask_q  <= '0;
      cq_head_q  <= '0;
    end else if (write_ok) begin
      unique case (apb_paddr)
        REG_SQ_BASE_LO: sq_base_q[BASE_LO_W-1:0] <= base_lo_wdata.base;
        REG_SQ_BASE_HI: sq_base_q[BASE_W-1:BASE_LO_W] <= apb_pwdata;
        REG_SQ_SIZE: begin
          sq_order_q <= apb_pwdata[RING_ORDER_W-1:0];
          sq_mask_q  <= order_mask(apb_pwdata[RING_ORDER_W-1:0]);
          sq_tail_q  <= '0;
        end
        REG_SQ_TAIL: sq_tail_q <= apb_pwdata[RING_IDX_W-1:0];
        REG_CQ_BASE_LO: cq_base_q[BASE_LO_W-1:0] <= base_lo_wdata.base;
        REG_CQ_BASE_HI: cq_base_q[BASE_W-1:BASE_LO_W] <= apb_pwdata;
        REG_CQ_SIZE: begin
          cq_order_q <= apb_pwdata[RING_ORDER_W-1:0];
          cq_mask_q  <= order_mask(apb_pwdata[RING_ORDER_W-1:0]);
          cq_head_q  <= '0;
        end
        REG_CQ_HEAD: cq_head_q <= apb_pwdata[RING_IDX_W-1:0];
        default: ;
      endcase
    end
  end

  // retry, soft and llr tables
  assign table_valid = (apb_state_q == APB_TABLE);

  // a table access takes one wait state and decodes the registered address, so the write lands
  // in the cycle pready rises as for the other registers
  grl_hif_tables #(
      .STREAMS(STREAMS)
  ) u_tables (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_tables_valid  (table_valid),
      .regs_tables_write  (ext_write_q),
      .regs_tables_addr   (ext_addr_q[APB_ADDR_W-1:REG_BYTE_W]),
      .regs_tables_wdata  (ext_wdata_q),
      .tables_regs_rdata  (table_rdata),
      .tables_regs_error  (table_error),
      .hif_seq_page_cfg   (hif_seq_page_cfg),
      .hif_comb_llr       (hif_comb_llr),
      .hif_comb_llr_widest(hif_comb_llr_widest)
  );

  assign apb_prdata = apb_prdata_q;
  assign apb_pready = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;

  assign hif_ct_reg_valid = ext_valid_q && !ext_stats_q;
  assign hif_stats_reg_valid = ext_valid_q && ext_stats_q;
  assign hif_stats_reg_write = ext_write_q;
  assign hif_stats_reg_addr = ext_addr_q;
  assign hif_stats_reg_wdata = ext_wdata_q;
  assign hif_ct_reg_write = ext_write_q;
  assign hif_ct_reg_addr = ext_addr_q;
  assign hif_ct_reg_wdata = ext_wdata_q;

  assign ctrl_enable = ctrl_enable_q;
  assign fatal = fetch_error_q || cpl_error_q;
  assign sq_base = sq_base_q;
  assign sq_mask = sq_mask_q;
  assign sq_tail = sq_tail_q;
  assign sq_clear = write_ok && (apb_paddr == REG_SQ_SIZE);
  assign cq_base = cq_base_q;
  assign cq_mask = cq_mask_q;
  assign cq_head = cq_head_q;
  assign cq_clear = write_ok && (apb_paddr == REG_CQ_SIZE);
  assign abort_valid = abort_valid_q;
  assign abort_tag = abort_tag_q;
  assign irq = |(int_status_q & int_enable_q);

endmodule
