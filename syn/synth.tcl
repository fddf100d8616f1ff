# Yosys synthesis to IHP SG13G2 at the slow corner, SRAM macros as blackboxes.
# RSF_TOP and RSF_FILELIST pick another top and file list (for example one primitive).
yosys -import

set top rsf_top
set filelist rtl/rsf.f
if {[info exists ::env(RSF_TOP)]} { set top $::env(RSF_TOP) }
if {[info exists ::env(RSF_FILELIST)]} { set filelist $::env(RSF_FILELIST) }

set ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set stdlib $ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
source syn/macros.tcl

read_liberty -lib $stdlib
foreach macro $rsf_macros {
  read_liberty -lib $ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}

read_slang -D RSF_SRAM_MACROS -f $filelist --top $top
hierarchy -check -top $top
synth -top $top -flatten
dfflibmap -liberty $stdlib
abc -D 15625 -liberty $stdlib
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero
splitnets -ports
opt_clean -purge
check
tee -o build/synth/${top}_area.rpt stat -liberty $stdlib
write_verilog -noattr -noexpr -nohex -nodec build/synth/${top}.v
