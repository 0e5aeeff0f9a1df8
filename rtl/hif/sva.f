rtl/hif/grl_hif_sva.sv
rtl/hif/grl_hif_admit_sva.sv
rtl/hif/grl_hif_fetch_sva.sv
rtl/hif/grl_hif_tables_sva.sv
rtl/hif/grl_hif_cpl_sva.sv
rtl/hif/grl_hif_enc_sva.sv
rtl/hif/grl_hif_job_sva.sv
rtl/hif/grl_hif_bus_sva.sv
rtl/bind/grl_hif_bind.sv
rtl/bind/grl_hif_job_bind.sv
