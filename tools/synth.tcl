# Synthesis of a Dipolog-ISP block for ASAP7 at the slow corner
# Words: repository root, output folder, "reference" to write only the
# equivalence reference of the current RTL (or "netlist"), and the top
# (dpl_top unless given)

set root [lindex $argv 0]
set out [lindex $argv 1]
set mode [lindex $argv 2]
set top [lindex $argv 3]
if {$top eq ""} {
  set top dpl_top
}

# File list and the units kept apart, so that area and cells are reported for each
array set file_list {
  dpl_top dpl_top.f
  dpl_cpd_top dpl_cpd.f
  dpl_hdr_top dpl_hdr.f
}
array set units {
  dpl_top {dpl_reg dpl_fe dpl_dms dpl_cal dpl_pol dpl_map dpl_sts dpl_dma}
  dpl_cpd_top {dpl_cpd_reg dpl_cpd_fe dpl_cpd_win dpl_cpd_interp dpl_cpd_stokes dpl_cpd_out}
  dpl_hdr_top {dpl_hdr_reg dpl_hdr_fe dpl_hdr_rd dpl_hdr_norm dpl_hdr_motion dpl_hdr_update dpl_hdr_wr dpl_hdr_out}
}
if {![info exists file_list($top)]} {
  puts "synth: unknown top $top"
  exit 1
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read the slow-corner cells, then the memory macros
set libraries {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libraries [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend libraries $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32
               fakeram7_128x64 fakeregfile_64x64 fakeregfile_128x64} {
  lappend libraries $lib_dir/$macro.lib
}
foreach library $libraries {
  read_liberty $library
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
read_list $root/rtl/$file_list($top)
read_rtl -top $top -include $root/rtl -define DPL_ASAP7_MACROS {*}$sources
set_keep_hierarchy {*}$units($top)
read_sdc $root/syn/dpl_top.sdc

# Write the reference and the libraries it needs, then stop
if {$mode eq "reference"} {
  write_reference -findings $out/ref_findings.txt $out/ref.v
  set handle [open $out/liberty.txt w]
  puts $handle [join $libraries "\n"]
  close $handle
  exit
}

set_thread_count 8

# Keep the inner stages as hints for the equivalence checker
synthesize -stages $out/stages

# Write the netlist and reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
