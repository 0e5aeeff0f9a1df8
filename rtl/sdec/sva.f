rtl/sdec/grl_sdec_sva.sv
rtl/sdec/grl_sdec_core_sva.sv
rtl/sdec/grl_sdec_layers_sva.sv
rtl/sdec/grl_sdec_banks_sva.sv
rtl/sdec/grl_sdec_ram_sva.sv
rtl/sdec/grl_sdec_issue_sva.sv
rtl/bind/grl_sdec_bind.sv
