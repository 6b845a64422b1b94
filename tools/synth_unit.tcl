# Unit synthesis for layout
# Arguments: project folder, output folder, top module, file list, constraints,
# then NAME=VALUE parameters of the top

set root [lindex $argv 0]
set out [lindex $argv 1]
set top [lindex $argv 2]
set file_list [lindex $argv 3]
set sdc [lindex $argv 4]
set param_words [lrange $argv 5 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the slow corner and the macros, macros last
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]
}
set macro_libs {}
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# Collect the sources of the unit and the macro tiles
set sources {}
set list [open $root/$file_list]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir*" $line] || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $root/$line
}
close $list
lappend sources $root/rtl/common/bw_ram_sp_tiles.v $root/rtl/common/bw_ram_1r1w_tiles.v

set params {}
foreach word $param_words {
  lappend params -parameter $word
}

# Elaborate at the layout size
read_rtl -top $top -include $root/rtl -define BW_SRAM_MACROS=1 {*}$params {*}$sources

# Keep every macro the RAM wrappers place, read or not, so that the layout and
# the equivalence reference hold the same macros
set_design_rules -same_polarity -keep_macros
link_design $top
read_sdc $sdc

# Write the reference for the equivalence check before anything is optimised
file mkdir $out/ref
write_reference -findings $out/ref/$top.found $out/ref/$top.ref.v

synthesize -effort medium -stages $out/stages
report_design_area
report_memories
report_wns -max
report_tns -max
report_worst_slack -max
report_checks -path_count 5 -format end
write_netlist -flat $out/$top.v
