`verilator_config

// Package constants serve every unit and build; each build uses only some.
lint_off -rule UNUSEDPARAM -file "*/chn_acl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/chn_ext_pkg.sv"

// The synchronizer output is the asynchronous reset of every other flop,
// which is what a reset synchronizer is for.
lint_off -rule SYNCASYNCNET -file "*/chn_reset_sync.sv"
