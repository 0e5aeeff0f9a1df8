`verilator_config
// testbenches and models are not counted, so they are built without counters
coverage_off -file "dv/*"
