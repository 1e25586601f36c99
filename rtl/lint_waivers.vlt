`verilator_config
// Waivers for the shipped build, each with its reason.

// The synchronizer's last stage is the released reset that feeds the
// asynchronous reset pins downstream, which is the purpose of the module.
lint_off -rule SYNCASYNCNET -file "*/amr_reset_sync.sv"
