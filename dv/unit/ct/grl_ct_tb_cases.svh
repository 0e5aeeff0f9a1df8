bit bank_filled[CT_BANKS];
int code_edges[CT_BANKS][CT_CODES];

task automatic test_reset_access();
  logic [APB_DATA_W-1:0] rdata;
  // request already there in the first cycle after reset
  rst_n = 1'b0;
  idle(1);
  hif_ct_reg_valid = 1'b1;
  hif_ct_reg_write = 1'b0;
  hif_ct_reg_addr  = ADDR_CT_CTRL;
  idle(2);
  rst_n = 1'b1;
  do begin
    @(posedge clk);
  end while (!ct_hif_reg_ready);
  if (ct_hif_reg_error || ct_hif_reg_rdata != 32'h0) begin
    fail("first access after reset");
  end
  @(negedge clk);
  hif_ct_reg_valid = 1'b0;
  reg_expect(ADDR_CT_COUNT, 32'h0, "counts after reset");
  reg_expect(ADDR_CT_ADDR, 32'h0, "window after reset");
endtask

task automatic test_registers();
  logic [APB_DATA_W-1:0] rdata;
  set_window(1'b1, 'h1ABC);
  reg_expect(ADDR_CT_ADDR, 32'h0001_1ABC, "window readback");
  reg_write(ADDR_CT_ADDR, 32'hFFFF_FFFF, 1'b0);
  reg_expect(ADDR_CT_ADDR, 32'h0001_1FFF, "window reserved bits");
  reg_write(ADDR_CT_COUNT, 32'h0001_0001, 1'b1);
  reg_expect(ADDR_CT_COUNT, 32'h0, "count after refused write");
  reg_write(ADDR_CT_CTRL, 32'hFFFF_FFFE, 1'b0);
  reg_expect(ADDR_CT_CTRL, 32'h0, "flip bit clear changes nothing");

  // index wraps after 0x1FFF
  set_window(1'b1, 'h1FFF);
  reg_write(ADDR_CT_DATA, 32'hFFFF_FFFF, 1'b0);
  reg_expect(ADDR_CT_ADDR, 32'h0001_0000, "index wrap on write");
  set_window(1'b1, 'h1FFF);
  reg_read(ADDR_CT_DATA, rdata, 1'b0);
  if (rdata != 32'h000F_FFFF) begin
    fail("edge word keeps 20 bits");
  end
  reg_expect(ADDR_CT_ADDR, 32'h0001_0000, "index wrap on read");
endtask

task automatic test_refusals();
  logic [APB_DATA_W-1:0] rdata;
  int pulses_before;
  // active bank
  set_window(model_active, LAYER_BASE);
  reg_write(ADDR_CT_DATA, 32'h1234, 1'b1);
  reg_expect(ADDR_CT_ADDR, {15'b0, model_active, 16'(LAYER_BASE)}, "index after refused write");
  set_window(model_active, 8);
  reg_write(ADDR_CT_DATA, 32'h1234, 1'b1);

  // nonzero record words first, so a refused read cannot read zero by chance
  set_window(!model_active, 0);
  reg_write(ADDR_CT_DATA, 32'hA5A5_0001, 1'b0);
  set_window(!model_active, 'h3F);
  reg_write(ADDR_CT_DATA, 32'h5A5A_0002, 1'b0);
  for (int k = 0; k < 4; k++) begin
    automatic int index = (k == 0) ? 'h40 : (k == 1) ? 'h7F : (k == 2) ? 'hFC0 : 'hFFF;
    set_window(!model_active, index);
    reg_read(ADDR_CT_DATA, rdata, 1'b1);
  end

  // unmapped indices, both directions, on either bank
  for (int bank = 0; bank < CT_BANKS; bank++) begin
    for (int k = 0; k < 4; k++) begin
      automatic
      int
      index = (k == 0) ? 'h40 : (k == 1) ? 'hFFF : (k == 2) ? 'h800 : $urandom_range(
          'h40, 'hFFF
      );
      set_window(1'(bank), index);
      reg_write(ADDR_CT_DATA, 32'h1, 1'b1);
      reg_read(ADDR_CT_DATA, rdata, 1'b1);
      reg_expect(ADDR_CT_ADDR, {15'b0, 1'(bank), 3'b0, 13'(index)}, "index after refusal");
    end
  end

  // a job in flight on the idle bank
  job_event(1'b1, !model_active, 1'b0, 1'b0);
  set_window(!model_active, LAYER_BASE + 5);
  reg_write(ADDR_CT_DATA, 32'h55, 1'b1);
  set_window(!model_active, 3);
  reg_write(ADDR_CT_DATA, 32'h55, 1'b1);
  job_event(1'b0, 1'b0, 1'b1, !model_active);
  set_window(!model_active, LAYER_BASE + 5);
  pulses_before = inval_pulses;
  reg_write(ADDR_CT_DATA, 32'h55, 1'b0);
  idle(2);
  if (inval_pulses != pulses_before + 1) begin
    fail("accepted write without one invalidation pulse");
  end

  // pending flip, and a second flip
  hif_ct_sq_head = 16'd7;
  hif_ct_sq_tail = 16'd9;
  idle(1);
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b1);
  reg_expect(ADDR_CT_CTRL, {30'b0, model_active, 1'b1}, "pending flip");
  set_window(!model_active, LAYER_BASE + 6);
  pulses_before = inval_pulses;
  reg_write(ADDR_CT_DATA, 32'h66, 1'b1);
  idle(2);
  if (inval_pulses != pulses_before) begin
    fail("refused write pulsed invalidation");
  end
  hif_ct_sq_head = 16'd9;
  idle(2);
  hif_ct_sq_tail = 16'd0;
  hif_ct_sq_head = 16'd0;
  idle(1);
endtask

task automatic test_flip();
  bit old_bank;
  // flip taken at once on an empty ring
  hif_ct_sq_head = 16'd20;
  hif_ct_sq_tail = 16'd20;
  idle(1);
  old_bank = model_active;
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
  if (ct_hif_active_bank != !old_bank) begin
    fail("flip with an empty ring not taken at once");
  end
  reg_expect(ADDR_CT_CTRL, {30'b0, !old_bank, 1'b0}, "after flip on empty ring");

  // four descriptors ahead of the flip point, head wrapping through zero
  hif_ct_sq_head = 16'hFFFE;
  hif_ct_sq_tail = 16'h0002;
  idle(1);
  old_bank = model_active;
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
  hif_ct_sq_tail = 16'h0005;
  for (int step = 0; step < 4; step++) begin
    repeat ($urandom_range(
        1, 5
    )) begin
      @(negedge clk);
      if (ct_hif_active_bank != old_bank) begin
        fail("flip pulses_before the head reached the flip point");
      end
    end
    hif_ct_sq_head = hif_ct_sq_head + 1'b1;
  end
  @(posedge clk);
  if (ct_hif_active_bank != !old_bank) begin
    fail("flip not taken when the head reached the flip point");
  end
  @(negedge clk);
  hif_ct_sq_head = 16'h0003;
  idle(1);
  reg_expect(ADDR_CT_CTRL, {30'b0, !old_bank, 1'b0}, "after flip at the point");
  hif_ct_sq_head = 16'h0005;
  idle(1);

  // three descriptors abandoned by a ring clear, then five submitted on the new bank
  hif_ct_sq_head = 16'd0;
  hif_ct_sq_tail = 16'd3;
  idle(1);
  old_bank = model_active;
  reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
  reg_expect(ADDR_CT_CTRL, {30'b0, old_bank, 1'b1}, "flip pending before the ring clear");
  ring_clear();
  idle(1);
  if (ct_hif_active_bank != !old_bank) begin
    fail("flip pending at a ring clear not taken on the emptied ring");
  end
  reg_expect(ADDR_CT_CTRL, {30'b0, !old_bank, 1'b0}, "after flip at a ring clear");
  hif_ct_sq_tail = 16'd5;
  for (int step = 0; step < 5; step++) begin
    repeat ($urandom_range(
        1, 3
    )) begin
      @(negedge clk);
      if (ct_hif_active_bank != !old_bank) begin
        fail("descriptor submitted after the ring clear on the old bank");
      end
    end
    hif_ct_sq_head = hif_ct_sq_head + 1'b1;
  end
  idle(1);
  reg_expect(ADDR_CT_CTRL, {30'b0, !old_bank, 1'b0}, "bank after the descriptors of the new ring");
endtask

task automatic test_counts();
  bit bank;
  bank = 1'($urandom);
  for (int k = 0; k < TAGS; k++) begin
    job_event(1'b1, bank, 1'b0, 1'b0);
  end
  reg_expect(ADDR_CT_COUNT, bank ? 32'h0040_0000 : 32'h0000_0040, "count at 64");
  // start and end together, same bank and other bank
  job_event(1'b1, bank, 1'b1, bank);
  job_event(1'b1, !bank, 1'b1, bank);
  job_event(1'b1, !bank, 1'b0, 1'b0);
  reg_expect(ADDR_CT_COUNT, bank ? 32'h003F_0002 : 32'h0002_003F, "count after mixed events");
  for (int k = 0; k < 63; k++) begin
    job_event(1'b0, 1'b0, 1'b1, bank);
  end
  job_event(1'b1, bank, 1'b1, !bank);
  job_event(1'b0, 1'b0, 1'b1, !bank);
  job_event(1'b0, 1'b0, 1'b1, bank);
  reg_expect(ADDR_CT_COUNT, 32'h0, "counts back to zero");
  // random traffic against the model
  for (int k = 0; k < 2000; k++) begin
    automatic bit start_bank = 1'($urandom);
    automatic bit end_bank = 1'($urandom);
    automatic bit start = 1'($urandom_range(0, 1)) && model_count[start_bank] < TAGS;
    automatic bit finish = 1'($urandom_range(0, 1)) && model_count[end_bank] > 0;
    job_event(start, start_bank, finish, end_bank);
    if (k % 97 == 0) begin
      logic [APB_DATA_W-1:0] rdata;
      reg_read(ADDR_CT_COUNT, rdata, 1'b0);
    end
  end
  while (model_count[0] > 0 || model_count[1] > 0) begin
    job_event(1'b0, 1'b0, 1'b1, model_count[0] > 0 ? 1'b0 : 1'b1);
  end
endtask

task automatic test_loads();
  int order_before;
  bit bank;
  bank = !model_active;
  // two clients at once, and the first grant after reset goes to client 0
  order_before = grant_order.size();
  fork
    load(0, bank, 2, LIST_LAYER);
    load(1, bank, 5, LIST_COLUMN);
  join
  if (grant_order[order_before] != 0 || grant_order[order_before+1] != 1) begin
    fail("round robin order after reset");
  end

  // after a client loads alone, the other wins the next simultaneous request
  for (int round = 0; round < 4; round++) begin
    automatic int alone = round % 2;
    load(alone, bank, round, LIST_LAYER);
    order_before = grant_order.size();
    fork
      load(0, bank, 3, LIST_COLUMN);
      load(1, !bank, 4, LIST_LAYER);
    join
    if (grant_order[order_before] != 1 - alone) begin
      fail($sformatf(
           "client %0d won after client %0d loaded alone", grant_order[order_before], alone));
    end
  end

  // both clients keep requesting
  order_before = grant_order.size();
  fork
    for (int k = 0; k < 12; k++) begin
      load(0, 1'(k % 2), k % 8, list_e'(k % 3 == 0));
    end
    for (int k = 0; k < 12; k++) begin
      load(1, 1'(k % 2 == 0), (k + 3) % 8, list_e'(k % 2));
    end
  join

  // long loads back to back leave no idle cycle between beats
  span_armed = 1'b1;
  fork
    for (int k = 0; k < 20; k++) begin
      load(0, 1'b0, 6, LIST_LAYER);
    end
    for (int k = 0; k < 20; k++) begin
      load(1, 1'b1, 6, LIST_COLUMN);
    end
  join
  if (int'(last_beat_cycle - span_start) + 1 != beats - span_beats) begin
    fail($sformatf(
         "loads not back to back: %0d beats in %0d cycles",
         beats - span_beats,
         last_beat_cycle - span_start + 1
         ));
  end
endtask

task automatic test_access_during_load();
  logic [APB_DATA_W-1:0] rdata;
  bit bank;
  bank = 1'b0;
  fork
    load(0, bank, 1, LIST_LAYER);
    load(1, bank, 3, LIST_COLUMN);
    begin
      idle(4);
      set_window(bank, LAYER_BASE + 256 * 3 + 17);
      reg_read(ADDR_CT_DATA, rdata, 1'b0);
      reg_read(ADDR_CT_DATA, rdata, 1'b0);
      set_window(bank, 8 * 3 + 1);
      reg_read(ADDR_CT_DATA, rdata, 1'b0);
      reg_read(ADDR_CT_COUNT, rdata, 1'b0);
    end
  join
endtask

task automatic test_reset_in_load();
  logic [APB_DATA_W-1:0] rdata;
  int client;
  client = $urandom_range(0, 1);
  client_ct_load_valid[client] = 1'b1;
  client_ct_load_req[client] = '{code: '{bank: 1'b1, code: 3'd6}, list: LIST_COLUMN};
  do begin
    @(posedge clk);
  end while (!ct_client_load_ready[client]);
  @(negedge clk);
  client_ct_load_valid[client] = 1'b0;
  idle(20);
  if (!ct_client_beat_valid) begin
    fail("load not running when reset was applied");
  end
  rst_n = 1'b0;
  idle(1);
  if (ct_client_beat_valid) begin
    fail("beats continue in reset");
  end
  client_ct_load_valid[1-client] = 1'b1;
  client_ct_load_req[1-client]   = '{code: '{bank: 1'b0, code: 3'd5}, list: LIST_LAYER};
  idle(2);
  rst_n = 1'b1;
  fork
    begin
      do begin
        @(posedge clk);
      end while (!ct_client_load_ready[1-client]);
      @(negedge clk);
      client_ct_load_valid[1-client] = 1'b0;
      while (load_open[1-client]) begin
        @(negedge clk);
      end
    end
    reg_read(ADDR_CT_CTRL, rdata, 1'b0);
  join
  if (rdata != 32'h0) begin
    fail("control not cleared by reset");
  end
  idle(3);
  if (ct_client_beat_valid) begin
    fail("beats after reset");
  end
  // the banks keep their contents through reset
  fork
    load(client, 1'b1, 6, LIST_COLUMN);
    load(1 - client, 1'b0, 6, LIST_LAYER);
  join
  read_back(1'b1, 6);
endtask

// register traffic of every kind while both clients load from the active bank
task automatic test_random_mix();
  bit stop;
  stop = 1'b0;
  fork
    begin
      for (int k = 0; k < 3000; k++) begin
        automatic int kind = $urandom_range(0, 99);
        automatic bit bank = 1'($urandom);
        logic [APB_DATA_W-1:0] rdata;
        bit error;
        if (kind < 30) begin
          set_window(bank, (kind < 10) ? $urandom_range(0, 'h3F) : $urandom_range(LAYER_BASE, 'h1FFF
                     ));
        end else if (kind < 65) begin
          reg_access(1'b0, ADDR_CT_DATA, '0, rdata, error);
        end else if (kind < 80) begin
          reg_access(1'b1, ADDR_CT_DATA, $urandom, rdata, error);
        end else if (kind < 85) begin
          set_window(bank, $urandom_range('h40, 'hFFF));
        end else begin
          reg_access(1'($urandom), ADDR_CT_CTRL + 12'(4 * $urandom_range(0, 3)),
                     $urandom & 32'hFFFF_FFFE, rdata, error);
        end
      end
      stop = 1'b1;
    end
    while (!stop) begin
      load(0, model_active, $urandom_range(0, CT_CODES - 1), list_e'($urandom_range(0, 1)));
      idle($urandom_range(0, 3));
    end
    while (!stop) begin
      load(1, model_active, $urandom_range(0, CT_CODES - 1), list_e'($urandom_range(0, 1)));
      idle($urandom_range(0, 3));
    end
  join
endtask
