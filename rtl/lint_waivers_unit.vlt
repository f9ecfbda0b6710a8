// Lint waivers for units linted alone

`verilator_config

// A unit alone uses only part of the shared package. Unused package
// parameters are still found in the mbp_top build, which omits this file.
lint_off -rule UNUSEDPARAM -file "*rtl/mbp_pkg.sv"
