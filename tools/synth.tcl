# Synthesis at the slow corner: gatesyn tools/synth.tcl key value ..

set settings [dict create threads 1 keep {} keep_mode {} blackbox {} lefs {} stages {}]
foreach {key value} $argv {
  dict set settings $key $value
}
foreach key {top filelist sdc out libs} {
  if {![dict exists $settings $key]} {
    error "synth.tcl: no $key given"
  }
}
set top [dict get $settings top]
set out [dict get $settings out]

# Libraries, macros last
read_liberty [dict get $settings libs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
if {[llength [dict get $settings lefs]] > 0} {
  read_lef [dict get $settings lefs]
}

# Sources
set files {}
set list_file [open [dict get $settings filelist]]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*} $line {} line
  foreach word $line {
    lappend files $word
  }
}
close $list_file
# A black box is left to the simulator or a later step, and its instances keep
# their parameters
set boxes {}
foreach module [dict get $settings blackbox] {
  lappend boxes -blackbox $module
}
read_rtl -top $top -ignore_assertions {*}$boxes {*}$files

# Units keep their borders so that their cells can be counted apart
if {[llength [dict get $settings keep]] > 0} {
  set_keep_hierarchy {*}[dict get $settings keep_mode] [dict get $settings keep]
}
set_design_rules -same_polarity
set_thread_count [dict get $settings threads]

# Resets stay untimed before placement (see the constraints)
set resets_untimed 1
read_sdc [dict get $settings sdc]

# Size the logic for 89% of the period and report slack against the whole, so
# the rest stays free for layout. At the default aim the cells are slowed until
# each path just meets its clock, and no margin would show. The units kept
# apart in a full run are all given the shortest period (the link's 2,560 ps),
# and 11% of that is the 278 ps that the core clock needs.
set_layout_estimate -figures {aim 0.89}

# The stages let the equivalence checker follow each step of the build
if {[dict get $settings stages] ne {}} {
  synthesize -profile -stages [dict get $settings stages]
} else {
  synthesize -profile
}

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -to $clock -path_count 10 -format end > $out/ends.$name.txt
  report_checks -to $clock -path_count 3 > $out/paths.$name.txt
}
write_netlist $out/$top.v
