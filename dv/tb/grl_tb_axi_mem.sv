module grl_tb_axi_mem
  import grl_pkg::*;
  import grl_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic [           3:0] awqos,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [           3:0] arqos,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam longint unsigned PAGE_BYTES = 4096;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int len;
    int beat;
    logic [1:0] resp;
    longint unsigned ready_at;
    int owner;
    int cpl_job;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
    longint unsigned taken;
  } write_beat_t;

  burst_t read_queue[IDS][$];
  burst_t aw_queue[$];
  write_beat_t w_queue[$];
  burst_t b_queue[IDS][$];
  int reads_open;
  int writes_open;

  // address phase checks
  function automatic void check_ax(
      input string name, input logic [AXI_ID_W-1:0] id, input longint unsigned addr, input int len,
      input logic [2:0] size, input logic [1:0] burst, input logic lock, input logic [3:0] cache,
      input logic [2:0] prot, input logic [3:0] qos);
    if (burst != 2'b01) fail($sformatf("%s id %0d burst %0d is not INCR", name, id, burst));
    if (size != 3'd5) fail($sformatf("%s id %0d size %0d", name, id, size));
    if (len > 15) fail($sformatf("%s id %0d len %0d above 15", name, id, len));
    if (addr[4:0] != 0) fail($sformatf("%s id %0d address %h not beat aligned", name, id, addr));
    if ((addr % PAGE_BYTES) + (longint'(len) + 1) * BEAT_BYTES > PAGE_BYTES)
      fail($sformatf("%s id %0d address %h len %0d crosses 4 KiB", name, id, addr, len));
    if (lock != 0 || prot != 0 || qos != 0 || cache != 4'b0010)
      fail($sformatf(
           "%s id %0d lock %0d cache %h prot %0d qos %0d", name, id, lock, cache, prot, qos));
  endfunction

  // job whose descriptor the next beat of a fetch carries, or -1
  function automatic int fetch_beat_job(input burst_t r);
    longint unsigned beat;
    beat = (r.addr >> 5) + longint'(r.beat);
    return sq_slot_job.exists(beat) ? sq_slot_job[beat] : -1;
  endfunction

  function automatic bit fetch_held(input int id);
    int j;
    if (id != int'(AXI_ID_DESC_FETCH) || fetch_hold_job < 0) return 1'b0;
    j = fetch_beat_job(read_queue[id][0]);
    if (j != fetch_hold_job) return 1'b0;
    return jobs[fetch_hold_after].release_cycle == 0 ||
        cycle < jobs[fetch_hold_after].release_cycle + longint'(fetch_hold_cycles);
  endfunction

  function automatic bit release_held(input int id);
    if (id != int'(AXI_ID_COMPLETION) || release_hold_job < 0) return 1'b0;
    if (b_queue[id][0].cpl_job != release_hold_job) return 1'b0;
    return jobs[release_hold_after].fetch_cycle == 0 ||
        cycle < jobs[release_hold_after].fetch_cycle + longint'(release_hold_cycles);
  endfunction

  function automatic int pick_ready(input bit is_response);
    int ids[$];
    for (int i = 0; i < IDS; i++) begin
      if (is_response) begin
        if (b_queue[i].size() != 0 && b_queue[i][0].ready_at <= cycle && !release_held(i))
          ids.push_back(i);
      end else begin
        if (read_queue[i].size() != 0 && read_queue[i][0].ready_at <= cycle &&
            !(axi_hold_read && i == int'(AXI_ID_ENC_PAYLOAD)) && !fetch_held(
                i
            ))
          ids.push_back(i);
      end
    end
    if (ids.size() == 0) return -1;
    return ids[$urandom_range(ids.size()-1, 0)];
  endfunction

  function automatic longint unsigned latency();
    if (axi_latency_max <= 0) return longint'(axi_latency_min);
    return longint'(axi_latency_min) + longint'($urandom_range(axi_latency_max, 0));
  endfunction

  // an encode job writes its crc field by strobes, bits 224 to 255 of the last information beat
  function automatic logic [AXI_STRB_W-1:0] write_strobes(input burst_t aw,
                                                          input longint unsigned beat);
    longint unsigned crc_beat;
    if (aw.id != AXI_ID_ENC_CODEWORD || aw.owner < 0 || !is_encode(aw.owner)) return '1;
    crc_beat = job_buf_beat(aw.owner) + longint'(enc_jobs[aw.owner].info_beats) - 1;
    return beat == crc_beat ? {4'hF, {(AXI_STRB_W - 4) {1'b0}}} : '1;
  endfunction

  function automatic beat_t merge_strobes(input longint unsigned beat, input beat_t data,
                                          input logic [AXI_STRB_W-1:0] strb);
    beat_t merged;
    merged = host_pending.exists(beat) ? host_pending[beat] : host_read(beat);
    for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  // an accumulator set is free once the last parity beat of its job has been taken
  function automatic void parity_taken(input int j, input int offset, input longint unsigned taken);
    if (enc_jobs[j].first_w_cycle == 0) enc_jobs[j].first_w_cycle = taken;
    if (offset < enc_jobs[j].info_beats) return;
    enc_jobs[j].parity_ws++;
    if (enc_jobs[j].parity_ws == jobs[j].payload_beats - enc_jobs[j].info_beats)
      enc_jobs[j].set_free_cycle = taken;
  endfunction

  // apply one write beat to the burst at the head of the address queue
  function automatic void write_beat(input write_beat_t w);
    burst_t aw;
    longint unsigned beat;
    aw   = aw_queue[0];
    beat = (aw.addr >> 5) + longint'(aw.beat);
    if (w.strb != write_strobes(aw, beat))
      fail($sformatf("write id %0d beat %h strobes %h", aw.id, beat, w.strb));
    if (w.last != (aw.beat == aw.len))
      fail($sformatf("write id %0d beat %0d of len %0d wlast %0d", aw.id, aw.beat, aw.len, w.last));
    if (!host_writable.exists(beat))
      fail($sformatf("write id %0d to address %h, not a writable region", aw.id, beat << 5));
    if (aw.owner >= 0) jobs[aw.owner].payload_ws++;

    // completion entries are checked against their job's payload responses
    if (aw.id == AXI_ID_COMPLETION) begin
      int unsigned cookie;
      cookie = w.data[159:128];
      if (cookie_job.exists(cookie)) begin
        int j;
        j = cookie_job[cookie];
        jobs[j].cpl_cycle = cycle;
        aw.cpl_job = j;
        aw_queue[0].cpl_job = j;
        if (jobs[j].payload_bs_pending != 0)
          fail($sformatf(
               "completion of job %0d written with %0d payload responses open",
               j,
               jobs[j].payload_bs_pending
               ));
        if (jobs[j].payload_aws != 0 && jobs[j].payload_ws != job_write_beats(j))
          fail($sformatf(
               "completion of job %0d after %0d of %0d payload beats",
               j,
               jobs[j].payload_ws,
               job_write_beats(
                   j
               )
               ));
        if (is_encode(j) && enc_jobs[j].reads_open != 0)
          fail($sformatf(
               "completion of encode job %0d with %0d payload reads open", j, enc_jobs[j].reads_open
               ));
      end
    end

    if (aw.id == AXI_ID_ENC_CODEWORD && aw.owner >= 0 && is_encode(aw.owner))
      parity_taken(aw.owner, int'(beat - job_buf_beat(aw.owner)), w.taken);
    host_pending[beat] = merge_strobes(beat, w.data, w.strb);
    aw_queue[0].beat++;
    if (aw.beat == aw.len) begin
      burst_t b;
      b = aw;
      b.ready_at = cycle + latency();
      b_queue[aw.id].push_back(b);
      void'(aw_queue.pop_front());
    end
  endfunction

  // the encode job whose buffer holds every beat of a burst, or -1
  function automatic int encode_owner(input string name, input longint unsigned addr,
                                      input int len);
    longint unsigned first;
    int j;
    first = addr >> 5;
    j = host_owner.exists(first) ? host_owner[first] : -1;
    for (int b = 1; b <= len; b++) begin
      if (!host_owner.exists(first + longint'(b)) || host_owner[first+longint'(b)] != j) begin
        fail($sformatf("encode %s at %h len %0d spans buffers", name, addr, len));
        return -1;
      end
    end
    if (j < 0 || !is_encode(j)) begin
      fail($sformatf("encode %s at %h len %0d outside every encode buffer", name, addr, len));
      return -1;
    end
    if (jobs[j].cpl_cycle != 0)
      fail($sformatf("encode %s at %h for job %0d after its completion", name, addr, j));
    return j;
  endfunction

  function automatic bit stopped_since(input longint unsigned since);
    return since != 0 && cycle > since + longint'(ENC_READ_STOP_CYCLES);
  endfunction

  function automatic int encode_read(input longint unsigned addr, input int len);
    int j;
    j = encode_owner("read", addr, len);
    if (j < 0) return -1;
    if (stopped_since(enc_jobs[j].error_cycle))
      fail($sformatf("encode job %0d reads at %h after a read error", j, addr));
    if (stopped_since(enc_jobs[j].abort_cycle))
      fail($sformatf("encode job %0d reads at %h after its abort", j, addr));
    if (enc_jobs[j].ars == 0) enc_jobs[j].first_ar_cycle = cycle;
    enc_jobs[j].last_ar_cycle = cycle;
    enc_jobs[j].ars++;
    enc_jobs[j].reads_open++;
    return j;
  endfunction

  function automatic int encode_write(input longint unsigned addr, input int len);
    int j;
    j = encode_owner("write", addr, len);
    if (j < 0) return -1;
    jobs[j].payload_aws++;
    jobs[j].payload_bs_pending++;
    return j;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        read_queue[i].delete();
        b_queue[i].delete();
      end
      aw_queue.delete();
      w_queue.delete();
      if (reads_open != 0) begin
        reset_open_reads += reads_open;
        note($sformatf("reset drops %0d reads", reads_open));
      end
      reads_open  = 0;
      writes_open = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      // read address
      if (arvalid && arready) begin
        burst_t r;
        longint unsigned first;
        check_ax("read", arid, araddr, int'(arlen), arsize, arburst, arlock, arcache, arprot,
                 arqos);
        axi_ars[arid]++;
        if (arid != AXI_ID_DESC_FETCH && arid != AXI_ID_ENC_PAYLOAD)
          fail($sformatf("read with id %0d", arid));
        first = araddr >> 5;
        for (int b = 0; b <= int'(arlen); b++) begin
          if (!host_readable.exists(first + longint'(b)))
            fail($sformatf("read of address %h, not a readable region", at(first, b) << 5));
        end
        r.id = arid;
        r.addr = araddr;
        r.len = int'(arlen);
        r.beat = 0;
        r.resp = range_resp(araddr, araddr + (longint'(arlen) + 1) * BEAT_BYTES, 1'b0);
        r.ready_at = cycle + 1 + latency();
        r.owner = -1;
        r.cpl_job = -1;
        if (arid == AXI_ID_ENC_PAYLOAD) r.owner = encode_read(araddr, int'(arlen));
        read_queue[arid].push_back(r);
        reads_open++;
        if (reads_open > int'(AXI_OUTSTANDING))
          fail($sformatf("%0d reads outstanding", reads_open));
      end

      // read data
      if (rvalid && rready) begin
        if (rid == AXI_ID_DESC_FETCH) begin
          int j;
          j = fetch_beat_job(read_queue[rid][0]);
          if (j >= 0) jobs[j].fetch_cycle = cycle;
          if (j >= 0 && j == fetch_hold_job) fetch_hold_job = -1;
        end
        if (read_queue[rid][0].owner >= 0) begin
          if (rresp != AXI_RESP_OKAY && enc_jobs[read_queue[rid][0].owner].error_cycle == 0)
            enc_jobs[read_queue[rid][0].owner].error_cycle = cycle;
          enc_jobs[read_queue[rid][0].owner].r_beats++;
          if (rlast) enc_jobs[read_queue[rid][0].owner].reads_open--;
        end
        read_queue[rid][0].beat++;
        if (rlast) begin
          void'(read_queue[rid].pop_front());
          reads_open--;
        end
      end
      if (!rvalid || rready) begin
        int id;
        id = pick_ready(1'b0);
        if (id >= 0 && !chance(axi_valid_gap_pct)) begin
          burst_t r;
          r = read_queue[id][0];
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(id);
          rdata <= host_read((r.addr >> 5) + longint'(r.beat));
          rresp <= r.resp != AXI_RESP_OKAY ? r.resp : beat_resp(
              r.addr + longint'(r.beat) * BEAT_BYTES
          );
          rlast <= (r.beat == r.len);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write address
      if (awvalid && awready) begin
        burst_t w;
        longint unsigned first;
        check_ax("write", awid, awaddr, int'(awlen), awsize, awburst, awlock, awcache, awprot,
                 awqos);
        axi_aws[awid]++;
        first = awaddr >> 5;
        w.id = awid;
        w.addr = awaddr;
        w.len = int'(awlen);
        w.beat = 0;
        w.resp = range_resp(awaddr, awaddr + (longint'(awlen) + 1) * BEAT_BYTES, 1'b1);
        w.ready_at = 0;
        w.owner = -1;
        w.cpl_job = -1;
        if (awid == AXI_ID_DEC_PAYLOAD) begin
          w.owner = host_owner.exists(first) ? host_owner[first] : -1;
          for (int b = 0; b <= int'(awlen); b++) begin
            longint unsigned a;
            a = first + longint'(b);
            if (!host_owner.exists(a) || host_owner[a] != w.owner)
              fail($sformatf("payload burst at %h len %0d spans buffers", awaddr, awlen));
          end
          if (w.owner >= 0) begin
            jobs[w.owner].payload_aws++;
            jobs[w.owner].payload_bs_pending++;
          end
        end else if (awid == AXI_ID_ENC_CODEWORD) begin
          w.owner = encode_write(awaddr, int'(awlen));
        end else if (awid == AXI_ID_COMPLETION) begin
          if (awlen != 0) fail($sformatf("completion write of len %0d", awlen));
          if (!host_owner.exists(first) || host_owner[first] != -2)
            fail($sformatf("completion write at %h outside the CQ", awaddr));
        end else begin
          fail($sformatf("write with id %0d", awid));
        end
        aw_queue.push_back(w);
        writes_open++;
        if (writes_open > int'(AXI_OUTSTANDING))
          fail($sformatf("%0d writes outstanding", writes_open));
      end

      // write data, held until its address arrives
      if (wvalid && wready) begin
        write_beat_t w;
        w.data  = wdata;
        w.strb  = wstrb;
        w.last  = wlast;
        w.taken = cycle;
        w_queue.push_back(w);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) write_beat(w_queue.pop_front());

      // write response
      if (bvalid && bready) begin
        burst_t b;
        b = b_queue[bid].pop_front();
        if (b.owner >= 0) jobs[b.owner].payload_bs_pending--;
        if (b.cpl_job >= 0) jobs[b.cpl_job].release_cycle = cycle;
        if (b.cpl_job >= 0 && b.cpl_job == release_hold_job) release_hold_job = -1;
        if (b.owner >= 0 && is_encode(b.owner) && b.resp != AXI_RESP_OKAY)
          enc_jobs[b.owner].write_error = 1'b1;
        // data becomes visible to firmware with its response
        for (int i = 0; i <= b.len; i++) begin
          longint unsigned a;
          a = (b.addr >> 5) + longint'(i);
          if (b.resp == AXI_RESP_OKAY) host_mem[a] = host_pending[a];
          host_pending.delete(a);
        end
        writes_open--;
      end
      if (!bvalid || bready) begin
        int id;
        id = pick_ready(1'b1);
        if (id >= 0 && !chance(axi_valid_gap_pct)) begin
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(id);
          bresp <= b_queue[id][0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= !axi_hold_write && chance(axi_ready_pct);
      wready  <= !axi_hold_write && chance(axi_ready_pct);
      arready <= chance(axi_ready_pct);
    end
  end

endmodule
