`verilator_config
// Waivers for the shipped build, each with its reason.

// The synchronizer's stages are cleared by the unsynchronized reset and its
// last stage releases the registers that drive the asynchronous reset pins
// downstream, which is the purpose of the module.
lint_off -rule SYNCASYNCNET -file "*/amr_reset_sync.sv"

// The packages hold the specification's constants for the design and the
// testbenches alike, so some are read only by testbenches.
lint_off -rule UNUSEDPARAM -file "*/amr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/amr_seq_pkg.sv"
