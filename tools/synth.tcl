# Synthesis of the full-size design for ASAP7 at the slow corner, with the units kept apart.
# Arguments: output folder, SDC file, design file list, and a unit to synthesize alone instead.
set out [lindex $argv 0]
set sdc [lindex $argv 1]
set file_list [lindex $argv 2]
set top [expr {[llength $argv] > 3 ? [lindex $argv 3] : "bv_vpu"}]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]
set_thread_count $threads

# LIBRARIES
# The first library sets the time unit (ps); the macros come last.
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend libs {*}[lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]]
}
lappend libs {*}[lsort [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]]
lappend libs $lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_128x64.lib
read_liberty {*}$libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set sources {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  set line [string trim [string map [list {${BV_ROOT}} $::env(BV_ROOT)] $line]]
  if {$line eq "" || [string match {+*} $line] || [string match {-*} $line]} {
    continue
  }
  lappend sources $line
}
close $fh
set units {bv_dispatch bv_sched bv_lane_seq bv_lane bv_perm bv_load bv_store bv_tlb bv_axi}
if {$top eq "bv_vpu"} {
  set_keep_hierarchy -ports {*}$units
}
read_rtl -top $top -include $::env(BV_ROOT)/rtl -define BV_ASAP7=1 {*}$sources
link_design $top
read_sdc $sdc

# A unit alone keeps its inner stages, which guide the equivalence check of its layout.
if {$top eq "bv_vpu"} {
  synthesize
} else {
  synthesize -stages $out/stages
}

# REPORTS
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -group_count 1000000 -format end > $out/endpoints.rpt
report_checks -path_count 5 > $out/worst_paths.rpt
report_checks -from [get_ports rst] -path_count 5 > $out/reset_paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_netlist $out/$top.v
