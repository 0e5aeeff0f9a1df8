rtl/ct/grl_ct_load.sv
rtl/ct/grl_code_table.sv
