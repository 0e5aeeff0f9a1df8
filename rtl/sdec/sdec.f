rtl/sdec/grl_sdec_pkg.sv
rtl/sdec/grl_sdec_copies.sv
rtl/sdec/grl_sdec_issue.sv
rtl/sdec/grl_sdec_kernel.sv
rtl/sdec/grl_sdec_aux.sv
rtl/sdec/grl_sdec_count.sv
rtl/sdec/grl_sdec_result.sv
rtl/sdec/grl_sdec_ram.sv
rtl/sdec/grl_sdec_slots.sv
rtl/sdec/grl_sdec_core.sv
rtl/sdec/grl_sdec_drain.sv
rtl/sdec/grl_sdec_banks.sv
rtl/sdec/grl_sdec.sv
