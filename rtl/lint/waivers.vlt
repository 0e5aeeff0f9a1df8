`verilator_config
// one file holds several packages of constants; unused ones are kept for the builds that use them
lint_off -rule UNUSEDPARAM -file "*/grl_pkg.sv"
// the synchronizer's last stage is the reset of every other flop, which is the point of it
lint_off -rule SYNCASYNCNET -file "*/grl_reset_sync.sv"
// per-pass weights leave the hard decoder for its testbench; no statistic counts them
lint_off -rule UNUSEDSIGNAL -file "*/grl_top.sv" -match "*hdec_iter*"
// per-iteration soft summaries leave the cores for their testbench; no statistic counts them
lint_off -rule UNUSEDSIGNAL -file "*/grl_top.sv" -match "*sdec_stat_iter*"
