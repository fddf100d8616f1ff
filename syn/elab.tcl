# Structural checks on the elaborated design. RSF_TOP and RSF_FILELIST pick
# another top and file list.
yosys -import

set top rsf_top
set filelist rtl/rsf.f
if {[info exists ::env(RSF_TOP)]} { set top $::env(RSF_TOP) }
if {[info exists ::env(RSF_FILELIST)]} { set filelist $::env(RSF_FILELIST) }

read_slang -f $filelist --top $top
hierarchy -check -top $top

# Tcl has its own proc
yosys proc

# We check right after proc because opt_clean drops a multiply driven wire
# once nothing reads it, such as a loop variable shared by two always blocks.
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# flat design
flatten
memory -nomap
opt_clean
check -assert
scc -select
select -assert-none %
