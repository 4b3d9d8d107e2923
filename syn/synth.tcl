set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set corner typ_1p20V_25C
set stdcell $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
set macros [glob $pdk/sg13g2_sram/lib/*_$corner.lib]

foreach lib $macros {
  yosys read_liberty -lib $lib
}
yosys read_liberty -lib $stdcell
yosys read_slang -DSYNTHESIS -DFLM_SRAM_MACROS -f rtl/flm_top.f -f rtl/flm_macros.f --top flm_top
yosys hierarchy -check -top flm_top
yosys synth -top flm_top -flatten
yosys dfflibmap -liberty $stdcell
yosys abc -liberty $stdcell
yosys opt_clean
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys setundef -zero
yosys splitnets -ports
yosys opt_clean

set stat_args [list -liberty $stdcell]
foreach lib $macros {
  lappend stat_args -liberty $lib
}
yosys tee -o $build/synth/area.txt stat {*}$stat_args
yosys write_verilog -noattr $build/synth/flm_top.v
