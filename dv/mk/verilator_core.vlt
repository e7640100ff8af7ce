// Chip builds: the core as a hierarchical block

`verilator_config

hier_block -module "nd_core"

// The generated wrapper of the block has counters of its own, which belong to
// no source of ours
coverage_off -file "*/Vnd_core/nd_core.sv"
