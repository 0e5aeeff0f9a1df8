rtl/hdec/grl_hdec_copies.sv
rtl/hdec/grl_hdec_syndrome.sv
rtl/hdec/grl_hdec_flip.sv
rtl/hdec/grl_hdec_write.sv
rtl/hdec/grl_hdec_core.sv
rtl/hdec/grl_hdec_drain.sv
rtl/hdec/grl_hdec.sv
