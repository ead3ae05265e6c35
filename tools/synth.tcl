# Synthesis and timing report

proc usage {message} {
  puts stderr "synth.tcl: $message"
  puts stderr "usage: gatesyn tools/synth.tcl -top T -f LIST.. -sdc FILE -out DIR -lib FILE.. \\"
  puts stderr "         \[-lef FILE..\] \[-rc FILE\] \[-dont_use PATTERN..\] \[-param NAME=VALUE..\] \\"
  puts stderr "         \[-blackbox MODULE..\] \[-keep MODULE..\] \[-keep_ports MODULE..\] \[-keep_ports_mode ports|in_place\] \[-memory_limit BITS\] \[-mock_memories 0|1\]"
  exit 2
}

# Parse the words
set opts [dict create top "" f "" sdc "" out "" rc "" keep_ports_mode in_place mock_memories 0 memory_limit 4096 lib {} lef {} dont_use {} param {} blackbox {} keep {} keep_ports {}]
set multi {f lib lef dont_use param blackbox keep keep_ports}
for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  set key [string range $word 1 end]
  if {[string index $word 0] ne "-" || ![dict exists $opts $key]} {
    usage "unknown word $word"
  }
  incr i
  if {$i >= [llength $argv]} {
    usage "$word needs a value"
  }
  if {$key in $multi} {
    dict lappend opts $key [lindex $argv $i]
  } else {
    dict set opts $key [lindex $argv $i]
  }
}
foreach key {top f sdc out} {
  if {[dict get $opts $key] eq ""} {
    usage "-$key is missing"
  }
}
set top [dict get $opts top]
set out [dict get $opts out]
file mkdir $out

# Read a file list: one source a line, // or # comments, +incdir+ and +define+
proc read_file_list {path} {
  set sources {}
  set includes {}
  set defines {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach define [split [string range $word 8 end] +] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {[string index $word 0] in {- +}} {
        close $channel
        error "file list $path: option $word is not understood here"
      } else {
        if {![file exists $word]} {
          close $channel
          error "file list $path: $word does not exist"
        }
        lappend sources $word
      }
    }
  }
  close $channel
  return [list $sources $includes $defines]
}

# Join the file lists, each source once
set sources {}
set includes {}
set defines {}
foreach list [dict get $opts f] {
  lassign [read_file_list $list] list_sources list_includes list_defines
  foreach source $list_sources {
    if {[file normalize $source] ni [lmap known $sources {file normalize $known}]} {
      lappend sources $source
    }
  }
  lappend includes {*}$list_includes
  lappend defines {*}$list_defines
}
puts "synth: $top from [llength $sources] sources in [join [dict get $opts f] {, }]"

# Read the libraries in the order given, because the first sets the time unit
foreach lib [dict get $opts lib] {
  if {![file exists $lib]} {
    error "Liberty file $lib does not exist"
  }
}
read_liberty [dict get $opts lib]
foreach pattern [dict get $opts dont_use] {
  set_dont_use $pattern
}
if {[llength [dict get $opts lef]] > 0} {
  read_lef -tech [lindex [dict get $opts lef] 0]
  foreach lef [lrange [dict get $opts lef] 1 end] {
    read_lef -library $lef
  }
}
if {[dict get $opts rc] ne ""} {
  flow_source [dict get $opts rc]
}

# Keep the named modules as their own cells, so the reports give their area apart
if {[llength [dict get $opts keep]] > 0} {
  set_keep_hierarchy {*}[dict get $opts keep]
}

# Keep these with the ports of their source and no logic across their borders, so that each can be
# proved against its own RTL and the level above with it as a black box
if {[llength [dict get $opts keep_ports]] > 0} {
  set_keep_hierarchy -[dict get $opts keep_ports_mode] {*}[dict get $opts keep_ports]
}

# Read the design
set rtl_args [list -top $top -ignore_assertions]
foreach dir $includes { lappend rtl_args -include $dir }
foreach define $defines { lappend rtl_args -define $define }
foreach param [dict get $opts param] { lappend rtl_args -parameter $param }
foreach box [dict get $opts blackbox] { lappend rtl_args -blackbox $box }
read_rtl {*}$rtl_args $sources

# Keep every register in the polarity of its source, so the equivalence check can pair them
set_design_rules -same_polarity

