[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang grl_pkg.sv grl_disp_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_disp_obuf.sv grl_disp_obuf_own_formal.sv --top grl_disp_obuf_own_formal
prep -top grl_disp_obuf_own_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/disp/grl_disp_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/disp/grl_disp_obuf.sv
repo/dv/formal/grl_disp_obuf_own_formal.sv
