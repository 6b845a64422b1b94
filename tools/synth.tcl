# Synthesis of bw_top at one size
# Arguments: project folder, output folder, size name, then NAME=VALUE
# parameters of the top as the Makefile gives them for that size

set root [lindex $argv 0]
set out [lindex $argv 1]
set size [lindex $argv 2]
set param_words [lrange $argv 3 end]
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]
}
set macro_libs [glob $lib_dir/fakeram7_2048x39.lib $lib_dir/fakeram7_256x256.lib $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_128x64.lib]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# Read the design with the macros behind the RAM wrappers
set sources {}
set list [open $root/rtl/bw_top.f]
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
read_rtl -top bw_top -include $root/rtl -define BW_SRAM_MACROS=1 {*}$params {*}$sources
set_design_rules -same_polarity
link_design bw_top
read_sdc $root/syn/bw_top.sdc

synthesize -effort high -stages $out/stages
report_design_area
report_memories
report_wns -max
report_tns -max
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 5 -format end
write_netlist $out/bw_top.$size.v
