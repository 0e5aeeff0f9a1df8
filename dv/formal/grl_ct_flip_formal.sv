module grl_ct_flip_formal
  import grl_pkg::*;
#(
    // rings of up to 8 entries; the code table compares indices for equality only
    localparam int unsigned RING_INDEX_W = 3
) (
    input logic clk,

    input logic                  reg_valid,
    input logic                  reg_write,
    input logic [APB_ADDR_W-1:0] reg_addr,
    input logic [APB_DATA_W-1:0] reg_wdata,

    input logic                    sq_admit,
    input logic                    sq_doorbell,
    input logic [RING_INDEX_W-1:0] sq_doorbell_tail,
    input logic                    sq_clear,
    input logic [RING_INDEX_W-1:0] sq_clear_mask,

    input code_ref_t rec_ref,
    input logic      job_start_valid,
    input logic      job_end_valid,
    input logic      job_end_bank,

    input logic         [CT_CLIENTS-1:0] load_valid,
    input ct_load_req_t [CT_CLIENTS-1:0] load_req
);

  localparam int unsigned COUNT_W = $clog2(TAGS + 1);
  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // submission ring as the host interface keeps it: firmware advances the tail without
  // overfilling the ring, admission advances the head up to the tail, and a ring size write
  // clears both and sets a new size
  logic [RING_INDEX_W-1:0] ring_head_q;
  logic [RING_INDEX_W-1:0] ring_tail_q;
  logic [RING_INDEX_W-1:0] ring_mask_q;
  logic [  SQ_INDEX_W-1:0] sq_head;
  logic [  SQ_INDEX_W-1:0] sq_tail;
  logic                    sq_cleared_q;

  assign sq_head = SQ_INDEX_W'(ring_head_q);
  assign sq_tail = SQ_INDEX_W'(ring_tail_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      ring_mask_q  <= '0;
      sq_cleared_q <= 1'b0;
    end else begin
      sq_cleared_q <= sq_clear;
      if (sq_clear) begin
        ring_head_q <= '0;
        ring_tail_q <= '0;
        ring_mask_q <= sq_clear_mask;
      end else begin
        if (sq_admit) begin
          ring_head_q <= (ring_head_q + 1'b1) & ring_mask_q;
        end
        if (sq_doorbell) begin
          ring_tail_q <= sq_doorbell_tail;
        end
      end
    end
  end

  logic                           reg_ready;
  logic          [APB_DATA_W-1:0] reg_rdata;
  logic                           reg_error;
  logic                           active_bank;
  code_rec_t                      rec;
  logic          [CT_CLIENTS-1:0] load_ready;
  logic                           beat_valid;
  ct_load_beat_t                  beat;
  code_rec_t                      client_rec;
  logic                           inval_valid;
  logic                           inval_bank;

  grl_code_table u_ct (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .hif_ct_reg_valid      (reg_valid),
      .hif_ct_reg_write      (reg_write),
      .hif_ct_reg_addr       (reg_addr),
      .hif_ct_reg_wdata      (reg_wdata),
      .ct_hif_reg_ready      (reg_ready),
      .ct_hif_reg_rdata      (reg_rdata),
      .ct_hif_reg_error      (reg_error),
      .hif_ct_sq_head        (sq_head),
      .hif_ct_sq_tail        (sq_tail),
      .ct_hif_active_bank    (active_bank),
      .hif_ct_rec_ref        (rec_ref),
      .ct_hif_rec            (rec),
      .hif_ct_job_start_valid(job_start_valid),
      .hif_ct_job_start_bank (active_bank),
      .hif_ct_job_end_valid  (job_end_valid),
      .hif_ct_job_end_bank   (job_end_bank),
      .client_ct_load_valid  (load_valid),
      .client_ct_load_req    (load_req),
      .ct_client_load_ready  (load_ready),
      .ct_client_beat_valid  (beat_valid),
      .ct_client_beat        (beat),
      .ct_client_rec         (client_rec),
      .ct_client_inval_valid (inval_valid),
      .ct_client_inval_bank  (inval_bank)
  );

  // register accesses as the host interface makes them, one at a time with the tail held
  logic                  access_q;
  logic                  reg_write_q;
  logic [APB_ADDR_W-1:0] reg_addr_q;
  logic [APB_DATA_W-1:0] reg_wdata_q;
  logic                  ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      reg_write_q <= 1'b0;
      reg_addr_q <= '0;
      reg_wdata_q <= '0;
      ready_q <= 1'b0;
    end else begin
      access_q <= reg_valid && !reg_ready;
      reg_write_q <= reg_write;
      reg_addr_q <= reg_addr;
      reg_wdata_q <= reg_wdata;
      ready_q <= reg_ready;
    end
  end

  // jobs in flight per bank, each admitted on the active bank
  logic [CT_BANKS-1:0][COUNT_W:0] jobs_q;
  logic [COUNT_W+1:0] jobs_total;

  assign jobs_total = (COUNT_W + 2)'(jobs_q[0]) + (COUNT_W + 2)'(jobs_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < CT_BANKS; bank++) begin
        jobs_q[bank] <= jobs_q[bank] + (COUNT_W + 1)'(job_start_valid && active_bank == 1'(bank))
            - (COUNT_W + 1)'(job_end_valid && job_end_bank == 1'(bank));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      access_held :
      assume (!access_q || (reg_valid && reg_write == reg_write_q
          && reg_addr == reg_addr_q && reg_wdata == reg_wdata_q));
      access_closed : assume (!ready_q || !reg_valid);
      // ring registers are written by other register accesses, one at a time
      ring_writes_apart : assume (!(reg_valid || access_q) || (!sq_doorbell && !sq_clear));
      ring_write_after_clear : assume (!sq_cleared_q || !sq_doorbell);
      admit_from_filled_ring : assume (!sq_admit || ring_head_q != ring_tail_q);
      doorbell_in_ring : assume (!sq_doorbell || (sq_doorbell_tail & ~ring_mask_q) == '0);
      doorbell_advances :
      assume (!sq_doorbell || ((sq_doorbell_tail - ring_head_q) & ring_mask_q)
          >= ((ring_tail_q - ring_head_q) & ring_mask_q));
      ring_size :
      assume (!sq_clear || (sq_clear_mask != '0 && (sq_clear_mask & (sq_clear_mask + 1'b1)) == '0));
      tags_bound_jobs : assume (!job_start_valid || jobs_total < (COUNT_W + 2)'(TAGS));
      end_of_job_in_flight : assume (!job_end_valid || jobs_q[job_end_bank] != '0);
    end
  end

  // flip requests seen at the port: pending from the response, effective at the recorded tail;
  // a ring size write abandons the ring, so the point moves to the cleared head in the cycle
  // after the write and the flip takes effect there
  logic flip_request;
  logic flip_taken;
  logic pending_q;
  logic [SQ_INDEX_W-1:0] point_q;
  logic bank_q;
  logic pending;
  logic [SQ_INDEX_W-1:0] point;
  logic pending_at_request_q;
  logic flip_due;

  assign flip_request = reg_valid && reg_write && reg_addr[CT_REG_SEL_LSB+:CT_REG_SEL_W] == CT_REG_CTRL
      && reg_wdata[CT_FLIP_BIT];
  assign flip_taken = flip_request && reg_ready && !reg_error;
  assign pending = pending_q || flip_taken;
  assign point = pending_q ? point_q : sq_tail;
  assign flip_due = pending && sq_head == point;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      point_q <= '0;
      bank_q <= 1'b0;
      pending_at_request_q <= 1'b0;
    end else begin
      if (flip_due) begin
        pending_q <= 1'b0;
        bank_q <= !bank_q;
      end else if (flip_taken) begin
        pending_q <= 1'b1;
        point_q   <= sq_tail;
      end else if (pending_q && sq_cleared_q) begin
        point_q <= '0;
      end
      if (!access_q) begin
        pending_at_request_q <= pending_q;
      end
    end
  end

  // a write's invalidation follows its acceptance by one cycle
  logic [CT_BANKS-1:0] bank_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_used_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < CT_BANKS; bank++) begin
        bank_used_q[bank] <= jobs_q[bank] != '0 || (job_start_valid && active_bank == 1'(bank))
            || active_bank == 1'(bank) || pending;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the active bank changes at the recorded tail only
      flip_at_point : assert (active_bank == (bank_q ^ flip_due));
      second_flip_refused : assert (!(flip_taken && pending_at_request_q));
      // the bank of a job in flight, the active bank and a pending flip's bank are never written
      used_bank_kept : assert (!inval_valid || !bank_used_q[inval_bank]);
    end
  end

  always_comb begin
    if (rst_n) begin
      flip_deferred : cover (flip_due && !flip_taken && sq_head != sq_tail);
      flip_on_empty_ring : cover (flip_due && flip_taken);
      flip_after_clear : cover (pending_q && sq_cleared_q && point_q != '0);
      flip_refused : cover (flip_request && reg_ready && reg_error && pending_q);
      idle_bank_written : cover (inval_valid && jobs_q[0] != '0 && jobs_q[1] == '0);
    end
  end

endmodule
