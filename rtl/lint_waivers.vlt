`verilator_config
// Lint waivers for the shipped RTL, each with its reason in a comment above it

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/smo_*pkg.sv"
