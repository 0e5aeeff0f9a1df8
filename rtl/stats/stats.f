rtl/stats/grl_stats_stream.sv
rtl/stats/grl_stats.sv
