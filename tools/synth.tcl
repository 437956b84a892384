# =============================================================================
# synth.tcl : gatesyn run with cell table and latest paths
# =============================================================================
# gatesyn tools/synth.tcl TOP OUTDIR SDC THREADS "FILELISTS" "LIBS" "UNITS" ["PARAMS"] [STAGES]
# UNITS names the modules kept whole, so that their cells can be counted.
# PARAMS overrides top parameters (NAME=VALUE), and STAGES keeps the
# intermediate netlists that the equivalence checker takes as hints.

lassign $argv top outdir sdc threads filelists libs units params stages

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Nested lists count their paths from the current folder, as -f does.
proc read_file_list {path files_var includes_var defines_var} {
  upvar $files_var files $includes_var includes $defines_var defines
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> dir]} {
      lappend includes $dir
    } elseif {[regexp {^\+define\+(.+?)\+?$} $line -> name]} {
      lappend defines $name
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested files includes defines
    } else {
      lappend files $line
    }
  }
  close $handle
}

set files {}
set includes {}
set defines {}
foreach filelist $filelists {
  read_file_list $filelist files includes defines
}

# -----------------------------------------------------------------------------
# Libraries, sources and constraints
# -----------------------------------------------------------------------------
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

set options [list -top $top]
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
foreach name [lsort -unique $defines] {
  lappend options -define $name
}
foreach setting $params {
  lappend options -parameter $setting
}

set seen {}
set sources {}
foreach file $files {
  if {[lsearch -exact $seen $file] < 0} {
    lappend seen $file
    lappend sources $file
  }
}
read_rtl {*}$options {*}$sources

if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}

set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Synthesis and netlist
# -----------------------------------------------------------------------------
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $outdir/$top.v
report_results
stat

# -----------------------------------------------------------------------------
# Latest paths
# -----------------------------------------------------------------------------
report_estimate -path_count 4
puts "SYNTH DONE"
