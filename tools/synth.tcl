# ============================================================================
# synth.tcl : gatesyn synthesis of the full design with reports
# ============================================================================

# Words: -top T -sdc FILE -out DIR -list FILE -threads N [-lib FILE].. [-keep MODULE]..
set options [dict create -lib {} -keep {} -threads 1]
foreach {name value} $argv {
  if {$name in {-lib -keep}} {
    dict lappend options $name $value
  } else {
    dict set options $name $value
  }
}
foreach name {-top -sdc -out -list} {
  if {![dict exists $options $name]} {
    error "synth.tcl: $name is missing"
  }
}
set out [dict get $options -out]

# ============================================================================
# File list
# ============================================================================
# Lines hold one source or -f LIST, with // and # comments
proc list_files {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} {
      continue
    }
    if {[lindex $words 0] eq "-f"} {
      lappend files {*}[list_files [lindex $words 1]]
    } else {
      lappend files {*}$words
    }
  }
  close $channel
  return $files
}

# ============================================================================
# Synthesis
# ============================================================================
set_thread_count [dict get $options -threads]
foreach library [dict get $options -lib] {
  read_liberty $library
}
read_rtl -top [dict get $options -top] {*}[list_files [dict get $options -list]]
if {[llength [dict get $options -keep]] > 0} {
  set_keep_hierarchy {*}[dict get $options -keep]
}
set_design_rules -same_polarity
read_sdc [dict get $options -sdc]
if {[dict exists $options -aim]} {
  set_layout_estimate -figures [list aim [dict get $options -aim]]
}
synthesize

# ============================================================================
# Results
# ============================================================================
report_results
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
write_netlist $out/[dict get $options -top].v
