module grl_bus_sva_tb;
  import grl_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned W_LEAD_MAX = 2;

  // injected faults, one per run
  typedef enum int {
    FAULT_NONE            = 0,
    FAULT_WLAST_EARLY     = 1,
    FAULT_PAGE_CROSS      = 2,
    FAULT_AW_DROPPED      = 3,
    FAULT_B_UNISSUED      = 4,
    FAULT_READS_PAST_MAX  = 5,
    FAULT_RLAST_EARLY     = 6,
    FAULT_LEN_TOO_LONG    = 7,
    FAULT_APB_ADDR_MOVES  = 8,
    FAULT_APB_ERROR_EARLY = 9,
    FAULT_APB_NO_SETUP    = 10
  } fault_e;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } burst_t;

  logic clk;
  logic rst_n;
  fault_e fault;
  int unsigned cycle;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic rlast;
  logic rvalid;
  logic rready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  grl_axi_sva u_axi_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd5),
      .awburst(2'b01),
      .awlock (1'b0),
      .awcache(4'b0010),
      .awprot (3'd0),
      .awqos  (4'd0),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  ('1),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (AXI_RESP_OKAY),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd5),
      .arburst(2'b01),
      .arlock (1'b0),
      .arcache(4'b0010),
      .arprot (3'd0),
      .arqos  (4'd0),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  ('0),
      .rresp  (AXI_RESP_OKAY),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  grl_apb_sva u_apb_sva (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (4'hF),
      .pprot  (3'd0),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // a burst that stays inside its 4 KiB page
  function automatic burst_t random_burst();
    burst_t burst;
    burst.id = AXI_ID_W'($urandom_range(0, 4));
    burst.len = AXI_LEN_W'($urandom_range(0, AXI_BURST_MAX - 1));
    burst.addr = {32'($urandom), 20'($urandom), 12'h0};
    burst.addr[11:5] = 7'($urandom_range(0, 127 - int'(burst.len)));
    return burst;
  endfunction

  // write manager: addresses and data follow one plan, data may run ahead of its address
  burst_t plan[$];
  int unsigned aw_next;
  int unsigned w_next;
  int unsigned w_beat;
  int unsigned writes_open;
  burst_t b_queue[$];
  int unsigned w_done;
  int unsigned aw_done;
  int unsigned b_sent;

  // read manager and subordinate queues
  int unsigned reads_open;
  burst_t r_queue[$];
  int unsigned r_beat;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bvalid  <= 1'b0;
      arvalid <= 1'b0;
      rvalid  <= 1'b0;
      plan.delete();
      b_queue.delete();
      r_queue.delete();
      aw_next = 0;
      w_next = 0;
      w_beat = 0;
      writes_open = 0;
      w_done = 0;
      aw_done = 0;
      b_sent = 0;
      reads_open = 0;
      r_beat = 0;
    end else begin
      awready <= 1'($urandom);
      wready  <= 1'($urandom);
      bready  <= 1'($urandom);
      arready <= 1'($urandom);
      rready  <= 1'($urandom);

      // completed transfers of this cycle
      if (awvalid && awready) begin
        aw_done++;
        writes_open++;
      end
      if (wvalid && wready) begin
        if (wlast) begin
          w_done++;
          w_beat = 0;
          w_next++;
        end else begin
          w_beat++;
        end
      end
      if (bvalid && bready) begin
        writes_open--;
        b_sent++;
      end
      if (arvalid && arready) begin
        reads_open++;
        r_queue.push_back('{id: arid, addr: araddr, len: arlen});
      end
      if (rvalid && rready) begin
        if (rlast) begin
          reads_open--;
          void'(r_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (plan.size() < 4 * AXI_OUTSTANDING) begin
        plan.push_back(random_burst());
      end

      // write address
      if (!awvalid || awready) begin
        awvalid <= 1'b0;
        if (aw_next < plan.size() && writes_open < AXI_OUTSTANDING && $urandom_range(
                0, 2
            ) == 0) begin
          awvalid <= 1'b1;
          awid <= plan[aw_next].id;
          awaddr <= plan[aw_next].addr;
          awlen <= plan[aw_next].len;
          if (fault == FAULT_PAGE_CROSS && cycle > 2000) begin
            awaddr[11:5] <= 7'(128 - int'(plan[aw_next].len) + 1);
            awlen <= AXI_LEN_W'(AXI_BURST_MAX - 1);
          end
          if (fault == FAULT_LEN_TOO_LONG && cycle > 2000) begin
            awlen <= AXI_LEN_W'(AXI_BURST_MAX);
          end
          aw_next++;
        end
      end else if (fault == FAULT_AW_DROPPED && cycle > 2000) begin
        awvalid <= 1'b0;
      end

      // write data, at most a few bursts ahead of the addresses
      if (!wvalid || wready) begin
        wvalid <= 1'b0;
        if (w_next < plan.size() && w_next < aw_next + W_LEAD_MAX && $urandom_range(
                0, 3
            ) != 0) begin
          wvalid <= 1'b1;
          wdata  <= {8{$urandom}};
          wlast  <= (w_beat == int'(plan[w_next].len));
          if (fault == FAULT_WLAST_EARLY && cycle > 2000 && plan[w_next].len > 1 && w_beat == 0) begin
            wlast <= 1'b1;
          end
        end
      end

      // write responses once both address and data of a burst are in
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_sent < aw_done && b_sent < w_done && $urandom_range(0, 1) == 0) begin
          bvalid <= 1'b1;
          bid <= plan[0].id;
          void'(plan.pop_front());
          aw_next--;
          w_next--;
        end else if (fault == FAULT_B_UNISSUED && cycle > 2000) begin
          bvalid <= 1'b1;
          bid <= 4'hF;
        end
      end

      // read address
      if (!arvalid || arready) begin
        arvalid <= 1'b0;
        if ((reads_open < AXI_OUTSTANDING
             || (fault == FAULT_READS_PAST_MAX && cycle > 2000)) && $urandom_range(
                0, 2
            ) == 0) begin
          automatic burst_t burst = random_burst();
          arvalid <= 1'b1;
          arid <= burst.id;
          araddr <= burst.addr;
          arlen <= burst.len;
        end
      end

      // read data, in order
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (r_queue.size() > 0 && $urandom_range(0, 1) == 0) begin
          rvalid <= 1'b1;
          rid <= r_queue[0].id;
          rlast <= (r_beat == int'(r_queue[0].len));
          if (fault == FAULT_RLAST_EARLY && cycle > 2000 && r_queue[0].len > 1 && r_beat == 0) begin
            rlast <= 1'b1;
          end
        end
      end
    end
  end

  // apb requester and completer
  int unsigned apb_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pready <= 1'b0;
      pslverr <= 1'b0;
    end else begin
      automatic logic ready_next = psel && penable && !pready && $urandom_range(0, 2) == 0;
      pready  <= ready_next;
      pslverr <= ready_next && 1'($urandom);
      prdata  <= $urandom;
      if (fault == FAULT_APB_ERROR_EARLY && cycle > 2000 && psel && penable && !ready_next) begin
        pslverr <= 1'b1;
      end

      if (!psel || (penable && pready)) begin
        psel <= 1'b0;
        penable <= 1'b0;
        if ($urandom_range(0, 1) == 0) begin
          psel   <= 1'b1;
          pwrite <= 1'($urandom);
          paddr  <= 12'($urandom) & 12'hFFC;
          pwdata <= $urandom;
          // from idle only, because straight after a completed access it is another rule that fails
          if (fault == FAULT_APB_NO_SETUP && cycle > 2000 && !psel) begin
            penable <= 1'b1;
          end
        end
      end else if (!penable) begin
        penable <= 1'b1;
        if (fault == FAULT_APB_ADDR_MOVES && cycle > 2000) begin
          paddr <= paddr + 12'd4;
        end
      end
    end
  end

  initial begin
    int value;
    fault = FAULT_NONE;
    if ($value$plusargs("fault=%d", value)) begin
      fault = fault_e'(value);
    end
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (aw_done < 1000 || w_done < 1000 || b_sent < 1000) begin
      $fatal(1, "FAIL grl_bus_sva_tb: too little write traffic (%0d, %0d, %0d)", aw_done, w_done,
             b_sent);
    end
    $display("fault %0d: %0d write bursts, no assertion failed", fault, b_sent);
    $display("TB PASS");
    $finish;
  end

endmodule
