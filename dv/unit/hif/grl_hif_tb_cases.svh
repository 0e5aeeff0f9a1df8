// completion writes land in ring order and never on an entry firmware still owns
int unsigned cq_write_slot = 0;
int unsigned cq_issued = 0;
int unsigned cq_released = 0;
int unsigned model_starts[2];
int unsigned model_ends[2];
longint unsigned payload_region = 64'h0000_0020_0000_0000;

always @(posedge clk) begin
  if (rst_n && awvalid && awready && awid == AXI_ID_COMPLETION) begin
    longint unsigned slot;
    slot = (awaddr - cq_base) >> 5;
    if (slot != cq_write_slot)
      fail($sformatf("entry written at slot %0d, expected %0d", slot, cq_write_slot));
    cq_issued++;
    if (cq_issued - cq_released > (1 << cq_order) - 1) fail("entry written into a full ring");
    cq_write_slot = (cq_write_slot + 1) % (1 << cq_order);
  end
end

// firmware: completion ring consumer with the doorbell accounting above
task automatic consume(input int unsigned max_entries = 1000);
  int unsigned taken = 0;
  while (taken < max_entries) begin
    cpl_t entry;
    entry = mem_read(cq_base + 32 * model_cq_head);
    if (entry.phase != model_cq_phase) break;
    if (!(entry.status inside {ST_INVALID_DESC, ST_BAD_CODE, ST_TAG_IN_USE})) begin
      model_ends[bank_of_tag[entry.tag]]++;
    end
    check_entry(entry);
    taken++;
    model_cq_head = (model_cq_head + 1) % (1 << cq_order);
    if (model_cq_head == 0) model_cq_phase = !model_cq_phase;
  end
  if (taken != 0) begin
    reg_write(A_CQ_HEAD, model_cq_head);
    cq_released += taken;
  end
endtask

task automatic settle(int unsigned limit = 200000);
  longint unsigned start = cycle;
  while (expected_jobs.size() != 0 || expected_fail_cpl.size() != 0 || expected_seq_cpl.size() != 0
           || running.size() != 0 || payload_cmd_queue.size() != 0 || payload_done_queue.size() != 0) begin
    consume();
    wait_cycles(random_range(5, 40));
    if (cycle - start > limit) begin
      fail($sformatf(
           "drain timeout: jobs %0d fail %0d seq %0d running %0d",
           expected_jobs.size(),
           expected_fail_cpl.size(),
           expected_seq_cpl.size(),
           running.size()
           ));
      break;
    end
  end
  wait_cycles(50);
  consume();
  if (ct_starts[0] != model_starts[0] || ct_starts[1] != model_starts[1]) begin
    fail($sformatf(
         "job starts %0d/%0d, expected %0d/%0d",
         ct_starts[0],
         ct_starts[1],
         model_starts[0],
         model_starts[1]
         ));
  end
  if (ct_ends[0] != model_ends[0] || ct_ends[1] != model_ends[1]) begin
    fail($sformatf(
         "job ends %0d/%0d, expected %0d/%0d", ct_ends[0], ct_ends[1], model_ends[0], model_ends[1]
         ));
  end
  reg_check(A_STATUS, 0);
endtask

task automatic rings(int unsigned sq_n, int unsigned cq_n, longint unsigned sq_b,
                     longint unsigned cq_b);
  reg_write(A_CTRL, 0);
  ring_setup(sq_n, cq_n, sq_b, cq_b);
  cq_write_slot = 0;
  cq_issued = 0;
  cq_released = 0;
  reg_write(A_CTRL, 1);
endtask

function automatic longint unsigned buffer_for(int unsigned tag);
  return payload_region + 64'(tag) * 64'h4000 + 64'(random_range(0, 127)) * 32;
endfunction

// descriptor of a given kind: 0 valid, 1..8 invalid variants, 9 bad code
function automatic desc_t kind_desc(int unsigned tag, int unsigned kind, output logic bank);
  desc_t desc;
  desc = make_desc(tag, buffer_for(tag));
  bank = 1'($urandom);
  unique case (kind)
    1: begin
      // an encode descriptor is checked for its buffer alignment only
      desc.opcode = OP_ENCODE;
      desc.stream = 1'b1;
      desc.budget = 0;
      desc.buf_addr[4:0] = 5'(random_range(1, 31));
    end
    2: desc.opcode = 8'(chance(50) ? 0 : random_range(3, 255));
    3: desc.stream = 1'b1;
    4: desc.retries = RETRY_W'(random_range(9, 15));
    5: desc.budget = 0;
    6: desc.buf_addr[4:0] = 5'(random_range(1, 31));
    7: begin
      desc.budget = 0;
      desc.code   = 5;
    end
    8: desc.buf_addr[3:0] = 4'h8;
    9: begin
      desc.code = chance(50) ? 3'd5 : 3'd6;
      if (desc.code == 6) bank = 1'b1;
    end
    default: ;
  endcase
  return desc;
