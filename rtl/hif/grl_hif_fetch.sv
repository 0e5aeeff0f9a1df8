module grl_hif_fetch
  import grl_pkg::*;
  import grl_hif_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ctrl_enable,
    input logic                  fatal,
    input logic [    BASE_W-1:0] sq_base,
    input logic [RING_IDX_W-1:0] sq_mask,
    input logic [RING_IDX_W-1:0] sq_tail,
    input logic                  sq_clear,
    input logic [    JOBS_W-1:0] jobs,
    input logic                  admit,

    // read address and data
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    // unused because descriptor fetch is the only reader, as the bound checker asserts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // descriptors in ring order
    output logic      desc_valid,
    output hif_desc_t desc,
    input  logic      desc_ready,

    output logic fetch_error_set,
    output logic busy
);

  localparam logic [BURST_LEN_W-1:0] BURST_MAX = BURST_LEN_W'(AXI_BURST_MAX);
  localparam int unsigned PAGE_IDX_W = $clog2(PAGE_BEATS_4K);
  localparam int unsigned LIMIT_W = 16;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  logic [RING_IDX_W-1:0] fetch_ptr_q;
  logic [PENDING_W-1:0] pending_q;
  logic [OUT_CNT_W-1:0] reads_q;
  logic discard_q;
  logic cooldown_q;
  logic rready_q;
  logic arvalid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [AXI_LEN_W-1:0] arlen_q;

  // registered burst limits
  logic [BURST_LEN_W-1:0] avail_s1;
  logic [BURST_LEN_W-1:0] slots_s1;
  logic [BURST_LEN_W-1:0] space_s1;
  logic [BURST_LEN_W-1:0] ring_end_s1;
  logic [BURST_LEN_W-1:0] page_end_s1;
  logic [BASE_W-1:0] addr_s1;

  logic [RING_IDX_W-1:0] avail;
  logic [PENDING_W-1:0] slots;
  logic [PENDING_W-1:0] space;
  logic [RING_IDX_W:0] ring_end;
  logic [BASE_W-1:0] addr;
  logic [PAGE_IDX_W:0] page_end;
  logic [BURST_LEN_W-1:0] len;
  logic issue;
  logic r_fire;
  logic r_keep;
  logic r_error;
  logic [1:0] pending_drop;
  // reserved fields unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t r_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BURST_LEN_W-1:0] clip(input logic [LIMIT_W-1:0] value);
    return (value > LIMIT_W'(AXI_BURST_MAX)) ? BURST_MAX : BURST_LEN_W'(value);
  endfunction

  function automatic logic [BURST_LEN_W-1:0] min_len(input logic [BURST_LEN_W-1:0] a,
                                                     input logic [BURST_LEN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  assign avail = (sq_tail - fetch_ptr_q) & sq_mask;
  assign slots = PENDING_W'(TAGS) - PENDING_W'(jobs) - pending_q;
  assign space = PENDING_W'(DESC_DEPTH) - pending_q;
  assign ring_end = {1'b0, sq_mask - fetch_ptr_q} + 1'b1;
  assign addr = sq_base + BASE_W'(fetch_ptr_q);
  assign page_end = (PAGE_IDX_W + 1)'(PAGE_BEATS_4K) - (PAGE_IDX_W + 1)'(addr[PAGE_IDX_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_s1 <= '0;
      slots_s1 <= '0;
      space_s1 <= '0;
      ring_end_s1 <= '0;
      page_end_s1 <= '0;
    end else begin
      avail_s1 <= clip(LIMIT_W'(avail));
      slots_s1 <= clip(LIMIT_W'(slots));
      space_s1 <= clip(LIMIT_W'(space));
      ring_end_s1 <= clip(LIMIT_W'(ring_end));
      page_end_s1 <= clip(LIMIT_W'(page_end));
    end
  end

  always_ff @(posedge clk) begin
    addr_s1 <= addr;
  end

  // limits taken one cycle before an issue are stale, so issues are spaced by one cycle
  assign len = min_len(
      min_len(min_len(avail_s1, slots_s1), min_len(space_s1, ring_end_s1)), page_end_s1
  );
  assign issue = ctrl_enable && !fatal && !cooldown_q && (len != '0)
      && (reads_q != OUT_CNT_W'(AXI_OUTSTANDING)) && (!arvalid_q || m_axi_arready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= '0;
      cooldown_q  <= 1'b0;
      arvalid_q   <= 1'b0;
    end else begin
      cooldown_q <= issue;
      if (sq_clear) begin
        fetch_ptr_q <= '0;
      end else if (issue) begin
        fetch_ptr_q <= (fetch_ptr_q + RING_IDX_W'(len)) & sq_mask;
      end
      if (issue) begin
        arvalid_q <= 1'b1;
      end else if (m_axi_arready) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      araddr_q <= {addr_s1, {BASE_LSB{1'b0}}};
      arlen_q  <= AXI_LEN_W'(len - 1'b1);
    end
  end

  // read data
  // every beat still due after the first error is dropped
  assign r_fire = m_axi_rvalid && rready_q;
  assign r_error = (m_axi_rresp != AXI_RESP_OKAY);
  assign r_keep = r_fire && !r_error && !discard_q;
  assign r_desc = desc_t'(m_axi_rdata);
  assign pending_drop = 2'(admit) + 2'(r_fire && !r_keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      discard_q <= 1'b0;
      pending_q <= '0;
      reads_q   <= '0;
    end else begin
      rready_q <= 1'b1;
      if (r_fire && r_error) begin
        discard_q <= 1'b1;
      end
      pending_q <= pending_q + (issue ? PENDING_W'(len) : '0) - PENDING_W'(pending_drop);
      reads_q   <= reads_q + OUT_CNT_W'(issue) - OUT_CNT_W'(r_fire && m_axi_rlast);
    end
  end

  hif_desc_t r_slot;

  always_comb begin
    r_slot.opcode = r_desc.opcode;
    r_slot.tag = r_desc.tag;
    r_slot.code = r_desc.code;
    r_slot.stream = r_desc.stream;
    r_slot.page_type = r_desc.page_type;
    r_slot.wl_group = r_desc.wl_group;
    r_slot.flag_stop_default = r_desc.flag_stop_default;
    r_slot.flag_start_soft = r_desc.flag_start_soft;
    r_slot.flag_soft_wide = r_desc.flag_soft_wide;
    r_slot.flag_soft_widest = r_desc.flag_soft_widest;
    r_slot.page_addr = r_desc.page_addr;
    r_slot.retries = r_desc.retries;
    r_slot.budget = r_desc.budget;
    r_slot.soft_center = r_desc.soft_center;
    r_slot.cookie = r_desc.cookie;
    r_slot.buf_addr = r_desc.buf_addr;
  end

  // room is reserved at the issue, so push_ready is only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_push_ready;
  logic [DESC_COUNT_W-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  grl_fifo #(
      .WIDTH($bits(hif_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_keep),
      .push_ready(desc_push_ready),
      .push_data (r_slot),
      .pop_valid (desc_valid),
      .pop_ready (desc_ready),
      .pop_data  (desc),
      .count     (desc_count)
  );

  assign fetch_error_set = r_fire && r_error && !discard_q;
  assign busy = (pending_q != '0) || (reads_q != '0);

  assign m_axi_arid = AXI_ID_DESC_FETCH;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = arlen_q;
  assign m_axi_arvalid = arvalid_q;
  assign m_axi_rready = rready_q;

endmodule
