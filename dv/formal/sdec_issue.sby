# the column hazard and the limits at 2 columns and a fifo of 2 words, rows of at most 2 edges;
# the issued rows with a prefetch queue of 2 to a depth of 20 cycles, where abc pdr did not
# finish in 5 minutes
[tasks]
hazard prove check0
limits prove check1
rows bmc check2
cover_hazard cover check0
cover_limits cover check1
cover_rows cover check2

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
check0: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_sdec_issue.sv grl_sdec_issue_formal.sv --top grl_sdec_issue_formal -G CHECK=0
check1: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_sdec_issue.sv grl_sdec_issue_formal.sv --top grl_sdec_issue_formal -G CHECK=1
check2: read_slang grl_pkg.sv grl_sdec_pkg.sv grl_keep_reg.sv grl_sdec_issue.sv grl_sdec_issue_formal.sv --top grl_sdec_issue_formal -G CHECK=2 -G PREFETCH=2
prep -top grl_sdec_issue_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/sdec/grl_sdec_pkg.sv
repo/rtl/common/grl_keep_reg.sv
repo/rtl/sdec/grl_sdec_issue.sv
repo/dv/formal/grl_sdec_issue_formal.sv
