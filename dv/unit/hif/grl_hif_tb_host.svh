// host memory with error ranges
logic [AXI_DATA_W-1:0] mem[longint unsigned];

typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  bit is_write;
  logic [1:0] resp;
} err_range_t;
err_range_t err_ranges[$];

int unsigned aw_ready_pct = 70;
int unsigned w_ready_pct = 70;
int unsigned ar_ready_pct = 70;
int unsigned r_valid_pct = 70;
int unsigned b_valid_pct = 70;
int unsigned latency_max = 20;

function automatic logic [1:0] range_resp(longint unsigned addr, bit is_write);
  foreach (err_ranges[i]) begin
    if (err_ranges[i].is_write == is_write && addr >= err_ranges[i].lo
        && addr <= err_ranges[i].hi) begin
      return err_ranges[i].resp;
    end
  end
  return AXI_RESP_OKAY;
endfunction

function automatic logic [AXI_DATA_W-1:0] mem_read(longint unsigned addr);
  if (mem.exists(addr >> 5)) return mem[addr>>5];
  return '0;
endfunction

typedef struct {
  logic [AXI_ID_W-1:0] id;
  longint unsigned addr;
  int unsigned beats;
  longint unsigned due;
} burst_t;

burst_t read_queue[$];
burst_t aw_queue[$];
burst_t b_q[$];
int unsigned r_beat = 0;
int unsigned w_beat = 0;
logic [1:0] w_error = AXI_RESP_OKAY;
logic [AXI_DATA_W-1:0] w_buffer[$];

// observers of the write traffic
typedef struct {
  longint unsigned addr;
  logic [AXI_DATA_W-1:0] data;
  logic [1:0] resp;
} cq_write_t;
cq_write_t cq_writes[$];
int unsigned ar_count = 0;
int unsigned aw_cpl_count = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    arready <= 1'b0;
    awready <= 1'b0;
    wready  <= 1'b0;
    rvalid  <= 1'b0;
    bvalid  <= 1'b0;
    read_queue.delete();
    aw_queue.delete();
    b_q.delete();
    w_buffer.delete();
    r_beat  = 0;
    w_beat  = 0;
    w_error = AXI_RESP_OKAY;
  end else begin
    burst_t burst;
    // read address
    if (arvalid && arready) begin
      burst.id = arid;
      burst.addr = araddr;
      burst.beats = int'(arlen) + 1;
      burst.due = cycle + random_range(1, latency_max);
      read_queue.push_back(burst);
      ar_count++;
      if (arid != AXI_ID_DESC_FETCH) fail($sformatf("read id %0d", arid));
    end
    arready <= chance(ar_ready_pct);

    // read data, in order
    if (rvalid && rready) begin
      r_beat++;
      if (rlast) begin
        void'(read_queue.pop_front());
        r_beat = 0;
      end
    end
    if ((!rvalid || rready) && read_queue.size() != 0 && read_queue[0].due <= cycle && chance(
            r_valid_pct
        )) begin
      longint unsigned addr;
      addr = read_queue[0].addr + 32 * r_beat;
      rvalid <= 1'b1;
      rid <= read_queue[0].id;
      rdata <= mem_read(addr);
      rresp <= range_resp(addr, 1'b0);
      rlast <= (r_beat == read_queue[0].beats - 1);
    end else if (rvalid && rready) begin
      rvalid <= 1'b0;
    end

    // write address
    if (awvalid && awready) begin
      burst.id = awid;
      burst.addr = awaddr;
      burst.beats = int'(awlen) + 1;
      burst.due = 0;
      aw_queue.push_back(burst);
      if (awid == AXI_ID_COMPLETION) aw_cpl_count++;
    end
    awready <= chance(aw_ready_pct);

    // write data, taken only for an accepted address
    if (wvalid && wready) begin
      longint unsigned addr;
      logic [1:0] resp;
      if (aw_queue.size() == 0) fail("write data without address");
      addr = aw_queue[0].addr + 32 * w_beat;
      resp = range_resp(addr, 1'b1);
      if (resp != AXI_RESP_OKAY && w_error == AXI_RESP_OKAY) w_error = resp;
      w_buffer.push_back(wdata);
      if (wstrb != '1) fail("partial write strobes");
      if (wlast != (w_beat == aw_queue[0].beats - 1)) fail("wlast misplaced");
      w_beat++;
      if (wlast) begin
        burst = aw_queue.pop_front();
        if (w_error == AXI_RESP_OKAY) begin
          foreach (w_buffer[i]) mem[(burst.addr>>5)+i] = w_buffer[i];
        end
        if (burst.id == AXI_ID_COMPLETION) begin
          cq_write_t entry;
          entry.addr = burst.addr;
          entry.data = w_buffer[0];
          entry.resp = w_error;
          cq_writes.push_back(entry);
        end
        burst.due   = cycle + random_range(1, latency_max);
        burst.beats = w_error;
        b_q.push_back(burst);
        w_buffer.delete();
        w_beat  = 0;
        w_error = AXI_RESP_OKAY;
      end
    end
    wready <= (aw_queue.size() != 0) && chance(w_ready_pct);

    // write responses, in order
    if (bvalid && bready) begin
      void'(b_q.pop_front());
    end
    if (!bvalid || bready) begin
      if (b_q.size() != 0 && b_q[0].due <= cycle && chance(b_valid_pct)) begin
        bvalid <= 1'b1;
        bid <= b_q[0].id;
        bresp <= 2'(b_q[0].beats);
      end else begin
        bvalid <= 1'b0;
      end
    end
  end
end
