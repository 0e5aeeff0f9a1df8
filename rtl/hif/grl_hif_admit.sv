module grl_hif_admit
  import grl_pkg::*;
  import grl_hif_pkg::*;
#(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,

    // fetched descriptors in ring order
    input  logic      desc_valid,
    input  hif_desc_t desc,
    output logic      desc_ready,

    input  logic [RING_IDX_W-1:0] sq_mask,
    input  logic                  sq_clear,
    output logic [RING_IDX_W-1:0] sq_head,

    // code table
    input  logic      ct_hif_active_bank,
    output code_ref_t hif_ct_rec_ref,
    // only valid and geometry used
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_rec_t ct_hif_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      hif_ct_job_start_valid,
    output logic      hif_ct_job_start_bank,

    // tag table
    input  logic      [  TAGS-1:0] tag_busy,
    output logic                   admit,
    output logic                   admit_pass,
    output logic      [ TAG_W-1:0] admit_tag,
    output tag_info_t              admit_info,
    output logic      [BASE_W-1:0] admit_buf_base,

    // sequencer
    output logic     hif_seq_job_valid,
    output seq_job_t hif_seq_job,
    input  logic     seq_hif_job_ready,

    // encode jobs
    output logic       enc_admit_valid,
    output enc_entry_t enc_admit_job,
    input  logic       enc_admit_room,

    // immediate completions, after job completions of the same cycle
    input  logic      fail_room,
    input  logic      seq_hif_cpl_valid,
    output logic      fail_valid,
    output cpl_item_t fail_item
);

  // record fields that admission uses
  typedef struct packed {
    logic  valid;
    geom_t geom;
  } admit_rec_t;

  logic desc_valid_s1;
  hif_desc_t desc_s1;
  logic desc_valid_s2;
  hif_desc_t desc_s2;
  logic job_valid_s3;
  seq_job_t job_s3;
  logic [RING_IDX_W-1:0] sq_head_q;

  // record lookup
  logic lookup_bank_q;
  logic lookup_code_hit_q;
  logic lookup_again_q;
  code_ref_t ref_s2;
  admit_rec_t answer_rec;
  logic answer_hit;
  logic held_valid_s2;
  logic held_bank_s2;
  admit_rec_t held_rec_s2;
  logic held_hit;
  logic rec_ready;
  admit_rec_t rec_s2;

  logic tag_in_use;
  logic is_encode;
  logic invalid;
  logic bad_code;
  logic pass;
  logic job_slot_free;
  logic load_s1;
  logic load_s2;
  status_e fail_status;

  // the code table answers the reference of the previous cycle, normally that of the descriptor
  // now entering the check stage, and the answer is held while that descriptor waits
  // a descriptor whose record came from a bank that is no longer active is looked up again
  assign ref_s2 = '{bank: ct_hif_active_bank, code: desc_s2.code};
  assign answer_rec = '{
          valid: ct_hif_rec.valid,
          geom: '{
              z512: ct_hif_rec.z512,
              n_cols: ct_hif_rec.n_cols,
              m_rows: ct_hif_rec.m_rows,
              shorten: ct_hif_rec.shorten
          }
      };
  assign answer_hit = lookup_code_hit_q && (lookup_bank_q == ct_hif_active_bank);
  assign held_hit = held_valid_s2 && (held_bank_s2 == ct_hif_active_bank);
  assign rec_ready = answer_hit || held_hit;
  assign rec_s2 = answer_hit ? answer_rec : held_rec_s2;

  // descriptor checks in priority order
  // an encode job has no stream, retry count or budget to check
  assign tag_in_use = tag_busy[desc_s2.tag];
  assign is_encode = (desc_s2.opcode == OP_ENCODE);
  assign invalid = ((desc_s2.opcode != OP_READ) && !is_encode)
      || (!is_encode && ((32'(desc_s2.stream) >= STREAMS)
      || (desc_s2.retries > RETRY_W'(RETRY_MAX)) || (desc_s2.budget == '0)))
      || (desc_s2.buf_addr[BASE_LSB-1:0] != '0);
  assign bad_code = !rec_s2.valid;
  assign pass = !tag_in_use && !invalid && !bad_code;

  always_comb begin
    if (tag_in_use) begin
      fail_status = ST_TAG_IN_USE;
    end else if (invalid) begin
      fail_status = ST_INVALID_DESC;
    end else begin
      fail_status = ST_BAD_CODE;
    end
  end

  assign job_slot_free = !job_valid_s3 || seq_hif_job_ready;
  assign admit = desc_valid_s2 && rec_ready
      && (pass ? (is_encode ? enc_admit_room : job_slot_free) : (fail_room && !seq_hif_cpl_valid));
  assign admit_pass = admit && pass;
  assign load_s2 = !desc_valid_s2 || admit;
  assign load_s1 = !desc_valid_s1 || load_s2;
  assign desc_ready = load_s1;

  // lookup stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s1 <= 1'b0;
    end else if (load_s1) begin
      desc_valid_s1 <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1 && desc_valid) begin
      desc_s1 <= desc;
    end
  end

  // the looked-up code comes from flops, so no admission decision reaches the code table
  assign hif_ct_rec_ref.bank = ct_hif_active_bank;
  assign hif_ct_rec_ref.code = lookup_again_q ? desc_s2.code : desc_s1.code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_bank_q <= 1'b0;
      lookup_code_hit_q <= 1'b0;
      lookup_again_q <= 1'b0;
    end else begin
      lookup_bank_q <= hif_ct_rec_ref.bank;
      // the code is compared a cycle early, which leaves the bank as the only late term of a hit
      lookup_code_hit_q <= (hif_ct_rec_ref.code == (load_s2 ? desc_s1.code : desc_s2.code));
      lookup_again_q <= desc_valid_s2 && !rec_ready && !lookup_again_q;
    end
  end

  // check stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s2 <= 1'b0;
    end else if (load_s2) begin
      desc_valid_s2 <= desc_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2 && desc_valid_s1) begin
      desc_s2 <= desc_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_s2 <= 1'b0;
    end else if (load_s2) begin
      held_valid_s2 <= 1'b0;
    end else if (answer_hit) begin
      held_valid_s2 <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!load_s2 && answer_hit) begin
      held_bank_s2 <= ct_hif_active_bank;
      held_rec_s2  <= answer_rec;
    end
  end

  // ring head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_head_q <= '0;
    end else if (sq_clear) begin
      sq_head_q <= '0;
    end else if (admit) begin
      sq_head_q <= (sq_head_q + 1'b1) & sq_mask;
    end
  end

  // job offered to the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_s3 <= 1'b0;
    end else if (job_slot_free) begin
      job_valid_s3 <= admit_pass && !is_encode;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_pass && !is_encode) begin
      job_s3.tag <= desc_s2.tag;
      job_s3.code <= ref_s2;
      job_s3.stream <= desc_s2.stream;
      job_s3.page_type <= desc_s2.page_type;
      job_s3.wl_group <= desc_s2.wl_group;
      job_s3.flag_stop_default <= desc_s2.flag_stop_default;
      job_s3.flag_start_soft <= desc_s2.flag_start_soft;
      job_s3.flag_soft_wide <= desc_s2.flag_soft_wide;
      job_s3.flag_soft_widest <= desc_s2.flag_soft_widest;
      job_s3.page_addr <= desc_s2.page_addr;
      job_s3.retries <= desc_s2.retries;
      job_s3.budget <= desc_s2.budget;
      job_s3.soft_center <= desc_s2.soft_center;
      job_s3.geom <= rec_s2.geom;
    end
  end

  always_comb begin
    fail_item = '0;
    fail_item.req.tag = desc_s2.tag;
    fail_item.req.status = fail_status;
    fail_item.req.step = STEP_NONE;
    fail_item.cookie = desc_s2.cookie;
  end

  assign fail_valid = admit && !pass;

  assign enc_admit_valid = admit_pass && is_encode;
  assign enc_admit_job.tag = desc_s2.tag;
  assign enc_admit_job.code = ref_s2;
  assign enc_admit_job.geom = rec_s2.geom;
  assign enc_admit_job.buf_base = desc_s2.buf_addr[AXI_ADDR_W-1:BASE_LSB];

  assign hif_ct_job_start_valid = admit_pass;
  assign hif_ct_job_start_bank = ct_hif_active_bank;

  assign admit_tag = desc_s2.tag;
  assign admit_info.cookie = desc_s2.cookie;
  assign admit_info.bank = ct_hif_active_bank;
  assign admit_buf_base = desc_s2.buf_addr[AXI_ADDR_W-1:BASE_LSB];

  assign sq_head = sq_head_q;
  assign hif_seq_job_valid = job_valid_s3;
  assign hif_seq_job = job_s3;

endmodule
