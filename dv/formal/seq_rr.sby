[tasks]
width3 prove
width4 prove
width5 prove
width8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
width3: read_slang grl_seq_rr.sv grl_seq_rr_formal.sv --top grl_seq_rr_formal -G WIDTH=3
width4: read_slang grl_seq_rr.sv grl_seq_rr_formal.sv --top grl_seq_rr_formal -G WIDTH=4
width5: read_slang grl_seq_rr.sv grl_seq_rr_formal.sv --top grl_seq_rr_formal -G WIDTH=5
width8: read_slang grl_seq_rr.sv grl_seq_rr_formal.sv --top grl_seq_rr_formal -G WIDTH=8
cover: read_slang grl_seq_rr.sv grl_seq_rr_formal.sv --top grl_seq_rr_formal -G WIDTH=4
prep -top grl_seq_rr_formal

[files]
repo/rtl/seq/grl_seq_rr.sv
repo/dv/formal/grl_seq_rr_formal.sv
