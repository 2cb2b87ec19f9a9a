# Timing of a routed unit at each corner

set design $::env(DESIGN)
set results [file normalize "build/pnr/$design/results/ihp-sg13g2/$design/base"]
set kit "$::env(PDK_ROOT)/ihp-sg13g2/libs.ref"

# Find the SRAM macros that the routed netlist instantiates
set handle [open "$results/6_final.v"]
set macros [lsort -unique [regexp -all -inline {RM_IHPSG13_\w+} [read $handle]]]
close $handle

# Read the cells and macros of both corners
define_corners slow fast
read_liberty -corner slow "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
read_liberty -corner fast "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib"
foreach macro $macros {
  read_liberty -corner slow "$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib"
  read_liberty -corner fast "$kit/sg13g2_sram/lib/${macro}_fast_1p32V_m55C.lib"
}

# Read the layout
read_verilog "$results/6_final.v"
link_design $design
read_sdc "$results/6_final.sdc"
read_spef "$results/6_final.spef"

# Report the worst setup and hold slack of each corner
foreach corner {slow fast} {
  puts "$design $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only
  puts "$design $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only
}

# List the ten latest endpoints at the slow corner
report_checks -path_delay max -scenes slow -group_path_count 10 -endpoint_path_count 1 -format end
