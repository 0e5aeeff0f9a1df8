module grl_code_table
  import grl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host register bus
    input  logic                  hif_ct_reg_valid,
    input  logic                  hif_ct_reg_write,
    // the host interface decodes the upper address bits and forwards word accesses only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] hif_ct_reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] hif_ct_reg_wdata,
    output logic                  ct_hif_reg_ready,
    output logic [APB_DATA_W-1:0] ct_hif_reg_rdata,
    output logic                  ct_hif_reg_error,

    // bank selection and job counts
    input  logic      [SQ_INDEX_W-1:0] hif_ct_sq_head,
    input  logic      [SQ_INDEX_W-1:0] hif_ct_sq_tail,
    output logic                       ct_hif_active_bank,
    input  code_ref_t                  hif_ct_rec_ref,
    output code_rec_t                  ct_hif_rec,
    input  logic                       hif_ct_job_start_valid,
    input  logic                       hif_ct_job_start_bank,
    input  logic                       hif_ct_job_end_valid,
    input  logic                       hif_ct_job_end_bank,

    // code loads
    input  logic          [CT_CLIENTS-1:0] client_ct_load_valid,
    input  ct_load_req_t  [CT_CLIENTS-1:0] client_ct_load_req,
    output logic          [CT_CLIENTS-1:0] ct_client_load_ready,
    output logic                           ct_client_beat_valid,
    output ct_load_beat_t                  ct_client_beat,
    output code_rec_t                      ct_client_rec,
    output logic                           ct_client_inval_valid,
    output logic                           ct_client_inval_bank
);

  localparam int unsigned RAM_DEPTH = 2 * CT_LIST_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned EDGE_W = $bits(edge_t);
  localparam int unsigned COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned REC_WORD_W = $clog2(CT_REC_WORDS);
  localparam int unsigned REC_INDEX_W = CT_CODE_W + REC_WORD_W;
  localparam int unsigned ADDR_BANK_BIT = 16;
  localparam int unsigned COUNT_BANK1_LSB = 16;
  localparam int unsigned CTRL_FLAGS_W = 2;
  localparam int unsigned REC_EDGES_WORD = 1;

  typedef struct packed {
    logic [APB_DATA_W-ADDR_BANK_BIT-2:0] reserved_high;
    logic bank;
    logic [ADDR_BANK_BIT-CT_ADDR_W-1:0] reserved_low;
    logic [CT_ADDR_W-1:0] index;
  } ct_addr_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-CTRL_FLAGS_W-1:0] reserved;
    logic active_bank;
    logic flip_pending;
  } ct_ctrl_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-COUNT_BANK1_LSB-COUNT_W-1:0] reserved_high;
    logic [COUNT_W-1:0] bank1;
    logic [COUNT_BANK1_LSB-COUNT_W-1:0] reserved_low;
    logic [COUNT_W-1:0] bank0;
  } ct_count_reg_t;

  // bank state
  logic active_q;
  logic pending_q;
  logic [SQ_INDEX_W-1:0] flip_point_q;
  logic flip_now;
  logic sq_empty;
  logic [CT_BANKS-1:0][COUNT_W-1:0] count_q;

  // register access
  logic [CT_ADDR_W-1:0] index_q;
  logic bank_q;
  ct_reg_sel_e reg_sel;
  logic request;
  logic data_is_edge;
  logic data_is_record;
  logic write_blocked;
  logic refused;
  logic edge_access;
  logic needs_ram;
  logic ram_free;
  logic regs_load_hold;
  logic go;
  logic flip_accept;
  logic data_accept;
  logic [APB_DATA_W-1:0] read_value;
  logic reg_ready_q;
  logic reg_error_q;
  logic [APB_DATA_W-1:0] reg_rdata_q;
  logic ram_read_s1;
  logic ram_read_s2;
  logic inval_valid_q;
  logic inval_bank_q;
  ct_ctrl_reg_t ctrl_value;
  ct_count_reg_t count_value;
  ct_addr_reg_t addr_value;

  // storage
  logic [CT_BANKS-1:0][CT_CODES-1:0][CT_REC_WORDS-1:0][CT_WORD_W-1:0] record_q;
  logic [CT_CODES-1:0][CT_REC_WORDS-1:0][CT_WORD_W-1:0] record_bank;
  logic [CT_BANKS-1:0] ram_enable;
  logic [CT_BANKS-1:0] ram_write;
  logic [CT_BANKS-1:0][RAM_ADDR_W-1:0] ram_addr;
  logic [CT_BANKS-1:0][EDGE_W-1:0] ram_read_data;
  logic [CT_BANKS-1:0] regs_ram_use;
  logic [CT_BANKS-1:0] regs_ram_use_s1;
  logic [CT_BANKS-1:0] regs_ram_sel_s1;
  logic regs_ram_write_s1;
  logic [RAM_ADDR_W-1:0] regs_ram_addr_s1;
  logic [EDGE_W-1:0] regs_ram_wdata_s1;
  code_rec_t hif_rec_q;
  logic regs_rec_write;
  logic regs_rec_write_s1;
  logic regs_rec_bank_s1;
  logic [REC_INDEX_W-1:0] regs_rec_index_s1;
  logic [CT_WORD_W-1:0] regs_rec_wdata_s1;

  // loads
  logic [CT_BANKS-1:0] load_ram_enable;
  logic [RAM_ADDR_W-1:0] load_ram_addr;
  logic [CT_BANKS-1:0][CT_CODES-1:0][EDGE_CNT_W-1:0] regs_load_edges;
  code_ref_t load_rec_ref;

  // flip and active bank
  assign flip_now = pending_q && (hif_ct_sq_head == flip_point_q);
  assign ct_hif_active_bank = active_q ^ flip_now;
  assign sq_empty = (hif_ct_sq_head == hif_ct_sq_tail);

  // a pending flip on an empty ring moves its point to the head and takes effect in the next
  // cycle, which keeps the tail off the path to ct_hif_active_bank. With the ring protocol
  // kept, the ring only empties away from the point after a ring size write cleared both
  // indices, and no descriptor can be admitted in the cycle after that write.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pending_q <= 1'b0;
      flip_point_q <= '0;
    end else begin
      if (flip_now) begin
        active_q  <= !active_q;
        pending_q <= 1'b0;
      end else if (flip_accept) begin
        pending_q <= 1'b1;
        flip_point_q <= hif_ct_sq_tail;
      end else if (pending_q && sq_empty) begin
        flip_point_q <= hif_ct_sq_head;
      end
    end
  end

  // jobs per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < CT_BANKS; bank++) begin
        count_q[bank] <= count_q[bank]
            + COUNT_W'(hif_ct_job_start_valid && hif_ct_job_start_bank == 1'(bank))
            - COUNT_W'(hif_ct_job_end_valid && hif_ct_job_end_bank == 1'(bank));
      end
    end
  end

  // register decode
  assign reg_sel = ct_reg_sel_e'(hif_ct_reg_addr[CT_REG_SEL_LSB+:CT_REG_SEL_W]);
  assign request = hif_ct_reg_valid && !reg_ready_q && !ram_read_s1 && !ram_read_s2;
  assign data_is_edge = index_q[CT_ADDR_W-1];
  assign data_is_record = (index_q[CT_ADDR_W-1:REC_INDEX_W] == '0);
  assign write_blocked = (bank_q == active_q) || pending_q || (count_q[bank_q] != '0)
      || (hif_ct_job_start_valid && hif_ct_job_start_bank == bank_q);

  always_comb begin
    unique case (reg_sel)
      CT_REG_CTRL: refused = hif_ct_reg_write && hif_ct_reg_wdata[CT_FLIP_BIT] && pending_q;
      CT_REG_COUNT: refused = hif_ct_reg_write;
      CT_REG_ADDR: refused = 1'b0;
      CT_REG_DATA:
      refused = !(data_is_edge || data_is_record) || (hif_ct_reg_write && write_blocked);
      default: refused = 1'b1;
    endcase
  end

  // a ram access waits while a load reads the same bank, and holds off new loads meanwhile
  // every edge access holds the loads, a refused write among them, so the load grant does not
  // wait for the refusal and its job start input
  assign edge_access = (reg_sel == CT_REG_DATA) && data_is_edge;
  assign needs_ram = edge_access && !refused;
  assign ram_free = !load_ram_enable[bank_q];
  assign regs_load_hold = request && edge_access;
  assign go = request && (!needs_ram || ram_free);
  assign flip_accept = go && (reg_sel == CT_REG_CTRL) && hif_ct_reg_write && hif_ct_reg_wdata[CT_FLIP_BIT]
      && !refused;
  assign data_accept = go && (reg_sel == CT_REG_DATA) && !refused;

  always_comb begin
    regs_ram_use = '0;
    regs_ram_use[bank_q] = go && needs_ram;
  end

  // read values
  assign ctrl_value = '{reserved: '0, active_bank: active_q, flip_pending: pending_q};
  assign count_value = '{
          reserved_high: '0,
          bank1: count_q[1],
          reserved_low: '0,
          bank0: count_q[0]
      };
  assign addr_value = '{reserved_high: '0, bank: bank_q, reserved_low: '0, index: index_q};
  assign record_bank = record_q[bank_q];

  always_comb begin
    read_value = '0;
    if (!hif_ct_reg_write && !refused) begin
      unique case (reg_sel)
        CT_REG_CTRL: read_value = APB_DATA_W'(ctrl_value);
        CT_REG_COUNT: read_value = APB_DATA_W'(count_value);
        CT_REG_ADDR: read_value = APB_DATA_W'(addr_value);
        CT_REG_DATA:
        read_value = record_bank[index_q[REC_INDEX_W-1:REC_WORD_W]][index_q[REC_WORD_W-1:0]];
        default: read_value = '0;
      endcase
    end
  end

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
      reg_error_q <= 1'b0;
      reg_rdata_q <= '0;
      ram_read_s1 <= 1'b0;
      ram_read_s2 <= 1'b0;
    end else begin
      ram_read_s1 <= go && needs_ram && !hif_ct_reg_write;
      ram_read_s2 <= ram_read_s1;
      reg_ready_q <= ram_read_s2 || (go && !(needs_ram && !hif_ct_reg_write));
      reg_error_q <= go && refused;
      if (ram_read_s2) begin
        reg_rdata_q <= APB_DATA_W'(ram_read_data[bank_q]);
      end else if (go) begin
        reg_rdata_q <= read_value;
      end
    end
  end

  assign ct_hif_reg_ready = reg_ready_q;
  assign ct_hif_reg_error = reg_error_q;
  assign ct_hif_reg_rdata = reg_rdata_q;

  // window address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      bank_q  <= 1'b0;
    end else begin
      if (go && (reg_sel == CT_REG_ADDR) && hif_ct_reg_write) begin
        index_q <= hif_ct_reg_wdata[CT_ADDR_W-1:0];
        bank_q  <= hif_ct_reg_wdata[ADDR_BANK_BIT];
      end else if (data_accept) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // invalidation of local copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_valid_q <= 1'b0;
      inval_bank_q  <= 1'b0;
    end else begin
      inval_valid_q <= data_accept && hif_ct_reg_write;
      if (data_accept && hif_ct_reg_write) begin
        inval_bank_q <= bank_q;
      end
    end
  end

  assign ct_client_inval_valid = inval_valid_q;
  assign ct_client_inval_bank = inval_bank_q;

  // record write stage
  // only the enable is reset: bank, index and data hold through reset, so a reset during the
  // write can drop it but cannot steer it to another word
  assign regs_rec_write = data_accept && hif_ct_reg_write && data_is_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_rec_write_s1 <= 1'b0;
    end else begin
      regs_rec_write_s1 <= regs_rec_write;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_rec_write) begin
      regs_rec_bank_s1  <= bank_q;
      regs_rec_index_s1 <= index_q[REC_INDEX_W-1:0];
      regs_rec_wdata_s1 <= hif_ct_reg_wdata;
    end
  end

  // code records, never reset
  always_ff @(posedge clk) begin
    if (regs_rec_write_s1) begin
      record_q[regs_rec_bank_s1][regs_rec_index_s1[REC_INDEX_W-1:REC_WORD_W]]
          [regs_rec_index_s1[REC_WORD_W-1:0]] <= regs_rec_wdata_s1;
    end
  end

  // host lookup, answered one cycle after its reference
  // the lookup is read again every cycle, so a held reference is never more than a cycle stale
  // a record write lands in the cycle after its acceptance, while the access is still being
  // answered, and its bank can become active only through a later flip request, so the answer
  // for the active bank is always current
  always_ff @(posedge clk) begin
    hif_rec_q <= rec_decode(record_q[hif_ct_rec_ref.bank][hif_ct_rec_ref.code]);
  end

  assign ct_hif_rec = hif_rec_q;
  assign ct_client_rec = rec_decode(record_q[load_rec_ref.bank][load_rec_ref.code]);

  always_comb begin
    for (int unsigned bank = 0; bank < CT_BANKS; bank++) begin
      for (int unsigned code = 0; code < CT_CODES; code++) begin
        regs_load_edges[bank][code] = record_q[bank][code][REC_EDGES_WORD][EDGE_CNT_W-1:0];
      end
    end
  end

  // register access to the rams
  // the access is registered before it reaches the ram macros, because the flow does not
  // repair the hold time of a port that drives a macro
  // the load hold of the access cycle keeps the next cycle free of loads in that bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ram_use_s1   <= '0;
      regs_ram_write_s1 <= 1'b0;
    end else begin
      regs_ram_use_s1   <= regs_ram_use;
      regs_ram_write_s1 <= go && needs_ram && hif_ct_reg_write;
    end
  end

  // the address select is not reset, like the write address and data, so that a reset during a
  // write cannot switch the ram address to the load's while the write enable falls
  always_ff @(posedge clk) begin
    regs_ram_sel_s1 <= regs_ram_use;
  end

  always_ff @(posedge clk) begin
    if (go && needs_ram) begin
      regs_ram_addr_s1  <= index_q[RAM_ADDR_W-1:0];
      regs_ram_wdata_s1 <= hif_ct_reg_wdata[EDGE_W-1:0];
    end
  end

  // edge list rams
  for (genvar bank = 0; bank < CT_BANKS; bank++) begin : g_bank
    assign ram_enable[bank] = load_ram_enable[bank] || regs_ram_use_s1[bank];
    assign ram_write[bank]  = regs_ram_use_s1[bank] && regs_ram_write_s1;
    assign ram_addr[bank]   = regs_ram_sel_s1[bank] ? regs_ram_addr_s1 : load_ram_addr;

    grl_ram_1rw #(
        .WIDTH(EDGE_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk       (clk),
        .enable    (ram_enable[bank]),
        .write     (ram_write[bank]),
        .addr      (ram_addr[bank]),
        .write_data(regs_ram_wdata_s1),
        .read_data (ram_read_data[bank])
    );
  end

  grl_ct_load u_load (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client_ct_load_valid(client_ct_load_valid),
      .client_ct_load_req  (client_ct_load_req),
      .ct_client_load_ready(ct_client_load_ready),
      .regs_load_hold      (regs_load_hold),
      .regs_load_edges     (regs_load_edges),
      .load_ram_enable     (load_ram_enable),
      .load_ram_addr       (load_ram_addr),
      .ram_load_data       (ram_read_data),
      .ct_client_beat_valid(ct_client_beat_valid),
      .ct_client_beat      (ct_client_beat),
      .load_rec_ref        (load_rec_ref)
  );

endmodule
