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
