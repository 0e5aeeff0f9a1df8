module tb_ct;
  import grl_pkg::*;

  localparam logic [APB_ADDR_W-1:0] ADDR_CT_CTRL = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_COUNT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_ADDR = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_CT_DATA = 12'h08C;
  localparam int unsigned LAYER_BASE = 'h1000;
  localparam int unsigned COLUMN_BASE = 'h1800;
  localparam int unsigned LIST_WORDS = 4096;
  localparam int unsigned REG_WAIT_LIMIT = 300;

  logic clk;
  logic rst_n;

  logic hif_ct_reg_valid;
  logic hif_ct_reg_write;
  logic [APB_ADDR_W-1:0] hif_ct_reg_addr;
  logic [APB_DATA_W-1:0] hif_ct_reg_wdata;
  logic ct_hif_reg_ready;
  logic [APB_DATA_W-1:0] ct_hif_reg_rdata;
  logic ct_hif_reg_error;
  logic [15:0] hif_ct_sq_head;
  logic [15:0] hif_ct_sq_tail;
  logic ct_hif_active_bank;
  code_ref_t hif_ct_rec_ref;
  code_rec_t ct_hif_rec;
  logic hif_ct_job_start_valid;
  logic hif_ct_job_start_bank;
  logic hif_ct_job_end_valid;
  logic hif_ct_job_end_bank;
  logic [CT_CLIENTS-1:0] client_ct_load_valid;
  ct_load_req_t [CT_CLIENTS-1:0] client_ct_load_req;
  logic [CT_CLIENTS-1:0] ct_client_load_ready;
  logic ct_client_beat_valid;
  ct_load_beat_t ct_client_beat;
  code_rec_t ct_client_rec;
  logic ct_client_inval_valid;
  logic ct_client_inval_bank;

  grl_code_table u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hif_ct_reg_valid      (hif_ct_reg_valid),
      .hif_ct_reg_write      (hif_ct_reg_write),
      .hif_ct_reg_addr       (hif_ct_reg_addr),
      .hif_ct_reg_wdata      (hif_ct_reg_wdata),
      .ct_hif_reg_ready      (ct_hif_reg_ready),
      .ct_hif_reg_rdata      (ct_hif_reg_rdata),
      .ct_hif_reg_error      (ct_hif_reg_error),
      .hif_ct_sq_head        (hif_ct_sq_head),
      .hif_ct_sq_tail        (hif_ct_sq_tail),
      .ct_hif_active_bank    (ct_hif_active_bank),
      .hif_ct_rec_ref        (hif_ct_rec_ref),
      .ct_hif_rec            (ct_hif_rec),
      .hif_ct_job_start_valid(hif_ct_job_start_valid),
      .hif_ct_job_start_bank (hif_ct_job_start_bank),
      .hif_ct_job_end_valid  (hif_ct_job_end_valid),
      .hif_ct_job_end_bank   (hif_ct_job_end_bank),
      .client_ct_load_valid  (client_ct_load_valid),
      .client_ct_load_req    (client_ct_load_req),
      .ct_client_load_ready  (ct_client_load_ready),
      .ct_client_beat_valid  (ct_client_beat_valid),
      .ct_client_beat        (ct_client_beat),
      .ct_client_rec         (ct_client_rec),
      .ct_client_inval_valid (ct_client_inval_valid),
      .ct_client_inval_bank  (ct_client_inval_bank)
  );

  grl_ct_bind u_bind ();

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // reference model of the code table, kept at transaction level
  bit m_active;
  bit m_pending;
  logic [15:0] m_point;
  int m_count[CT_BANKS];
  logic [CT_ADDR_W-1:0] m_index;
  bit m_bank;
  logic [31:0] m_rec[CT_BANKS][CT_CODES][CT_REC_WORDS];
  bit m_rec_known[CT_BANKS][CT_CODES][CT_REC_WORDS];
  logic [19:0] m_edge[CT_BANKS][LIST_WORDS];
  bit m_edge_known[CT_BANKS][LIST_WORDS];
  bit inval_expected[$];

  // the host lookup answers one cycle late, against the records of the cycle of its reference
  bit lookup_armed;
  bit lookup_known;
  code_ref_t lookup_ref;
  logic [31:0] lookup_words[CT_REC_WORDS];

  // load bookkeeping per client
  bit load_open[CT_CLIENTS];
  code_ref_t load_code[CT_CLIENTS];
  list_e load_list[CT_CLIENTS];
  int load_next[CT_CLIENTS];
  int load_edges[CT_CLIENTS];
  int loads_done[CT_CLIENTS];
  int grant_order[$];

  // counters
  longint unsigned cycle;
  bit reset_seen;
  int passed_over[CT_CLIENTS];
  int errors;
  int accesses;
  int refusals;
  int beats;
  int beat_cycles_busy;
  int inval_pulses;
  int reg_wait;
  int reg_wait_max;
  bit span_armed;
  longint unsigned span_start;
  int span_beats;
  longint unsigned last_beat_cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit index_mapped(logic [CT_ADDR_W-1:0] index);
    return index < 13'h40 || index >= 13'(LAYER_BASE);
  endfunction

  function automatic int edge_slot(code_ref_t code, list_e list, int index);
    return (list == LIST_COLUMN ? 2048 : 0) + 256 * int'(code.code) + index;
  endfunction

  function automatic bit record_known(bit bank, int code);
    for (int word = 0; word < CT_REC_WORDS; word++) begin
      if (!m_rec_known[bank][code][word]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // beats of a load; a record outside 1 to 256 edges gives one beat or the whole list
  function automatic int record_edges(bit bank, int code);
    int edges;
    edges = int'(m_rec[bank][code][1][8:0]);
    return (edges == 0) ? 1 : (edges > EDGE_MAX) ? EDGE_MAX : edges;
  endfunction

  // field positions from the record word table of the interface specification
  task automatic check_record(code_rec_t got, bit bank, int code, string where);
    logic [31:0] w[CT_REC_WORDS];
    if (!record_known(bank, code)) begin
      return;
    end
    for (int word = 0; word < CT_REC_WORDS; word++) begin
      w[word] = m_rec[bank][code][word];
    end
    check_record_words(got, w, bank, code, where);
  endtask

  task automatic check_record_words(code_rec_t got, logic [31:0] w[CT_REC_WORDS], bit bank,
                                    int code, string where);
    bit ok;
    ok = got.valid == w[0][0] && got.z512 == w[0][1] && got.m_rows == w[0][7:4]
        && got.n_cols == w[0][14:8] && got.shorten == w[0][23:16] && got.parity_mid == w[0][26:24]
        && got.edges == w[1][8:0] && got.parity_shift == w[1][24:16]
        && got.soft_iter_max == w[2][7:0] && got.hard_iter_max == w[2][15:8]
        && got.chan_weight == w[2][17:16] && got.band_bounds[0] == w[5][12:0]
        && got.band_bounds[1] == w[5][28:16] && got.band_bounds[2] == w[6][12:0];
    for (int i = 0; i < 8; i++) begin
      ok = ok && got.offsets[i] == w[3][4*i+:3] && got.offsets[8+i] == w[4][4*i+:3];
    end
    for (int b = 0; b < 4; b++) begin
      ok = ok && got.thresholds[b][0] == w[7][16+4*b+:4] && got.thresholds[b][1] == w[7][4*b+:4]
          && got.thresholds[b][2] == w[6][16+4*b+:4];
    end
    if (!ok) begin
      fail($sformatf("%s: record of bank %0d code %0d differs", where, bank, code));
    end
  endtask

  // apply one completed register access to the model and compare the answer
  task automatic model_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                              logic [31:0] rdata, bit error);
    bit exp_error;
    logic [31:0] exp_rdata;
    bit check_data;
    exp_error  = 1'b0;
    exp_rdata  = '0;
    check_data = !write;
    case (addr)
      ADDR_CT_CTRL: begin
        if (write) begin
          if (wdata[0]) begin
            if (m_pending) begin
              exp_error = 1'b1;
            end else begin
              m_pending = 1'b1;
              m_point   = hif_ct_sq_tail;
            end
          end
        end else begin
          exp_rdata = {30'b0, m_active, m_pending};
        end
      end
      ADDR_CT_COUNT: begin
        if (write) begin
          exp_error = 1'b1;
        end else begin
          exp_rdata = {9'b0, 7'(m_count[1]), 9'b0, 7'(m_count[0])};
        end
      end
      ADDR_CT_ADDR: begin
        if (write) begin
          m_index = wdata[12:0];
          m_bank  = wdata[16];
        end else begin
          exp_rdata = {15'b0, m_bank, 3'b0, m_index};
        end
      end
      ADDR_CT_DATA: begin
        if (!index_mapped(m_index)) begin
          exp_error = 1'b1;
        end else if (write) begin
          if (m_bank == m_active || m_pending || m_count[m_bank] != 0) begin
            exp_error = 1'b1;
          end else begin
            if (m_index < 'h40) begin
              m_rec[m_bank][m_index[5:3]][m_index[2:0]] = wdata;
              m_rec_known[m_bank][m_index[5:3]][m_index[2:0]] = 1'b1;
            end else begin
              m_edge[m_bank][m_index[11:0]] = wdata[19:0];
              m_edge_known[m_bank][m_index[11:0]] = 1'b1;
            end
            inval_expected.push_back(m_bank);
            m_index = m_index + 1'b1;
          end
        end else begin
          if (m_index < 'h40) begin
            exp_rdata  = m_rec[m_bank][m_index[5:3]][m_index[2:0]];
            check_data = m_rec_known[m_bank][m_index[5:3]][m_index[2:0]];
          end else begin
            exp_rdata  = {12'b0, m_edge[m_bank][m_index[11:0]]};
            check_data = m_edge_known[m_bank][m_index[11:0]];
            if (rdata[31:20] != '0) begin
              fail("edge read with bits 31:20 set");
            end
          end
          m_index = m_index + 1'b1;
        end
      end
      default: fail($sformatf("access to 0x%03x outside the window", addr));
    endcase
    accesses++;
    if (exp_error) begin
      refusals++;
    end
    if (error !== exp_error) begin
      fail($sformatf(
           "%s 0x%03x: error %b, expected %b", write ? "write" : "read", addr, error, exp_error));
    end
    if (check_data && !exp_error && rdata !== exp_rdata) begin
      fail($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", addr, rdata, exp_rdata));
    end
    // an access that returns an error reads as zero
    if (!write && (error || exp_error) && rdata !== '0) begin
      fail($sformatf("refused read 0x%03x: 0x%08x, expected 0", addr, rdata));
    end
  endtask

  task automatic model_reset();
    m_active = 1'b0;
    m_pending = 1'b0;
    m_point = '0;
    m_count = '{default: 0};
    m_index = '0;
    m_bank = 1'b0;
    inval_expected.delete();
    for (int client = 0; client < CT_CLIENTS; client++) begin
      load_open[client]   = 1'b0;
      passed_over[client] = 0;
    end
  endtask

  // cycle monitor: the model is updated in the order the design updates its state
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_seen <= !rst_n;
    if (!rst_n) begin
      model_reset();
      lookup_armed = 1'b0;
      if (reset_seen && (ct_hif_reg_ready !== 1'b0 || ct_client_beat_valid !== 1'b0
          || ct_client_load_ready !== '0 || ct_client_inval_valid !== 1'b0)) begin
        fail("output active in reset");
      end
    end else begin
      if (hif_ct_reg_valid && ct_hif_reg_ready) begin
        model_access(hif_ct_reg_write, hif_ct_reg_addr, hif_ct_reg_wdata, ct_hif_reg_rdata,
                     ct_hif_reg_error);
      end
      if (ct_hif_reg_ready && !hif_ct_reg_valid) begin
        fail("register ready without a request");
      end

      if (ct_client_inval_valid) begin
        inval_pulses++;
        if (inval_expected.size() == 0) begin
          fail("invalidation without an accepted write");
        end else if (inval_expected.pop_front() != ct_client_inval_bank) begin
          fail("invalidation of the wrong bank");
        end
      end
      if (inval_expected.size() > 1) begin
        fail("invalidation pulses fall behind the writes");
      end

      if (ct_hif_active_bank !== (m_active ^ (m_pending && hif_ct_sq_head == m_point))) begin
        fail($sformatf(
             "active bank %b, expected %b",
             ct_hif_active_bank,
             m_active ^ (m_pending && hif_ct_sq_head == m_point)
             ));
      end
      if (lookup_armed && lookup_known) begin
        check_record_words(ct_hif_rec, lookup_words, lookup_ref.bank, int'(lookup_ref.code),
                           "ct_hif_rec");
      end
      lookup_armed = 1'b1;
      lookup_ref = hif_ct_rec_ref;
      lookup_known = record_known(hif_ct_rec_ref.bank, int'(hif_ct_rec_ref.code));
      for (int word = 0; word < CT_REC_WORDS; word++) begin
        lookup_words[word] = m_rec[hif_ct_rec_ref.bank][hif_ct_rec_ref.code][word];
      end

      // loads
      for (int client = 0; client < CT_CLIENTS; client++) begin
        if (ct_client_load_ready[client]) begin
          if (!client_ct_load_valid[client]) begin
            fail("load ready without a request");
          end
          if (load_open[client]) begin
            fail("second load granted before the last beat");
          end
          load_open[client] = 1'b1;
          load_code[client] = client_ct_load_req[client].code;
          load_list[client] = client_ct_load_req[client].list;
          load_next[client] = 0;
          load_edges[client] = record_edges(client_ct_load_req[client].code.bank,
                                            int'(client_ct_load_req[client].code.code));
          grant_order.push_back(client);
          passed_over[client] = 0;
          for (int other = 0; other < CT_CLIENTS; other++) begin
            if (other != client && client_ct_load_valid[other]) begin
              passed_over[other]++;
              if (passed_over[other] >= CT_CLIENTS) begin
                fail($sformatf("client %0d passed over %0d times", other, passed_over[other]));
              end
            end
          end
        end
      end
      if (ct_client_beat_valid) begin
        automatic int client = int'(ct_client_beat.client);
        beat_cycles_busy++;
        last_beat_cycle = cycle;
        if (span_armed) begin
          span_armed = 1'b0;
          span_start = cycle;
          span_beats = beats;
        end
        if (client >= CT_CLIENTS || !load_open[client]) begin
          fail("beat for a client without a load");
        end else begin
          automatic int slot = edge_slot(load_code[client], load_list[client], load_next[client]);
          beats++;
          if (int'(ct_client_beat.index) != load_next[client]) begin
            fail($sformatf("beat index %0d, expected %0d", ct_client_beat.index, load_next[client]
                 ));
          end
          if (ct_client_beat.first != (load_next[client] == 0)) begin
            fail("beat first flag wrong");
          end
          if (ct_client_beat.last != (load_next[client] == load_edges[client] - 1)) begin
            fail("beat last flag wrong");
          end
          if (m_edge_known[load_code[client].bank][slot]
              && ct_client_beat.edge_entry !== m_edge[load_code[client].bank][slot]) begin
            fail($sformatf(
                 "beat %0d of client %0d: edge 0x%05x, expected 0x%05x",
                 load_next[client],
                 client,
                 ct_client_beat.edge_entry,
                 m_edge[load_code[client].bank][slot]
                 ));
          end
          check_record(ct_client_rec, load_code[client].bank, int'(load_code[client].code),
                       "ct_client_rec");
          load_next[client]++;
          if (ct_client_beat.last) begin
            load_open[client] = 1'b0;
            loads_done[client]++;
          end
        end
      end

      if (hif_ct_reg_valid && !ct_hif_reg_ready) begin
        reg_wait++;
        if (reg_wait > reg_wait_max) begin
          reg_wait_max = reg_wait;
        end
        if (reg_wait == REG_WAIT_LIMIT) begin
          fail("register access starved");
        end
      end else begin
        reg_wait = 0;
      end

      // state that changes at this edge
      for (int bank = 0; bank < CT_BANKS; bank++) begin
        m_count[bank] += int'(hif_ct_job_start_valid && hif_ct_job_start_bank == 1'(bank));
        m_count[bank] -= int'(hif_ct_job_end_valid && hif_ct_job_end_bank == 1'(bank));
      end
      if (m_pending && hif_ct_sq_head == m_point) begin
        m_active  = !m_active;
        m_pending = 1'b0;
      end
    end
  end

  // register bus driver
  task automatic reg_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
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

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, bit expect_error);
    logic [31:0] rdata;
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

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata,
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

  task automatic reg_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, string what);
    logic [31:0] rdata;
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
  function automatic logic [31:0] record_word(int word, int edges);
    logic [31:0] value;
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
    logic [31:0] rdata;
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

  task automatic flip_and_wait(bit expect_bank);
    reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
    idle(1);
    reg_expect(ADDR_CT_CTRL, {30'b0, expect_bank, 1'b0}, "bank after flip");
  endtask

  bit bank_filled[CT_BANKS];
  int code_edges [CT_BANKS] [CT_CODES];

  task automatic test_reset_access();
    logic [31:0] rdata;
    // first cycle after reset: the request is already there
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
    logic [31:0] rdata;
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
    logic [31:0] rdata;
    int pulses_before;
    // active bank
    set_window(m_active, LAYER_BASE);
    reg_write(ADDR_CT_DATA, 32'h1234, 1'b1);
    reg_expect(ADDR_CT_ADDR, {15'b0, m_active, 16'(LAYER_BASE)}, "index after refused write");
    set_window(m_active, 8);
    reg_write(ADDR_CT_DATA, 32'h1234, 1'b1);

    // nonzero record words first, so a refused read cannot read zero by chance
    set_window(!m_active, 0);
    reg_write(ADDR_CT_DATA, 32'hA5A5_0001, 1'b0);
    set_window(!m_active, 'h3F);
    reg_write(ADDR_CT_DATA, 32'h5A5A_0002, 1'b0);
    for (int k = 0; k < 4; k++) begin
      automatic int index = (k == 0) ? 'h40 : (k == 1) ? 'h7F : (k == 2) ? 'hFC0 : 'hFFF;
      set_window(!m_active, index);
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
    job_event(1'b1, !m_active, 1'b0, 1'b0);
    set_window(!m_active, LAYER_BASE + 5);
    reg_write(ADDR_CT_DATA, 32'h55, 1'b1);
    set_window(!m_active, 3);
    reg_write(ADDR_CT_DATA, 32'h55, 1'b1);
    job_event(1'b0, 1'b0, 1'b1, !m_active);
    set_window(!m_active, LAYER_BASE + 5);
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
    reg_expect(ADDR_CT_CTRL, {30'b0, m_active, 1'b1}, "pending flip");
    set_window(!m_active, LAYER_BASE + 6);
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
    // empty ring: the flip is taken at once
    hif_ct_sq_head = 16'd20;
    hif_ct_sq_tail = 16'd20;
    idle(1);
    old_bank = m_active;
    reg_write(ADDR_CT_CTRL, 32'h1, 1'b0);
    if (ct_hif_active_bank != !old_bank) begin
      fail("flip with an empty ring not taken at once");
    end
    reg_expect(ADDR_CT_CTRL, {30'b0, !old_bank, 1'b0}, "after flip on empty ring");

    // four descriptors ahead of the flip point, head wrapping through zero
    hif_ct_sq_head = 16'hFFFE;
    hif_ct_sq_tail = 16'h0002;
    idle(1);
    old_bank = m_active;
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
      automatic bit start = 1'($urandom_range(0, 1)) && m_count[start_bank] < TAGS;
      automatic bit finish = 1'($urandom_range(0, 1)) && m_count[end_bank] > 0;
      job_event(start, start_bank, finish, end_bank);
      if (k % 97 == 0) begin
        logic [31:0] rdata;
        reg_read(ADDR_CT_COUNT, rdata, 1'b0);
      end
    end
    while (m_count[0] > 0 || m_count[1] > 0) begin
      job_event(1'b0, 1'b0, 1'b1, m_count[0] > 0 ? 1'b0 : 1'b1);
    end
  endtask

  task automatic test_loads();
    int order_before;
    bit bank;
    bank = !m_active;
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
    logic [31:0] rdata;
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
    logic [31:0] rdata;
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
          logic [31:0] rdata;
          bit error;
          if (kind < 30) begin
            set_window(bank, (kind < 10) ? $urandom_range(0, 'h3F) : $urandom_range(
                       LAYER_BASE, 'h1FFF));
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
        load(0, m_active, $urandom_range(0, CT_CODES - 1), list_e'($urandom_range(0, 1)));
        idle($urandom_range(0, 3));
      end
      while (!stop) begin
        load(1, m_active, $urandom_range(0, CT_CODES - 1), list_e'($urandom_range(0, 1)));
        idle($urandom_range(0, 3));
      end
    join
  endtask

  initial begin
    cycle = 0;
    reset_seen = 1'b0;
    errors = 0;
    accesses = 0;
    refusals = 0;
    beats = 0;
    beat_cycles_busy = 0;
    inval_pulses = 0;
    reg_wait = 0;
    reg_wait_max = 0;
    span_armed = 1'b0;
    passed_over = '{default: 0};
    loads_done = '{default: 0};
    m_rec_known = '{default: 1'b0};
    m_edge_known = '{default: 1'b0};
    rst_n = 1'b0;
    hif_ct_reg_valid = 1'b0;
    hif_ct_reg_write = 1'b0;
    hif_ct_reg_addr = ADDR_CT_CTRL;
    hif_ct_reg_wdata = '0;
    hif_ct_sq_head = '0;
    hif_ct_sq_tail = '0;
    hif_ct_rec_ref = '0;
    hif_ct_job_start_valid = 1'b0;
    hif_ct_job_start_bank = 1'b0;
    hif_ct_job_end_valid = 1'b0;
    hif_ct_job_end_bank = 1'b0;
    client_ct_load_valid = '0;
    client_ct_load_req = '0;

    phase("reset access");
    test_reset_access();
    phase("registers");
    test_registers();
    phase("refusals");
    test_refusals();
    phase("flip");
    test_flip();

    // fill both banks, the idle one first, flipping between them
    phase("fill");
    if (m_active != 1'b0) begin
      flip_and_wait(1'b0);
    end
    for (int code = 0; code < CT_CODES; code++) begin
      fill_code(1'b1, code, (code == 0) ? 1 : (code == 1) ? 256 : (code == 6) ? 30 : $urandom_range(
                2, 40));
    end
    flip_and_wait(1'b1);
    for (int code = 0; code < CT_CODES; code++) begin
      fill_code(1'b0, code, (code == 7) ? 3 : (code == 6) ? 24 : $urandom_range(1, 64));
    end
    read_back(1'b0, 2);
    read_back(1'b1, 1);

    phase("counts");
    test_counts();
    phase("loads");
    test_loads();
    phase("access during load");
    test_access_during_load();
    phase("random mix");
    test_random_mix();
    phase("reset in load");
    test_reset_in_load();
    test_registers();
    idle(10);

    if (inval_expected.size() != 0) begin
      fail("invalidation pulses missing");
    end
    if (reg_wait_max < 3) begin
      fail("no register access waited for a load");
    end
    if (accesses < 10000 || beats < 1000 || refusals < 20) begin
      fail($sformatf(
           "too little traffic: %0d accesses, %0d refusals, %0d beats", accesses, refusals, beats));
    end
    $display("accesses %0d refused %0d beats %0d invalidations %0d longest register wait %0d",
             accesses, refusals, beats, inval_pulses, reg_wait_max);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_ct: %0d errors", errors);
    end
    $display("TB PASS");
    $finish;
  end

  // a hang fails the test
  localparam longint unsigned CYCLE_LIMIT = 400000;

  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $fatal(1, "FAIL tb_ct: no end after %0d cycles, %0d errors (register request %b at 0x%03x)",
             cycle, errors, hif_ct_reg_valid, hif_ct_reg_addr);
    end
  end

  task automatic phase(string name);
    $display("cycle %0d: %s", cycle, name);
    $fflush();
  endtask

  // random record lookups by the host interface side
  always @(negedge clk) begin
    hif_ct_rec_ref = code_ref_t'($urandom);
  end

endmodule
