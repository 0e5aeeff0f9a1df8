module grl_comb_table_check (
    input logic clk,
    input logic rst_n,
    input logic table_load,
    input logic table_use
);

  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (table_load) begin
      loaded_q <= 1'b1;
    end
  end

  // a soft column's llrs are taken from the table only after a group has loaded it
  always_comb begin
    if (rst_n && table_use) begin
      assert (loaded_q);
    end
  end

endmodule

bind grl_comb grl_comb_table_check u_table_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .table_load(beat_take && head_center && (beat_q == '0)),
    .table_use (valid_s1 && meta_s1.final_pass && meta_s1.soft_read)
);
