`verilator_config
// The SRAM simulation models come with the PDK and are not held to our lint rules
lint_off -file "*/sg13g2_sram/verilog/*"
lint_off -rule MULTIDRIVEN -file "*/sg13g2_sram/verilog/*"
