`verilator_config

// Line and branch points of the shipped RTL only: none in the testbench, the bound checkers or the RAM macro
// models. The covergroups of the testbench are counted all the same.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_chk.sv"
coverage_off -file "rtl/macros/*"

// The testbench adds int offsets to 64-bit addresses and ring pointers on purpose
lint_off -rule WIDTHEXPAND -file "dv/tb/*"
lint_off -rule WIDTHTRUNC -file "dv/tb/*"

// Only with line coverage: the counters inside the register decode function count as side effects of the case
// items that call it, which changes no value
lint_off -rule SIDEEFFECT -file "rtl/smo_jobq_regs.sv"

// tb_top sets the reset synchronizer's output flop to 1 when it starts at 0, by force and release
lint_off -rule MULTIDRIVEN -file "rtl/smo_rst_sync.sv" -match "*sync_q*"

// The multiples of the phase step are a chain of elements of one packed array, which the scheduler takes for a
// combinational loop. It settles the array by iterating, so we switch off only the warning.
lint_off -rule UNOPTFLAT -file "rtl/smo_idft_phase.sv" -match "*multiple*"
