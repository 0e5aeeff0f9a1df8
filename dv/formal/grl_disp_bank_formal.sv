module grl_disp_bank_formal
  import grl_pkg::*;
  import grl_disp_pkg::*;
#(
    parameter bit SOFT = 1'b1,
    parameter int unsigned RELEASE_BOUND = 6
) (
    input logic clk,

    input logic [DEC_BANKS-1:0] dec_bank_free,

    input logic                  load_grant_valid,
    input logic [DEC_BANK_W-1:0] load_grant_bank,
    input logic [     TAG_W-1:0] load_grant_tag,
    input logic                  load_grant_abort,

    input logic                  load_sent_valid,
    input logic [DEC_BANK_W-1:0] load_sent_bank,
    input logic                  load_sent_last,
    input logic                  load_sent_error,

    input logic             seq_disp_abort_valid,
    input logic [TAG_W-1:0] seq_disp_abort_tag,

    input logic      dec_done_valid,
    input dec_done_t dec_done,
    input logic      done_take,
    input logic      dec_cmd_ready,
    input logic      drain_end_valid
);

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic        [DEC_BANKS-1:0]            bank_grantable;
  logic                                   done_drain;
  decode_res_t                            done_report;
  logic                                   dec_cmd_valid;
  dec_cmd_t                               dec_cmd;
  bank_state_e [DEC_BANKS-1:0]            bank_state;
  logic        [DEC_BANKS-1:0][TAG_W-1:0] bank_tag;

  grl_disp_bank #(
      .SOFT(SOFT)
  ) u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_bank_free       (dec_bank_free),
      .bank_grantable      (bank_grantable),
      .load_grant_valid    (load_grant_valid),
      .load_grant_bank     (load_grant_bank),
      .load_grant_tag      (load_grant_tag),
      .load_grant_abort    (load_grant_abort),
      .load_sent_valid     (load_sent_valid),
      .load_sent_bank      (load_sent_bank),
      .load_sent_last      (load_sent_last),
      .load_sent_error     (load_sent_error),
      .seq_disp_abort_valid(seq_disp_abort_valid),
      .seq_disp_abort_tag  (seq_disp_abort_tag),
      .dec_done_valid      (dec_done_valid),
      .dec_done            (dec_done),
      .done_drain          (done_drain),
      .done_take           (done_take),
      .done_report         (done_report),
      .dec_cmd_valid       (dec_cmd_valid),
      .dec_cmd             (dec_cmd),
      .dec_cmd_ready       (dec_cmd_ready),
      .drain_end_valid     (drain_end_valid),
      .bank_state          (bank_state),
      .bank_tag            (bank_tag)
  );

  // the dispatcher and the decoder as grl_disp_sva checks them
  logic drain_any;

  assign drain_any = bank_state[0] == BANK_DRAIN || bank_state[1] == BANK_DRAIN;

  always_comb begin
    if (rst_n) begin
      grant_to_grantable : assume (!load_grant_valid || bank_grantable[load_grant_bank]);
      load_to_filling : assume (!load_sent_valid || bank_state[load_sent_bank] == BANK_FILL);
      done_for_decoding : assume (!dec_done_valid || bank_state[dec_done.bank] == BANK_BUSY);
      take_offered : assume (!done_take || dec_done_valid);
      one_drain : assume (!(done_take && done_drain) || !drain_any);
    end
  end

  // time in release, per bank, leaving out cycles in which the decoder holds off a command
  logic [DEC_BANKS-1:0][3:0] release_age_q;

  for (genvar b = 0; b < DEC_BANKS; b++) begin : g_bank
    logic grant_hit;
    logic taken;

    assign grant_hit = load_grant_valid && load_grant_bank == DEC_BANK_W'(b);
    assign taken = done_take && dec_done.bank == DEC_BANK_W'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_age_q[b] <= '0;
      end else if (bank_state[b] != BANK_RELEASE) begin
        release_age_q[b] <= '0;
      end else if (!(dec_cmd_valid && !dec_cmd_ready) && release_age_q[b] != 4'hf) begin
        release_age_q[b] <= release_age_q[b] + 1'b1;
      end
    end

    logic                    past_valid_q;
    bank_state_e             past_state_q;
    logic        [TAG_W-1:0] past_tag_q;
    logic                    past_grant_q;
    logic        [TAG_W-1:0] past_grant_tag_q;
    logic                    past_stopped_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        past_valid_q <= 1'b0;
        past_state_q <= BANK_FREE;
        past_tag_q <= '0;
        past_grant_q <= 1'b0;
        past_grant_tag_q <= '0;
        past_stopped_q <= 1'b0;
      end else begin
        past_valid_q <= 1'b1;
        past_state_q <= bank_state[b];
        past_tag_q <= bank_tag[b];
        past_grant_q <= grant_hit;
        past_grant_tag_q <= load_grant_tag;
        past_stopped_q <= taken && dec_done.stopped;
      end
    end

    always_comb begin
      if (rst_n) begin
        state_legal :
        assert (bank_state[b] inside {BANK_FREE, BANK_FILL, BANK_BUSY, BANK_RELEASE, BANK_DRAIN});

        // one owner from grant to free
        owner_kept :
        assert (!(past_valid_q && past_state_q != BANK_FREE
            && bank_state[b] != BANK_FREE) || bank_tag[b] == past_tag_q);
        owned_only_by_grant :
        assert (!(past_valid_q && past_state_q == BANK_FREE
            && bank_state[b] != BANK_FREE) || (past_grant_q && bank_tag[b] == past_grant_tag_q));
        grant_taken :
        assert (!(past_valid_q && past_grant_q)
            || (bank_state[b] == BANK_FILL && bank_tag[b] == past_grant_tag_q));

        // a stopped decode is released, and a released bank is free within the bound
        stopped_released :
        assert (!(past_valid_q && past_stopped_q) || bank_state[b] == BANK_RELEASE);
        release_bounded : assert (release_age_q[b] < 4'(RELEASE_BOUND));
      end
    end

    always_comb begin
      if (rst_n) begin
        stopped_released_seen : cover (past_stopped_q && release_age_q[1-b] != '0);
      end
    end
  end

  // the bound is reached by the last bank, whose commands go after the others'
  always_comb begin
    if (rst_n) begin
      longest_release : cover (release_age_q[DEC_BANKS-1] == 4'(RELEASE_BOUND - 1));
    end
  end

endmodule
