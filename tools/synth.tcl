# =============================================================================
# synth.tcl : full-size synthesis of the block on IHP SG13G2
# =============================================================================
#
# Run from the repository root as
#   gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS [OPTION ..]
# where an option is a macro to define, -GNAME=VALUE for a parameter of the
# top, or -stages to keep the stage files that the equivalence check reads.
# PDK_ROOT must point at the kit. Reports go to OUTDIR.

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
if {[llength $argv] < 5} {
  error "usage: synth.tcl TOP FILELIST SDC OUTDIR THREADS \[OPTION ..\]"
}
lassign $argv top filelist sdc outdir threads
set defines {}
set parameters {}
set stages 0
foreach word [lrange $argv 5 end] {
  if {[string match -G* $word]} {
    lappend parameters [string range $word 2 end]
  } elseif {$word eq "-stages"} {
    set stages 1
  } else {
    lappend defines $word
  }
}

if {![info exists ::env(PDK_ROOT)]} {
  error "PDK_ROOT is not set"
}
set kit      $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner   slow_1p08V_125C
set cell_lib $kit/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
set tech_lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
set cell_lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# -----------------------------------------------------------------------------
# File list reader
# -----------------------------------------------------------------------------
# Understands +incdir+, +define+, -f, -F, comments and plain source names.
proc read_list {path base} {
  global sources incdirs
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  regsub -all {#[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  set here [file dirname $path]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend incdirs [file join $base $dir]
        }
      }
    } elseif {$word eq "-f"} {
      incr i
      read_list [file join $base [lindex $words $i]] $base
    } elseif {$word eq "-F"} {
      incr i
      set child [file join $here [lindex $words $i]]
      read_list $child [file dirname $child]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "file list $path: option $word is not understood"
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
set incdirs {}
read_list $filelist .

# -----------------------------------------------------------------------------
# Macros in use
# -----------------------------------------------------------------------------
# The SRAM wrapper names the macros it maps to, so the Liberty and LEF of
# exactly those cells are read.
set macros {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  foreach name [regexp -all -inline {RM_IHPSG13_[A-Za-z0-9_]+} $text] {
    if {[lsearch -exact $macros $name] < 0} {
      lappend macros $name
    }
  }
}

set macro_libs {}
set macro_lefs {}
foreach macro [lsort $macros] {
  set lib $kit/sg13g2_sram/lib/${macro}_$corner.lib
  set lef $kit/sg13g2_sram/lef/$macro.lef
  if {![file exists $lib] || ![file exists $lef]} {
    error "no Liberty or LEF for macro $macro"
  }
  lappend macro_libs $lib
  lappend macro_lefs $lef
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# The standard cells come first because the first library sets the units.
read_liberty $cell_lib
foreach lib $macro_libs {
  read_liberty $lib
}
read_lef -tech $tech_lef
read_lef -library $cell_lef
foreach lef $macro_lefs {
  read_lef -library $lef
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $threads
set_design_rules -same_polarity

set options [list -top $top]
foreach dir $incdirs {
  lappend options -include $dir
}
foreach define $defines {
  lappend options -define $define
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources
read_sdc $sdc

file mkdir $outdir
if {$stages} {
  synthesize -stages $outdir/stages
} else {
  synthesize
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
write_netlist $outdir/$top.v
report_results                          > $outdir/results.rpt
report_worst_slack -max                 > $outdir/slack.rpt
report_tns                              > $outdir/tns.rpt
report_checks -path_count 20            > $outdir/paths.rpt
report_checks -path_count 200 -format end > $outdir/endpoints.rpt
report_design_area                      > $outdir/area.rpt
report_cell_usage -flat                 > $outdir/cells.rpt
report_check_types -max_slew -max_capacitance > $outdir/design_rules.rpt
report_memories                         > $outdir/memories.rpt
report_estimate                         > $outdir/estimate.rpt

puts "macros: [lsort $macros]"
puts "sources: [llength $sources]"
