// Lint waivers for the testbench and the unit benches, each with its reason
`verilator_config

// The models of the benches keep their own state (queues, scoreboards, counters and block locals) in blocking
// assignments that the same process reads back within the edge. Turning them into nonblocking ones means
// restructuring each model, which has not been done, so the rule stays off in dv/ and the count is a known issue.
lint_off -rule BLKSEQ -file "*dv/*"

// Bench arithmetic runs in int and longint and compares or stores into narrower DUT fields on purpose
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// Benches leave DUT outputs and struct fields that a given test does not check unread
lint_off -rule UNUSEDSIGNAL -file "*dv/*"

// Bench variables start from their declared value and are then updated by their process
lint_off -rule PROCASSINIT -file "*dv/*"

// Scoreboard counters such as errors are raised by every checking process
lint_off -rule MULTIDRIVENPROC -file "*dv/*"

// The bench reset is driven by the stimulus process and read both by the DUT's asynchronous reset and by the
// bench's clocked models
lint_off -rule SYNCASYNCNET -file "*dv/*"

// Stimulus signals are cleared by a bench's start-up sequence and later driven by its clocked driver, which never
// runs before the start-up sequence ends
lint_off -rule MULTIDRIVEN -file "*dv/*"
