`verilator_config

// the host memory and nand models keep their queues in program order within one clock event
lint_off -rule BLKSEQ -file "*dv/tb/*"

// the cycle count and the reset window count start from zero at time zero
lint_off -rule PROCASSINIT -file "*dv/tb/*"

// firmware tasks return status words that some callers do not need, and job indices are wider
// than the job table
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// rst_n resets the models asynchronously and is also sampled by the reset window check
lint_off -rule SYNCASYNCNET -file "*dv/tb/*"
