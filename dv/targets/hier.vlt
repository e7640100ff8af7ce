// Blocks that Verilator builds once and instantiates, for the target runs

`verilator_config

hier_block -module "nd_core"
hier_block -module "nd_column"
