`verilator_config

// TESTBENCH STYLE
// Testbench files hold classes and helpers whose names differ from the file name
lint_off -rule DECLFILENAME -file "dv/*"
// Testbenches and checkers look only at the signals that matter to them
lint_off -rule UNUSEDSIGNAL -file "dv/*"
// Test parameters are shared by tests that need only some of them
lint_off -rule UNUSEDPARAM -file "dv/*"
// Stimulus is driven with blocking assignments away from the clock edge
lint_off -rule BLKSEQ -file "dv/*"
// A testbench clock starts from its declaration and then toggles in its own process
lint_off -rule PROCASSINIT -file "dv/*"
// Checkers use the reset in disable iff while the flops take it asynchronously
lint_off -rule SYNCASYNCNET -file "dv/*"

// SHARED DEFINITIONS
// The package holds the definitions of both builds, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "rtl/common/sal_pkg.sv"

// RESET SYNCHRONIZER
// The release flops are cleared asynchronously and shift the release synchronously, which is the synchronizer's purpose
lint_off -rule SYNCASYNCNET -file "rtl/common/sal_reset_sync.sv"

// TOP-LEVEL BENCH
// The tests call the environment's start(), and Verilator takes RTL arguments of that name as hiding it
lint_off -rule VARHIDDEN -file "rtl/*" -match "*hides declaration in upper scope: 'start'"
