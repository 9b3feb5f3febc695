// Lint waivers of the Levee-USBL top

`verilator_config

// Keep the Levee-TDOA solver and record constants of the shared package,
// which the Levee-USBL build does not use
lint_off -rule UNUSEDPARAM -file "*/lv_pkg.sv" -match "*Parameter is not used: 'T_FIX'*"
lint_off -rule UNUSEDPARAM -file "*/lv_pkg.sv" -match "*Parameter is not used: 'T_SOLVE_MAX'*"
lint_off -rule UNUSEDPARAM -file "*/lv_pkg.sv" -match "*Parameter is not used: 'COORD_FRAC'*"
lint_off -rule UNUSEDPARAM -file "*/lv_pkg.sv" -match "*Parameter is not used: 'ST_*"

