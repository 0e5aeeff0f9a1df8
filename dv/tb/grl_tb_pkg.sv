package grl_tb_pkg;

  import grl_pkg::*;

  localparam int unsigned JOBS_MAX = 4096;
  localparam int unsigned PAGE_MEM_BEATS = 1 << 19;
  localparam int unsigned JOB_SENSES_MAX = 32;
  localparam int unsigned PAYLOAD_MEM_BEATS = 1 << 16;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  localparam logic [7:0] STATUS_NAND_ERROR = 8'h04;

  // expectation modes
  localparam int unsigned MODE_EXACT = 0;

  int errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic void note(input string msg);
    $display("NOTE  @%0d: %s", cycle, msg);
  endfunction

  // host memory, one 256-bit beat per 32-byte address
  beat_t host_mem[longint unsigned];
  beat_t host_pending[longint unsigned];
  bit host_writable[longint unsigned];
  bit host_readable[longint unsigned];
  int host_owner[longint unsigned];

  function automatic longint unsigned at(input longint unsigned base, input int offset);
    return base + longint'(offset);
  endfunction

  function automatic beat_t host_read(input longint unsigned beat);
    if (host_mem.exists(beat)) return host_mem[beat];
    return '0;
  endfunction

  function automatic beat_t sentinel(input longint unsigned beat);
    return {8{beat[31:0] ^ 32'h5A3C_96E1}};
  endfunction

  // injected host errors
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0] resp;
    bit is_write;
    bit per_beat;
  } err_range_t;

  err_range_t err_ranges[$];

  // a range answers every beat of a burst that touches it, or a read range only its own beats
  function automatic logic [1:0] range_resp(input longint unsigned lo, input longint unsigned hi,
                                            input bit is_write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].is_write == is_write && !err_ranges[i].per_beat && lo < err_ranges[i].hi &&
          hi > err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [1:0] beat_resp(input longint unsigned addr);
    foreach (err_ranges[i]) begin
      if (!err_ranges[i].is_write && err_ranges[i].per_beat && addr < err_ranges[i].hi &&
          addr + longint'(BEAT_BYTES) > err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // page images served by the nand model
  beat_t page_mem[PAGE_MEM_BEATS];

  typedef struct {
    int start;
    int beats;
    int err_beat;
    int page_type;
    int wl_group;
    int fault_kind;
    int fault_beat;
    int err_sense;
  } page_entry_t;

  // channel faults a page can carry on one beat
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_TAG = 1;
  localparam int unsigned FAULT_EXTRA_LAST = 2;
  localparam int unsigned FAULT_MOVED_LAST = 3;

  page_entry_t pages[string];

  function automatic string page_key(input int stream, input logic [31:0] addr,
                                     input logic [7:0] offset);
    return $sformatf("%0d_%08h_%02h", stream, addr, offset);
  endfunction

  // expected payloads
  beat_t payload_mem[PAYLOAD_MEM_BEATS];

  // jobs
  typedef struct {
    bit defined;
    logic [7:0][31:0] desc;
    int mode;
    logic [15:0] status_mask;
    logic [7:0][31:0] cpl;
    logic [7:0][31:0] fields;
    int payload_start;
    int payload_beats;
    int senses;
    logic [JOB_SENSES_MAX-1:0][7:0] sense_offsets;
    logic [JOB_SENSES_MAX-1:0][SENSE_POS_W-1:0] sense_positions;
    logic [JOB_SENSES_MAX-1:0][SENSE_POS_W-1:0] sense_groups;
    // progress seen at the ports
    bit submitted;
    bit lost;
    int consumed;
    int nand_reqs;
    int nand_beats;
    int nand_lasts;
    int payload_aws;
    int payload_ws;
    int payload_bs_pending;
    longint unsigned cpl_cycle;
    logic [7:0] status_seen;
    // completion bounds of jobs a fault may catch: senses reported and cycles from submission
    bit bounded;
    int senses_min;
    int senses_max;
    longint unsigned cycles_max;
    longint unsigned submit_cycle;
    longint unsigned abort_cycle;
    // descriptor beat taken and completion response given, for tag reuse at the boundary
    longint unsigned fetch_cycle;
    longint unsigned release_cycle;
  } job_t;

  job_t jobs[JOBS_MAX];
  int jobs_defined = 0;
  int page_job[int unsigned];
  int cookie_job[int unsigned];

  function automatic int unsigned job_tag(input int idx);
    return int'(jobs[idx].desc[0][13:8]);
  endfunction

  function automatic int unsigned job_cookie(input int idx);
    return jobs[idx].desc[3];
  endfunction

  function automatic longint unsigned job_buf(input int idx);
    return {jobs[idx].desc[5], jobs[idx].desc[4]};
  endfunction

  // payload region of a job in beats
  function automatic longint unsigned job_buf_beat(input int idx);
    return job_buf(idx) >> 5;
  endfunction

  // nand timing, per stream
  int nand_latency[STREAMS_MAX] = '{40, 40};
  int nand_gap_pct[STREAMS_MAX] = '{0, 0};
  int nand_req_ready_pct[STREAMS_MAX] = '{100, 100};
  bit nand_hold[STREAMS_MAX] = '{0, 0};

  // die faults, per stream: requests never taken, requests never answered, a page that stops
  // after some beats, a last flag early then silence, or the rest of a page sent after a delay
  localparam int unsigned DIE_OK = 0;
  localparam int unsigned DIE_NO_READY = 1;
  localparam int unsigned DIE_NO_ANSWER = 2;
  localparam int unsigned DIE_STOP = 3;
  localparam int unsigned DIE_EARLY_LAST = 4;
  localparam int unsigned DIE_LATE = 5;

  int die_mode[STREAMS_MAX] = '{DIE_OK, DIE_OK};
  int die_skip[STREAMS_MAX] = '{0, 0};
  int die_beat[STREAMS_MAX] = '{0, 0};
  int die_delay[STREAMS_MAX] = '{0, 0};
  bit die_reset[STREAMS_MAX] = '{0, 0};
  int die_late_beats[STREAMS_MAX] = '{0, 0};
  int die_held[STREAMS_MAX] = '{0, 0};

  // requests the die models and the host memory held when reset fell
  int reset_held_senses = 0;
  int reset_open_reads = 0;

  // time-out reference per stream, which may be in fault once its stalled cycles reach the limit
  // and must be in fault four cycles after it
  localparam int unsigned NAND_LIMIT_RESET = 32'h0010_0000;
  int unsigned nand_limit = NAND_LIMIT_RESET;
  int timeout_stall[STREAMS_MAX] = '{0, 0};
  bit timeout_may[STREAMS_MAX] = '{0, 0};
  bit timeout_must[STREAMS_MAX] = '{0, 0};
  longint unsigned timeout_may_cycle[STREAMS_MAX] = '{0, 0};
  longint unsigned timeout_must_cycle[STREAMS_MAX] = '{0, 0};
  bit timeout_clearing[STREAMS_MAX] = '{0, 0};
  bit timeout_clear[STREAMS_MAX] = '{0, 0};
  int timeout_faults[STREAMS_MAX] = '{0, 0};
  bit timeout_irq_seen[STREAMS_MAX] = '{0, 0};
  bit timeout_since_w1c = 1'b0;
  // longest run of cycles a stream had a request offered or outstanding with data ready low
  int masked_max[STREAMS_MAX] = '{0, 0};
  logic [31:0] int_enable_shadow = '0;

  // axi timing
  int axi_ready_pct = 100;
  int axi_latency_max = 0;
  int axi_latency_min = 0;
  int axi_valid_gap_pct = 0;
  bit axi_hold_write = 1'b0;

  // completions printed one a line, for figures taken from the run
  bit report_cpl = 1'b0;

  function automatic bit chance(input int pct);
    if (pct >= 100) return 1'b1;
    if (pct <= 0) return 1'b0;
    return ($urandom_range(99, 0) < pct);
  endfunction

  // encode jobs, by job index
  typedef struct {
    int info_beats;
    int init_start;
    int ars;
    int reads_open;
    int r_beats;
    int parity_ws;
    int order;
    bit write_error;
    longint unsigned first_ar_cycle;
    longint unsigned last_ar_cycle;
    longint unsigned first_w_cycle;
    longint unsigned set_free_cycle;
    longint unsigned error_cycle;
    longint unsigned abort_cycle;
  } tb_enc_job_t;

  tb_enc_job_t enc_jobs[int];
  int enc_submitted = 0;
  // holds the data of encode payload reads only, so descriptors are still fetched
  bit axi_hold_read = 1'b0;

  // job of each sq slot, by beat address
  int sq_slot_job[longint unsigned];

  // a job's descriptor beat held until another job's completion response, and a completion
  // response held until another job's descriptor beat, each plus some cycles
  int fetch_hold_job = -1;
  int fetch_hold_after = -1;
  int fetch_hold_cycles = 0;
  int release_hold_job = -1;
  int release_hold_after = -1;
  int release_hold_cycles = 0;

  // address handshakes per id, reads and writes
  int axi_ars[16] = '{default: 0};
  int axi_aws[16] = '{default: 0};

  // completion fields every completion must meet, beyond the ones a job compares
  bit strict_cpl = 1'b0;

  // cycles allowed for a read already on its way when an abort or a read error is taken
  localparam int unsigned ENC_READ_STOP_CYCLES = 16;

  function automatic bit is_encode(input int idx);
    return enc_jobs.exists(idx);
  endfunction

  // beats a job writes: the payload of a read, or the crc beat and the parity of an encode
  function automatic int job_write_beats(input int idx);
    if (is_encode(idx)) return jobs[idx].payload_beats - enc_jobs[idx].info_beats + 1;
    return jobs[idx].payload_beats;
  endfunction

endpackage