# Build memories up to the limit from flops, and cut larger ones to one word only for layout trials
if {[dict get $opts mock_memories]} {
  set_memory_limit -mock [dict get $opts memory_limit]
} else {
  set_memory_limit [dict get $opts memory_limit]
}
read_sdc [dict get $opts sdc]

# Build the netlist
puts "synth: building $top"
file delete -force $out/stages
synthesize -stages $out/stages
write_netlist $out/$top.v
write_register_record $out/$top.registers.tsv

# Write the reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 -digits 1 > $out/paths.txt
report_checks -path_count 1000 -slack_max 0 -digits 1 > $out/failing.txt

# Report every path from an input to an output, and the failing paths from an input or to an output
set data_inputs [all_inputs -no_clocks]
report_checks -from $data_inputs -to [all_outputs] -path_count 10000 -digits 1 > $out/ports_through.txt
report_checks -from $data_inputs -path_count 10000 -slack_max 0 -digits 1 > $out/ports_in.txt
report_checks -to [all_outputs] -path_count 10000 -slack_max 0 -digits 1 > $out/ports_out.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt

# Summarize the ten worst paths: slack, logic depth, start and end
proc summarize_paths {report} {
  set rows {}
  set channel [open $report r]
  set lines [split [read $channel] "\n"]
  close $channel
  set endpoint ""
  foreach line $lines {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> endpoint slack]} {
      set start ""
      set depth 0
      set launched 0
    } elseif {$endpoint eq ""} {
      continue
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
    } elseif {[regexp {\S+/(\S+) -> \S+ \(} $line -> in_pin]} {
      # The launching register is no level of logic
      if {!$launched && [regexp {/CLK ->} $line]} {
        set launched 1
      } else {
        incr depth
      }
    } elseif {[regexp {^\s+\S+\s+arrival at} $line]} {
      regsub {/CLK$} $start {} start
      lappend rows [list $slack $depth $start $endpoint]
      set endpoint ""
    }
  }
  if {$endpoint ne ""} {
    error "path report $report ends inside the path to $endpoint"
  }
  return $rows
}

# Take the worst slack of the layout estimate behind FLOW-040
proc estimate_slack {report} {
  set channel [open $report r]
  set text [read $channel]
  close $channel
  set worst ""
  foreach line [split $text "\n"] {
    if {[regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    error "estimate $report holds no path"
  }
  return $worst
}

# Take cells, registers and area from the results
proc read_results {report} {
  set results [dict create]
  set channel [open $report r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
      dict set results $key $value
    }
  }
  close $channel
  return $results
}

set results [read_results $out/results.txt]
set rows [summarize_paths $out/paths.txt]
set estimate [estimate_slack $out/estimate.txt]
set worst [worst_slack -max]
set channel [open $out/summary.txt w]
puts $channel "top $top"
foreach key {cells registers area} {
  if {![dict exists $results $key]} {
    error "$out/results.txt gives no $key"
  }
  puts $channel "$key [dict get $results $key]"
}
puts $channel "worst_slack_ps $worst"
puts $channel "total_negative_slack_ps [total_negative_slack -max]"
puts $channel "estimate_slack_ps $estimate"
puts $channel "memory_limit_bits [dict get $opts memory_limit]"
puts $channel "memories_cut_to_one_word [expr {[dict get $opts mock_memories] ? "yes" : "no"}]"
puts $channel ""
puts $channel [format "%-10s %-6s %-50s %s" slack_ps depth start end]
foreach row $rows {
  lassign $row slack depth start endpoint
  puts $channel [format "%-10s %-6s %-50s %s" $slack $depth $start $endpoint]
}
close $channel

# Group the failing endpoints by the register or port that starts their worst path
proc group_failing {report} {
  set groups [dict create]
  set channel [open $report r]
  set lines [split [read $channel] "\n"]
  close $channel
  set endpoint ""
  foreach line $lines {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> endpoint slack]} {
    } elseif {$endpoint ne "" && [regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      regsub {/CLK$} $start {} start
      regsub {\$_[A-Z0-9_]+$} $start {} start
      regsub -all {\[[0-9]+\]$} $start {} start
      if {![dict exists $groups $start]} {
        dict set groups $start [list $slack 0]
      }
      lassign [dict get $groups $start] worst count
      dict set groups $start [list [expr {min($worst, $slack)}] [incr count]]
      set endpoint ""
    }
  }
  return $groups
}

