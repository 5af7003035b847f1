`verilator_config

// The package serves every unit, so each build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lh_pkg.sv"

// Bit-flip and peek tasks take a plain int index from the testbench.
lint_off -rule UNUSEDSIGNAL -file "*rtl/prim/lh_ram_*_model.sv" -match "*function variable*"

// Assertions are disabled by the asynchronous reset, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
