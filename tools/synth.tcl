# arguments are name=value words, and lib, param and dont_use may repeat
set options [dict create top {} files {} sdc {} out {} threads 1 effort medium stage {} reset {} stages {}]
set libraries {}
set parameters {}
set dont_use {}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "argument without a value: $word"
  }
  set name [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  switch -- $name {
    lib { lappend libraries $value }
    param { lappend parameters $value }
    dont_use { lappend dont_use $value }
    default {
      if {![dict exists $options $name]} {
        error "unknown argument $name"
      }
      dict set options $name $value
    }
  }
}
foreach name {top files out} {
  if {[dict get $options $name] eq {}} {
    error "missing argument $name"
  }
}
set out [dict get $options out]

# file list: +incdir+ words and source files
set sources {}
set include_dirs {}
set list_file [open [dict get $options files]]
foreach line [split [read $list_file] \n] {
  regsub {//.*$} $line {} line
  foreach word $line {
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne {}} {
          lappend include_dirs $dir
        }
      }
    } else {
      lappend sources $word
    }
  }
}
close $list_file

# design
set read_options [list -top [dict get $options top]]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

# the design as read, for the operator check of the report script
if {[dict get $options stage] eq {read}} {
  synthesize -dump read=$out/read.v -stop_after read
  exit 0
}
if {[dict get $options sdc] eq {}} {
  error "missing argument sdc"
}
if {[llength $libraries] == 0} {
  error "no liberty file given"
}

# libraries
foreach library $libraries {
  read_liberty $library
}
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}

set_thread_count [dict get $options threads]
set_design_rules -same_polarity
if {[dict get $options reset] ne {}} {
  set_reset_inputs [dict get $options reset]
}

# Buffer trees are built into the netlist rather than left to placement, so that
# the timing reports of the netlist itself include them.
# The build aims at 95% of the period. At the full period the tool gives back every picosecond
# that its layout estimate spares for area, and the netlist figure, which is the more
# pessimistic one, then misses the clock by up to 70 ps on paths that the estimate meets.
set_layout_estimate -figures {hand_over 0 aim 0.95}

read_sdc [dict get $options sdc]

# the inner stages guide the equivalence checker
set synthesize_options [list -effort [dict get $options effort]]
if {[dict get $options stages] ne {}} {
  lappend synthesize_options -stages [dict get $options stages]
}
synthesize {*}$synthesize_options

# results
write_netlist $out/[dict get $options top].v
report_results > $out/results.rpt
report_worst_slack > $out/worst_slack.rpt
report_tns > $out/tns.rpt
report_checks -path_count 20 > $out/paths.rpt
report_checks -path_count 5000 -format end -slack_max 0 > $out/failing_ends.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_check_types > $out/design_rules.rpt
report_self_check > $out/self_check.rpt
