// Lint waivers for Verilator, each with its reason

`verilator_config

// Package constants serve many units, and no single top uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The disable iff of every assertion samples rst_ni, which Verilator counts as
// a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET
