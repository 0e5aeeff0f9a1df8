module grl_tb_top
  import grl_pkg::*;
  import grl_tb_pkg::*;
#(
    parameter bit ENTERPRISE = 1'b0
);

  localparam int unsigned STREAMS = ENTERPRISE ? 2 : 1;
  localparam int unsigned NAND_REQ_W = ENTERPRISE ? NAND_PORT_REQ_WIDE_W : NAND_PORT_REQ_W;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_INT_STATUS = 12'h00C;
  localparam logic [11:0] REG_INT_ENABLE = 12'h010;
  localparam logic [11:0] REG_SQ_BASE_LO = 12'h020;
  localparam logic [11:0] REG_SQ_BASE_HI = 12'h024;
  localparam logic [11:0] REG_SQ_SIZE = 12'h028;
  localparam logic [11:0] REG_SQ_TAIL = 12'h02C;
  localparam logic [11:0] REG_SQ_HEAD = 12'h030;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CQ_SIZE = 12'h048;
  localparam logic [11:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [11:0] REG_ABORT = 12'h060;
  localparam logic [11:0] REG_CT_ADDR = 12'h088;
  localparam logic [11:0] REG_CT_DATA = 12'h08C;
  localparam logic [11:0] REG_NAND_TIMEOUT = 12'h090;
  localparam logic [11:0] REG_NAND_FAULT = 12'h094;

  localparam logic [15:0] WRITE_STATUSES = 16'h0049;  // ok, aborted, host write error

  logic clk;
  logic rst_n;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic [STREAMS-1:0] nand_req_valid;
  logic [STREAMS-1:0] nand_req_ready;
  logic [STREAMS-1:0][NAND_REQ_W-1:0] nand_req;
  logic [STREAMS-1:0] nand_data_valid;
  logic [STREAMS-1:0] nand_data_ready;
  nand_data_t [STREAMS-1:0] nand_data;
  logic irq;

  grl_top #(
      .ENTERPRISE(ENTERPRISE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awqos    (awqos),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arqos    (arqos),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .nand_req_valid (nand_req_valid),
      .nand_req_ready (nand_req_ready),
      .nand_req       (nand_req),
      .nand_data_valid(nand_data_valid),
      .nand_data_ready(nand_data_ready),
      .nand_data      (nand_data),
      .irq            (irq)
  );

  grl_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  for (genvar s = 0; s < STREAMS; s++) begin : g_nand
    grl_tb_nand #(
        .STREAM(s),
        .WIDE  (ENTERPRISE)
    ) u_nand (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (nand_req_valid[s]),
        .req_ready (nand_req_ready[s]),
        .req_port  (nand_req[s]),
        .data_valid(nand_data_valid[s]),
        .data_ready(nand_data_ready[s]),
        .data      (nand_data[s]),
        .irq       (irq)
    );
  end

  // columns from each combiner to the dispatcher
  logic [STREAMS-1:0] comb_col_valid;
  logic [STREAMS-1:0] comb_col_ready;
  comb_col_t [STREAMS-1:0] comb_col;

  for (genvar s = 0; s < STREAMS; s++) begin : g_comb_tap
    assign comb_col_valid[s] = u_dut.g_stream[s].u_comb.comb_disp_col_valid;
    assign comb_col_ready[s] = u_dut.g_stream[s].u_comb.disp_comb_col_ready;
    assign comb_col[s] = u_dut.g_stream[s].u_comb.comb_disp_col;
  end

  grl_tb_llr_mon #(
      .STREAMS(STREAMS)
  ) u_llr_mon (
      .clk      (clk),
      .rst_n    (rst_n),
      .col_valid(comb_col_valid),
      .col_ready(comb_col_ready),
      .col      (comb_col)
  );

  // handshake rules on the block's outputs
  grl_hs_sva #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 1 + 4 + 3 + 4)
  ) u_aw_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos})
  );

  grl_hs_sva #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload({wdata, wstrb, wlast})
  );

  grl_hs_sva #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2 + 1 + 4 + 3 + 4)
  ) u_ar_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos})
  );

  // the nand request handshake is checked by the die model, which allows the withdrawal of an
  // offered request at a time-out

  // clock, cycle count and the quiet window around reset
  initial clk = 1'b0;
  always #2 clk = ~clk;

  int quiet_cycles = 0;
  bit reset_fell = 1'b0;

  // a reset pulse shorter than a clock period is seen only by its falling edge
  always @(negedge rst_n) reset_fell = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // the first edge is skipped, because flops whose random power-up state saw no reset edge are
    // cleared by the reset at that edge, which is a simulation artifact and no port transfer
    if ((!rst_n || reset_fell || quiet_cycles > 0) && cycle != 0) begin
      if (apb_pready || awvalid || wvalid || arvalid || bready || rready || |nand_req_valid ||
          |nand_data_ready)
        fail($sformatf(
             "port active in reset window: pready %0d aw %0d w %0d ar %0d b %0d r %0d nreq %b ndata %b",
             apb_pready,
             awvalid,
             wvalid,
             arvalid,
             bready,
             rready,
             nand_req_valid,
             nand_data_ready
             ));
    end
    if (!rst_n) quiet_cycles <= 3;
    else if (reset_fell) quiet_cycles <= 2;
    else if (quiet_cycles > 0) quiet_cycles <= quiet_cycles - 1;
    reset_fell = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && $isunknown(irq)) fail("irq unknown");
    if (rst_n && apb_psel && apb_penable && apb_pready && $isunknown({apb_prdata, apb_pslverr}))
      fail("apb read data unknown");
  end

  // request port width, 65 bits a stream in the client build and 67 in the enterprise build
  localparam int unsigned PORT_REQ_BITS = ENTERPRISE ? 67 : 65;

  initial begin
    if ($bits(u_dut.nand_req) != STREAMS * PORT_REQ_BITS)
      fail($sformatf(
           "nand_req port is %0d bits, expected %0d", $bits(u_dut.nand_req), STREAMS * PORT_REQ_BITS
           ));
  end

  // cover points only the testbench sees
  bit [255:0] cpl_status_seen = '0;

  cover_tb_nand_timeout :
  cover property (@(posedge clk) timeout_must[0] || timeout_must[1]);

  cover_tb_cpl_invalid_desc :
  cover property (@(posedge clk) cpl_status_seen[ST_INVALID_DESC]);

  cover_tb_cpl_bad_code :
  cover property (@(posedge clk) cpl_status_seen[ST_BAD_CODE]);

  cover_tb_cpl_tag_in_use :
  cover property (@(posedge clk) cpl_status_seen[ST_TAG_IN_USE]);

  cover_tb_cpl_host_read_error :
  cover property (@(posedge clk) cpl_status_seen[ST_HOST_READ_ERR]);

  `include "grl_tb_fw.svh"

endmodule
