`verilator_config

// the eight slices are one hierarchical block, so Verilator builds the slice once instead of once per instance
hier_block -module "dorl_slice"
