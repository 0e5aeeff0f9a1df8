[tasks]
soft prove
hard prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
soft: read_slang grl_pkg.sv grl_disp_pkg.sv grl_disp_bank.sv grl_disp_bank_formal.sv --top grl_disp_bank_formal -G SOFT=1
hard: read_slang grl_pkg.sv grl_disp_pkg.sv grl_disp_bank.sv grl_disp_bank_formal.sv --top grl_disp_bank_formal -G SOFT=0
cover: read_slang grl_pkg.sv grl_disp_pkg.sv grl_disp_bank.sv grl_disp_bank_formal.sv --top grl_disp_bank_formal -G SOFT=1
prep -top grl_disp_bank_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/disp/grl_disp_pkg.sv
repo/rtl/disp/grl_disp_bank.sv
repo/dv/formal/grl_disp_bank_formal.sv
