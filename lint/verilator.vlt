// Lint waivers, each with its reason
`verilator_config

// The package holds the constants of every unit and build, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*hsw_pkg.sv"

// The assertion macros name rst_ni in disable iff, which Verilator counts as a synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*hsw_format_ctrl.sv" -match "*'*core_rst_nq'*"

// An output left open by name is how an unused output is marked, so empty pin connections are deliberate
lint_off -rule PINCONNECTEMPTY

// The configuration struct carries the settings of every unit, and each unit reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'cfg_i'*"

// The grant's open sequence goes into the superblock header, which the allocator of this build does not write yet
lint_off -rule UNUSEDSIGNAL -file "*hsw_alloc_sb_open.sv" -match "*'sb_grant_i'\[63:0\]*"
