yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set cell_lib $::env(SYNTH_CELL_LIB)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

foreach lib [concat [list $cell_lib] $::env(SYNTH_MACRO_LIBS)] {
  read_liberty -lib $lib
}

# The block is built from the unit netlists, so its units are black boxes here.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach stub $::env(SYNTH_BLACKBOXES) {
    read_verilog -lib $stub
  }
}
read_slang -DSYNTHESIS -DDBD_SRAM_MACROS --ignore-assertions -Irtl/include \
  -f $::env(SYNTH_FILELIST) --top $top
hierarchy -check -top $top

# GENERIC SYNTHESIS
synth -top $top -flatten -noabc
opt_clean -purge
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*
check -assert

# MAPPING
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
# One delay-aware mapping pass, then buffering of high fanout nets and cell sizing, so the
# slow-corner slack is not dominated by unbuffered nets. The flow's own script repeats the
# restructuring five times and takes too long on the decoder.
set constr $out/abc.constr
set file [open $constr w]
puts $file "set_driving_cell sg13g2_buf_4"
puts $file "set_load 0.006"
close $file
dfflibmap -liberty $cell_lib {*}$dont_use_args
abc -script syn/abc.script -constr $constr \
  -D [expr {int($::env(SYNTH_PERIOD_NS) * 1000)}] -liberty $cell_lib {*}$dont_use_args
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero
# Port buses stay whole, so the top level links to the unit netlists as it instantiates them.
splitnets
insbuf -buf sg13g2_buf_1 A X
autoname
opt_clean -purge

tee -o $out/cells.txt stat -liberty $cell_lib
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# Port declarations only, read as a black box when the block is built
blackbox $top
select =$top
write_verilog -noattr -blackboxes -selected $out/ports.v
