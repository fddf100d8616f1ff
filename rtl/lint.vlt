`verilator_config
// Lint waivers for the shipped RTL, each with its reason

// The include files hold constants for every unit, and each unit uses only a few
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'RSF_*"
