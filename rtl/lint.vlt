`verilator_config
// Lint waivers, each with its reason

// Outputs that a parent does not need are left open by name on purpose (for example the write arbiter's wlast, which the port guard regenerates)
lint_off -rule PINCONNECTEMPTY

// The stage units are not integrated into the core yet, so their start, context and AXI client signals have no reader
lint_off -rule UNUSEDSIGNAL -file "*amv_core.v"
