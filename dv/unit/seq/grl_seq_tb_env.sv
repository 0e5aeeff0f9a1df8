module grl_seq_tb_env
  import grl_pkg::*;
#(
    parameter int unsigned STREAMS = 1,
    parameter int unsigned JOBS = 8000
) (
    output bit finished
);

  localparam bit ENTERPRISE = (STREAMS > 1);
  localparam int unsigned GROUP_MAX = ENTERPRISE ? SENSES_WIDEST : SENSES_NARROW;
  localparam int unsigned READS = RETRY_MAX + 1;
  localparam int unsigned SOFT_READ = READS;
  localparam int unsigned SENSE_SLOTS = 32;
  localparam int unsigned OUTBUFS = 2;
  localparam int unsigned HANG_LIMIT = 20000;

  // read outcomes of a script
  typedef enum int {
    NOT_CONVERGED,
    PASS,
    MISCORRECT,
    NAND_ERR,
    LIMIT_PASS
  } outcome_e;

  // directed job shapes, ahead of the random jobs
  typedef enum int {
    PLAN_RANDOM,
    PLAN_GRID,
    PLAN_START,
    PLAN_SATURATE,
    PLAN_ABORT,
    PLAN_NAND,
    PLAN_TIMEOUT,
    PLAN_KINDS
  } plan_e;

  typedef struct {
    plan_e kind;
    int page;
    int budget;
    int retries;
    int weight;
    int asked;
    bit asked_wide;
    int center;
  } plan_t;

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
    plan_e kind;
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
    // -1 or +1 where a 15-sense offset was clipped, -2 or +2 where a 3/7-sense offset wrapped
    int expected_clip[SENSE_SLOTS];
    int flow[$];
    plan_t plan;
    int soft_size;
    bit soft_wide_by_weight;
    bit soft_widest_by_weight;
    // the request that puts its stream into a time-out, -1 for none
    int fault_at_sense;
    cpl_req_t expected;
    // observed
    int issued;
    logic [VOFFSET_W-1:0] seen_offset[SENSE_SLOTS];
    int seen_pos[SENSE_SLOTS];
    int seen_size[SENSE_SLOTS];
    bit seen_soft[SENSE_SLOTS];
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
  plan_t directed[$];
  int directed_total;
  int directed_count[PLAN_KINDS];
  int job_total;
  int reset_at_job;

  // grid run: the directed jobs of a plan file alone, each written to a dump with its senses
  bit grid_run;
  string grid_plan;
  int dump_file;
  int dumped;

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
  int cover_soft_size[SENSES_MAX+1];
  int cover_soft_status[10];
  int cover_soft_wide_weight;
  int cover_soft_narrow_budget;
  int cover_start_soft_size[SENSES_MAX+1];
  int cover_widest_weight;
  int cover_widest_to_wide;
  int cover_widest_to_narrow;
  int cover_between_to_narrow;
  int cover_cut_widest;
  int cover_start_widest[SENSES_MAX+1];
  int cover_clip_low;
  int cover_clip_high;
  int cover_wrap;
  int cover_widest_abort_mid_group;
  int cover_widest_nand_mid_group;
  int cover_fault_mid_group[SENSES_MAX+1];
  int cover_plan_checked[PLAN_KINDS];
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
  bit [STREAMS-1:0] fault_force;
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
  // page 1 has its widest threshold below the wide one, page 2 keeps the reset value, and
  // page 3 asks for 15 senses at any weight above zero but never for 7
  initial begin
    for (int unsigned page = 0; page < PAGE_TYPES; page++) begin
      for (int unsigned k = 0; k < READS; k++) begin
        hif_seq_page_cfg[page].offsets[k] = VOFFSET_W'($urandom);
      end
      hif_seq_page_cfg[page].soft_step   = VOFFSET_W'($urandom);
      hif_seq_page_cfg[page].widest_step = VOFFSET_W'($urandom);
    end
    hif_seq_page_cfg[0].wide_threshold = SYN_WEIGHT_W'(150);
    hif_seq_page_cfg[1].wide_threshold = SYN_WEIGHT_W'(400);
    hif_seq_page_cfg[2].wide_threshold = SYN_WEIGHT_W'(0);
    hif_seq_page_cfg[3].wide_threshold = SYN_WEIGHT_W'(8191);
    hif_seq_page_cfg[0].widest_threshold = SYN_WEIGHT_W'(600);
    hif_seq_page_cfg[1].widest_threshold = SYN_WEIGHT_W'(300);
    hif_seq_page_cfg[2].widest_threshold = WIDEST_THRESHOLD_RESET;
    hif_seq_page_cfg[3].widest_threshold = SYN_WEIGHT_W'(0);
    hif_seq_page_cfg[0].soft_step = VOFFSET_W'(20);
    hif_seq_page_cfg[0].widest_step = VOFFSET_W'(20);
    hif_seq_page_cfg[1].soft_step = VOFFSET_W'(255);
    hif_seq_page_cfg[1].widest_step = VOFFSET_W'(255);
    hif_seq_page_cfg[2].widest_step = VOFFSET_W'(0);
  end

  `include "grl_seq_tb_model.svh"

  `include "grl_seq_tb_jobs.svh"

  `include "grl_seq_tb_check.svh"

  // host interface rule: an abort is dropped once the completion is offered
  assign hif_seq_abort_valid = abort_req_valid && in_flight[abort_req_tag]
                               && !(seq_hif_cpl_valid && seq_hif_cpl.tag == abort_req_tag);
  assign hif_seq_abort_tag = abort_req_tag;

  `include "grl_seq_tb_drive.svh"

  initial begin
    finished = 1'b0;
    grid_run = $value$plusargs("seq_grid=%s", grid_plan);
    open_dump();
    make_directed();
    directed_total = directed.size();
    job_total = directed_total + (grid_run ? 0 : JOBS);
    reset_at_job = directed_total + JOBS / 2;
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
    dump_page_cfg();

    // one reset in mid-traffic, then the rest of the jobs
    if (!grid_run) begin
      wait (submitted >= reset_at_job);
      repeat (pick(1, 50)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      reset_done = 1'b1;
    end

    wait (submitted >= job_total);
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
    if (grid_run) begin
      check_plan();
    end else begin
      $display("status OK %0d UNC %0d CM %0d ABORT %0d NAND %0d HWE %0d", cover_status[0],
               cover_status[1], cover_status[2], cover_status[3], cover_status[4], cover_status[6]);
      $display(
          "abort stages wait %0d sense %0d decode %0d checked %0d write %0d any %0d ignored %0d",
          cover_stage[STAGE_WAIT], cover_stage[STAGE_SENSE], cover_stage[STAGE_DECODE],
          cover_stage[STAGE_CHECKED], cover_stage[STAGE_WRITE], cover_stage[STAGE_ANY],
          cover_abort_ignored);
      $display("budget cuts wide %0d narrow %0d, stop default %0d, start soft %0d", cover_cut_wide,
               cover_cut_narrow, cover_stop_default, cover_start_soft);
      $display("retry pass %0d, miscorrect then pass %0d", cover_retry_pass,
               cover_miscorrect_then_pass);
      $display(
          "cycles with 4+ event sources %0d, done+decode same job %0d, abort+event same job %0d",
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
      if (!ENTERPRISE && cover_soft_size[15] != 0) fail("15 senses in the client build");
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
      $display(
          "time-outs %0d: jobs cut %0d, stopped before a sense %0d, cut and aborted %0d, cycles with a clear refused %0d",
          cover_fault_entries, cover_fault_cut, cover_fault_stopped, cover_fault_aborted,
          cover_fault_refused);
      if (cover_fault_entries == 0 || cover_fault_cut == 0 || cover_fault_stopped == 0
          || cover_fault_refused == 0) begin
        fail("time-out cases not reached");
      end

      // 15-sense read
      $display(
          "soft reads of 15 %0d, by weight %0d, widest weight on 7 %0d and on 3 %0d, between on 3 %0d",
          cover_soft_size[15], cover_widest_weight, cover_widest_to_wide, cover_widest_to_narrow,
          cover_between_to_narrow);
      $display("retries cut by the 15-sense need %0d", cover_cut_widest);
      $display("start at soft asking 15: none %0d, 3 %0d, 7 %0d, 15 %0d", cover_start_widest[0],
               cover_start_widest[3], cover_start_widest[7], cover_start_widest[15]);
      $display("15-sense offsets clipped low %0d high %0d, 3/7-sense offsets wrapped %0d",
               cover_clip_low, cover_clip_high, cover_wrap);
      $display("15-sense groups: abort mid group %0d, nand error mid group %0d",
               cover_widest_abort_mid_group, cover_widest_nand_mid_group);
      $display("time-outs mid group: 3 %0d, 7 %0d, 15 %0d", cover_fault_mid_group[3],
               cover_fault_mid_group[7], cover_fault_mid_group[15]);
      $display(
          "directed jobs checked: grid %0d of %0d, start %0d of %0d, saturate %0d of %0d, nand %0d of %0d, time-out %0d of %0d",
          cover_plan_checked[PLAN_GRID], directed_count[PLAN_GRID], cover_plan_checked[PLAN_START],
          directed_count[PLAN_START], cover_plan_checked[PLAN_SATURATE],
          directed_count[PLAN_SATURATE], cover_plan_checked[PLAN_NAND], directed_count[PLAN_NAND],
          cover_plan_checked[PLAN_TIMEOUT], directed_count[PLAN_TIMEOUT]);
      for (int kind = int'(PLAN_GRID); kind < int'(PLAN_KINDS); kind++) begin
        if (kind != int'(PLAN_ABORT) && cover_plan_checked[kind] != directed_count[kind]) begin
          fail($sformatf(
               "directed jobs of kind %0d: %0d of %0d checked",
               kind,
               cover_plan_checked[kind],
               directed_count[kind]
               ));
        end
      end
      if (cover_start_widest[3] == 0 || cover_start_widest[0] == 0)
        fail("start at soft asking 15 never fell back");
      if (cover_wrap == 0) fail("no 3/7-sense offset wrapped");
      if (cover_fault_mid_group[GROUP_MAX] == 0) begin
        fail("no time-out in the middle of a group");
      end
      if (ENTERPRISE) begin
        if (cover_widest_weight == 0 || cover_widest_to_wide == 0 || cover_widest_to_narrow == 0
            || cover_between_to_narrow == 0) begin
          fail("the 15-sense width choice was not exercised every way");
        end
        if (cover_cut_widest == 0) fail("no retry cut by the 15-sense need");
        if (cover_start_widest[7] == 0 || cover_start_widest[15] == 0)
          fail("start at soft asking 15 not seen with 7 and 15");
        if (cover_clip_low == 0 || cover_clip_high == 0) fail("15-sense offsets never clipped");
        if (cover_widest_abort_mid_group == 0 || cover_widest_nand_mid_group == 0)
          fail("15-sense group not cut by an abort or a nand error");
      end

    end
    if (!grid_run && !reset_done) fail("no reset in mid-traffic");
    $display("dropped at reset %0d", dropped);
    if (completed + dropped != submitted) fail("jobs lost");
    if (dump_file != 0) begin
      $fdisplay(dump_file, "end %0d", dumped);
      $fclose(dump_file);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %0d errors", errors);
    end
    $display("TB PASS streams %0d", STREAMS);
    finished = 1'b1;
  end

endmodule
