`verilator_config
// Lint waivers for the shipped RTL, each with its reason

// The include files hold constants for every unit, and each unit uses only a few
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'RSF_*"
// The behavioral RAM models have no state to reset, and rst_n serves the bank select of the macro tiling
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/rsf_ram_*.v" -match "*'rst_n'*"
