// Lint waivers, each under its reason

`verilator_config

// The Small build has no third channel, so its wrapper leaves the third
// channel's outputs of pml_top open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/top/pml_top_small.sv"
