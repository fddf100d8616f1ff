`verilator_config
// Waivers for testbench and checker code under dv/ only, never for rtl/

// Testbench modules sit in tb_<name>.sv files and checkers in *_sva.sv files
lint_off -rule DECLFILENAME -file "dv/*"

// Checkers take whole buses and use a few bits, and testbenches keep spare locals
lint_off -rule UNUSEDSIGNAL -file "dv/*"
lint_off -rule UNUSEDPARAM -file "dv/*"
lint_off -rule UNDRIVEN -file "dv/*"

// Reference models mix int arithmetic with narrow vectors on purpose
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"

// Stimulus is driven with blocking assignments between clock edges
lint_off -rule INITIALDLY -file "dv/*"
lint_off -rule BLKSEQ -file "dv/*"
lint_off -rule PROCASSINIT -file "dv/*"

// Checkers sample rst_n both in disable iff and in their scoreboard reset
lint_off -rule SYNCASYNCNET -file "dv/*"
