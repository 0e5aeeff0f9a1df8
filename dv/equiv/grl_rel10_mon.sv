module grl_rel10_mon
  import grl_pkg::*;
#(
    parameter int unsigned STREAMS  = 1,
    parameter int unsigned REQ_BITS = 65
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,

    input logic [         STREAMS-1:0] nand_req_valid,
    input logic [         STREAMS-1:0] nand_req_ready,
    input logic [STREAMS*REQ_BITS-1:0] nand_req
);

  int fd = 0;
  longint unsigned cycle = 0;
  bit in_reset = 1'b0;

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/rel10_trace.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write rel10_trace.txt");
    $fwrite(fd, "port %0d %0d\n", STREAMS, REQ_BITS);
  end

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (!in_reset) $fwrite(fd, "reset %0d\n", cycle);
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      if (apb_psel && apb_penable && apb_pready)
        $fwrite(
            fd,
            "apb %0d %0d %h %h %0d\n",
            cycle,
            apb_pwrite,
            apb_paddr,
            apb_pwrite ? apb_pwdata : apb_prdata,
            apb_pslverr
        );
      if (awvalid && awready) $fwrite(fd, "aw %0d %h %0d\n", cycle, awaddr, awlen);
      if (wvalid && wready) $fwrite(fd, "w %0d %h %h %0d\n", cycle, wdata, wstrb, wlast);
      for (int s = 0; s < STREAMS; s++)
      if (nand_req_valid[s] && nand_req_ready[s])
        $fwrite(fd, "req %0d %0d %h\n", cycle, s, nand_req[s*REQ_BITS+:REQ_BITS]);
    end
  end

  final begin
    if (fd != 0) begin
      $fwrite(fd, "end %0d\n", cycle);
      $fclose(fd);
    end
  end

endmodule

bind grl_tb_top grl_rel10_mon #(
    .STREAMS (STREAMS),
    .REQ_BITS($bits(nand_req) / STREAMS)
) u_rel10_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .awvalid       (awvalid),
    .awready       (awready),
    .awaddr        (awaddr),
    .awlen         (awlen),
    .wvalid        (wvalid),
    .wready        (wready),
    .wdata         (wdata),
    .wstrb         (wstrb),
    .wlast         (wlast),
    .nand_req_valid(nand_req_valid),
    .nand_req_ready(nand_req_ready),
    .nand_req      (nand_req)
);