endfunction

function automatic void submit_counted(desc_t desc, logic bank);
  bit pass;
  void'(model_check(desc, bank, pass));
  if (pass) model_starts[bank]++;
  submit(desc, bank);
endfunction

function automatic int free_tag();
  int unsigned tags[$];
  foreach (firmware_busy[i]) if (!firmware_busy[i] && !held[i]) tags.push_back(i);
  if (tags.size() == 0) return -1;
  return tags[random_range(0, tags.size()-1)];
endfunction

// one process builds and places descriptors, so their code is generated once
bit generator_go = 0;
bit generator_finished = 0;
int unsigned generator_op;
int unsigned generator_tag;
int unsigned generator_kind;
desc_t generator_desc;
logic generator_bank;

initial begin
  forever begin
    wait (generator_go);
    if (generator_op == 0)
      generator_desc = kind_desc(generator_tag, generator_kind, generator_bank);
    else if (generator_op == 1) submit(generator_desc, generator_bank);
    else submit_counted(generator_desc, generator_bank);
    generator_go = 0;
    generator_finished = 1;
  end
end

task automatic make_kind(input int unsigned tag, input int unsigned kind, output desc_t desc,
                         output logic bank);
  generator_op = 0;
  generator_tag = tag;
  generator_kind = kind;
  generator_finished = 0;
  generator_go = 1;
  wait (generator_finished);
  desc = generator_desc;
  bank = generator_bank;
endtask

task automatic post(input desc_t desc, input logic bank, input bit counted);
  generator_op = counted ? 2 : 1;
  generator_desc = desc;
  generator_bank = bank;
  generator_finished = 0;
  generator_go = 1;
  wait (generator_finished);
endtask

// random traffic: batches of descriptors, doorbells and lazy completion consumption
task automatic traffic(int unsigned total, int unsigned bad_pct, int unsigned consume_pct);
  int unsigned sent = 0;
  longint unsigned progress = cycle;
  while (sent < total) begin
    logic [APB_DATA_W-1:0] head;
    int unsigned room;
    int unsigned batch;
    if (cycle - progress > 100000) begin
      fail($sformatf("traffic stalled after %0d descriptors", sent));
      break;
    end
    reg_read(A_SQ_HEAD, head);
    room  = sq_room(head);
    batch = (room < 8) ? room : 8;
    if (batch > total - sent) batch = total - sent;
    batch = (batch == 0) ? 0 : random_range(1, batch);
    for (int unsigned i = 0; i < batch; i++) begin
      int tag;
      logic bank;
      desc_t desc;
      tag = free_tag();
      if (tag < 0) break;
      make_kind(tag, chance(bad_pct) ? random_range(1, 9) : 0, desc, bank);
      post(desc, bank, 1);
      sent++;
      progress = cycle;
    end
    if (batch != 0) ring_doorbell();
    if (chance(consume_pct)) consume(random_range(1, 8));
    wait_cycles(random_range(1, 30));
  end
  settle();
endtask

