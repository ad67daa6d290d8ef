set top {}
set out {}
set sdc {}
set threads 1
set stages {}
set reset {}
set lists {}
set files {}
set params {}
set defines {}
set keep {}
set hierarchy ports

foreach word $argv {
  if {![regexp {^([a-z]+)=(.+)$} $word -> key value]} {
    error "synth.tcl: word not of the form key=value: $word"
  }
  switch -- $key {
    top - out - sdc - threads - stages - reset - hierarchy { set $key $value }
    list { lappend lists $value }
    file { lappend files $value }
    param { lappend params $value }
    define { lappend defines $value }
    keep { lappend keep $value }
    default { error "synth.tcl: unknown key $key" }
  }
}
foreach key {top out sdc} {
  if {[set $key] eq {}} { error "synth.tcl: $key= is missing" }
}
if {[llength $lists] + [llength $files] == 0} {
  error "synth.tcl: no source given"
}
if {$hierarchy ni {ports in_place}} {
  error "synth.tcl: hierarchy=$hierarchy is neither ports nor in_place"
}

# units of frs_top, kept with the ports of the text so that each is proved alone
set units {frs_regs frs_queue frs_slots frs_derive frs_seq frs_dma_rd frs_dma_wr
  frs_intt frs_garner frs_recon frs_packer}

# sources from the file lists
set includes {}
foreach list_file $lists {
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach item $line {
      if {[regexp {^\+incdir\+(.+)$} $item -> dir]} {
        foreach part [split $dir +] {
          if {$part ne {}} { lappend includes $part }
        }
      } elseif {[string match -* $item] || [string match +* $item]} {
        error "synth.tcl: $list_file: option not understood: $item"
      } else {
        lappend files $item
      }
    }
  }
}
foreach source $files {
  if {![file isfile $source]} { error "synth.tcl: missing source $source" }
}

# ASAP7 RVT at the slow corner; the standard cells come first because the
# first library sets the time unit (ps) and the macros' files are in ns
if {![info exists env(FLOW_HOME)]} { error "synth.tcl: FLOW_HOME is not set" }
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach kind {AO INVBUF OA SEQ SIMPLE} {
  set found [glob -nocomplain $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib*]
  if {[llength $found] != 1} {
    error "synth.tcl: expected one $kind library in $lib_dir, found [llength $found]"
  }
  lappend libs [lindex $found 0]
}
foreach macro {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  if {![file isfile $lib_dir/$macro.lib]} { error "synth.tcl: missing $lib_dir/$macro.lib" }
  lappend libs $lib_dir/$macro.lib
}
foreach lib $libs { read_liberty $lib }

# the platform's dont-use list
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads

# registers hold the value of the source, never its complement, so that the
# equivalence checker can pair them; registers behind a net marked keep are
# not joined with equal ones, so that shared operands keep one register a lane
set_design_rules -same_polarity -apart_behind_keeps

set kept {}
foreach name $keep {
  if {$name eq {units}} {
    set kept [concat $kept $units]
  } else {
    lappend kept $name
  }
}
if {$reset ne {}} {
  set_reset_inputs $reset
}

# ports: each kept module is built once, apart, against its own estimate;
# in_place: each is built where it stands, with the times of the whole design
if {[llength $kept] > 0} {
  set_keep_hierarchy -$hierarchy $kept
}

set read_args [list -top $top]
foreach dir $includes { lappend read_args -include $dir }
foreach define $defines { lappend read_args -define $define }
foreach param $params { lappend read_args -parameter $param }
read_rtl {*}$read_args {*}$files

read_sdc $sdc

file mkdir $out
if {$stages ne {}} {
  file delete -force $stages
  synthesize -stages $stages
} else {
  synthesize
}

write_netlist $out/$top.v
report_results > $out/results.txt
report_worst_slack -digits 1 > $out/worst_slack.txt
report_tns -digits 1 > $out/tns.txt
report_checks -path_count 1000 -digits 1 > $out/checks.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
