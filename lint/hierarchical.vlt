`verilator_config

// HIERARCHICAL BLOCKS
// The top-level bench verilates the receiver once and reuses it for all 21 instances
hier_block -module "sal_receiver_top"

// The tracker's package is used only inside the receiver block, so the model around it leaves it unused
lint_off -rule UNUSEDPARAM -file "rtl/receiver/sal_tracker_pkg.sv"

// TESTS VERILATED WITH THE DESIGNS
// The tests print microseconds from the 64-bit cycle count by a 32-bit constant
lint_off -rule WIDTHEXPAND -file "dv/tests/sal_test_*.svh" -match "*'CYCLES_PER_US' generates 32 bits*"
// The scheduler's function argument shares its name with the environment's target table
lint_off -rule VARHIDDEN -file "rtl/source/sal_sched.sv" -match "*hides declaration in upper scope: 'target'"
