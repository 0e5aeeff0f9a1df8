// register bus driver
task automatic reg_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                          output logic [APB_DATA_W-1:0] rdata, output bit error);
  hif_ct_reg_valid = 1'b1;
  hif_ct_reg_write = write;
  hif_ct_reg_addr  = addr;
  hif_ct_reg_wdata = wdata;
  do begin
    @(posedge clk);
  end while (!ct_hif_reg_ready);
  rdata = ct_hif_reg_rdata;
  error = ct_hif_reg_error;
  @(negedge clk);
  hif_ct_reg_valid = 1'b0;
  hif_ct_reg_write = 1'($urandom);
  hif_ct_reg_addr  = ADDR_CT_CTRL + 12'(4 * $urandom_range(0, 3));
  hif_ct_reg_wdata = $urandom;
endtask

task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                         bit expect_error);
  logic [APB_DATA_W-1:0] rdata;
  bit error;
  reg_access(1'b1, addr, wdata, rdata, error);
  if (error != expect_error) begin
    fail($sformatf(
         "write 0x%03x = 0x%08x: %s, expected %s",
         addr,
         wdata,
         error ? "refused" : "accepted",
         expect_error ? "refused" : "accepted"
         ));
  end
endtask

task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata,
                        input bit expect_error);
  bit error;
  reg_access(1'b0, addr, '0, rdata, error);
  if (error != expect_error) begin
    fail($sformatf(
         "read 0x%03x: %s, expected %s",
         addr,
         error ? "refused" : "accepted",
         expect_error ? "refused" : "accepted"
         ));
  end
endtask

task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] value, string what);
  logic [APB_DATA_W-1:0] rdata;
  reg_read(addr, rdata, 1'b0);
  if (rdata !== value) begin
    fail($sformatf("%s: 0x%08x, expected 0x%08x", what, rdata, value));
  end
endtask

task automatic set_window(bit bank, int index);
  reg_write(ADDR_CT_ADDR, {15'b0, bank, 3'b0, 13'(index)}, 1'b0);
endtask

task automatic idle(int cycles);
  repeat (cycles) @(negedge clk);
endtask

task automatic job_event(bit start, bit start_bank, bit finish, bit finish_bank);
  hif_ct_job_start_valid = start;
  hif_ct_job_start_bank = start_bank;
  hif_ct_job_end_valid = finish;
  hif_ct_job_end_bank = finish_bank;
  @(negedge clk);
  hif_ct_job_start_valid = 1'b0;
  hif_ct_job_end_valid   = 1'b0;
endtask

// a record whose edge count is given, other fields random
function automatic logic [CT_WORD_W-1:0] record_word(int word, int edges);
  logic [APB_DATA_W-1:0] value;
  value = $urandom;
  if (word == 0) begin
    value[0] = 1'b1;
  end
  if (word == 1) begin
    value[8:0] = 9'(edges);
  end
  return value;
endfunction

// fills one code of a bank: record, then both lists in one streamed pass each
task automatic fill_code(bit bank, int code, int edges);
  set_window(bank, 8 * code);
  for (int word = 0; word < CT_REC_WORDS; word++) begin
    reg_write(ADDR_CT_DATA, record_word(word, edges), 1'b0);
  end
  set_window(bank, LAYER_BASE + 256 * code);
  for (int e = 0; e < EDGE_MAX; e++) begin
    reg_write(ADDR_CT_DATA, $urandom, 1'b0);
  end
  set_window(bank, COLUMN_BASE + 256 * code);
  for (int e = 0; e < EDGE_MAX; e++) begin
    reg_write(ADDR_CT_DATA, $urandom, 1'b0);
  end
endtask

task automatic read_back(bit bank, int code);
  logic [APB_DATA_W-1:0] rdata;
  set_window(bank, 8 * code);
  for (int word = 0; word < CT_REC_WORDS; word++) begin
    reg_read(ADDR_CT_DATA, rdata, 1'b0);
  end
  set_window(bank, LAYER_BASE + 256 * code);
  for (int e = 0; e < EDGE_MAX; e++) begin
    reg_read(ADDR_CT_DATA, rdata, 1'b0);
  end
  set_window(bank, COLUMN_BASE + 256 * code);
  for (int e = 0; e < EDGE_MAX; e++) begin
    reg_read(ADDR_CT_DATA, rdata, 1'b0);
  end
endtask

// client driver: one request, held until ready, then wait for the last beat
task automatic load(int client, bit bank, int code, list_e list);
  int done;
  done = loads_done[client];
  client_ct_load_valid[client] = 1'b1;
  client_ct_load_req[client].code.bank = bank;
  client_ct_load_req[client].code.code = CT_CODE_W'(code);
  client_ct_load_req[client].list = list;
  do begin
    @(posedge clk);
  end while (!ct_client_load_ready[client]);
  @(negedge clk);
  client_ct_load_valid[client] = 1'b0;
  client_ct_load_req[client]   = ct_load_req_t'($urandom);
  while (loads_done[client] == done) begin
    @(negedge clk);
  end
endtask

// ring size write in the host interface: both ring indices cleared
task automatic ring_clear();
  hif_ct_sq_head = '0;
  hif_ct_sq_tail = '0;
  model_ring_cleared = 1'b1;
  idle(1);
endtask

task automatic flip_and_wait(bit expect_bank);
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
  idle(1);
  reg_expect(ADDR_CT_CTRL, {30'b0, expect_bank, 1'b0}, "bank after flip");
endtask
