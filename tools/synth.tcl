# Synthesis of dpl_top for ASAP7 at the slow corner
# Words: repository root, output folder

set root [lindex $argv 0]
set out [lindex $argv 1]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, then the memory macros
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32
               fakeram7_128x64 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}

# Read the design from its file list
set sources {}
proc read_list {path} {
  global root sources
  set handle [open $path]
  foreach word [split [read $handle]] {
    if {$word eq ""} continue
    if {[string match "+incdir+*" $word]} continue
    if {$word eq "-f"} { set expect_list 1; continue }
    if {[info exists expect_list]} {
      unset expect_list
      read_list $root/$word
      continue
    }
    lappend sources $root/$word
  }
  close $handle
}
read_list $root/rtl/dpl_top.f
read_rtl -top dpl_top -include $root/rtl -define DPL_ASAP7_MACROS {*}$sources
# Keep the units apart, so that area and cells are reported for each
set_keep_hierarchy dpl_reg dpl_fe dpl_dms dpl_cal dpl_pol dpl_map dpl_sts dpl_dma
read_sdc $root/syn/dpl_top.sdc


set_thread_count 8
synthesize

# Write the netlist and reports
write_netlist $out/dpl_top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
