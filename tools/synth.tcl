# Synthesis and timing of one build at the ASAP7 slow corner

if {[llength $argv] < 3 || [llength $argv] > 4} {
  puts stderr "usage: gatesyn tools/synth.tcl BUILD OUT_DIR THREADS \[STAGES_DIR\]"
  exit 2
}
lassign $argv build out_dir threads stages_dir

if {[info exists env(PLATFORM_DIR)]} {
  set platform $env(PLATFORM_DIR)
} elseif {[info exists env(FLOW_HOME)]} {
  set platform $env(FLOW_HOME)/platforms/asap7
} else {
  puts stderr "synth: set FLOW_HOME or PLATFORM_DIR to find the ASAP7 platform"
  exit 2
}

proc need_file {path} {
  if {![file exists $path]} {
    puts stderr "synth: missing $path"
    exit 2
  }
  return $path
}

# Read a file list with nested lists and include folders
proc read_file_list {path files_var incdirs_var} {
  upvar $files_var files
  upvar $incdirs_var incdirs
  set channel [open [need_file $path]]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} continue
    if {[regexp {^-[fF]\s+(\S+)} $line -> nested]} {
      read_file_list $nested files incdirs
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] { lappend incdirs $dir }
    } else {
      lappend files $line
    }
  }
  close $channel
}

file mkdir $out_dir
set_thread_count $threads

# Slow-corner libraries, macro last
set lib_dir $platform/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_2048x39.lib
  fakeram7_256x256.lib
  fakeram7_128x64.lib
} {
  read_liberty [need_file $lib_dir/$name]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Technology, cells and macros for wire estimates
read_lef -tech [need_file $platform/lef/asap7_tech_1x_201209.lef]
read_lef -library [need_file $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef]
read_lef -library [need_file $platform/lef/fakeram7_2048x39.lef]
read_lef -library [need_file $platform/lef/fakeram7_256x256.lef]
read_lef -library [need_file $platform/lef/fakeram7_128x64.lef]

# Design sources
set files {}
set incdirs {}
read_file_list rtl/cor_${build}_syn.f files incdirs
set rtl_options {}
foreach dir $incdirs { lappend rtl_options -include $dir }
read_rtl -top cor_top {*}$rtl_options $files

# Registers keep the stored value's polarity, for the register record and equivalence
set_design_rules -same_polarity

# Constraints
read_sdc [need_file syn/cor_top.sdc]

# Hold deliberate copies apart
# Synthesis joins a register with an equal one, which would let one flip change a flag and the
# copy that its parity is taken from. The fault flag of F2 and its copy are such a pair.
set copies [get_cells -quiet {u_core.u_front.u_fetch.f2_fault_q* u_core.u_front.u_fetch.f2_fault_copy_q*}]
if {[llength $copies] != 2} {
  puts stderr "synth: expected the two F2 fault flags, found [llength $copies] registers"
  exit 1
}
set_dont_touch $copies

# Keep the inner stages for eqcheck when asked
if {$stages_dir ne ""} {
  file delete -force $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}
write_netlist $out_dir/cor_top.v

# Reports
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 1 > $out_dir/worst_path.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 20000 -slack_max 0 -format end > $out_dir/endpoints.rpt
write_register_record -declared $out_dir/registers.tsv

# Charge an endpoint to its unit by its instance path
# Every unit is flattened, because kept units cost 2 to 9 % in cells and area in trial builds.
proc unit_of {name} {
  foreach {pattern unit} {
    {^u_core[./]u_execute[./]g_lane\[}            lanes
    {^u_core[./]u_lsu[./]}                        load-store
    {^u_core[./]u_front[./]u_decode[./]}          decode
    {^u_core[./]u_check_commit[./]u_checker[./]}  checker
    {^u_core[./]u_check_commit[./]u_gate[./]}     commit-gate
    {^u_core[./]u_check_commit[./]u_rollback[./]} rollback
    {^u_core[./]u_execute[./]u_regfile[./]}       regfile
    {^u_core[./]u_execute[./]u_accfile[./]}       accfile
    {^u_core[./]u_execute[./]u_rr_stage[./]}      register-read
    {^u_core[./]u_front[./]u_fetch[./]}           fetch
    {^u_core[./]u_system[./]u_csr[./]}            csr
    {^u_core[./]}                                 core
    {^u_cfg[./]}                                  config
    {_rst_sync[./]}                               reset-sync
    {^[^./]+$}                                    ports
  } {
    if {[regexp $pattern $name]} {
      return $unit
    }
  }
  return other
}

# Worst slack of every timed endpoint, grouped by unit
set endpoints [concat \
  [all_registers -data_pins] \
  [get_pins -quiet -of_objects [get_cells -quiet -filter is_macro==1 *] -filter direction==input] \
  [all_outputs]]
set channel [open $out_dir/endpoint_slack.tsv w]
foreach endpoint $endpoints {
  set slack [get_property $endpoint slack_max]
  if {$slack >= 1e29} continue
  set name [get_full_name $endpoint]
  if {[info exists seen($name)]} continue
  set seen($name) 1
  set unit [unit_of $name]
  puts $channel "$unit\t$name\t$slack"
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_misses($unit) 0
    set unit_worst($unit) $slack
    set unit_endpoint($unit) $endpoint
  }
  incr unit_count($unit)
  if {$slack < 0} { incr unit_misses($unit) }
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
    set unit_endpoint($unit) $endpoint
  }
}
close $channel
if {[array size unit_count] == 0} {
  puts stderr "synth: no timed endpoint"
  exit 1
}

