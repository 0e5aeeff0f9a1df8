`verilator_config
// one file holds several packages of constants; unused ones are kept for the builds that use them
lint_off -rule UNUSEDPARAM -file "*/grl_pkg.sv"
