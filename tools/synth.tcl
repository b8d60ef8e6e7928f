# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR SDC LIBS DONT_USE PARAMETERS DEFINES THREADS
lassign $argv top file_list out_dir sdc libs dont_use parameters defines threads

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
synthesize

write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt

set cells [get_cells -hierarchical *]
set macros [get_cells -hierarchical -filter "is_macro==true" *]
set slack [worst_slack -max]
puts [format "synthesis result: %s cells %d macros %d worst_slack_ps %.1f" $top \
  [expr {[llength $cells] - [llength $macros]}] [llength $macros] $slack]
