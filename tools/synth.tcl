# Synthesis at the slow corner: gatesyn tools/synth.tcl TOP OUT_DIR SDC FILELIST [EXTRA_SDC]
# Reads the design from a file list (nested -f lists allowed), maps to ASAP7 RVT slow-corner cells and the
# register file macros, and writes the netlist, area, slack and every endpoint's worst path for synth_units.py.

lassign $argv top out_dir sdc file_list extra_sdc

proc read_file_list {path} {
  set files {}
  set handle [open $path]
  set words [split [read $handle]]
  close $handle
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {$word eq ""} {
      continue
    }
    if {$word eq "-f"} {
      set files [concat $files [read_file_list [lindex $words $index]]]
      incr index
    } else {
      if {![file exists $word]} {
        error "missing design file $word listed in $path"
      }
      lappend files $word
    }
  }
  return $files
}

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macro_libs [lmap name {fakeregfile_32x46 fakeregfile_64x64} {
  file join $lib_dir $name.lib
}]

file mkdir $out_dir
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 8}]

# Cells first, since the first library sets the time unit
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

read_rtl -top $top -define SYNTHESIS=1 -ignore_assertions {*}[read_file_list $file_list]
set_reset_inputs i_rst_n
link_design $top
read_sdc $sdc
if {$extra_sdc ne ""} {
  read_sdc $extra_sdc
}

synthesize -effort medium
write_verilog $out_dir/$top.v

report_design_area
report_cell_usage
report_memories

# At the period of the constraints, also if the period is ever freed
report_worst_slack -as_given
report_wns -as_given
report_tns -as_given
puts "worst path"
report_checks -path_count 1 -as_given

# The report stops silently at its count, so synth_units.py fails a list that reaches it
set endpoint_limit 1000000
puts "endpoints, at most $endpoint_limit"
report_checks -group_path_count $endpoint_limit -format end -as_given
puts "end of endpoints"
