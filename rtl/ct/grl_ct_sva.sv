module grl_ct_sva
  import grl_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(TAGS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  hif_ct_reg_valid,
    input logic                  hif_ct_reg_write,
    input logic [APB_ADDR_W-1:0] hif_ct_reg_addr,
    input logic [APB_DATA_W-1:0] hif_ct_reg_wdata,
    input logic                  ct_hif_reg_ready,
    input logic                  ct_hif_reg_error,

    input logic      [15:0] hif_ct_sq_head,
    input logic      [15:0] hif_ct_sq_tail,
    input logic             ct_hif_active_bank,
    input code_ref_t        hif_ct_rec_ref,
    input code_rec_t        ct_hif_rec,
    input logic             hif_ct_job_start_valid,
    input logic             hif_ct_job_start_bank,
    input logic             hif_ct_job_end_valid,
    input logic             hif_ct_job_end_bank,

    input logic          [CT_CLIENTS-1:0] client_ct_load_valid,
    input ct_load_req_t  [CT_CLIENTS-1:0] client_ct_load_req,
    input logic          [CT_CLIENTS-1:0] ct_client_load_ready,
    input logic                           ct_client_beat_valid,
    input ct_load_beat_t                  ct_client_beat,
    input code_rec_t                      ct_client_rec,
    input logic                           ct_client_inval_valid,
    input logic                           ct_client_inval_bank,

    input logic                                  active_q,
    input logic                                  pending_q,
    input logic      [        15:0]              flip_point_q,
    input logic      [CT_BANKS-1:0][COUNT_W-1:0] count_q,
    input logic                                  bank_q,
    input logic                                  data_accept,
    input logic      [CT_BANKS-1:0]              regs_ram_use_s1,
    input logic      [CT_BANKS-1:0]              regs_ram_sel_s1,
    input logic      [CT_BANKS-1:0]              ram_write,
    input logic      [CT_BANKS-1:0]              load_ram_enable,
    input code_ref_t                             load_rec_ref,
    input logic                                  regs_rec_write_s1,
    input logic                                  regs_rec_bank_s1,

    input logic [CT_BANKS-1:0][CT_CODES-1:0][CT_REC_WORDS-1:0][CT_WORD_W-1:0] record_q
);

  // a register access may wait for the longest load plus its pipeline
  localparam int unsigned REG_WAIT_MAX = EDGE_MAX + 8;
  localparam int unsigned WAIT_W = $clog2(REG_WAIT_MAX + 2);

  logic flip_now;
  logic data_write;
  logic [CT_CLIENTS-1:0] open_q;
  logic [WAIT_W-1:0] wait_q;
  logic [EDGE_IDX_W-1:0] beat_last_index;
  logic beat_open;

  assign flip_now   = pending_q && (hif_ct_sq_head == flip_point_q);
  assign data_write = data_accept && hif_ct_reg_write;

  always_comb begin
    beat_open = 1'b0;
    for (int unsigned client = 0; client < CT_CLIENTS; client++) begin
      if (ct_client_beat.client == CT_CLIENT_W'(client)) begin
        beat_open = open_q[client];
      end
    end
  end

  always_comb begin
    if (ct_client_rec.edges == '0) begin
      beat_last_index = '0;
    end else if (ct_client_rec.edges > EDGE_CNT_W'(EDGE_MAX)) begin
      beat_last_index = EDGE_IDX_W'(EDGE_MAX - 1);
    end else begin
      beat_last_index = EDGE_IDX_W'(ct_client_rec.edges - 1'b1);
    end
  end

  // the counters below reset like the design, and disable iff samples the same reset
  /* verilator lint_off SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned client = 0; client < CT_CLIENTS; client++) begin
        if (ct_client_load_ready[client]) begin
          open_q[client] <= 1'b1;
        end else if (ct_client_beat_valid && ct_client_beat.last
                     && ct_client_beat.client == CT_CLIENT_W'(client)) begin
          open_q[client] <= 1'b0;
        end
      end
      if (hif_ct_reg_valid && !ct_hif_reg_ready) begin
        wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // bank state
  active_bank_output :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hif_active_bank == (active_q ^ flip_now));

  flip_only_at_point :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $changed(active_q) |-> $past(flip_now));

  // an empty ring moves the point of a pending flip to the head
  pending_held_until_flip :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !flip_now |=>
    pending_q && $stable(
      active_q
  ) && flip_point_q == ($past(
      hif_ct_sq_head == hif_ct_sq_tail
  ) ? $past(
      hif_ct_sq_head
  ) : $past(
      flip_point_q
  )));

  flip_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n) flip_now |=> !pending_q);

  // job counts
  for (genvar bank = 0; bank < CT_BANKS; bank++) begin : g_count
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[bank] <= COUNT_W'(TAGS));

    no_end_without_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      hif_ct_job_end_valid && hif_ct_job_end_bank == 1'(bank) |->
      count_q[bank] != '0 || (hif_ct_job_start_valid && hif_ct_job_start_bank == 1'(bank)));

    no_start_past_tags :
    assert property (@(posedge clk) disable iff (!rst_n)
      hif_ct_job_start_valid && hif_ct_job_start_bank == 1'(bank) |->
      count_q[bank] < COUNT_W'(TAGS) || (hif_ct_job_end_valid && hif_ct_job_end_bank == 1'(bank)));
  end

  // writes into the banks
  write_only_into_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n) data_write |->
    bank_q != active_q && !pending_q && count_q[bank_q] == '0);

  inval_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ct_client_inval_valid |-> $past(
      data_write
  ) && ct_client_inval_bank == $past(
      bank_q
  ));

  write_gives_inval :
  assert property (@(posedge clk) disable iff (!rst_n) data_write |=> ct_client_inval_valid);

  // a record write lands while its access is answered, so no register access reads the bank
  // first, and the bank is idle, so no lookup or load for a job reads it
  record_write_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rec_write_s1 |-> ct_hif_reg_ready);

  record_write_into_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rec_write_s1 |->
    regs_rec_bank_s1 != ct_hif_active_bank && !pending_q && count_q[regs_rec_bank_s1] == '0
    && !(ct_client_beat_valid && load_rec_ref.bank == regs_rec_bank_s1));

  for (genvar client = 0; client < CT_CLIENTS; client++) begin : g_record_load
    record_write_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n) regs_rec_write_s1 |->
      !(ct_client_load_ready[client] && client_ct_load_req[client].code.bank == regs_rec_bank_s1));
  end

  // register bus
  reg_ready_only_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hif_reg_ready |-> hif_ct_reg_valid);

  reg_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hif_reg_ready |=> !ct_hif_reg_ready);

  reg_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ct_hif_reg_error |-> ct_hif_reg_ready);

  reg_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(REG_WAIT_MAX));

  register_ram_access_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_ram_use_s1 & load_ram_enable) == '0);

  // a ram write takes the register address from the select that holds through reset
  register_ram_write_selected :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_write & ~regs_ram_sel_s1) == '0);

  grl_hs_sva #(
      .WIDTH(1 + APB_ADDR_W + APB_DATA_W)
  ) u_reg_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hif_ct_reg_valid),
      .ready  (ct_hif_reg_ready),
      .payload({hif_ct_reg_write, hif_ct_reg_addr, hif_ct_reg_wdata})
  );

  // load requests
  load_ready_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ct_client_load_ready));

  for (genvar client = 0; client < CT_CLIENTS; client++) begin : g_client
    load_ready_only_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      ct_client_load_ready[client] |-> client_ct_load_valid[client]);

    one_load_per_client :
    assert property (@(posedge clk) disable iff (!rst_n)
      ct_client_load_ready[client] |-> !open_q[client]);

    grl_hs_sva #(
        .WIDTH($bits(ct_load_req_t))
    ) u_load_hs (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (client_ct_load_valid[client]),
        .ready  (ct_client_load_ready[client]),
        .payload(client_ct_load_req[client])
    );
  end

  // beats
  beat_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ct_client_beat_valid));

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) ct_client_beat_valid |-> !$isunknown(
      ct_client_beat
  ));

  beat_for_open_load :
  assert property (@(posedge clk) disable iff (!rst_n) ct_client_beat_valid |-> beat_open);

  beat_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ct_client_beat_valid |->
    ct_client_beat.first == (ct_client_beat.index == '0));

  beat_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    ct_client_beat_valid && !ct_client_beat.last |=>
    ct_client_beat_valid && !ct_client_beat.first
    && ct_client_beat.index == $past(
      ct_client_beat.index
  ) + 1'b1 && ct_client_beat.client == $past(
      ct_client_beat.client
  ) && $stable(
      ct_client_rec
  ));

  beat_new_load_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ct_client_beat_valid || ct_client_beat.last |=>
    !ct_client_beat_valid || ct_client_beat.first);

  beat_last_at_edge_count :
  assert property (@(posedge clk) disable iff (!rst_n) ct_client_beat_valid |->
    ct_client_beat.last == (ct_client_beat.index == beat_last_index));

  // the registered lookup is never stale for the bank that admission uses
  hif_rec_current :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      hif_ct_rec_ref.bank
  ) == ct_hif_active_bank |-> ct_hif_rec == rec_decode(
      record_q[$past(hif_ct_rec_ref.bank)][$past(hif_ct_rec_ref.code)]
  ));

  /* verilator lint_on SYNCASYNCNET */

  // cover points
  cover_ct_flip :
  cover property (@(posedge clk) disable iff (!rst_n) ct_hif_active_bank != $past(
      ct_hif_active_bank
  ));

  cover_ct_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    hif_ct_reg_valid && ct_hif_reg_ready && hif_ct_reg_write && ct_hif_reg_error);

  cover_ct_invalidate :
  cover property (@(posedge clk) disable iff (!rst_n) ct_client_inval_valid);

endmodule
