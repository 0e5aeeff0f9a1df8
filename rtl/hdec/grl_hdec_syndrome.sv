module grl_hdec_syndrome
  import grl_pkg::*;
(
    input logic clk,
    input logic clear,

    // writes of one slot
    input logic             write_valid0,
    input logic [ROW_W-1:0] write_row0,
    input logic [Z_MAX-1:0] write_data0,
    input logic             write_valid1,
    input logic [ROW_W-1:0] write_row1,
    input logic [Z_MAX-1:0] write_data1,

    // reads of one slot
    input  logic [ROW_W-1:0] read_row0,
    input  logic [ROW_W-1:0] read_row1,
    output logic [Z_MAX-1:0] read_data0,
    output logic [Z_MAX-1:0] read_data1,

    output logic [M_MAX-1:0][Z_MAX-1:0] syndrome
);

  logic [M_MAX-1:0][Z_MAX-1:0] syndrome_q;

  // cleared at the start of every decode, so no reset is needed
  for (genvar row = 0; row < M_MAX; row++) begin : g_row
    logic hit0;
    logic hit1;
    logic [Z_MAX-1:0] toggle;

    assign hit0   = write_valid0 && (write_row0 == ROW_W'(row));
    assign hit1   = write_valid1 && (write_row1 == ROW_W'(row));
    assign toggle = ({Z_MAX{hit0}} & write_data0) ^ ({Z_MAX{hit1}} & write_data1);

    always_ff @(posedge clk) begin
      if (clear) begin
        syndrome_q[row] <= '0;
      end else if (hit0 || hit1) begin
        syndrome_q[row] <= syndrome_q[row] ^ toggle;
      end
    end
  end

  assign read_data0 = syndrome_q[read_row0];
  assign read_data1 = syndrome_q[read_row1];
  assign syndrome   = syndrome_q;

endmodule