set groups [group_failing $out/failing.txt]
set channel [open $out/summary.txt a]
puts $channel ""
puts $channel "Failing starts (from up to 1000 failing endpoints)"
puts $channel [format "%-10s %-9s %s" worst_ps endpoints start]
set group_rows {}
dict for {start group} $groups {
  lappend group_rows [list {*}$group $start]
}
foreach row [lsort -real -index 0 $group_rows] {
  lassign $row worst count start
  puts $channel [format "%-10s %-9s %s" $worst $count $start]
}
close $channel

# List the port paths: every path from an input to an output, then the failing paths from an input
# to a register and from a register to an output
set input_names [lmap port [all_inputs -no_clocks] {get_full_name $port}]
set output_names [lmap port [all_outputs] {get_full_name $port}]
set port_rows {}
foreach row [summarize_paths $out/ports_through.txt] {
  lappend port_rows [list through {*}$row]
}
foreach row [summarize_paths $out/ports_in.txt] {
  if {[lindex $row 3] ni $output_names} {
    lappend port_rows [list in {*}$row]
  }
}
foreach row [summarize_paths $out/ports_out.txt] {
  if {[lindex $row 2] ni $input_names} {
    lappend port_rows [list out {*}$row]
  }
}
set channel [open $out/ports.txt w]
puts $channel [format "%-8s %-10s %-6s %-50s %s" kind slack_ps depth start end]
foreach row $port_rows {
  puts $channel [format "%-8s %-10s %-6s %-50s %s" {*}$row]
}

# Pair every input bus with each output bus that it reaches, because a report names only the worst
# start of each endpoint: time the rest of the inputs again until none reaches that output
proc port_bus {name} {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}
set input_ports [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend input_ports [port_bus [get_full_name $port]] $port
}
set output_ports [dict create]
foreach port [all_outputs] {
  dict lappend output_ports [port_bus [get_full_name $port]] $port
}
set through_buses [lsort -unique [lmap row $port_rows {expr {[lindex $row 0] eq "through" ? [port_bus [lindex $row 4]] : [continue]}}]]
puts $channel ""
puts $channel [format "%-40s %-40s %-6s %s" input output paths worst_ps]
foreach output_bus $through_buses {
  set remaining [dict keys $input_ports]
  while {[llength $remaining] > 0} {
    set sources [concat {*}[lmap bus $remaining {dict get $input_ports $bus}]]
    report_checks -from $sources -to [dict get $output_ports $output_bus] -path_count 10000 -digits 1 > $out/ports_pair.txt
    set rows [summarize_paths $out/ports_pair.txt]
    if {[llength $rows] == 0} {
      break
    }
    set found [dict create]
    foreach row $rows {
      dict lappend found [port_bus [lindex $row 2]] [lindex $row 0]
    }
    if {[llength [lmap bus [dict keys $found] {expr {$bus in $remaining ? $bus : [continue]}}]] == 0} {
      error "port pairs: the report for $output_bus starts outside the inputs left, at [dict keys $found]"
    }
    dict for {bus slacks} $found {
      puts $channel [format "%-40s %-40s %-6s %s" $bus $output_bus [llength $slacks] [tcl::mathfunc::min {*}$slacks]]
      set remaining [lsearch -inline -all -not -exact $remaining $bus]
    }
  }
}
file delete $out/ports_pair.txt
close $channel

# Count the port paths by kind in the summary
set channel [open $out/summary.txt a]
puts $channel ""
puts $channel "Port paths (ports.txt)"
puts $channel [format "%-8s %-6s %s" kind paths worst_ps]
foreach kind {through in out} {
  set slacks [lmap row $port_rows {expr {[lindex $row 0] eq $kind ? [lindex $row 1] : [continue]}}]
  set worst [expr {[llength $slacks] ? [tcl::mathfunc::min {*}$slacks] : "none"}]
  puts $channel [format "%-8s %-6s %s" $kind [llength $slacks] $worst]
}
close $channel

set channel [open $out/summary.txt r]
puts [read $channel]
close $channel
puts "synth: reports in $out"
