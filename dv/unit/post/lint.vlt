`verilator_config

// The shared package holds constants and helpers for every unit
lint_off -rule UNUSEDPARAM -file "*/blr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/blr_pkg.sv" -match "*function variable*"
