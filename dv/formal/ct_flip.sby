[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang grl_pkg.sv grl_ram_1rw.sv grl_ct_load.sv grl_code_table.sv grl_ct_flip_formal.sv --top grl_ct_flip_formal
prep -top grl_ct_flip_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/common/grl_ram_1rw.sv
repo/rtl/ct/grl_ct_load.sv
repo/rtl/ct/grl_code_table.sv
repo/dv/formal/grl_ct_flip_formal.sv
