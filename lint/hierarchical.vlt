`verilator_config

// HIERARCHICAL BLOCKS
// The top-level bench verilates the receiver once and reuses it for all 21 instances
hier_block -module "sal_receiver_top"

// The tracker's package is used only inside the receiver block, so the model around it leaves it unused
lint_off -rule UNUSEDPARAM -file "rtl/receiver/sal_tracker_pkg.sv"
