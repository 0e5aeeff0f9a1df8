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
read_slang grl_pkg.sv grl_hif_pkg.sv grl_fifo.sv grl_ram_1r1w.sv grl_hif_admit.sv grl_hif_tags.sv grl_hif_cpl.sv grl_hif_job_formal.sv --top grl_hif_job_formal
prep -top grl_hif_job_formal

[files]
repo/rtl/common/grl_pkg.sv
repo/rtl/hif/grl_hif_pkg.sv
repo/rtl/common/grl_fifo.sv
repo/rtl/common/grl_ram_1r1w.sv
repo/rtl/hif/grl_hif_admit.sv
repo/rtl/hif/grl_hif_tags.sv
repo/rtl/hif/grl_hif_cpl.sv
repo/dv/formal/grl_hif_job_formal.sv
