# gatesyn script for make synth: one top at the slow corner, with the worst paths and
# the cells by module in the log.
# Words: top file-list sdc netlist threads path-count margin library.. -- blackbox.. -- kept..
# The kept modules (the units) stay as modules, so that the cells are counted by unit.

lassign $argv top file_list sdc netlist threads path_count margin
set rest [lrange $argv 7 end]
set first [lsearch -exact $rest --]
set libraries [lrange $rest 0 [expr {$first - 1}]]
set rest [lrange $rest [expr {$first + 1}] end]
set second [lsearch -exact $rest --]
if {$second < 0} { set second [llength $rest] }
set blackboxes [lrange $rest 0 [expr {$second - 1}]]
set kept [lrange $rest [expr {$second + 1}] end]

# Sources of a file list, nested lists included, paths from the repository root
proc list_sources {file_list} {
  set sources {}
  set channel [open $file_list]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} continue
    if {[lindex $words 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $words 1]]
    } else {
      lappend sources {*}$words
    }
  }
  close $channel
  return $sources
}

set_thread_count $threads
read_liberty {*}$libraries
set options [list -top $top]
foreach box $blackboxes { lappend options -blackbox $box }
read_rtl {*}$options {*}[list_sources $file_list]
set_design_rules -same_polarity
if {[llength $kept] > 0} { set_keep_hierarchy {*}$kept }
# The SDC is sourced so that its clock_uncertainty stays in reach; a margin adds to it
source $sdc
if {$margin > 0} {
  set_clock_uncertainty [expr {$clock_uncertainty + $margin}] [all_clocks]
}
synthesize
write_netlist $netlist

puts "=== memories"
report_memories
puts "=== cells by module"
report_cell_usage
puts "=== estimate"
report_estimate -path_count 4
puts "=== worst endpoints"
report_checks -path_count $path_count -format end
puts "=== worst paths"
report_checks -path_count $path_count
report_results
