`verilator_config
// Lint waivers, each with its reason

// Packages hold the constants of every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*pkg/*_pkg.sv"
