module tb_seq
  import grl_pkg::*;
#(
  parameter int unsigned STREAMS = 1,
  parameter int unsigned JOBS = 8000
) (
  output bit finished
);

  localparam bit ENTERPRISE = (STREAMS > 1);
  localparam int unsigned READS = RETRY_MAX + 1;
  localparam int unsigned SOFT_READ = READS;
  localparam int unsigned SENSE_SLOTS = 32;
  localparam int unsigned OUTBUFS = 2;
  localparam int unsigned RESET_AT_JOB = JOBS / 2;
  localparam int unsigned HANG_LIMIT = 20000;

  // read outcomes of a script
  typedef enum int {
    NOT_CONVERGED,
    PASS,
    MISCORRECT,
    NAND_ERR,
    LIMIT_PASS
  } outcome_e;

  typedef enum int {
    STAGE_NONE,
    STAGE_WAIT,
    STAGE_SENSE,
    STAGE_DECODE,
    STAGE_CHECKED,
    STAGE_WRITE,
    STAGE_ANY
  } stage_e;

  typedef struct {
    bit active;
    bit admitted;
    seq_job_t job;
    // reads 0 to 8 are hard, SOFT_READ is the soft read
    outcome_e outcome[READS+1];
    int initial_weight[READS+1];
    int iterations[READS+1];
    int final_weight[READS+1];
    int check_weight[READS+1];
    int corrected[READS+1];
    int soft_error_pos;
    bit write_error;
    // expected from the policy model, per sense and per read
    int expected_senses;
    logic [VOFFSET_W-1:0] expected_offset[SENSE_SLOTS];
    int expected_read[SENSE_SLOTS];
    int expected_pos[SENSE_SLOTS];
    int expected_size[SENSE_SLOTS];
    int flow[$];
    int soft_size;
    bit soft_wide_by_weight;
    cpl_req_t expected;
    // observed
    int issued;
    int outstanding;
    int busy;
    bit aborted;
    longint abort_cycle;
    stage_e abort_stage;
    int abort_read;
    bit abort_armed;
    bit outbuf_pending;
    logic [OUT_BUF_W-1:0] outbuf;
    bit outbuf_pass;
    bit outbuf_write;
    bit write_pending;
    int cut;
    // time-out: senses cut by the fault, the read they belong to, and whether the job was in
    // flight while its stream was in fault
    bit fault_cut;
    int fault_read;
    bit fault_overlap;
    bit cpl_offered;
  } job_rec_t;

  typedef struct {
    int tag;
    int read;
    int pos;
    bit last;
    bit cut;
    longint due;
  } item_t;

  logic clk;
  logic rst_n;

  logic hif_seq_job_valid;
  seq_job_t hif_seq_job;
  logic seq_hif_job_ready;
  logic hif_seq_abort_valid;
  logic [TAG_W-1:0] hif_seq_abort_tag;
  logic seq_hif_cpl_valid;
  cpl_req_t seq_hif_cpl;
  logic hif_seq_cpl_ready;
  page_cfg_t [PAGE_TYPES-1:0] hif_seq_page_cfg;
  logic [STREAMS-1:0] seq_comb_sense_valid;
  sense_req_t [STREAMS-1:0] seq_comb_sense;
  logic [STREAMS-1:0] comb_seq_sense_ready;
  logic [STREAMS-1:0] comb_seq_done_valid;
  sense_done_t [STREAMS-1:0] comb_seq_done;
  logic [STREAMS-1:0] comb_seq_fault = '0;
  logic [STREAMS-1:0] comb_seq_cutting = '0;
  logic [STREAMS-1:0] seq_hif_fault;
  logic [STREAMS-1:0] seq_hif_caught;
  logic disp_seq_decode_valid;
  decode_res_t disp_seq_decode;
  logic disp_seq_check_valid;
  check_res_t disp_seq_check;
  logic seq_disp_outbuf_valid;
  outbuf_cmd_t seq_disp_outbuf;
  logic disp_seq_outbuf_ready;
  logic seq_disp_abort_valid;
  logic [TAG_W-1:0] seq_disp_abort_tag;
  logic [TAGS-1:0] disp_seq_tag_busy;
  logic hif_wr_done_valid;
  wr_done_t hif_wr_done;

  // abort request of the firmware, filtered as the host interface does
  logic abort_req_valid;
  logic [TAG_W-1:0] abort_req_tag;
  logic [TAGS-1:0] in_flight;

  grl_seq #(
    .STREAMS(STREAMS)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hif_seq_job_valid    (hif_seq_job_valid),
    .hif_seq_job          (hif_seq_job),
    .seq_hif_job_ready    (seq_hif_job_ready),
    .hif_seq_abort_valid  (hif_seq_abort_valid),
    .hif_seq_abort_tag    (hif_seq_abort_tag),
    .seq_hif_cpl_valid    (seq_hif_cpl_valid),
    .seq_hif_cpl          (seq_hif_cpl),
    .hif_seq_cpl_ready    (hif_seq_cpl_ready),
    .hif_seq_page_cfg     (hif_seq_page_cfg),
    .seq_comb_sense_valid (seq_comb_sense_valid),
    .seq_comb_sense       (seq_comb_sense),
    .comb_seq_sense_ready (comb_seq_sense_ready),
    .comb_seq_done_valid  (comb_seq_done_valid),
    .comb_seq_done        (comb_seq_done),
    .comb_seq_fault       (comb_seq_fault),
    .comb_seq_cutting     (comb_seq_cutting),
    .seq_hif_fault        (seq_hif_fault),
    .seq_hif_caught       (seq_hif_caught),
    .disp_seq_decode_valid(disp_seq_decode_valid),
    .disp_seq_decode      (disp_seq_decode),
    .disp_seq_check_valid (disp_seq_check_valid),
    .disp_seq_check       (disp_seq_check),
    .seq_disp_outbuf_valid(seq_disp_outbuf_valid),
    .seq_disp_outbuf      (seq_disp_outbuf),
    .disp_seq_outbuf_ready(disp_seq_outbuf_ready),
    .seq_disp_abort_valid (seq_disp_abort_valid),
    .seq_disp_abort_tag   (seq_disp_abort_tag),
    .disp_seq_tag_busy    (disp_seq_tag_busy),
    .hif_wr_done_valid    (hif_wr_done_valid),
    .hif_wr_done          (hif_wr_done)
  );

  job_rec_t jobs[TAGS];
  longint tag_free_at[TAGS];
  item_t sensing[STREAMS][$];
  item_t decoding[$];
  item_t checking[$];
  item_t writing[$];
  item_t releases[$];
  item_t aborts[$];
  bit [OUTBUFS-1:0] outbuf_busy;
  longint request_rise[STREAMS];
  bit last_fire[STREAMS];
  longint outbuf_rise;
  bit abort_passed;
  logic [TAG_W-1:0] abort_passed_tag;
  int dropped;
  int ready_percent[STREAMS];

  longint cycle;
  int submitted;
  int completed;
  int errors;
  longint last_progress;
  bit reset_done;

  // coverage of the scenarios the test claims
  int cover_status[10];
  int cover_stage[7];
  int cover_cut_wide;
  int cover_cut_narrow;
  int cover_stop_default;
  int cover_start_soft;
  int cover_busy_sources;
  int cover_done_decode_same_job;
  int cover_abort_same_job;
  int cover_back_to_back[STREAMS];
  int cover_abort_ignored;
  int cover_retry_pass;
  int cover_miscorrect_then_pass;
  int cover_soft_size[8];
  int cover_soft_status[10];
  int cover_soft_wide_weight;
  int cover_soft_narrow_budget;
  int cover_start_soft_size[8];
  int cover_soft_nand;
  int cover_soft_abort_stage[7];
  int cover_soft_abort_mid_group;
  int cover_fault_entries;
  int cover_fault_cut;
  int cover_fault_stopped;
  int cover_fault_aborted;
  int cover_fault_refused;

  // time-out model of each stream's combiner
  bit [STREAMS-1:0] fault_on;
  bit [STREAMS-1:0] fault_on_seen;
  bit [STREAMS-1:0] done_cut_now;
  longint fault_since[STREAMS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // page types
  initial begin
    for (int unsigned page = 0; page < PAGE_TYPES; page++) begin
      for (int unsigned k = 0; k < READS; k++) begin
        hif_seq_page_cfg[page].offsets[k] = VOFFSET_W'($urandom);
      end
      hif_seq_page_cfg[page].soft_step = VOFFSET_W'($urandom);
    end
    hif_seq_page_cfg[0].wide_threshold = SYN_WEIGHT_W'(150);
    hif_seq_page_cfg[1].wide_threshold = SYN_WEIGHT_W'(400);
    hif_seq_page_cfg[2].wide_threshold = SYN_WEIGHT_W'(0);
    hif_seq_page_cfg[3].wide_threshold = SYN_WEIGHT_W'(8191);
  end

  // policy model from the job flow rules
  function automatic void add_sense(ref job_rec_t rec, input int read, input int pos,
                                    input int size, input logic [VOFFSET_W-1:0] offset);
    rec.expected_offset[rec.expected_senses] = offset;
    rec.expected_read[rec.expected_senses] = read;
    rec.expected_pos[rec.expected_senses] = pos;
    rec.expected_size[rec.expected_senses] = size;
    rec.expected_senses++;
  endfunction

  // soft group in position order: the center, then +k and -k soft steps
  function automatic void add_soft_read(ref job_rec_t rec, input logic [VOFFSET_W-1:0] center,
                                        input int size);
    logic [VOFFSET_W-1:0] step;
    step = hif_seq_page_cfg[rec.job.page_type].soft_step;
    rec.flow.push_back(SOFT_READ);
    rec.soft_size = size;
    for (int pos = 0; pos < size; pos++) begin
      int k;
      logic [VOFFSET_W-1:0] offset;
      k = (pos + 1) / 2;
      offset = (pos == 0) ? center : (pos % 2 == 1) ? center + VOFFSET_W'(k * int'(step))
                                                    : center - VOFFSET_W'(k * int'(step));
      add_sense(rec, SOFT_READ, pos, size, offset);
    end
  endfunction

  function automatic int soft_group(bit wide, int left);
    if (left < 3) return 0;
    if (ENTERPRISE && wide && left >= 7) return 7;
    return 3;
  endfunction

  // completion of a soft read that ran to its end
  function automatic void finish_soft(ref job_rec_t rec, ref cpl_req_t expected);
    expected.step = STEP_SOFT;
    if (rec.soft_error_pos >= 0 && rec.soft_error_pos < rec.soft_size) begin
      expected.status = ST_NAND_ERROR;
      expected.corrected = '0;
      return;
    end
    expected.iterations = ITER_W'(rec.iterations[SOFT_READ]);
    expected.final_weight = 16'(rec.check_weight[SOFT_READ]);
    expected.corrected = '0;
    if (rec.write_error) begin
      expected.status = ST_HOST_WRITE_ERR;
    end else if (rec.outcome[SOFT_READ] inside {PASS, LIMIT_PASS}) begin
      expected.status = ST_OK;
      expected.corrected = CORRECTED_W'(rec.corrected[SOFT_READ]);
    end else if (rec.outcome[SOFT_READ] == MISCORRECT) begin
      expected.status = ST_CHECK_MISMATCH;
    end else begin
      expected.status = ST_UNCORRECTABLE;
    end
  endfunction

  function automatic void policy(int tag);
    job_rec_t rec;
    int used;
    int best;
    int first;
    int iterations;
    int final_weight;
    bit have;
    bit mismatch;
    bit soft_next;
    int need;
    int k;
    int size;
    logic [VOFFSET_W-1:0] best_offset;
    logic [VOFFSET_W-1:0] offset;
    cpl_req_t expected;

    rec = jobs[tag];
    rec.cut = 0;
    expected = '0;
    expected.tag = TAG_W'(tag);
    rec.expected_senses = 0;
    rec.flow = {};
    rec.soft_size = 0;
    rec.soft_wide_by_weight = 1'b0;
    used = 0;
    best = 0;
    first = 0;
    iterations = 0;
    final_weight = 0;
    have = 1'b0;
    mismatch = 1'b0;
    soft_next = 1'b0;
    best_offset = '0;
    k = 0;

    if (rec.job.flag_start_soft) begin
      expected.status = ST_UNCORRECTABLE;
      expected.step = STEP_NONE;
      expected.best_offset = rec.job.soft_center;
      size = soft_group(rec.job.flag_soft_wide, int'(rec.job.budget));
      if (size != 0) begin
        add_soft_read(rec, rec.job.soft_center, size);
        finish_soft(rec, expected);
      end
      expected.senses = 8'(size);
      rec.expected = expected;
      jobs[tag] = rec;
      return;
    end

    forever begin
      offset = hif_seq_page_cfg[rec.job.page_type].offsets[k];
      rec.flow.push_back(k);
      add_sense(rec, k, 0, 1, offset);
      used++;
      soft_next = 1'b0;
      expected.step = STEP_W'(k);
      if (rec.outcome[k] == NAND_ERR) begin
        expected.status = ST_NAND_ERROR;
        break;
      end
      if (!have) begin
        first = rec.initial_weight[k];
      end
      if (!have || rec.initial_weight[k] < best) begin
        best = rec.initial_weight[k];
        best_offset = offset;
      end
      have = 1'b1;
      iterations = rec.iterations[k];
      final_weight = rec.final_weight[k];
      if (rec.outcome[k] == PASS || rec.outcome[k] == MISCORRECT) begin
        final_weight = rec.check_weight[k];
      end
      if (rec.outcome[k] == PASS) begin
        expected.status = rec.write_error ? ST_HOST_WRITE_ERR : ST_OK;
        expected.corrected = rec.write_error ? '0 : CORRECTED_W'(rec.corrected[k]);
        break;
      end
      mismatch = (rec.outcome[k] == MISCORRECT);
      expected.status = mismatch ? ST_CHECK_MISMATCH : ST_UNCORRECTABLE;
      if (rec.job.flag_stop_default) begin
        break;
      end
      soft_next = 1'b1;
      if (k + 1 > int'(rec.job.retries)) begin
        break;
      end
      need = (ENTERPRISE && best > int'(hif_seq_page_cfg[rec.job.page_type].wide_threshold)) ? 7 : 3;
      if (int'(rec.job.budget) - used - 1 < need) begin
        rec.cut = need;
        break;
      end
      k++;
    end

    expected.iterations = ITER_W'(iterations);
    expected.initial_weight = 16'(first);
    expected.final_weight = 16'(final_weight);
    expected.best_offset = best_offset;

    // soft read after the hard steps
    if (soft_next) begin
      bit wide;
      wide = best > int'(hif_seq_page_cfg[rec.job.page_type].wide_threshold);
      size = soft_group(wide, int'(rec.job.budget) - used);
      if (size != 0) begin
        rec.soft_wide_by_weight = ENTERPRISE && wide;
        add_soft_read(rec, best_offset, size);
        used += size;
        finish_soft(rec, expected);
      end
    end

    expected.senses = 8'(used);
    rec.expected = expected;
    jobs[tag] = rec;
  endfunction

  // read that follows one in the flow, -1 at the end
  function automatic int next_read(int tag, int read);
    for (int index = 0; index + 1 < jobs[tag].flow.size(); index++) begin
      if (jobs[tag].flow[index] == read) return jobs[tag].flow[index+1];
    end
    return -1;
  endfunction

  function automatic int step_of(int read);
    return (read == SOFT_READ) ? int'(STEP_SOFT) : read;
  endfunction

  // random job with its scripted outcomes
  function automatic void new_job(int tag);
    job_rec_t rec;
    int profile;
    int eligible[$];

    rec = jobs[tag];
    rec.active = 1'b1;
    rec.admitted = 1'b0;
    rec.job = '0;
    rec.job.tag = TAG_W'(tag);
    rec.job.code.bank = 1'($urandom);
    rec.job.code.code = CT_CODE_W'($urandom);
    rec.job.stream = STREAM_W'(ENTERPRISE ? $urandom % 2 : 0);
    rec.job.page_type = PAGE_TYPE_W'($urandom);
    rec.job.wl_group = WL_GROUP_W'($urandom);
    rec.job.flag_stop_default = chance(8);
    rec.job.flag_start_soft = chance(6);
    rec.job.flag_soft_wide = 1'($urandom);
    rec.job.page_addr = $urandom;
    rec.job.retries = RETRY_W'(pick(0, RETRY_MAX));
    rec.job.budget = BUDGET_W'(chance(50) ? pick(1, 10) : pick(11, 31));
    rec.job.soft_center = VOFFSET_W'($urandom);
    rec.job.geom.z512 = 1'($urandom);
    rec.job.geom.n_cols = COL_W'(pick(10, NB_MAX));
    rec.job.geom.m_rows = 4'(pick(4, M_MAX));
    rec.job.geom.shorten = SHORTEN_W'(pick(0, 8));

    // profiles: pass at once, fail then pass, miscorrect then pass, all fail, random
    profile = pick(0, 4);
    for (int k = 0; k < READS; k++) begin
      case (profile)
        0: rec.outcome[k] = PASS;
        1: rec.outcome[k] = (k < pick(1, 4)) ? NOT_CONVERGED : PASS;
        2: rec.outcome[k] = (k == 0) ? MISCORRECT : (chance(40) ? PASS : NOT_CONVERGED);
        3: rec.outcome[k] = chance(20) ? MISCORRECT : NOT_CONVERGED;
        default: begin
          case (pick(
            0, 9
          ))
            0: rec.outcome[k] = NAND_ERR;
            1, 2: rec.outcome[k] = MISCORRECT;
            3, 4: rec.outcome[k] = PASS;
            default: rec.outcome[k] = NOT_CONVERGED;
          endcase
        end
      endcase
      if (chance(3)) begin
        rec.outcome[k] = NAND_ERR;
      end
      rec.initial_weight[k] = chance(10) ? 0 : pick(1, 900);
      rec.iterations[k] = (rec.initial_weight[k] == 0) ? 0 : pick(1, 30);
      if (rec.initial_weight[k] == 0 && rec.outcome[k] == NOT_CONVERGED) begin
        rec.outcome[k] = PASS;
      end
      rec.final_weight[k] = (rec.outcome[k] == NOT_CONVERGED) ? pick(1, 900) : 0;
      rec.check_weight[k] = (rec.outcome[k] == MISCORRECT) ? pick(0, 300) : 0;
      rec.corrected[k] = pick(0, 65535);
    end

    // the soft read: converged and passed, converged to a wrong word, at
    // its limit, or at its limit with decisions that pass the check
    case (pick(
      0, 9
    ))
      0, 1, 2, 3: rec.outcome[SOFT_READ] = PASS;
      4, 5: rec.outcome[SOFT_READ] = MISCORRECT;
      6, 7, 8: rec.outcome[SOFT_READ] = NOT_CONVERGED;
      default: rec.outcome[SOFT_READ] = LIMIT_PASS;
    endcase
    rec.soft_error_pos = chance(6) ? pick(0, 6) : -1;
    rec.iterations[SOFT_READ] = pick(1, 50);
    rec.initial_weight[SOFT_READ] = 0;
    rec.final_weight[SOFT_READ] = (rec.outcome[SOFT_READ] inside {PASS, MISCORRECT}) ? 0 :
      pick(1, 900);
    rec.check_weight[SOFT_READ] = (rec.outcome[SOFT_READ] inside {PASS, LIMIT_PASS}) ? 0 :
      pick(0, 900);
    rec.corrected[SOFT_READ] = pick(0, 65535);
    rec.write_error = chance(5);
    rec.issued = 0;
    rec.outstanding = 0;
    rec.busy = 0;
    rec.aborted = 1'b0;
    rec.abort_armed = 1'b0;
    rec.abort_stage = STAGE_NONE;
    rec.abort_read = 0;
    rec.outbuf_pending = 1'b0;
    rec.write_pending = 1'b0;
    rec.fault_cut = 1'b0;
    rec.fault_read = 0;
    rec.fault_overlap = 1'b0;
    rec.cpl_offered = 1'b0;
    jobs[tag] = rec;
    policy(tag);
    rec = jobs[tag];

    // abort plan on a stage the script reaches, the soft read more often
    if (chance(16) || (rec.soft_size != 0 && chance(20))) begin
      rec.abort_stage = stage_e'(pick(int'(STAGE_WAIT), int'(STAGE_ANY)));
      foreach (rec.flow[index]) begin
        int k;
        bit soft_ok;
        k = rec.flow[index];
        soft_ok = (k == SOFT_READ) && (rec.soft_error_pos < 0 || rec.soft_error_pos >= rec.soft_size);
        case (rec.abort_stage)
          STAGE_DECODE:
          if (k == SOFT_READ ? soft_ok : rec.outcome[k] != NAND_ERR) eligible.push_back(k);
          STAGE_CHECKED:
          if (k == SOFT_READ ? soft_ok : rec.outcome[k] inside {PASS, MISCORRECT})
            eligible.push_back(k);
          STAGE_WRITE: if (k == SOFT_READ ? soft_ok : rec.outcome[k] == PASS) eligible.push_back(k);
          default: eligible.push_back(k);
        endcase
      end
      if (eligible.size() == 0) begin
        rec.abort_stage = STAGE_NONE;
      end else begin
        rec.abort_read  = eligible[pick(0, eligible.size()-1)];
        rec.abort_armed = 1'b1;
      end
    end
    jobs[tag] = rec;
  endfunction

  function automatic void plan_abort(int tag, int delay);
    item_t item;
    item.tag  = tag;
    item.read = 0;
    item.due  = cycle + 1 + delay;
    aborts.push_back(item);
    cover_stage[int'(jobs[tag].abort_stage)]++;
    jobs[tag].abort_armed = 1'b0;
  endfunction

  function automatic void trigger_abort(int tag, stage_e stage, int read, int max_delay);
    if (jobs[tag].abort_armed && jobs[tag].abort_stage == stage && jobs[tag].abort_read == read) begin
      plan_abort(tag, pick(0, max_delay));
    end
  endfunction

  function automatic void release_later(int tag, int delay);
    item_t item;
    item.tag  = tag;
    item.read = 0;
    item.due  = cycle + 1 + delay;
    releases.push_back(item);
  endfunction

  // the sense request fields follow from the job and the expected offset
  function automatic void check_request(int stream, sense_req_t request);
    int tag;
    int k;
    logic [PAGE_BEAT_W-1:0] beats;
    job_rec_t rec;
    tag = int'(request.req.tag);
    rec = jobs[tag];
    k   = rec.issued;
    if (!rec.admitted) begin
      fail($sformatf("sense for tag %0d not in flight", tag));
      return;
    end
    if (k >= rec.expected_senses) begin
      fail($sformatf("tag %0d sense %0d beyond the %0d expected", tag, k, rec.expected_senses));
      return;
    end
    // a soft group that has begun runs to its end
    if (rec.aborted && request_rise[stream] > rec.abort_cycle) begin
      if (rec.expected_pos[k] == 0) begin
        fail($sformatf(
             "tag %0d offered a sense %0d cycles after its abort",
             tag,
             request_rise[stream] - rec.abort_cycle
             ));
      end else begin
        cover_soft_abort_mid_group++;
      end
    end
    beats = PAGE_BEAT_W'(int'(rec.job.geom.n_cols) * (rec.job.geom.z512 ? 2 : 1)
                         - int'(rec.job.geom.shorten));
    if (int'(rec.job.stream) != stream
        || request.req.page_addr != rec.job.page_addr
        || request.req.page_type != rec.job.page_type
        || request.req.wl_group != rec.job.wl_group
        || request.req.voffset != rec.expected_offset[k]
        || request.req.position != SENSE_POS_W'(rec.expected_pos[k])
        || request.req.group_size != SENSE_POS_W'(rec.expected_size[k])
        || request.req.beats != beats
        || request.code != rec.job.code
        || request.geom != rec.job.geom
        || request.is_soft != (rec.expected_read[k] == SOFT_READ)) begin
      fail($sformatf(
           "tag %0d sense %0d on stream %0d: got offset %0d position %0d of %0d beats %0d, want offset %0d position %0d of %0d beats %0d",
           tag,
           k,
           stream,
           request.req.voffset,
           request.req.position,
           request.req.group_size,
           request.req.beats,
           rec.expected_offset[k],
           rec.expected_pos[k],
           rec.expected_size[k],
           beats
           ));
    end
  endfunction

  function automatic string show(cpl_req_t entry);
    return $sformatf(
      "status %0d step %0d iter %0d senses %0d corr %0d iw %0d fw %0d best %0d",
      int'(entry.status),
      int'(entry.step),
      int'(entry.iterations),
      int'(entry.senses),
      int'(entry.corrected),
      int'(entry.initial_weight),
      int'(entry.final_weight),
      int'(entry.best_offset)
    );
  endfunction

  // completion of a job stopped by a time-out at the given read: the policy with a nand error
  // there, reporting the senses the job issued and the step of its last read
  function automatic cpl_req_t fault_expected(int tag, int read);
    job_rec_t saved;
    cpl_req_t want;
    saved = jobs[tag];
    if (read == SOFT_READ) begin
      jobs[tag].soft_error_pos = 0;
    end else begin
      jobs[tag].outcome[read] = NAND_ERR;
    end
    policy(tag);
    want = jobs[tag].expected;
    jobs[tag] = saved;
    want.status = ST_NAND_ERROR;
    want.corrected = '0;
    want.senses = 8'(saved.issued);
    want.step = (saved.issued == 0) ? STEP_NONE
                                    : STEP_W'(step_of(saved.expected_read[saved.issued-1]));
    return want;
  endfunction

  function automatic void check_completion(cpl_req_t got);
    int tag;
    job_rec_t rec;
    cpl_req_t want;
    bit fault_form;
    tag  = int'(got.tag);
    rec  = jobs[tag];
    want = rec.expected;
    fault_form = 1'b0;
    // a job cut by a time-out ends there; one in flight during a fault may have been stopped
    // before its next sense
    if (!rec.aborted && rec.fault_cut) begin
      want = fault_expected(tag, rec.fault_read);
      fault_form = 1'b1;
      cover_fault_cut++;
    end else if (!rec.aborted && rec.fault_overlap && got != want
                 && rec.issued < rec.expected_senses) begin
      want = fault_expected(tag, rec.expected_read[rec.issued]);
      fault_form = 1'b1;
      cover_fault_stopped++;
    end
    if (rec.aborted && rec.fault_cut) cover_fault_aborted++;
    if (!rec.admitted) begin
      fail($sformatf("completion of tag %0d not in flight", tag));
      return;
    end
    if (rec.outstanding != 0 || rec.busy != 0 || rec.outbuf_pending || rec.write_pending) begin
      fail($sformatf(
           "tag %0d completed with %0d senses out, busy %0d, outbuf %0d, write %0d",
           tag,
           rec.outstanding,
           rec.busy,
           rec.outbuf_pending,
           rec.write_pending
           ));
    end
    if (got.senses != 8'(rec.issued)) begin
      fail($sformatf("tag %0d reports %0d senses, %0d were issued", tag, got.senses, rec.issued));
    end
    if (rec.aborted) begin
      if (got.status != ST_ABORTED || got.corrected != '0
          || got.step != (rec.issued == 0 ? STEP_NONE
                                          : STEP_W'(step_of(
          rec.expected_read[rec.issued-1]
        )))) begin
        fail($sformatf("tag %0d aborted: status %0d step %0d", tag, int'(got.status), got.step));
      end
      if (rec.abort_stage != STAGE_NONE && rec.abort_read == SOFT_READ) begin
        cover_soft_abort_stage[int'(rec.abort_stage)]++;
      end
      if (rec.issued != 0 && rec.expected_read[rec.issued-1] == SOFT_READ && !rec.fault_overlap) begin
        if (rec.expected_pos[rec.issued-1] + 1 != rec.soft_size) begin
          fail($sformatf("tag %0d aborted with its soft group cut short", tag));
        end
      end
    end else begin
      if (rec.issued != rec.expected_senses && !fault_form) begin
        fail($sformatf(
             "tag %0d issued %0d senses, expected %0d", tag, rec.issued, rec.expected_senses));
      end
      if (got != want) begin
        fail($sformatf("tag %0d completion %s, want %s", tag, show(got), show(want)));
      end
      if (want.status == ST_OK && want.step != STEP_DEFAULT) cover_retry_pass++;
      if (want.status == ST_OK && rec.outcome[0] == MISCORRECT) cover_miscorrect_then_pass++;
      if (rec.job.flag_stop_default) cover_stop_default++;
      if (rec.job.flag_start_soft) cover_start_soft++;
      if (rec.cut == 7) cover_cut_wide++;
      if (rec.cut == 3) cover_cut_narrow++;
      if (rec.soft_size != 0) begin
        cover_soft_size[rec.soft_size]++;
        cover_soft_status[got.status]++;
        if (rec.job.flag_start_soft) cover_start_soft_size[rec.soft_size]++;
        if (rec.soft_wide_by_weight && rec.soft_size == 7) cover_soft_wide_weight++;
        if (rec.soft_wide_by_weight && rec.soft_size == 3) cover_soft_narrow_budget++;
        if (got.status == ST_NAND_ERROR) cover_soft_nand++;
      end else if (rec.job.flag_start_soft) begin
        cover_start_soft_size[0]++;
      end
    end
    cover_status[got.status]++;
    jobs[tag].active = 1'b0;
    tag_free_at[tag] = cycle + 1 + (chance(30) ? 0 : pick(1, 40));
    completed++;
    last_progress = cycle;
  endfunction

  function automatic void clear_models();
    for (int tag = 0; tag < TAGS; tag++) begin
      if (jobs[tag].active && jobs[tag].admitted) begin
        dropped++;
      end
      jobs[tag].active = 1'b0;
      jobs[tag].busy   = 0;
      tag_free_at[tag] = 0;
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      sensing[stream].delete();
      request_rise[stream] = -1;
      last_fire[stream] = 1'b0;
    end
    decoding.delete();
    checking.delete();
    writing.delete();
    releases.delete();
    aborts.delete();
    outbuf_busy  = '0;
    outbuf_rise  = -1;
    abort_passed = 1'b0;
    fault_on = '0;
    fault_on_seen = '0;
  endfunction

  // host interface rule: an abort is dropped once the completion is offered
  assign hif_seq_abort_valid = abort_req_valid && in_flight[abort_req_tag]
                               && !(seq_hif_cpl_valid && seq_hif_cpl.tag == abort_req_tag);
  assign hif_seq_abort_tag = abort_req_tag;

  // one process drives every model, reading the values of the cycle that ends
  always @(posedge clk) begin
    int sources;
    if (!rst_n) begin
      // flops leave their random power-up state at the first edge of reset
      if (cycle != 0 && (seq_hif_job_ready || seq_hif_cpl_valid || seq_disp_outbuf_valid || seq_disp_abort_valid
          || (seq_comb_sense_valid != '0))) begin
        fail("port active in reset");
      end
      clear_models();
      hif_seq_job_valid <= 1'b0;
      abort_req_valid <= 1'b0;
      comb_seq_done_valid <= '0;
      disp_seq_decode_valid <= 1'b0;
      disp_seq_check_valid <= 1'b0;
      hif_wr_done_valid <= 1'b0;
      disp_seq_tag_busy <= '0;
      in_flight <= '0;
      comb_seq_fault <= '0;
      comb_seq_cutting <= '0;
    end else begin
      // events driven in this cycle, for coverage
      sources = int'(disp_seq_decode_valid) + int'(disp_seq_check_valid) + int'(hif_wr_done_valid)
                + int'(hif_seq_abort_valid) + int'(hif_seq_job_valid && seq_hif_job_ready)
                + $countones(comb_seq_done_valid);
      if (sources >= 4) cover_busy_sources++;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (comb_seq_done_valid[stream] && disp_seq_decode_valid
            && comb_seq_done[stream].tag == disp_seq_decode.tag) begin
          cover_done_decode_same_job++;
        end
      end
      if (hif_seq_abort_valid && ((disp_seq_decode_valid && disp_seq_decode.tag == hif_seq_abort_tag)
          || (disp_seq_check_valid && disp_seq_check.tag == hif_seq_abort_tag)
          || (hif_wr_done_valid && hif_wr_done.tag == hif_seq_abort_tag))) begin
        cover_abort_same_job++;
      end

      // admission
      if (hif_seq_job_valid && seq_hif_job_ready) begin
        int tag;
        tag = int'(hif_seq_job.tag);
        submitted++;
        jobs[tag].admitted = 1'b1;
        hif_seq_job_valid <= 1'b0;
        if (jobs[tag].flow.size() != 0) trigger_abort(tag, STAGE_WAIT, jobs[tag].flow[0], 1);
        if (jobs[tag].abort_armed && jobs[tag].abort_stage == STAGE_ANY) begin
          plan_abort(tag, pick(0, 300));
        end
      end

      // aborts as the host interface passed them on
      if (abort_req_valid) begin
        if (hif_seq_abort_valid) begin
          jobs[abort_req_tag].aborted = 1'b1;
          jobs[abort_req_tag].abort_cycle = cycle;
        end else begin
          cover_abort_ignored++;
        end
      end
      // every abort reaches the dispatcher in the next cycle
      if (seq_disp_abort_valid != abort_passed
          || (abort_passed && seq_disp_abort_tag != abort_passed_tag)) begin
        fail($sformatf("abort of tag %0d not passed on as requested", abort_passed_tag));
      end
      abort_passed = hif_seq_abort_valid;
      abort_passed_tag = hif_seq_abort_tag;

      // sense requests
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (seq_comb_sense_valid[stream] && request_rise[stream] < 0) begin
          request_rise[stream] = cycle;
        end
        if (seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream]) begin
          item_t item;
          int tag;
          tag = int'(seq_comb_sense[stream].req.tag);
          check_request(stream, seq_comb_sense[stream]);
          if (last_fire[stream]) begin
            cover_back_to_back[stream]++;
          end
          request_rise[stream] = -1;
          item.tag = tag;
          item.read = jobs[tag].expected_read[jobs[tag].issued];
          item.pos = jobs[tag].expected_pos[jobs[tag].issued];
          item.last = (item.pos + 1 == jobs[tag].expected_size[jobs[tag].issued]);
          item.due = cycle + pick(2, 25);
          item.cut = 1'b0;
          sensing[stream].push_back(item);
          trigger_abort(tag, STAGE_SENSE, item.read, 3);
          jobs[tag].issued++;
          jobs[tag].outstanding++;
          jobs[tag].busy++;
          last_progress = cycle;
        end
      end

      for (int stream = 0; stream < STREAMS; stream++) begin
        last_fire[stream] = seq_comb_sense_valid[stream] && comb_seq_sense_ready[stream];
      end

      // output buffer commands
      if (seq_disp_outbuf_valid && outbuf_rise < 0) begin
        outbuf_rise = cycle;
      end
      if (seq_disp_outbuf_valid && disp_seq_outbuf_ready) begin
        int tag;
        tag = int'(seq_disp_outbuf.tag);
        if (seq_disp_outbuf.write && jobs[tag].aborted && outbuf_rise > jobs[tag].abort_cycle) begin
          fail($sformatf("tag %0d offered a payload write after its abort", tag));
        end
        outbuf_rise = -1;
        if (!jobs[tag].outbuf_pending || jobs[tag].outbuf != seq_disp_outbuf.out_buf) begin
          fail($sformatf(
               "tag %0d outbuf command for buffer %0d not held", tag, seq_disp_outbuf.out_buf));
        end else if (seq_disp_outbuf.write && !jobs[tag].outbuf_write) begin
          fail($sformatf("tag %0d writes a payload that failed the check", tag));
        end else if (!jobs[tag].aborted && seq_disp_outbuf.write != jobs[tag].outbuf_write) begin
          fail($sformatf("tag %0d frees a payload that is to be written", tag));
        end else if (seq_disp_outbuf.write) begin
          item_t item;
          item.tag  = tag;
          item.read = 0;
          item.due  = cycle + pick(3, 40);
          writing.push_back(item);
          jobs[tag].write_pending = 1'b1;
          trigger_abort(tag, STAGE_WRITE, jobs[tag].expected_read[jobs[tag].issued-1], 4);
        end else begin
          outbuf_busy[seq_disp_outbuf.out_buf] = 1'b0;
          release_later(tag, pick(0, 3));
        end
        jobs[tag].outbuf_pending = 1'b0;
      end

      // completions
      if (seq_hif_cpl_valid) begin
        jobs[seq_hif_cpl.tag].cpl_offered = 1'b1;
      end
      if (seq_hif_cpl_valid && hif_seq_cpl_ready) begin
        check_completion(seq_hif_cpl);
      end

      // next cycle: combiner done events, in request order per stream
      for (int stream = 0; stream < STREAMS; stream++) begin
        comb_seq_done_valid[stream] <= 1'b0;
        done_cut_now[stream] = 1'b0;
        if (sensing[stream].size() != 0 && sensing[stream][0].due <= cycle + 1) begin
          item_t item;
          sense_done_t done;
          item = sensing[stream].pop_front();
          done = '0;
          done.tag = TAG_W'(item.tag);
          done.group_last = item.last;
          done.error = (item.read == SOFT_READ) ? (item.pos == jobs[item.tag].soft_error_pos)
                                                : (jobs[item.tag].outcome[item.read] == NAND_ERR);
          done.error = done.error || item.cut;
          done_cut_now[stream] = item.cut;
          done.ones = 16'($urandom);
          comb_seq_done[stream] <= done;
          comb_seq_done_valid[stream] <= 1'b1;
          jobs[item.tag].outstanding--;
          // one decode per group, after its last sense; a cut page that never reached a bank
          // has none
          if (item.last && item.cut && chance(50)) begin
            release_later(item.tag, pick(0, 3));
          end else if (item.last) begin
            trigger_abort(item.tag, STAGE_DECODE, item.read, 1);
            item.due = cycle + 1 + (chance(15) ? 0 : pick(1, 30));
            decoding.push_back(item);
          end else begin
            jobs[item.tag].busy--;
          end
        end
      end

      // next cycle: decode results
      disp_seq_decode_valid <= 1'b0;
      foreach (decoding[index]) begin
        if (decoding[index].due <= cycle + 1) begin
          item_t item;
          decode_res_t result;
          outcome_e outcome;
          bit soft_read;
          bit error;
          item = decoding[index];
          decoding.delete(index);
          outcome = jobs[item.tag].outcome[item.read];
          soft_read = (item.read == SOFT_READ);
          error = soft_read ? (jobs[item.tag].soft_error_pos >= 0
                          && jobs[item.tag].soft_error_pos < jobs[item.tag].soft_size)
                       : (outcome == NAND_ERR);
          result = '0;
          result.tag = TAG_W'(item.tag);
          result.is_soft = soft_read;
          result.discarded = error || item.cut || (jobs[item.tag].aborted && chance(50));
          result.converged = !result.discarded && (outcome inside {PASS, MISCORRECT});
          result.iterations = ITER_W'(jobs[item.tag].iterations[item.read]);
          result.initial_weight = SYN_WEIGHT_W'(jobs[item.tag].initial_weight[item.read]);
          result.final_weight = SYN_WEIGHT_W'(jobs[item.tag].final_weight[item.read]);
          disp_seq_decode <= result;
          disp_seq_decode_valid <= 1'b1;
          // every soft decode that ran to its end is checked
          if (result.converged || (soft_read && !result.discarded)) begin
            item.due = cycle + 1 + pick(1, 20);
            checking.push_back(item);
          end else begin
            release_later(item.tag, pick(0, 3));
            if (!result.discarded) begin
              trigger_abort(item.tag, STAGE_WAIT, next_read(item.tag, item.read), 1);
            end
          end
          break;
        end
      end

      // next cycle: check results, each holding an output buffer
      disp_seq_check_valid <= 1'b0;
      if (outbuf_busy != '1) begin
        foreach (checking[index]) begin
          if (checking[index].due <= cycle + 1) begin
            item_t item;
            check_res_t result;
            outcome_e outcome;
            item = checking[index];
            checking.delete(index);
            outcome = jobs[item.tag].outcome[item.read];
            result = '0;
            result.tag = TAG_W'(item.tag);
            result.pass = (outcome inside {PASS, LIMIT_PASS});
            result.syn_zero = result.pass || (jobs[item.tag].check_weight[item.read] == 0);
            result.crc_ok = result.pass || !result.syn_zero;
            result.weight = SYN_WEIGHT_W'(jobs[item.tag].check_weight[item.read]);
            result.corrected = CORRECTED_W'(jobs[item.tag].corrected[item.read]);
            result.out_buf = outbuf_busy[0] ? 1'b1 : 1'b0;
            outbuf_busy[result.out_buf] = 1'b1;
            disp_seq_check <= result;
            disp_seq_check_valid <= 1'b1;
            jobs[item.tag].outbuf_pending = 1'b1;
            jobs[item.tag].outbuf = result.out_buf;
            jobs[item.tag].outbuf_pass = result.pass;
            jobs[item.tag].outbuf_write = result.pass || (item.read == SOFT_READ);
            trigger_abort(item.tag, STAGE_CHECKED, item.read, 1);
            if (!result.pass) begin
              trigger_abort(item.tag, STAGE_WAIT, next_read(item.tag, item.read), 1);
            end
            break;
          end
        end
      end

      // next cycle: payload write responses
      hif_wr_done_valid <= 1'b0;
      foreach (writing[index]) begin
        if (writing[index].due <= cycle + 1) begin
          item_t item;
          wr_done_t done;
          item = writing[index];
          writing.delete(index);
          done.tag   = TAG_W'(item.tag);
          done.error = jobs[item.tag].write_error;
          hif_wr_done <= done;
          hif_wr_done_valid <= 1'b1;
          jobs[item.tag].write_pending = 1'b0;
          outbuf_busy[jobs[item.tag].outbuf] = 1'b0;
          release_later(item.tag, pick(0, 1));
          break;
        end
      end

      // busy releases
      foreach (releases[index]) begin
        if (releases[index].due <= cycle + 1) begin
          jobs[releases[index].tag].busy--;
          releases[index].due = -1;
        end
      end
      releases = releases.find(entry) with (entry.due >= 0);

      // next cycle: firmware aborts, one per cycle
      abort_req_valid <= 1'b0;
      foreach (aborts[index]) begin
        if (aborts[index].due <= cycle + 1) begin
          abort_req_valid <= 1'b1;
          abort_req_tag   <= TAG_W'(aborts[index].tag);
          aborts.delete(index);
          break;
        end
      end

      // next cycle: new job into a free tag
      if ((!hif_seq_job_valid || seq_hif_job_ready) && submitted < JOBS && chance(60)) begin
        int start;
        start = pick(0, TAGS - 1);
        for (int offset = 0; offset < TAGS; offset++) begin
          int tag;
          tag = (start + offset) % TAGS;
          if (!jobs[tag].active && tag_free_at[tag] <= cycle + 1
              && !(hif_seq_job_valid && !seq_hif_job_ready)) begin
            new_job(tag);
            hif_seq_job <= jobs[tag].job;
            hif_seq_job_valid <= 1'b1;
            break;
          end
        end
      end

      // ready patterns
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (cycle % 256 == 0) begin
          ready_percent[stream] = pick(0, 2) == 0 ? 10 : (chance(50) ? 80 : 100);
        end
        comb_seq_sense_ready[stream] <= !fault_on[stream] && chance(ready_percent[stream]);
      end

      // time-out of a stream: the combiner cuts every sense it holds and reports each as done
      // with an error; firmware clears the fault once no caught job is pending
      for (int stream = 0; stream < STREAMS; stream++) begin
        bit pending_cut;
        if (seq_hif_fault[stream] != fault_on_seen[stream]) begin
          fail($sformatf("stream %0d fault seen as %0b, driven %0b a cycle before", stream,
                         seq_hif_fault[stream], fault_on_seen[stream]));
        end
        fault_on_seen[stream] = comb_seq_fault[stream];
        if (fault_on[stream]) begin
          for (int tag = 0; tag < TAGS; tag++) begin
            if (jobs[tag].active && int'(jobs[tag].job.stream) == stream) begin
              jobs[tag].fault_overlap = 1'b1;
            end
          end
          if (seq_hif_fault[stream] && !seq_hif_caught[stream]) begin
            for (int tag = 0; tag < TAGS; tag++) begin
              if (jobs[tag].active && jobs[tag].admitted && jobs[tag].fault_cut
                  && !jobs[tag].cpl_offered && int'(jobs[tag].job.stream) == stream) begin
                fail($sformatf("stream %0d shows no caught job while tag %0d is caught", stream,
                               tag));
              end
            end
          end
          if (seq_hif_fault[stream] && seq_hif_caught[stream]) cover_fault_refused++;
          pending_cut = 1'b0;
          foreach (sensing[stream][index]) pending_cut = pending_cut || sensing[stream][index].cut;
          comb_seq_cutting[stream] <= pending_cut || done_cut_now[stream];
          if (seq_hif_fault[stream] && !seq_hif_caught[stream] && !pending_cut
              && !comb_seq_cutting[stream] && cycle - fault_since[stream] > 20 && chance(20)) begin
            fault_on[stream] = 1'b0;
            comb_seq_fault[stream] <= 1'b0;
          end
        end else if (cycle > 100 && pick(0, sensing[stream].size() != 0 ? 1499 : 7999) == 0) begin
          fault_on[stream] = 1'b1;
          fault_since[stream] = cycle;
          cover_fault_entries++;
          comb_seq_fault[stream] <= 1'b1;
          comb_seq_sense_ready[stream] <= 1'b0;
          foreach (sensing[stream][index]) begin
            sensing[stream][index].cut = 1'b1;
            sensing[stream][index].due = cycle + 1 + index;
            jobs[sensing[stream][index].tag].fault_cut = 1'b1;
            jobs[sensing[stream][index].tag].fault_read = sensing[stream][index].read;
          end
          comb_seq_cutting[stream] <= (sensing[stream].size() != 0);
        end
      end
      hif_seq_cpl_ready <= chance(cycle % 1024 < 100 ? 5 : 75);
      disp_seq_outbuf_ready <= chance(70);

      // busy and in-flight change on the clock like any other input
      for (int tag = 0; tag < TAGS; tag++) begin
        disp_seq_tag_busy[tag] <= (jobs[tag].busy != 0);
        in_flight[tag] <= jobs[tag].active && jobs[tag].admitted;
      end

      if (cycle - last_progress > HANG_LIMIT) begin
        $fatal(1, "no progress for %0d cycles", HANG_LIMIT);
      end
    end
    cycle++;
  end

  initial begin
    finished = 1'b0;
    cycle = 0;
    submitted = 0;
    completed = 0;
    dropped = 0;
    outbuf_rise = -1;
    abort_passed = 1'b0;
    in_flight = '0;
    disp_seq_tag_busy = '0;
    errors = 0;
    last_progress = 0;
    reset_done = 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      request_rise[stream] = -1;
      ready_percent[stream] = 80;
      last_fire[stream] = 1'b0;
    end
    hif_seq_job_valid = 1'b0;
    hif_seq_job = '0;
    abort_req_valid = 1'b0;
    abort_req_tag = '0;
    hif_seq_cpl_ready = 1'b0;
    comb_seq_sense_ready = '0;
    comb_seq_done_valid = '0;
    comb_seq_done = '0;
    disp_seq_decode_valid = 1'b0;
    disp_seq_decode = '0;
    disp_seq_check_valid = 1'b0;
    disp_seq_check = '0;
    disp_seq_outbuf_ready = 1'b0;
    hif_wr_done_valid = 1'b0;
    hif_wr_done = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // one reset in mid-traffic, then the rest of the jobs
    wait (submitted >= RESET_AT_JOB);
    repeat (pick(1, 50)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_done = 1'b1;

    wait (submitted >= JOBS);
    while (1) begin
      int active;
      @(posedge clk);
      active = 0;
      for (int tag = 0; tag < TAGS; tag++) begin
        active += int'(jobs[tag].active);
      end
      if (active == 0) break;
    end
    repeat (50) @(posedge clk);

    if (seq_hif_cpl_valid || seq_disp_outbuf_valid || (seq_comb_sense_valid != '0)) begin
      fail("port still active after the last job");
    end
    $display("streams %0d: jobs %0d completed %0d", STREAMS, submitted, completed);
    $display("status OK %0d UNC %0d CM %0d ABORT %0d NAND %0d HWE %0d", cover_status[0],
             cover_status[1], cover_status[2], cover_status[3], cover_status[4], cover_status[6]);
    $display("abort stages wait %0d sense %0d decode %0d checked %0d write %0d any %0d ignored %0d",
             cover_stage[STAGE_WAIT], cover_stage[STAGE_SENSE], cover_stage[STAGE_DECODE],
             cover_stage[STAGE_CHECKED], cover_stage[STAGE_WRITE], cover_stage[STAGE_ANY],
             cover_abort_ignored);
    $display("budget cuts wide %0d narrow %0d, stop default %0d, start soft %0d", cover_cut_wide,
             cover_cut_narrow, cover_stop_default, cover_start_soft);
    $display("retry pass %0d, miscorrect then pass %0d", cover_retry_pass,
             cover_miscorrect_then_pass);
    $display("cycles with 4+ event sources %0d, done+decode same job %0d, abort+event same job %0d",
             cover_busy_sources, cover_done_decode_same_job, cover_abort_same_job);
    for (int stream = 0; stream < STREAMS; stream++) begin
      $display("stream %0d back-to-back senses %0d", stream, cover_back_to_back[stream]);
      if (cover_back_to_back[stream] == 0) fail("no back-to-back senses");
    end
    for (int status = 0; status <= 4; status++) begin
      if (cover_status[status] == 0) fail($sformatf("status %0d never seen", status));
    end
    if (cover_status[ST_HOST_WRITE_ERR] == 0) fail("host write error never seen");
    for (int stage = int'(STAGE_WAIT); stage <= int'(STAGE_ANY); stage++) begin
      if (cover_stage[stage] == 0) fail($sformatf("abort stage %0d never seen", stage));
    end
    if (ENTERPRISE && cover_cut_wide == 0) fail("no retry cut by the wide need");
    if (cover_cut_narrow == 0) fail("no retry cut by the narrow need");
    if (cover_stop_default == 0 || cover_start_soft == 0) fail("a flag was never seen");
    $display("soft reads of 3 %0d of 7 %0d, 7 by weight %0d, 3 by budget though wide %0d",
             cover_soft_size[3], cover_soft_size[7], cover_soft_wide_weight,
             cover_soft_narrow_budget);
    $display("soft status OK %0d UNC %0d CM %0d NAND %0d HWE %0d", cover_soft_status[0],
             cover_soft_status[1], cover_soft_status[2], cover_soft_status[4],
             cover_soft_status[6]);
    $display("start at soft: none %0d, 3 %0d, 7 %0d", cover_start_soft_size[0],
             cover_start_soft_size[3], cover_start_soft_size[7]);
    $display(
      "soft aborts wait %0d sense %0d decode %0d checked %0d write %0d any %0d, mid group %0d",
      cover_soft_abort_stage[STAGE_WAIT], cover_soft_abort_stage[STAGE_SENSE],
      cover_soft_abort_stage[STAGE_DECODE], cover_soft_abort_stage[STAGE_CHECKED],
      cover_soft_abort_stage[STAGE_WRITE], cover_soft_abort_stage[STAGE_ANY],
      cover_soft_abort_mid_group);
    if (cover_soft_size[3] == 0 || (ENTERPRISE && cover_soft_size[7] == 0))
      fail("a soft group size never seen");
    if (!ENTERPRISE && cover_soft_size[7] != 0) fail("7 senses in the client build");
    if (ENTERPRISE && (cover_soft_wide_weight == 0 || cover_soft_narrow_budget == 0)) begin
      fail("the wide rule was not exercised both ways");
    end
    for (int status = 0; status <= 2; status++) begin
      if (cover_soft_status[status] == 0) fail($sformatf("soft status %0d never seen", status));
    end
    if (cover_soft_nand == 0 || cover_soft_status[ST_HOST_WRITE_ERR] == 0)
      fail("soft error outcomes not seen");
    if (cover_start_soft_size[0] == 0 || cover_start_soft_size[3] == 0
        || (ENTERPRISE && cover_start_soft_size[7] == 0)) begin
      fail("a start-at-soft case never seen");
    end
    for (int stage = int'(STAGE_WAIT); stage <= int'(STAGE_WRITE); stage++) begin
      if (cover_soft_abort_stage[stage] == 0)
        fail($sformatf("soft abort stage %0d never seen", stage));
    end
    if (cover_soft_abort_mid_group == 0) fail("no abort in the middle of a soft group");
    if (cover_retry_pass == 0 || cover_miscorrect_then_pass == 0) fail("no pass after a retry");
    if (cover_busy_sources == 0 || cover_done_decode_same_job == 0 || cover_abort_same_job == 0) begin
      fail("same-cycle events not seen");
    end
    $display("time-outs %0d: jobs cut %0d, stopped before a sense %0d, cut and aborted %0d, cycles with a clear refused %0d",
             cover_fault_entries, cover_fault_cut, cover_fault_stopped, cover_fault_aborted,
             cover_fault_refused);
    if (cover_fault_entries == 0 || cover_fault_cut == 0 || cover_fault_stopped == 0
        || cover_fault_refused == 0) begin
      fail("time-out cases not reached");
    end
    if (!reset_done) fail("no reset in mid-traffic");
    $display("dropped at reset %0d", dropped);
    if (completed + dropped != submitted) fail("jobs lost");
    if (errors != 0) begin
      $fatal(1, "FAIL %0d errors", errors);
    end
    $display("TB PASS streams %0d", STREAMS);
    finished = 1'b1;
  end

endmodule
