`verilator_config

// The engines of all slices share one separately verilated model. Without it Verilator keeps a copy
// of the engine code for every instance, which takes the system builds past an hour. kmr_slice
// itself cannot be the block, because kmr_slice_chk connects nets inside it and the bind would also
// land on the port-only wrapper that Verilator puts in its place.
hier_block -module "kmr_engine"
