module grl_seq_sense
  import grl_pkg::*;
  import grl_seq_pkg::*;
#(
    parameter bit WIDEST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                        stream_fault,
    input logic       [      TAGS-1:0] ready_to_sense,
    input seq_entry_t [      TAGS-1:0] entry,
    input page_cfg_t  [PAGE_TYPES-1:0] page_cfg,

    // aborts still on their way into the table
    input logic             abort_valid_s1,
    input logic [TAG_W-1:0] abort_tag_s1,
    input logic             hif_seq_abort_valid,
    input logic [TAG_W-1:0] hif_seq_abort_tag,

    output logic [     TAGS-1:0] sense_pick,
    output logic [     TAGS-1:0] sense_cancel,
    output logic [     TAGS-1:0] sense_issue,
    output logic [VOFFSET_W-1:0] offset_value,
    output logic                 pipe_busy,

    output logic       seq_comb_sense_valid,
    output sense_req_t seq_comb_sense,
    input  logic       comb_seq_sense_ready
);

  // sense pairs of a 3- or 7-sense group, since a 15-sense group steps its offsets one by one
  localparam int unsigned PAIR_W = $clog2((SENSES_WIDE - 1) / 2 + 1);
  localparam logic [VOFFSET_W-1:0] VOFFSET_MIN = {1'b1, {(VOFFSET_W - 1) {1'b0}}};
  localparam logic [VOFFSET_W-1:0] VOFFSET_MAX = {1'b0, {(VOFFSET_W - 1) {1'b1}}};

  logic [TAGS-1:0] grant;
  logic [TAG_W-1:0] grant_index;
  logic grant_valid;

  logic pick_valid_s1;
  logic [TAG_W-1:0] pick_tag_s1;
  logic sense_valid_s2;
  sense_req_t sense_s2;

  logic load_s2;
  logic load_s1;
  logic drop_s1;
  logic drop_s2;
  logic fault_drop_s1;
  logic sense_take;
  logic aborted;
  logic aborted_s2;
  logic locked;
  logic [TAGS-1:0] request;
  logic [STEP_W-1:0] retry_step;
  logic [VOFFSET_W-1:0] retry_offset;
  logic [SENSE_POS_W-1:0] position;
  logic [PAIR_W-1:0] pair;
  logic [VOFFSET_W-1:0] distance;
  logic [VOFFSET_W-1:0] soft_step;
  logic [VOFFSET_W-1:0] group_step_s2;
  logic [VOFFSET_W-1:0] built_offset;
  logic widest_group;
  logic [VOFFSET_W-1:0] widest_offset;
  // the entry is read only for the fields of this port
  // verilator lint_off UNUSEDSIGNAL
  seq_entry_t picked;
  // verilator lint_on UNUSEDSIGNAL
  sense_req_t built;

  // round-robin pick in stage 1
  // a job aborted while its pick waits here is dropped, so no sense is offered for it after
  // the abort, and only a group's first sense is dropped because the combiner merges whole groups
  function automatic logic job_aborted(input logic [TAG_W-1:0] tag);
    return entry[tag].aborted || (abort_valid_s1 && (abort_tag_s1 == tag))
           || (hif_seq_abort_valid && (hif_seq_abort_tag == tag));
  endfunction

  assign aborted = job_aborted(pick_tag_s1);
  assign drop_s1 = pick_valid_s1 && aborted && (picked.picked == SENSE_POS_W'(1));

  // in fault the stage holding a sense drops it, the request stage first, one a cycle
  assign fault_drop_s1 = pick_valid_s1 && stream_fault && !sense_valid_s2;
  assign load_s2 = pick_valid_s1 && !drop_s1 && !stream_fault
                   && (!sense_valid_s2 || comb_seq_sense_ready);
  assign load_s1 = !pick_valid_s1 || load_s2 || drop_s1 || fault_drop_s1;
  assign sense_pick = grant & {TAGS{load_s1}};
  assign sense_cancel = ((drop_s1 || fault_drop_s1) ? (TAGS'(1) << pick_tag_s1) : '0)
                        | (drop_s2 ? (TAGS'(1) << sense_s2.req.tag) : '0);

  // a group under way keeps the stream until its last sense is picked
  assign locked = pick_valid_s1 && (picked.phase == PHASE_SENSE) && (picked.picked != '0);
  assign request = locked ? (ready_to_sense & (TAGS'(!drop_s1 && !fault_drop_s1) << pick_tag_s1))
                          : ready_to_sense;

  grl_seq_rr #(
      .WIDTH(TAGS)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (load_s1),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1 <= 1'b0;
    end else if (load_s1) begin
      pick_valid_s1 <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1 && grant_valid) begin
      pick_tag_s1 <= grant_index;
    end
  end

  // request built from the job table in stage 2
  // a sense counts once the combiner takes it, and one waiting here when its stream times out
  // is dropped, so the job never counts it
  // a group's first sense waiting here is also dropped when its job is aborted, and a next
  // position of the group in stage 1 is then dropped by the stage 1 rule a cycle later, once
  // this cancel has brought the picked count back to 1
  assign picked = entry[pick_tag_s1];
  assign sense_take = sense_valid_s2 && comb_seq_sense_ready;
  assign aborted_s2 = job_aborted(sense_s2.req.tag);
  assign drop_s2 = sense_valid_s2 && !comb_seq_sense_ready
                   && (stream_fault || (aborted_s2 && (sense_s2.req.position == '0)));
  assign sense_issue = sense_take ? (TAGS'(1) << sense_s2.req.tag) : '0;
  assign offset_value = sense_s2.req.voffset;
  assign pipe_busy = pick_valid_s1 || sense_valid_s2;

  // soft positions 2k - 1 and 2k sit k steps above and below the center
  assign position = picked.picked - SENSE_POS_W'(1);
  assign pair = PAIR_W'((position + SENSE_POS_W'(1)) >> 1);
  assign soft_step = page_cfg[picked.page_type].soft_step;
  assign distance = (pair[0] ? group_step_s2 : '0)
                    + (pair[1] ? {group_step_s2[VOFFSET_W-2:0], 1'b0} : '0);
  assign retry_step = picked.is_soft ? STEP_DEFAULT : picked.step;
  assign retry_offset = page_cfg[picked.page_type].offsets[retry_step];

  always_comb begin
    if (!picked.is_soft) begin
      built_offset = retry_offset;
    end else if (position == '0) begin
      built_offset = picked.center;
    end else if (widest_group) begin
      built_offset = widest_offset;
    end else if (position[0]) begin
      built_offset = picked.center + distance;
    end else begin
      built_offset = picked.center - distance;
    end
  end

  always_comb begin
    built = '0;
    built.req.tag = pick_tag_s1;
    built.req.page_addr = picked.page_addr;
    built.req.page_type = picked.page_type;
    built.req.wl_group = picked.wl_group;
    built.req.voffset = built_offset;
    built.req.position = position;
    built.req.group_size = picked.group_size;
    built.req.beats = (picked.geom.z512 ? PAGE_BEAT_W'({picked.geom.n_cols, 1'b0})
                                        : PAGE_BEAT_W'(picked.geom.n_cols))
                      - PAGE_BEAT_W'(picked.geom.shorten);
    built.code = picked.code;
    built.geom = picked.geom;
    built.is_soft = picked.is_soft;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_valid_s2 <= 1'b0;
    end else if (load_s2) begin
      sense_valid_s2 <= 1'b1;
    end else if (comb_seq_sense_ready || drop_s2) begin
      sense_valid_s2 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      sense_s2 <= built;
    end
  end

  // soft step of the group, taken with its center sense
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_step_s2 <= '0;
    end else if (load_s2 && (position == '0)) begin
      group_step_s2 <= soft_step;
    end
  end

  // 15-sense offsets
  // the sums above and below the center advance by one step per sense and are clipped only on
  // the way out, which relies on the group reaching stage 2 whole and in position order
  assign widest_group = WIDEST && (picked.group_size == GROUP_WIDEST);

  if (WIDEST) begin : g_widest
    logic [WIDEST_SUM_W-1:0] upper_s2;
    logic [WIDEST_SUM_W-1:0] lower_s2;
    logic [WIDEST_SUM_W-1:0] step_s2;
    logic [WIDEST_SUM_W-1:0] upper_next;
    logic [WIDEST_SUM_W-1:0] lower_next;
    logic load_widest;

    function automatic logic [VOFFSET_W-1:0] clip(input logic [WIDEST_SUM_W-1:0] value);
      logic [WIDEST_SUM_W-VOFFSET_W:0] high;
      high = value[WIDEST_SUM_W-1:VOFFSET_W-1];
      if ((high == '0) || (high == '1)) begin
        return value[VOFFSET_W-1:0];
      end
      return value[WIDEST_SUM_W-1] ? VOFFSET_MIN : VOFFSET_MAX;
    endfunction

    assign upper_next = upper_s2 + step_s2;
    assign lower_next = lower_s2 - step_s2;
    assign widest_offset = position[0] ? clip(upper_next) : clip(lower_next);
    assign load_widest = load_s2 && widest_group;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upper_s2 <= '0;
        lower_s2 <= '0;
        step_s2  <= '0;
      end else if (load_widest) begin
        if (position == '0) begin
          upper_s2 <= WIDEST_SUM_W'(signed'(picked.center));
          lower_s2 <= WIDEST_SUM_W'(signed'(picked.center));
          step_s2  <= WIDEST_SUM_W'(page_cfg[picked.page_type].widest_step);
        end else if (position[0]) begin
          upper_s2 <= upper_next;
        end else begin
          lower_s2 <= lower_next;
        end
      end
    end
  end else begin : g_no_widest
    assign widest_offset = '0;
  end

  assign seq_comb_sense_valid = sense_valid_s2;
  assign seq_comb_sense = sense_s2;

endmodule
