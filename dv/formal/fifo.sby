[tasks]
depth1 prove
depth2 prove
depth3 prove
depth4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth1: read_slang grl_fifo.sv grl_fifo_formal.sv --top grl_fifo_formal -G DEPTH=1
depth2: read_slang grl_fifo.sv grl_fifo_formal.sv --top grl_fifo_formal -G DEPTH=2
depth3: read_slang grl_fifo.sv grl_fifo_formal.sv --top grl_fifo_formal -G DEPTH=3
depth4: read_slang grl_fifo.sv grl_fifo_formal.sv --top grl_fifo_formal -G DEPTH=4
cover: read_slang grl_fifo.sv grl_fifo_formal.sv --top grl_fifo_formal -G DEPTH=3
prep -top grl_fifo_formal

[files]
repo/rtl/common/grl_fifo.sv
repo/dv/formal/grl_fifo_formal.sv
