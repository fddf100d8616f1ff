# Gate netlists of the checked comparator and adder for stuck-at fault simulation

set primitives {rsf_seqcmp_chk rsf_tsadd_chk}

# The datapath scope cuts at the multiplexer outputs. The mux scope cuts at
# the vector table and the test select, so it also holds the multiplexer.
set scopes {
  datapath {w:operand_a w:operand_b}
  mux      {w:test_active w:vector_row}
}

foreach top $primitives {
  foreach {scope cut} $scopes {
    yosys design -reset
    yosys read_slang -f rtl/lib.f --top $top
    yosys hierarchy -check -top $top
    yosys proc
    yosys flatten
    yosys opt_clean

    # keep only the cone of the functional outputs
    yosys expose -input {*}$cut
    yosys delete -output o:err o:tv_done
    yosys opt_clean
    yosys select -set used o:* %ci*
    yosys delete -input i:* @used %d
    yosys opt_clean

    # simple gates that kyupy simulates natively
    yosys synth -flatten -noabc -top $top
    yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
    yosys opt_clean -purge
    yosys check -assert
    yosys select -assert-none t:\$_DFF* t:\$_SDFF* t:\$_DLATCH*
    yosys stat
    yosys write_verilog -noattr -noexpr build/faultsim/${top}_${scope}.v
  }
}
