`verilator_config

// The shared package holds the constants of every unit.
lint_off -rule UNUSEDPARAM -file "*/lv_pkg.sv"

// The interface takes clk and rst_n for the units, and uses neither itself.
lint_off -rule UNUSEDSIGNAL -file "*/lv_fpe_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*/lv_fpe_if.sv" -match "*'rst_n'*"

// The checker keeps fifteen cycles of history for the long latency.
lint_off -rule TICKCOUNT -file "*/lv_fpe_checker.sv"
