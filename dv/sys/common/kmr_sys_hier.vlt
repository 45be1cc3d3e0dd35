`verilator_config

// Each repeated unit is verilated once as a block of its own, because otherwise the code of every
// instance is kept. The socket block is a testbench module around kmr_top, since the checkers bound to
// a block would also land on the port-only wrapper that takes its place. The engine, home and remote
// trackers are blocks inside it, and their checkers connect ports only.
hier_block -module "kmr_sys_bridge"
hier_block -module "kmr_engine"
hier_block -module "kmr_home"
hier_block -module "kmr_remote"
