# Synthesis of one block at the ASAP7 slow corner.
# Words: name=value pairs for top, out, sdc, filelist, libs, params, defines,
# blackboxes, dont_use, threads, effort, stages.

array set opt {params {} defines {} blackboxes {} dont_use {} threads 1 effort medium stages {}}
foreach word $argv {
  set split_at [string first = $word]
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
}
file mkdir $opt(out)

read_liberty $opt(libs)
if {[llength $opt(dont_use)]} {
  set_dont_use $opt(dont_use)
}
set_thread_count $opt(threads)

# Registers keep their polarity, so the equivalence check can pair them
set_design_rules -same_polarity

# File lists as the simulators read them: -F names a list relative to its own folder
proc list_sources {filelist} {
  set sources {}
  set folder [file dirname $filelist]
  set channel [open $filelist r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-F *" $line]} {
      lappend sources {*}[list_sources [file join $folder [string trim [string range $line 3 end]]]]
    } else {
      lappend sources [file join $folder $line]
    }
  }
  close $channel
  return $sources
}

set rtl_args [list -top $opt(top)]
foreach define $opt(defines) {
  lappend rtl_args -define $define
}
foreach param $opt(params) {
  lappend rtl_args -parameter $param
}
foreach box $opt(blackboxes) {
  lappend rtl_args -blackbox $box
}
read_rtl {*}$rtl_args {*}[list_sources $opt(filelist)]
read_sdc $opt(sdc)

set synth_args [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
  lappend synth_args -stages $opt(stages)
}
synthesize {*}$synth_args

write_netlist $opt(out)/$opt(top).v
report_cell_usage > $opt(out)/cells.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_results > $opt(out)/results.txt

# Paths between two clocks, under ideal clocks as report_checks times them.
# Each pair gets one line in the log, which the make targets print.
set clocks [all_clocks]
foreach launch $clocks {
  foreach capture $clocks {
    set from [get_name $launch]
    set to [get_name $capture]
    if {$from eq $to} {
      continue
    }
    set path_file $opt(out)/crossing_${from}_${to}.txt
    report_checks -from $launch -to $capture -path_count 1 -format end > $path_file
    set channel [open $path_file r]
    set text [read $channel]
    close $channel
    if {[regexp {Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $text -> endpoint slack startpoint]} {
      puts [format "crossing %s to %s: worst slack %.1f ps, ideal clocks, from %s to %s" \
        $from $to $slack $startpoint $endpoint]
    } else {
      puts "crossing $from to $to: no timed path"
    }
  }
}
