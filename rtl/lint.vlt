`verilator_config
// Lint waivers for the shipped RTL, each with its reason
