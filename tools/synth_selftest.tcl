# Synthesis of the checker and commit gate alone, for the self-test coverage run

if {[llength $argv] != 2} {
  puts stderr "usage: gatesyn tools/synth_selftest.tcl OUT_DIR THREADS"
  exit 2
}
lassign $argv out_dir threads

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

file mkdir $out_dir
set_thread_count $threads

# Slow-corner cell libraries, as for the whole core
set lib_dir $platform/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty [need_file $lib_dir/$name]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef -tech [need_file $platform/lef/asap7_tech_1x_201209.lef]
read_lef -library [need_file $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef]

# Checker, gate and their wrapper
set files {}
set channel [open [need_file dv/unit/selftest/cov.f]]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line]} continue
  lappend files $line
}
close $channel
read_rtl -top tb_selftest_cov_top -include rtl/include $files
set_design_rules -same_polarity
read_sdc [need_file syn/selftest_cov.sdc]

synthesize
write_netlist $out_dir/ck_gate.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
