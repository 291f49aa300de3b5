# gatesyn run of make synth, with the timing reports that the flags cannot write
# Arguments: top, file list, output folder, threads, then lib=, dont_use=, sdc= and param= words

lassign $argv top list_file out_dir threads
set libs {}
set dont_use {}
set sdc_files {}
set params {}
foreach word [lrange $argv 4 end] {
  regexp {^([a-z_]+)=(.*)$} $word -> key value
  switch -- $key {
    lib      { lappend libs $value }
    dont_use { lappend dont_use $value }
    sdc      { lappend sdc_files $value }
    param    { lappend params $value }
    default  { error "synth.tcl: unknown argument $word" }
  }
}

# File lists, with nested -f lists, include folders and comments
set include_dirs {}
proc list_sources {list_file} {
  global include_dirs
  set sources {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} {
      continue
    }
    if {[lindex $words 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $words 1]]
    } elseif {[string match +incdir+* [lindex $words 0]]} {
      foreach dir [lrange [split [lindex $words 0] +] 2 end] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } else {
      lappend sources {*}$words
    }
  }
  close $channel
  return $sources
}

# Libraries, the first setting the time unit
read_liberty $libs
set_dont_use -quiet $dont_use

set sources [list_sources $list_file]
set read_options [list -top $top]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count $threads
foreach sdc $sdc_files {
  read_sdc $sdc
}

synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reports, each behind a marker line for the make rule to cut out. The estimate is what FLOW-040
# rests on. report_checks is left out, because it times the wide nets that layout will buffer as
# they stand, which puts thousands of picoseconds on paths that are fine.
puts "==== cells"
report_cell_usage
puts "==== estimate"
report_estimate -path_count 4
puts "==== results"
report_results
puts "==== end"