# Worst path of each unit
set unit_report $out_dir/unit_paths.rpt
file delete $unit_report
foreach unit [array names unit_count] {
  report_checks -to $unit_endpoint($unit) >> $unit_report
}
set channel [open $unit_report]
set text [read $channel]
close $channel
foreach {match endpoint start} [regexp -all -inline -line {^Endpoint (\S+), slack \S+\s*\nStartpoint (\S+),} $text] {
  set unit_start([unit_of $endpoint]) $start
}

# Paths from the I-cache arrays, which run through the F2 tag compare, parity check, way select
# and predecode
set icache_macros {}
foreach cell [get_cells -quiet -filter is_macro==1 *] {
  if {[regexp {u_icache[./]} [get_full_name $cell]]} { lappend icache_macros $cell }
}
if {[llength $icache_macros] == 0} {
  puts stderr "synth: no I-cache macro found"
  exit 1
}
report_checks -from $icache_macros -path_count 4 > $out_dir/icache_f2.rpt
report_checks -from $icache_macros -path_count 20000 -format end > $out_dir/icache_f2_end.rpt
set channel [open $out_dir/icache_f2.rpt]
set text [read $channel]
close $channel
if {![regexp {slack (-?[0-9.]+)} $text -> icache_worst]} {
  puts stderr "synth: no slack in $out_dir/icache_f2.rpt"
  exit 1
}

# Read the totals back
set channel [open $out_dir/results.rpt]
set results [read $channel]
close $channel
foreach key {cells registers area {worst slack} {total negative slack}} {
  if {![regexp -line "^$key (\\S+)$" $results -> value]} {
    puts stderr "synth: no '$key' in $out_dir/results.rpt"
    exit 1
  }
  set total($key) $value
}

# Summary
set channel [open $out_dir/summary.txt w]
foreach stream [list stdout $channel] {
  puts $stream "build $build, clock 2500 ps, ASAP7 RVT slow corner (SS)"
  puts $stream [format "cells %s, registers %s, area %.0f um2" $total(cells) $total(registers) $total(area)]
  puts $stream [format "worst setup slack %.0f ps, total negative slack %.0f ps" \
    $total(worst slack) $total(total negative slack)]
  puts $stream [format "I-cache F2 paths: worst setup slack %.0f ps (icache_f2.rpt)" $icache_worst]
  puts $stream [format "%-14s %10s %8s %8s  %s" unit "worst ps" misses endpoints "worst path"]
  foreach unit [lsort [array names unit_count]] {
    set start [expr {[info exists unit_start($unit)] ? $unit_start($unit) : "?"}]
    puts $stream [format "%-14s %10.0f %8d %8d  %s -> %s" $unit $unit_worst($unit) \
      $unit_misses($unit) $unit_count($unit) $start [get_full_name $unit_endpoint($unit)]]
  }
}
close $channel
