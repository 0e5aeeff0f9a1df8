module grl_comb_intake
  import grl_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT_W = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic      seq_comb_sense_valid,
    input  nand_req_t seq_comb_req,
    output logic      comb_seq_sense_ready,
    output logic      sense_take,

    input logic                     queue_push_ready,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic                     data_ready_normal,

    output logic      nand_req_valid,
    input  logic      nand_req_ready,
    output nand_req_t nand_req,
    input  logic      nand_data_valid,
    input  logic      nand_data_ready,

    input  logic [NAND_TIMEOUT_W-1:0] hif_comb_timeout,
    input  logic                      hif_comb_fault_clear,
    output logic                      stream_fault,
    output logic                      limit_reached,
    output logic                      req_offered,
    output logic [NAND_TIMEOUT_W-1:0] stall_count
);

  logic ports_up_q;
  logic req_valid_q;
  nand_req_t req_q;

  logic [NAND_TIMEOUT_W-1:0] stall_count_q;
  logic stall_at_limit;
  logic stall_counted;
  logic stream_transfer;
  logic req_outstanding;
  logic limit_reached_q;
  logic fault_q;

  // ports stay closed until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_up_q <= 1'b0;
    end else begin
      ports_up_q <= 1'b1;
    end
  end

  // sense intake and request register
  // no sense is taken once the limit is reached, so every request taken is seen on the port
  assign comb_seq_sense_ready = ports_up_q && !req_valid_q && queue_push_ready && !limit_reached_q
      && !fault_q;
  assign sense_take = seq_comb_sense_valid && comb_seq_sense_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (fault_q) begin
      req_valid_q <= 1'b0;
    end else if (sense_take) begin
      req_valid_q <= 1'b1;
    end else if (nand_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sense_take) begin
      req_q <= seq_comb_req;
    end
  end

  // entering fault withdraws an offered request
  assign nand_req_valid = req_valid_q && !fault_q;
  assign nand_req = req_q;

  // stall counter
  // the offered request is the youngest queue entry, so a request is outstanding only when the
  // queue holds more than that one
  // a cycle with the data channel held not ready is this block's stall and does not count, even
  // with a request on offer
  assign req_outstanding = (queue_count > QUEUE_COUNT_W'(req_valid_q));
  assign stream_transfer = (nand_req_valid && nand_req_ready)
      || (nand_data_valid && nand_data_ready);
  assign stall_counted = !fault_q && !stream_transfer && data_ready_normal
      && ((nand_req_valid && !nand_req_ready) || (req_outstanding && !nand_data_valid));
  assign stall_at_limit = (stall_count_q >= hif_comb_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (!stall_counted) begin
      stall_count_q <= '0;
    end else if (!stall_at_limit) begin
      stall_count_q <= stall_count_q + 1'b1;
    end
  end

  // fault entry, registered twice to keep the compare off the beat path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_reached_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      limit_reached_q <= stall_at_limit && !fault_q;
      if (fault_q) begin
        fault_q <= !hif_comb_fault_clear;
      end else if (limit_reached_q) begin
        fault_q <= 1'b1;
      end
    end
  end

  assign stream_fault  = fault_q;
  assign limit_reached = limit_reached_q;
  assign req_offered   = req_valid_q;
  assign stall_count   = stall_count_q;

endmodule
