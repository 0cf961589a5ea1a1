# Decoder synthesis at the slow corner

# Take the top and the output folder from the arguments
set top dnd_top
set out_dir build/synth/dnd_top
if {[llength $argv] > 0} {
  set top [lindex $argv 0]
}
if {[llength $argv] > 1} {
  set out_dir [lindex $argv 1]
}

# Take the top's parameters from the remaining words, written -GNAME=VALUE
set parameters {}
foreach word [lrange $argv 2 end] {
  if {![regexp {^-G(\w+=\w+)$} $word -> parameter]} {
    error "synth: parameter $word is not of the form -GNAME=VALUE"
  }
  lappend parameters $parameter
}
set threads 4
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
file mkdir $out_dir
puts "synth: $top into $out_dir"
if {[llength $parameters] > 0} {
  puts "synth: parameters [join $parameters {, }]"
}

# Read the RVT slow-corner cells, then the macros
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram_256x128 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
set libs {}
foreach group {SEQ INVBUF SIMPLE AO OA} {
  lappend libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
foreach lib $libs {
  read_liberty $lib
}

# Bar the cells that the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources from the file list
set sources {}
set include_dirs {}
set list_file [open rtl/dnd_top.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  } elseif {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend include_dirs [string trimright $dir +]
  } else {
    lappend sources $line
  }
}
close $list_file
lappend sources syn/asap7_macros.sv

set rtl_options [list -top $top -ignore_assertions]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
foreach macro $macros {
  lappend rtl_options -blackbox $macro
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# Keep register polarity so that equivalence can pair the flops
set_design_rules -same_polarity

# Name the reset and the threads
set_reset_inputs rst_ni
set_thread_count $threads

# Constrain and build
read_sdc syn/constraints.sdc
puts "synth: building $top"
synthesize -stages $out_dir/stages

# Write the netlist and the full reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 20000 -slack_max 0 -format end > $out_dir/failing.txt

# Summarize the paths of one report as start, end, slack and logic depth
proc path_summary {report_file} {
  set channel [open $report_file]
  set lines [split [read $channel] "\n"]
  close $channel
  set paths {}
  set end ""
  foreach line $lines {
    if {[regexp {^Endpoint (\S+), slack (\S+)$} $line -> end slack]} {
      set start ""
      set depth 0
    } elseif {$end ne "" && [regexp {^Startpoint (\S+),} $line -> start]} {
      if {[string first / $start] >= 0} {
        set depth -1
      }
    } elseif {$end ne "" && [string first " -> " $line] >= 0} {
      incr depth
    } elseif {$end ne "" && [regexp {slack \((met|violated)\)} $line]} {
      lappend paths [list $start $end $slack $depth]
      set end ""
    }
  }
  return $paths
}

proc print_paths {title paths} {
  puts $title
  if {[llength $paths] == 0} {
    puts "  no path"
  }
  foreach path $paths {
    lassign $path start end slack depth
    puts [format "  %9.1f ps  depth %3d  %s -> %s" $slack $depth $start $end]
  }
}

# Print the totals
set lines [split [string trim [read [set channel [open $out_dir/results.txt]]]] "\n"]
close $channel
foreach line $lines {
  if {[regexp {^(cells|registers|area|worst slack|total negative slack) (\S+)$} $line -> key value]} {
    set result($key) $value
  }
}
set failing 0
set channel [open $out_dir/failing.txt]
foreach line [split [read $channel] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}
close $channel
puts ""
puts "synth: $top at [get_property [get_clocks core_clock] period] ps"
puts [format "  cells %s (registers %s), area %s um2" $result(cells) $result(registers) $result(area)]
puts [format "  worst setup slack %s ps, total negative %s ps, failing endpoints %d" \
  $result(worst slack) $result(total negative slack) $failing]
print_paths "synth: ten worst paths (slack, logic depth, start -> end)" [path_summary $out_dir/paths.txt]

# Time the macro access paths
set buffer_macros [get_cells -quiet u_buffer_pool.*u_macro]
set store_macros [get_cells -quiet u_syndrome_store.*u_macro]
if {[llength $buffer_macros] > 0 && [llength $store_macros] > 0} {
  set accesses [list \
    "buffer read data into the corrector port" $buffer_macros [get_cells u_buffer_pool.*corr_rdata_q*] \
    "corrector port write-back into the buffer" [get_cells u_buffer_pool.*corr_rdata_q*] $buffer_macros \
    "corrector into the buffer" [get_cells g_engine*u_corrector.*] $buffer_macros \
    "buffer read data into the DMA port" $buffer_macros [get_cells u_buffer_pool.dma_rdata_q*] \
    "DMA port read data into the DMA" [get_cells u_buffer_pool.dma_rdata_q*] [get_cells u_dma.*] \
    "store read data into the column accumulator" $store_macros [get_cells u_ingest.u_col_accum.*] \
    "column accumulator into the store" [get_cells u_ingest.u_col_accum.*] $store_macros \
    "store read data into the corrector" $store_macros [get_cells g_engine*u_corrector.*] \
    "corrector into the store" [get_cells g_engine*u_corrector.*] $store_macros]
  set channel [open $out_dir/macro_paths.txt w]
  close $channel
  set index 0
  foreach {title from to} $accesses {
    incr index
    set report_file $out_dir/macro_path_$index.txt
    report_checks -from $from -to $to > $report_file
    set paths [path_summary $report_file]
    print_paths "synth: $title" $paths
    set channel [open $out_dir/macro_paths.txt a]
    puts $channel "== $title"
    puts -nonewline $channel [read [set source [open $report_file]]]
    close $source
    close $channel
    file delete $report_file
  }
}
# Time the paths into the ranked lists and the row end that reads the candidate list
set list_groups [list \
  "into the row candidate list" [get_cells -quiet u_ingest.u_row_syndrome.u_candidates.*] \
  "into the row end after the candidate list" [get_cells -quiet u_ingest.u_row_syndrome.event_o*] \
  "into the pass-1 failed-row lists" [get_cells -quiet u_ingest.u_tally.*u_failed_rows.*] \
  "into the later-pass failed-row lists" [get_cells -quiet g_engine*u_pass_scheduler.u_failed_list.*] \
  "into the later-pass jobs" [get_cells -quiet g_engine*u_pass_scheduler.job_q*]]
set index 0
foreach {title to} $list_groups {
  incr index
  set report_file $out_dir/list_path_$index.txt
  if {[llength $to] == 0} {
    print_paths "synth: $title" {}
    continue
  }
  report_checks -to $to > $report_file
  print_paths "synth: $title" [path_summary $report_file]
  file delete $report_file
}
puts "synth: netlist and reports in $out_dir"

# Fail on a missed clock, once every report is written
if {$failing > 0 || $result(worst slack) < 0} {
  puts "synth: $top misses the clock at $failing endpoints (worst setup slack $result(worst slack) ps)"
  exit 1
}
