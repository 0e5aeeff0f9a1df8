// apb
// one driver process does the bus protocol, the access task only posts requests to it
bit apb_go = 0;
bit apb_finished = 0;
bit apb_now;
bit apb_req_write;
logic [APB_ADDR_W-1:0] apb_req_addr;
logic [APB_DATA_W-1:0] apb_req_data;
logic [3:0] apb_req_strb;
logic [APB_DATA_W-1:0] apb_rsp_data;
bit apb_rsp_err;

initial begin
  forever begin
    int unsigned waits;
    wait (apb_go);
    if (!apb_now) @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = apb_req_write;
    apb_paddr = apb_req_addr;
    apb_pwdata = apb_req_data;
    apb_pstrb = apb_req_write ? apb_req_strb : 4'h0;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > 100) begin
        fail("apb hang");
        break;
      end
    end
    apb_rsp_data = apb_prdata;
    apb_rsp_err  = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_go = 0;
    apb_finished = 1;
  end
end

task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strb,
                          output logic [APB_DATA_W-1:0] rdata_out, output bit error,
                          input bit now = 0);
  apb_req_write = write;
  apb_req_addr = addr;
  apb_req_data = data;
  apb_req_strb = strb;
  apb_now = now;
  apb_finished = 0;
  apb_go = 1;
  wait (apb_finished);
  rdata_out = apb_rsp_data;
  error = apb_rsp_err;
endtask

task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                         input bit error_expected = 0);
  logic [APB_DATA_W-1:0] read_data;
  bit error;
  apb_access(1, addr, data, 4'hF, read_data, error);
  if (error != error_expected)
    fail($sformatf("write %h = %h: pslverr %0d, expected %0d", addr, data, error, error_expected));
endtask

task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                        input bit error_expected = 0);
  bit error;
  apb_access(0, addr, 0, 4'h0, data, error);
  if (error != error_expected)
    fail($sformatf("read %h: pslverr %0d, expected %0d", addr, error, error_expected));
endtask

task automatic reg_check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] expected);
  logic [APB_DATA_W-1:0] data;
  reg_read(addr, data);
  if (data != expected) fail($sformatf("read %h = %h, expected %h", addr, data, expected));
endtask

task automatic wait_cycles(int unsigned n);
  repeat (n) @(posedge clk);
endtask

function automatic void check_entry(cpl_t entry);
  cpl_t expected;
  completions_seen++;
  if (entry.status inside {ST_INVALID_DESC, ST_BAD_CODE, ST_TAG_IN_USE}) begin
    fail_seen++;
    if (expected_fail_cpl.size() == 0) begin
      fail($sformatf("unexpected immediate completion %h", entry));
      return;
    end
    expected = expected_fail_cpl.pop_front();
  end else begin
    seq_cpl_seen++;
    if (expected_seq_cpl.size() == 0) begin
      fail($sformatf("unexpected completion %h", entry));
      return;
    end
    expected = expected_seq_cpl.pop_front();
    firmware_busy[entry.tag] = 0;
  end
  expected.phase = model_cq_phase;
  if (entry != expected) fail($sformatf("completion %h, expected %h", entry, expected));
endfunction

task automatic ring_setup(int unsigned sq_n, int unsigned cq_n, longint unsigned sq_b,
                          longint unsigned cq_b);
  sq_order = sq_n;
  cq_order = cq_n;
  sq_base = sq_b;
  cq_base = cq_b;
  model_sq_tail = 0;
  model_cq_head = 0;
  model_cq_phase = 1;
  // stale entries from an earlier run must not look valid
  for (int unsigned i = 0; i < (1 << cq_n); i++) mem[(cq_b>>5)+i] = '0;
  reg_write(A_SQ_BASE_LO, sq_b[31:0]);
  reg_write(A_SQ_BASE_HI, sq_b[63:32]);
  reg_write(A_SQ_SIZE, sq_n);
  reg_write(A_CQ_BASE_LO, cq_b[31:0]);
  reg_write(A_CQ_BASE_HI, cq_b[63:32]);
  reg_write(A_CQ_SIZE, cq_n);
  reg_check(A_CQ_TAIL, 32'h0001_0000);
endtask

task automatic ring_doorbell();
  reg_write(A_SQ_TAIL, model_sq_tail);
endtask

function automatic void set_records();
  for (int unsigned b = 0; b < 2; b++) begin
    for (int unsigned c = 0; c < 8; c++) begin
      code_rec_t rec;
      rec = code_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      rec.valid = (c != 5) && !(b == 1 && c == 6);
      record_table[b][c] = rec;
    end
  end
endfunction
