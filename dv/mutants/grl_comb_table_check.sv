module grl_comb_table_check (
    input logic clk,
    input logic rst_n,
    input logic table_load,
    input logic table_use,
    input logic fault,
    input logic fault_clear
);

  logic loaded_q;
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (table_load) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (fault_clear) begin
      cleared_q <= 1'b1;
    end
  end

  // a soft column's llrs are taken from the table only after a group has loaded it
  always_comb begin
    if (rst_n && table_use) begin
      assert (loaded_q);
    end
  end

  // the cut of a page in fault still maps its final sense, and groups go on after a clear
  always_comb begin
    if (rst_n) begin
      cover (table_use && fault);
      cover (table_use && cleared_q && !fault);
    end
  end

endmodule

bind grl_comb grl_comb_table_check u_table_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_load (beat_take && head_center && (beat_q == '0)),
    .table_use  (valid_s1 && meta_s1.final_pass && meta_s1.soft_read),
    .fault      (stream_fault),
    .fault_clear(stream_fault && hif_comb_fault_clear)
);
