// Lint waivers, each under its reason

`verilator_config