task automatic reset_with_access();
  logic [APB_DATA_W-1:0] data;
  bit error;
  @(negedge clk);
  rst_n = 1'b0;
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  wait_cycles(random_range(2, 6));
  expected_jobs.delete();
  expected_fail_cpl.delete();
  expected_seq_cpl.delete();
  foreach (firmware_busy[i]) firmware_busy[i] = 0;
  foreach (held[i]) held[i] = 0;
  err_ranges.delete();
  model_starts = '{0, 0};
  model_ends = '{0, 0};
  cq_write_slot = 0;
  cq_issued = 0;
  cq_released = 0;
  // the access starts in the first cycle with reset released
  @(negedge clk);
  rst_n = 1'b1;
  apb_access(0, A_ID, 0, 0, data, error, 1);
  if (error || data != 32'h4C44_0112)
    fail($sformatf("first access after reset: %h err %0d", data, error));
endtask

task automatic check_reset_values();
  reg_check(A_CTRL, 0);
  reg_check(A_STATUS, 0);
  reg_check(A_INT_STATUS, 0);
  reg_check(A_INT_ENABLE, 0);
  reg_check(A_SQ_BASE_LO, 0);
  reg_check(A_SQ_BASE_HI, 0);
  reg_check(A_SQ_SIZE, 0);
  reg_check(A_SQ_TAIL, 0);
  reg_check(A_SQ_HEAD, 0);
  reg_check(A_CQ_BASE_LO, 0);
  reg_check(A_CQ_BASE_HI, 0);
  reg_check(A_CQ_SIZE, 0);
  reg_check(A_CQ_HEAD, 0);
  reg_check(A_CQ_TAIL, 0);
  reg_check(A_ABORT, 0);
  reg_check(A_ABORT_IGNORED, 0);
  reg_check(A_NAND_TIMEOUT, 32'h0010_0000);
  reg_check(A_NAND_FAULT, 0);
  if (hif_comb_timeout != 24'h10_0000) fail("time-out limit not at its reset value");
  check_client_widest();
  if (irq) fail("irq after reset");
endtask

// nand channel time-out: the limit register, the fault register and its refused clear
int unsigned fault_clears_seen = 0;

always @(posedge clk) begin
  if (rst_n && hif_comb_fault_clear) fault_clears_seen++;
end

task automatic case_nand_fault();
  logic [APB_DATA_W-1:0] data;
  $display("case: nand fault");
  reg_check(A_NAND_TIMEOUT, 32'h0010_0000);
  reg_write(A_NAND_TIMEOUT, 32'h0, 1);
  reg_write(A_NAND_TIMEOUT, 32'h7F00_0000, 1);
  reg_check(A_NAND_TIMEOUT, 32'h0010_0000);
  reg_write(A_NAND_TIMEOUT, 32'hFFFF_FFFF);
  reg_check(A_NAND_TIMEOUT, 32'h00FF_FFFF);
  if (hif_comb_timeout != 24'hFF_FFFF) fail("time-out limit not passed on");
  reg_write(A_NAND_TIMEOUT, 32'h1);
  reg_check(A_NAND_TIMEOUT, 32'h1);
  reg_write(A_NAND_TIMEOUT, 32'h0000_0123);
  if (hif_comb_timeout != 24'h00_0123) fail("time-out limit not passed on");

  // a clear of a stream not in fault is accepted and passes nothing on
  fault_clears_seen = 0;
  reg_write(A_NAND_FAULT, 32'hFFFF_FFFF);
  reg_check(A_NAND_FAULT, 0);
  reg_check(A_INT_STATUS, 0);

  // fault entry raises the interrupt once
  reg_write(A_INT_ENABLE, 4);
  @(negedge clk);
  seq_hif_fault  = 1'b1;
  seq_hif_caught = 1'b1;
  wait_cycles(3);
  if (!irq) fail("no interrupt on fault entry");
  reg_check(A_INT_STATUS, 4);
  reg_check(A_NAND_FAULT, 32'h101);
  reg_write(A_INT_STATUS, 4);
  reg_check(A_INT_STATUS, 0);
  if (irq) fail("interrupt stays after its clear");

  // refused while a caught job is pending, and the client build ignores bit 1
  reg_write(A_NAND_FAULT, 32'h1, 1);
  reg_write(A_NAND_FAULT, 32'hFFFF_FFFF, 1);
  reg_write(A_NAND_FAULT, 32'h2);
  reg_write(A_NAND_FAULT, 32'h0);
  wait_cycles(3);
  if (fault_clears_seen != 0) fail("a refused or empty clear was passed on");
  reg_check(A_NAND_FAULT, 32'h101);

  // accepted once nothing is caught, passed on once
  @(negedge clk);
  seq_hif_caught = 1'b0;
  reg_check(A_NAND_FAULT, 32'h1);
  reg_write(A_NAND_FAULT, 32'h1);
  wait_cycles(3);
  if (fault_clears_seen != 1)
    fail($sformatf("%0d clears passed on, expected 1", fault_clears_seen));
  @(negedge clk);
  seq_hif_fault = 1'b0;
  reg_check(A_NAND_FAULT, 0);
  reg_check(A_INT_STATUS, 0);

  // a second entry sets the interrupt again, and reset clears it with the limit
  @(negedge clk);
  seq_hif_fault = 1'b1;
  wait_cycles(3);
  reg_check(A_INT_STATUS, 4);
  @(negedge clk);
  seq_hif_fault = 1'b0;
  reg_write(A_INT_ENABLE, 0);
  reg_write(A_INT_STATUS, 4);
endtask

// the client build has no 15-sense settings: reset values to the sequencer, no tables
function automatic void check_client_widest();
  for (int unsigned p = 0; p < PAGE_TYPES; p++) begin
    if (hif_seq_page_cfg[p].widest_step != 0 || hif_seq_page_cfg[p].widest_threshold != 13'h1FFF) begin
      fail($sformatf("page cfg %0d widest fields not at their reset values", p));
    end
  end
  if (hif_comb_llr_widest != '0) fail("15-sense llr tables driven in the client build");
endfunction

// register map rules
// the retry and soft tables hold what was written last, reset or not
logic [APB_DATA_W-1:0] page_table_values[4][10];

task automatic check_page_tables();
  for (int unsigned p = 0; p < 4; p++) begin
    for (int unsigned k = 0; k < 10; k++) begin
      logic [APB_DATA_W-1:0] expected;
      expected = (k < 9) ? (page_table_values[p][k] & 32'hFF) : (page_table_values[p][k] & 32'h1FFF_00FF);
      reg_check(12'(12'h100 + 64 * p + 4 * k), expected);
      if (k < 9 && hif_seq_page_cfg[p].offsets[k] != page_table_values[p][k][7:0]) begin
        fail($sformatf("page cfg %0d offset %0d", p, k));
      end
    end
    if (hif_seq_page_cfg[p].soft_step != page_table_values[p][9][7:0]
          || hif_seq_page_cfg[p].wide_threshold != page_table_values[p][9][28:16]) begin
      fail($sformatf("page cfg %0d soft", p));
    end
  end
  check_client_widest();
endtask

task automatic case_registers();
  logic [APB_DATA_W-1:0] data;
  bit error;
  logic [APB_ADDR_W-1:0] unmapped[] = '{
      12'h014,
      12'h018,
      12'h01C,
      12'h034,
      12'h054,
      12'h05C,
      12'h068,
      12'h07C,
      12'h098,
      12'h0FC,
      12'h128,
      12'h13C,
      12'h168,
      12'h1E8,
      12'h208,
      12'h300,
      12'h334,
      12'h3FC,
      12'h7F0,
      12'hFFC,
      12'h006,
      12'h001,
      12'h08E
  };
  logic [APB_ADDR_W-1:0] read_only[] = '{A_ID, A_STATUS, A_SQ_HEAD, A_CQ_TAIL, A_ABORT_IGNORED};
  $display("case: registers");
  check_reset_values();
  reg_write(A_CTRL, 32'hFFFF_FFFF);
  reg_check(A_CTRL, 1);
  reg_write(A_CTRL, 0);
  reg_write(A_INT_ENABLE, 32'hFFFF_FFFF);
  reg_check(A_INT_ENABLE, 7);
  reg_write(A_INT_ENABLE, 0);
  reg_write(A_SQ_BASE_LO, 32'h1234_567F);
  reg_check(A_SQ_BASE_LO, 32'h1234_5660);
  reg_write(A_SQ_BASE_HI, 32'hDEAD_BEEF);
  reg_check(A_SQ_BASE_HI, 32'hDEAD_BEEF);
  reg_write(A_CQ_BASE_LO, 32'hFFFF_FFE0);
  reg_check(A_CQ_BASE_LO, 32'hFFFF_FFE0);
  reg_write(A_CQ_BASE_HI, 32'h0000_0001);
  reg_check(A_CQ_BASE_HI, 32'h0000_0001);

  // unmapped addresses
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, 1);
    reg_write(unmapped[i], 32'h1, 1);
  end

  // partial strobes change nothing
  for (int unsigned strb = 0; strb < 15; strb++) begin
    apb_access(1, A_CTRL, 32'h1, 4'(strb), data, error);
    if (!error) fail($sformatf("partial strobe %h accepted", strb));
  end
  reg_check(A_CTRL, 0);
  reg_write(12'h104, 32'h3C);
  apb_access(1, 12'h104, 32'h55, 4'h7, data, error);
  if (!error) fail("partial strobe on retry table accepted");
  reg_check(12'h104, 32'h3C);
  apb_access(1, A_SQ_BASE_HI, 32'h0, 4'hE, data, error);
  if (!error) fail("partial strobe on base accepted");
  reg_check(A_SQ_BASE_HI, 32'hDEAD_BEEF);

  // read-only registers
  foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF, 1);
  reg_check(A_ID, 32'h4C44_0112);
  reg_check(A_STATUS, 0);
  reg_check(A_SQ_HEAD, 0);
  reg_check(A_CQ_TAIL, 0);
  reg_check(A_ABORT_IGNORED, 0);

  // ring size and doorbell rules
  reg_write(A_SQ_SIZE, 0, 1);
  reg_write(A_SQ_SIZE, 13, 1);
  reg_write(A_SQ_SIZE, 32'h13, 1);
  reg_write(A_CQ_SIZE, 15, 1);
  reg_check(A_SQ_SIZE, 0);
  reg_write(A_SQ_TAIL, 1, 1);
  reg_write(A_SQ_TAIL, 0);
  reg_write(A_SQ_SIZE, 3);
  reg_write(A_SQ_TAIL, 8, 1);
  reg_write(A_SQ_TAIL, 32'h0001_0001, 1);
  reg_write(A_SQ_TAIL, 7);
  reg_check(A_SQ_TAIL, 7);
  reg_write(A_SQ_SIZE, 12);
  reg_check(A_SQ_TAIL, 0);
  reg_write(A_SQ_TAIL, 4095);
  reg_write(A_SQ_SIZE, 1);
  reg_check(A_SQ_TAIL, 0);
  reg_write(A_CQ_SIZE, 2);
  reg_write(A_CQ_HEAD, 4, 1);
  reg_write(A_CQ_HEAD, 3);
  reg_check(A_CQ_HEAD, 3);
  reg_write(A_CQ_SIZE, 2);
  reg_check(A_CQ_HEAD, 0);
  reg_check(A_CQ_TAIL, 32'h0001_0000);

  // configuration is locked while enabled
  reg_write(A_SQ_BASE_LO, 32'h0000_1000);
  reg_write(A_SQ_BASE_HI, 32'h0000_0000);
  reg_write(A_CTRL, 1);
  reg_write(A_SQ_BASE_LO, 32'h0000_2000, 1);
  reg_write(A_SQ_BASE_HI, 32'h0000_0002, 1);
  reg_write(A_SQ_SIZE, 4, 1);
  reg_write(A_CQ_BASE_LO, 32'h0000_2000, 1);
  reg_write(A_CQ_BASE_HI, 32'h0000_0002, 1);
  reg_write(A_CQ_SIZE, 4, 1);
  reg_check(A_SQ_BASE_LO, 32'h0000_1000);
  reg_check(A_SQ_SIZE, 1);
  reg_check(A_CQ_SIZE, 2);
  reg_check(A_CQ_BASE_HI, 32'h0000_0001);
  reg_write(A_CTRL, 0);

  // write-one-to-clear with nothing pending
  reg_write(A_INT_STATUS, 32'hFFFF_FFFF);
  reg_check(A_INT_STATUS, 0);

  // retry and soft tables
  for (int unsigned p = 0; p < 4; p++) begin
    for (int unsigned k = 0; k < 10; k++) begin
      page_table_values[p][k] = $urandom;
      reg_write(12'(12'h100 + 64 * p + 4 * k), page_table_values[p][k]);
    end
  end
  check_page_tables();

  // code table window goes over the register bus
  for (int unsigned a = 12'h080; a < 12'h090; a += 4) begin
    reg_check(12'(a), 32'hC700_0000 | a);
  end
  reg_write(12'h088, 32'h0001_0123);
  if (ct_last_waddr != 12'h088 || ct_last_wdata != 32'h0001_0123) fail("ct write not forwarded");
  reg_write(12'h08C, 32'h8000_0001, 1);
  ct_last_waddr = 0;
  apb_access(1, 12'h08C, 32'h0000_0001, 4'h3, data, error);
  if (!error || ct_last_waddr != 0) fail("partial ct write forwarded");
endtask

// rings that wrap several times, with a lazy consumer so the completion ring fills
task automatic case_wrap();
  $display("case: ring wrap and random traffic");
  rings(3, 2, 64'h0000_0001_0000_0F00, 64'h0000_0002_0000_0FC0);
  reg_write(A_INT_ENABLE, 1);
  traffic(1500, 20, 40);
  reg_check(A_INT_STATUS, 1);
  if (!irq) fail("irq not raised by completions");
  reg_write(A_INT_STATUS, 1);
  reg_check(A_INT_STATUS, 0);
  if (irq) fail("irq stuck");
  reg_write(A_INT_ENABLE, 0);
endtask

// a completion ring with one usable entry and a slow consumer
task automatic case_cq_full();
  int unsigned sent = 0;
  $display("case: completion ring full");
  rings(5, 1, 64'h0000_0001_0010_0000, 64'h0000_0002_0010_0000);
  // a build with fewer tags posts as many jobs as it has tags
  for (int unsigned i = 0; i < 24; i++) begin
    logic  bank;
    desc_t desc;
    int    tag;
    tag = free_tag();
    if (tag < 0) break;
    make_kind(tag, (i % 5 == 4) ? 9 : 0, desc, bank);
    post(desc, bank, 1);
  end
  ring_doorbell();
  wait_cycles(600);
  while (expected_seq_cpl.size() + expected_fail_cpl.size() + expected_jobs.size() + running.size() != 0) begin
    consume(1);
    wait_cycles(random_range(20, 120));
  end
  settle();
endtask

// every tag in flight
task automatic case_all_tags();
  logic [APB_DATA_W-1:0] status;
  $display("case: %0d tags in flight", TAGS);
  rings(7, 7, 64'h0000_0001_0020_0000, 64'h0000_0002_0020_0000);
  seq_hold = 1;
  job_ready_pct = 100;
  for (int unsigned tag = 0; tag < TAGS; tag++) begin
    desc_t desc;
    desc = make_desc(tag, buffer_for(tag));
    desc.code = 0;
    post(desc, 1'b0, 1);
  end
  ring_doorbell();
  for (int unsigned i = 0; i < 400 && expected_jobs.size() != 0; i++) wait_cycles(10);
  if (expected_jobs.size() != 0) fail("not every tag admitted");
  reg_read(A_STATUS, status);
  if (status != TAGS << 8) fail($sformatf("status with %0d jobs: %h", TAGS, status));
  reg_check(A_SQ_HEAD, TAGS);
  seq_hold = 0;
  job_ready_pct = 60;
  settle();
endtask

// duplicate tags and each invalid kind
task automatic case_checks();
  // held tags, wrapped to the tag count the test is built with
  int unsigned first_held = 7 % TAGS;
  int unsigned second_held = 8 % TAGS;
  desc_t desc;
  logic bank;
  $display("case: descriptor checks");
  rings(4, 4, 64'h0000_0001_0030_0F00, 64'h0000_0002_0030_0000);
  held[first_held]  = 1;
  held[second_held] = 1;
  make_kind(first_held, 0, desc, bank);
  post(desc, bank, 1);
  make_kind(second_held, 0, desc, bank);
  post(desc, bank, 1);
  ring_doorbell();
  while (seq_active[first_held] == 0 || seq_active[second_held] == 0) wait_cycles(5);
  // tag in use wins over every other check
  make_kind(first_held, 0, desc, bank);
  post(desc, bank, 1);
  make_kind(second_held, 3, desc, bank);
  post(desc, bank, 1);
  make_kind(first_held, 9, desc, bank);
  post(desc, bank, 1);
  for (int unsigned kind = 1; kind <= 9; kind++) begin
    make_kind(20 + kind, kind, desc, bank);
    post(desc, bank, 1);
  end
  make_kind(40, 0, desc, bank);
  desc.code = 6;
  post(desc, 1'b0, 1);
  make_kind(41, 0, desc, bank);
  desc.retries = 8;
  desc.budget  = 31;
  post(desc, bank, 1);
  ring_doorbell();
  // the immediate completions arrive while the held jobs still run
  for (int unsigned i = 0; i < 100 && expected_fail_cpl.size() != 0; i++) begin
    wait_cycles(30);
    consume();
  end
  if (expected_fail_cpl.size() != 0) fail("immediate completions missing");
  held[first_held]  = 0;
  held[second_held] = 0;
  settle();
endtask

// aborts: tag not in flight, running job, and the same cycle as its completion
task automatic case_abort();
  desc_t desc;
  logic bank;
  int unsigned ignored;
  logic [APB_DATA_W-1:0] count;
  // tags of the three jobs and of the two aborts of free tags, wrapped to the tag count
  int unsigned running_tag = 9 % TAGS;
  int unsigned aligned_tag = 11 % TAGS;
  int unsigned offered_tag = 13 % TAGS;
  int unsigned free_tag = 40 % TAGS;
  int unsigned free_tag_high = 41 % TAGS;
  $display("case: abort");
  rings(4, 4, 64'h0000_0001_0040_0000, 64'h0000_0002_0040_0000);
  payload_pct = 0;
  ignored = model_abort_ignored;
  reg_write(A_ABORT, free_tag);
  reg_write(A_ABORT, 32'hFFFF_FF00 | free_tag_high);
  reg_read(A_ABORT_IGNORED, count);
  if (model_abort_ignored != ignored + 2 || count != model_abort_ignored) begin
    fail($sformatf("abort ignored %0d, model %0d", count, model_abort_ignored));
  end

  held[running_tag] = 1;
  held[aligned_tag] = 1;
  make_kind(running_tag, 0, desc, bank);
  post(desc, bank, 1);
  make_kind(aligned_tag, 0, desc, bank);
  post(desc, bank, 1);
  ring_doorbell();
  while (seq_active[running_tag] == 0 || seq_active[aligned_tag] == 0) wait_cycles(5);
  ignored = model_abort_ignored;
  aborts_seen = 0;
  reg_write(A_ABORT, running_tag);
  wait_cycles(5);
  if (aborts_seen != 1 || model_abort_ignored != ignored)
    fail("abort of a running job not forwarded");

  while (cpl_driving || running.size() != 1) wait_cycles(1);
  sync_tag = aligned_tag;
  sync_armed = 1;
  sync_hit = 0;
  ignored = abort_same_cycle;
  reg_write(A_ABORT, aligned_tag);
  wait_cycles(5);
  if (!sync_hit || abort_same_cycle != ignored + 1) fail("completion not aligned with the abort");
  if (aborts_seen != 1) fail("abort forwarded in the completion's cycle");
  reg_read(A_ABORT_IGNORED, count);
  if (count != model_abort_ignored)
    fail($sformatf("abort ignored %0d, model %0d", count, model_abort_ignored));
  // a second abort of a tag whose completion is already handed over
  reg_write(A_ABORT, aligned_tag);

  // a job still waiting for the sequencer keeps its abort
  job_ready_pct = 0;
  wait_cycles(2);
  held[offered_tag] = 1;
  make_kind(offered_tag, 0, desc, bank);
  post(desc, bank, 1);
  ring_doorbell();
  while (!(hif_seq_job_valid && hif_seq_job.tag == offered_tag)) wait_cycles(1);
  ignored = model_abort_ignored;
  reg_write(A_ABORT, offered_tag);
  wait_cycles(20);
  if (aborts_seen != 1 || model_abort_ignored != ignored)
    fail("abort of an offered job forwarded early or dropped");
  job_ready_pct = 60;
  while (!seq_active[offered_tag]) wait_cycles(1);
  wait_cycles(5);
  if (aborts_seen != 2) fail("abort of an offered job not forwarded after the job was taken");
  held[running_tag] = 0;
  held[aligned_tag] = 0;
  held[offered_tag] = 0;
  settle();
  reg_read(A_ABORT_IGNORED, count);
  if (count != model_abort_ignored) fail("abort ignored count");
  payload_pct = 50;
endtask

// payload write errors and bursts across 4 KiB boundaries
task automatic case_payload();
  err_range_t range;
  $display("case: payload writes");
  rings(5, 3, 64'h0000_0001_0050_0E00, 64'h0000_0002_0050_0000);
  payload_pct = 100;
  for (int unsigned tag = 0; tag < TAGS; tag += 3) begin
    range.lo = payload_region + 64'(tag) * 64'h4000 + 64'h0C00;
    range.hi = range.lo + 64'h3F;
    range.is_write = 1;
    range.resp = (tag % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    err_ranges.push_back(range);
  end
  write_error_seen = 0;
  traffic(300, 0, 60);
  if (write_error_seen == 0) fail("no payload write error seen");
  err_ranges.delete();
  payload_pct = 50;
endtask

// descriptor fetch error: fatal, fetch stops, earlier descriptors still run
task automatic case_fetch_error();
  err_range_t range;
  logic [APB_DATA_W-1:0] data;
  int unsigned reads;
  int unsigned completions;
  int unsigned dones;
  // one tag per descriptor, the sixth one failing
  int unsigned posted = (TAGS < 9) ? TAGS : 9;
  $display("case: fetch error");
  rings(4, 4, 64'h0000_0001_0060_0000, 64'h0000_0002_0060_0000);
  reg_write(A_INT_STATUS, 3);
  reg_write(A_INT_ENABLE, 2);
  seq_hold = 1;
  payload_pct = 100;
  range.lo = sq_base + 5 * 32;
  range.hi = range.lo + 31;
  range.is_write = 0;
  range.resp = AXI_RESP_SLVERR;
  err_ranges.push_back(range);
  for (int unsigned i = 0; i < posted; i++) begin
    desc_t desc;
    logic  bank;
    make_kind(i, 0, desc, bank);
    post(desc, bank, 1);
  end
  // the descriptors from the failing one on are never admitted
  repeat (posted - 5) void'(expected_jobs.pop_back());
  dones = write_done_seen;
  ring_doorbell();
  wait_cycles(400);
  reg_check(A_STATUS, 32'h0000_0503);
  reg_check(A_INT_STATUS, 2);
  reg_check(A_SQ_HEAD, 5);
  if (!irq) fail("irq not raised by the fatal error");
  if (expected_jobs.size() != 0) fail("jobs before the fetch error not admitted");
  reads = ar_count;
  completions = aw_cpl_count;
  seq_hold = 0;
  for (int unsigned i = 0; i < 3; i++) begin
    desc_t desc;
    logic  bank;
    make_kind(20 + i, 0, desc, bank);
    post(desc, bank, 0);
  end
  ring_doorbell();
  wait_cycles(3000);
  if (ar_count != reads) fail("fetch after a fatal error");
  if (aw_cpl_count != completions) fail("completion written after a fatal error");
  if (write_done_seen != dones + 5) fail("payload writes stopped by a fatal error");
  payload_pct = 50;
  reset_with_access();
  check_reset_values();
endtask

// completion write error: fatal, ring tail stops on the failed entry
task automatic case_cpl_error();
  err_range_t  range;
  int unsigned reads;
  int unsigned completions;
  $display("case: completion write error");
  rings(4, 3, 64'h0000_0001_0070_0000, 64'h0000_0002_0070_0000);
  reg_write(A_INT_ENABLE, 2);
  reg_write(A_INT_STATUS, 3);
  range.lo = cq_base + 2 * 32;
  range.hi = range.lo + 31;
  range.is_write = 1;
  range.resp = AXI_RESP_DECERR;
  err_ranges.push_back(range);
  for (int unsigned i = 0; i < 6; i++) begin
    desc_t desc;
    logic  bank;
    make_kind(i, 5, desc, bank);
    post(desc, bank, 0);
  end
  ring_doorbell();
  wait_cycles(400);
  reg_check(A_STATUS, 32'h0000_0005);
  reg_check(A_INT_STATUS, 3);
  reg_check(A_CQ_TAIL, 32'h0001_0002);
  reg_check(A_SQ_HEAD, 6);
  if (!irq) fail("irq not raised by the fatal error");
  consume(2);
  reads = ar_count;
  completions = aw_cpl_count;
  for (int unsigned i = 0; i < 3; i++) begin
    desc_t desc;
    logic  bank;
    make_kind(10 + i, 0, desc, bank);
    post(desc, bank, 0);
  end
  ring_doorbell();
  wait_cycles(1000);
  if (ar_count != reads) fail("fetch after a fatal error");
  if (aw_cpl_count != completions) fail("completion written after a fatal error");
  reset_with_access();
  check_reset_values();
endtask

// reset in the middle of traffic
task automatic case_reset_mid();
  $display("case: reset during traffic");
  rings(4, 3, 64'h0000_0001_0080_0000, 64'h0000_0002_0080_0000);
  for (int unsigned i = 0; i < 12; i++) begin
    desc_t desc;
    logic  bank;
    make_kind(free_tag(), chance(20) ? random_range(1, 9) : 0, desc, bank);
    post(desc, bank, 1);
  end
  payload_pct = 100;
  ring_doorbell();
  wait_cycles(random_range(60, 200));
  reset_with_access();
  payload_pct = 50;
  check_reset_values();
  // the block runs normally afterwards
  rings(4, 3, 64'h0000_0001_0090_0000, 64'h0000_0002_0090_0000);
  traffic(60, 20, 60);
endtask

// a hung case ends the run as a failure
always @(posedge clk) begin
  if (cycle > 3000000) begin
    $display("FAIL test-hif: watchdog expired");
    $fatal(1);
  end
end

// every coverage event seen by the end of the run
int unsigned cov_reads_overlap = 0;
int unsigned cov_fetch_page_end = 0;
int unsigned cov_fetch_ring_end = 0;
int unsigned cov_payload_page_split = 0;
int unsigned cov_cq_full_wait = 0;
int unsigned cov_slots_full = 0;
int unsigned cov_writes_overlap = 0;
int unsigned reads_open = 0;
int unsigned writes_open = 0;

always @(posedge clk) begin
  if (rst_n) begin
    reads_open = reads_open + ((arvalid && arready) ? 1 : 0) - ((rvalid && rready && rlast) ? 1 : 0);
    writes_open = writes_open + ((awvalid && awready) ? 1 : 0) - ((bvalid && bready) ? 1 : 0);
    if (reads_open >= 2) cov_reads_overlap++;
    if (writes_open >= 4) cov_writes_overlap++;
    if (arvalid && arready && ((araddr & 12'hFFF) + 32 * (arlen + 1)) == 4096
          && ((araddr - sq_base) >> 5) + arlen + 1 != (1 << sq_order)) begin
      cov_fetch_page_end++;
    end
    if (arvalid && arready && ((araddr - sq_base) >> 5) + arlen + 1 == (1 << sq_order)) begin
      cov_fetch_ring_end++;
    end
    if (awvalid && awready && awid == AXI_ID_DEC_PAYLOAD && awlen < 15
          && ((awaddr & 12'hFFF) + 32 * (awlen + 1)) == 4096) begin
      cov_payload_page_split++;
    end
    if (dut.u_cpl.queue_valid && dut.u_cpl.cq_full) cov_cq_full_wait++;
    if (dut.jobs == TAGS) cov_slots_full++;
  end else begin
    reads_open  = 0;
    writes_open = 0;
  end
end

function automatic void coverage_check();
  $display("coverage: reads overlap %0d, fetch to page end %0d, fetch to ring end %0d",
           cov_reads_overlap, cov_fetch_page_end, cov_fetch_ring_end);
  $display(
      "coverage: payload page splits %0d, ring full waits %0d, all slots %0d, writes overlap %0d",
      cov_payload_page_split, cov_cq_full_wait, cov_slots_full, cov_writes_overlap);
  if (cov_reads_overlap == 0 || cov_fetch_page_end == 0 || cov_fetch_ring_end == 0
        || cov_payload_page_split == 0 || cov_cq_full_wait == 0 || cov_slots_full == 0
        || cov_writes_overlap == 0) begin
    fail("coverage goal missed");
  end
endfunction

initial begin
  set_records();
  foreach (bank_of_index[i]) bank_of_index[i] = 1'($urandom);
  foreach (held[i]) held[i] = 0;
  model_starts = '{0, 0};
  model_ends   = '{0, 0};
  wait_cycles(3);
  reset_with_access();
  case_registers();
  case_nand_fault();
  reset_with_access();
  check_reset_values();
  check_page_tables();
  case_wrap();
  case_cq_full();
  case_all_tags();
  case_checks();
  case_abort();
  case_payload();
  case_fetch_error();
  case_cpl_error();
  case_reset_mid();
  wait_cycles(20);
  coverage_check();
  $display("completions %0d (immediate %0d), payload commands %0d, aborts forwarded %0d",
           completions_seen, fail_seen, write_done_seen, aborts_seen);
  if (errors != 0) begin
    $display("FAIL test-hif: %0d errors", errors);
    $fatal(1);
  end
  $display("PASS test-hif");
  $finish(0);
end
