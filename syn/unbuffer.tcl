# Remove the buffers of a synthesized netlist for zero-delay gate-level simulation.
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [glob $pdk/sg13g2_sram/lef/RM_IHPSG13_*.lef] {
  read_lef $lef
}
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $::env(GL_IN)
link_design $::env(GL_TOP)
remove_buffers
write_verilog $::env(GL_OUT)
exit
