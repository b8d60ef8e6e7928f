# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR SDC LIBS DONT_USE PARAMETERS DEFINES THREADS [STAGES_DIR]
lassign $argv top file_list out_dir sdc libs dont_use parameters defines threads stages_dir

# file lists hold one source or option a line; nested lists are read relative to the current folder
proc read_file_list {path} {
  set sources {}
  set defines {}
  set includes {}
  set channel [open $path r]
  set words [regsub -all {(//|#)[^\n]*} [read $channel] {}]
  close $channel
  set words [regexp -all -inline {\S+} $words]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      lassign [read_file_list [lindex $words $i]] more_sources more_defines more_includes
      lappend sources {*}$more_sources
      lappend defines {*}$more_defines
      lappend includes {*}$more_includes
    } elseif {[string match "+define+*" $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match "-*" $word]} {
      error "unsupported option $word in $path"
    } else {
      lappend sources $word
    }
  }
  return [list $sources $defines $includes]
}

file mkdir $out_dir
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet $dont_use

lassign [read_file_list $file_list] sources list_defines includes
set options [list -top $top]
foreach define [concat $defines $list_defines] {
  lappend options -define [string trimright $define +]
}
foreach include $includes {
  lappend options -include $include
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources

set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# the stages guide the equivalence checker and leave the netlist as it is
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 5000 -format end > $out_dir/endpoints.txt
report_estimate -path_count 10 > $out_dir/estimate.txt

# ten worst path groups: failing endpoints grouped by register, bit and cell suffix dropped
set groups [dict create]
set channel [open $out_dir/endpoints.txt r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack ([-+0-9.eE]+)} $line -> endpoint endpoint_slack]} {
    continue
  }
  if {$endpoint_slack >= 0} {
    continue
  }
  regsub {\$.*$} $endpoint {} group
  regsub -all {\[[0-9]+\]} $group {} group
  regsub {/[A-Za-z0-9_]+$} $group {} group
  if {![dict exists $groups $group] || $endpoint_slack < [lindex [dict get $groups $group] 0]} {
    set count [expr {[dict exists $groups $group] ? [lindex [dict get $groups $group] 1] : 0}]
    dict set groups $group [list $endpoint_slack $count]
  }
  dict set groups $group [lreplace [dict get $groups $group] 1 1 \
    [expr {[lindex [dict get $groups $group] 1] + 1}]]
}
close $channel
set ranked [lsort -real -index 1 [lmap {group entry} $groups {list $group [lindex $entry 0] [lindex $entry 1]}]]
set channel [open $out_dir/path_groups.txt w]
foreach entry [lrange $ranked 0 9] {
  puts $channel [format "%-60s %10.1f %8d" {*}$entry]
}
close $channel

set cells [get_cells -hierarchical *]
set macros [get_cells -hierarchical -filter "is_macro==true" *]
set slack [worst_slack -max]
puts [format "synthesis result: %s cells %d macros %d worst_slack_ps %.1f" $top \
  [expr {[llength $cells] - [llength $macros]}] [llength $macros] $slack]
