// the code table's checker reads internal nets beside its registers (the data register's accept,
// the RAM writes, the load's RAM enables), which the netlist does not keep by name and flop probes
// cannot rebuild, so no checker is bound at gate level
module grl_ct_bind;
endmodule
