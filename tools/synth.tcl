# gatesyn script: synthesis of one build, with reports and the stages that
# guide eqcheck. The words after the script name are pairs of key and value:
#   top filelist params libs lefs rc sdc out threads dont_use tie_hi tie_lo
#   buffer
# params holds name=value words; libs lists the cell libraries first and the
# macro libraries last, since the first library sets the time unit.
set opt [dict merge {params {} lefs {} rc {} threads 1 dont_use {} mem_max_bits 4096} $argv]
foreach key {top filelist libs sdc out tie_hi tie_lo buffer} {
  if { ![dict exists $opt $key] } { error "synth.tcl: missing $key" }
}
set out [dict get $opt out]
file mkdir $out

# File lists: one source a line, -f for a nested list, // and # comments
proc read_list { path } {
  set files {}
  set in [open $path]
  set words [regsub -all -line {(//|#).*$} [read $in] {}]
  close $in
  while { [llength $words] } {
    set words [lassign $words word]
    if { $word eq "-f" } {
      set words [lassign $words nested]
      lappend files {*}[read_list $nested]
    } else {
      lappend files $word
    }
  }
  return $files
}

set_thread_count [dict get $opt threads]
read_liberty -dont_use [dict get $opt dont_use] {*}[dict get $opt libs]
foreach lef [dict get $opt lefs] { read_lef $lef }
if { [dict get $opt rc] ne "" } { flow_source [dict get $opt rc] }

set_tie_cells -per_port -z_outputs -high [dict get $opt tie_hi] -low [dict get $opt tie_lo]
set_port_buffer [lindex [dict get $opt buffer] 0]

# Registers keep the polarity of the source, so the equivalence check pairs
# them by name. Synchronous resets get a gate where the cells would
# otherwise keep an unknown value, so a four-state simulation of the
# netlist leaves reset known.
set_design_rules -same_polarity -no_loops
set_reset_inputs i_rst_n
set_reset_gates -where_needed
set_memory_limit [dict get $opt mem_max_bits]

set read_args [list -top [dict get $opt top] -ignore_assertions]
foreach param [dict get $opt params] { lappend read_args -parameter $param }
read_rtl {*}$read_args {*}[read_list [dict get $opt filelist]]

read_sdc [dict get $opt sdc]
synthesize -stages $out/stages

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 1000000 -format end > $out/endpoints.rpt
report_estimate > $out/estimate.rpt
report_worst_slack -max > $out/slack.rpt
report_memories > $out/memories.rpt
write_netlist $out/[dict get $opt top].v
