task automatic apb_lock();
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
endtask

task automatic apb_unlock();
  apb_busy = 1'b0;
endtask

// one transfer, with the setup phase already driven when setup_done is set
task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wr_data,
                            input logic [3:0] strb, input bit setup_done,
                            output logic [31:0] rdata_o, output logic err_o);
  int waited;
  if (!setup_done) begin
    @(posedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= write ? wr_data : '0;
    apb_pstrb   <= write ? strb : '0;
    apb_pprot   <= '0;
  end
  @(posedge clk);
  apb_penable <= 1'b1;
  waited = 0;
  forever begin
    @(negedge clk);
    if (apb_pready) break;
    waited++;
    if (waited > 1000) begin
      fail($sformatf("apb access to %h gets no pready", addr));
      break;
    end
  end
  rdata_o = apb_prdata;
  err_o   = apb_pslverr;
  @(posedge clk);
  apb_psel    <= 1'b0;
  apb_penable <= 1'b0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input bit expected_error);
  logic [31:0] read_data;
  logic err;
  apb_lock();
  apb_transfer(1'b1, addr, data, 4'hF, 1'b0, read_data, err);
  apb_unlock();
  if (err !== expected_error)
    fail($sformatf("apb write %h <- %h: pslverr %0d, expected %0d", addr, data, err, expected_error
         ));
  if (err === 1'b0) apb_written(addr, data);
endtask

// registers the testbench mirrors
function automatic void apb_written(input logic [11:0] addr, input logic [31:0] data);
  if (addr == REG_NAND_TIMEOUT) nand_limit = int'(data[23:0]);
  if (addr == REG_INT_ENABLE) int_enable_shadow = data;
  if (addr == REG_INT_STATUS && data[2]) begin
    bit faulted;
    faulted = 1'b0;
    for (int s = 0; s < STREAMS; s++) faulted |= timeout_may[s];
    timeout_since_w1c = faulted;
  end
endfunction

// a stream reads as in fault only once its stalled cycles reached the limit, and must read so
// from four cycles after the limit counted with data ready high
function automatic void apb_read_check(input logic [11:0] addr, input logic [31:0] data,
                                       input logic err);
  if (err !== 1'b0) return;
  if (addr == REG_INT_STATUS && data[2] && !timeout_since_w1c)
    fail($sformatf("INT_STATUS %h has NAND_FAULT set with no stream at its time-out", data));
  if (addr != REG_NAND_FAULT) return;
  for (int s = 0; s < STREAMS_MAX; s++) begin
    if (s >= STREAMS) begin
      if (data[s] || data[8+s])
        fail($sformatf("NAND_FAULT %h shows stream %0d, which the build lacks", data, s));
      continue;
    end
    if (data[s] && !timeout_may[s])
      fail($sformatf(
           "NAND_FAULT %h: stream %0d in fault after %0d stalled cycles, limit %0d",
           data,
           s,
           timeout_stall[s],
           nand_limit
           ));
    if (!data[s] && timeout_must[s] && !timeout_clearing[s] && cycle > timeout_must_cycle[s] + 8)
      fail($sformatf(
           "NAND_FAULT %h: stream %0d not in fault %0d cycles after its time-out",
           data,
           s,
           cycle - timeout_must_cycle[s]
           ));
    if (data[8+s] && !data[s])
      fail($sformatf("NAND_FAULT %h: stream %0d has caught jobs but no fault", data, s));
  end
endfunction

task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit expected_error);
  logic [31:0] read_data;
  logic err;
  apb_lock();
  apb_transfer(1'b1, addr, data, strb, 1'b0, read_data, err);
  apb_unlock();
  if (err !== expected_error)
    fail($sformatf(
         "apb write %h <- %h strobes %h: pslverr %0d, expected %0d",
         addr,
         data,
         strb,
         err,
         expected_error
         ));
endtask

// an access by the completion consumer, dropped when a reset came in between
task automatic apb_guarded(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input int generation, output logic [31:0] read_data, output bit done);
  logic err;
  apb_lock();
  done = generation == resets && rings_ok;
  if (done) apb_transfer(write, addr, data, write ? 4'hF : 4'h0, 1'b0, read_data, err);
  apb_unlock();
  if (done && err) fail($sformatf("consumer access to %h got pslverr", addr));
  if (done && !write) apb_read_check(addr, read_data, err);
  if (done && write && !err) apb_written(addr, data);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
  apb_lock();
  apb_transfer(1'b0, addr, '0, '0, 1'b0, data, err);
  apb_unlock();
  apb_read_check(addr, data, err);
endtask

task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value,
                          input logic [31:0] mask, input bit expected_error);
  logic [31:0] read_data;
  logic err;
  apb_read(addr, read_data, err);
  if (err !== expected_error)
    fail($sformatf("apb read %h: pslverr %0d, expected %0d", addr, err, expected_error));
  else if (!expected_error && ((read_data ^ value) & mask) != 0)
    fail($sformatf("apb read %h = %h, expected %h under mask %h", addr, read_data, value, mask));
  else if (err && read_data !== '0)
    fail($sformatf("apb read %h with pslverr = %h, expected 0", addr, read_data));
endtask

// code table image from a file of index and word pairs
task automatic ct_load(input int bank, input string file);
  int fd;
  int n;
  logic [31:0] index;
  logic [31:0] word;
  logic [31:0] next_index;
  fd = $fopen({test_dir, "/", file}, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  next_index = '1;
  forever begin
    n = $fscanf(fd, "%h %h\n", index, word);
    if (n != 2) break;
    if (index != next_index) apb_write(REG_CT_ADDR, (32'(bank) << 16) | index, 1'b0);
    apb_write(REG_CT_DATA, word, 1'b0);
    next_index = index + 1;
  end
  $fclose(fd);
endtask

// every word of an image file read back from a bank
task automatic ct_check(input int bank, input string file);
  int fd;
  int n;
  int words;
  logic [31:0] index;
  logic [31:0] word;
  logic [31:0] next_index;
  fd = $fopen({test_dir, "/", file}, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", file));
    return;
  end
  next_index = '1;
  words = 0;
  forever begin
    n = $fscanf(fd, "%h %h\n", index, word);
    if (n != 2) break;
    if (index != next_index) apb_write(REG_CT_ADDR, (32'(bank) << 16) | index, 1'b0);
    apb_expect(REG_CT_DATA, word, '1, 1'b0);
    next_index = index + 1;
    words++;
  end
  $fclose(fd);
  if (words == 0) fail($sformatf("%s holds no word to read back", file));
  note($sformatf("%0d words of bank %0d read back from %s", words, bank, file));
endtask
