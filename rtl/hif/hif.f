rtl/hif/grl_hif_pkg.sv
rtl/hif/grl_hif_tables.sv
rtl/hif/grl_hif_regs.sv
rtl/hif/grl_hif_fetch.sv
rtl/hif/grl_hif_admit.sv
rtl/hif/grl_hif_tags.sv
rtl/hif/grl_hif_cpl.sv
rtl/hif/grl_hif_wr.sv
rtl/hif/grl_hif_axi_wr.sv
rtl/hif/grl_hif_axi_rd.sv
rtl/hif/grl_hif_enc_rd.sv
rtl/hif/grl_hif_enc_wr.sv
rtl/hif/grl_hif_enc.sv
rtl/hif/grl_hif.sv
