# ============================================================================
# synth.tcl : gatesyn synthesis of one block
# ============================================================================

# ============================================================================
# Settings
# ============================================================================

set top        $::env(SYN_TOP)
set out_dir    $::env(SYN_OUT)
set sdc_file   $::env(SYN_SDC)
set cell_libs  $::env(SYN_CELL_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set dont_use   $::env(SYN_DONT_USE)
set threads    $::env(SYN_THREADS)
set lists      $::env(SYN_LISTS)
set parameters $::env(SYN_PARAMETERS)

# ============================================================================
# Sources
# ============================================================================

# Nested -f lists are expanded here so that the macro models can be left
# out: the library cells of the same names stand in for them.
proc list_sources {list_file} {
  set sources {}
  set handle [open $list_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[list_sources [string trim [string range $line 2 end]]]
    } elseif {![string match "*/macros/*" $line]} {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

set sources {}
foreach word $lists {
  if {[string match "*.f" $word]} {
    set words [list_sources $word]
  } else {
    set words [list $word]
  }
  foreach source $words {
    if {[lsearch -exact $sources $source] < 0} {
      lappend sources $source
    }
  }
}

# ============================================================================
# Read
# ============================================================================

set_thread_count $threads

# The cell library goes first, because the first file sets the time unit.
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use $dont_use

# Registers keep their polarity, so that equivalence can pair them.
set_design_rules -same_polarity

# Parameters of the top module, as NAME=VALUE, give a block its reduced size
set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}

read_rtl -top $top {*}$parameter_options {*}$sources
link_design $top
read_sdc $sdc_file

# ============================================================================
# Build
# ============================================================================

file mkdir $out_dir
synthesize -stages $out_dir/stages

# ============================================================================
# Write
# ============================================================================

write_netlist $out_dir/$top.v
write_reference -findings $out_dir/$top.ref.findings $out_dir/$top.ref.v

puts "=== results"
report_results
puts "=== cells"
report_cell_usage
puts "=== estimate"
report_estimate -path_count 4
