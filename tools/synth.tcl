# Synthesis of mch_top at the slow corner for timing
# usage: gatesyn tools/synth.tcl OUTPUT_DIR [NAME=VALUE parameters...]
# SYNTH_THREADS sets the threads (8 by default). The netlist is the same at any count.
set out [lindex $argv 0]
set params [lrange $argv 1 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
# Register-file macros of the RAM wrapper, after the cells, which set the
# time unit; their simulation models in rtl/macros are not read
read_liberty [list \
  $lib_dir/fakeregfile_32x46.lib \
  $lib_dir/fakeregfile_128x64.lib]
set overrides {}
foreach setting $params {
  lappend overrides -G $setting
}
set sources {}
foreach line [split [read [open rtl/mch.f]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line] && ![string match "macros/*" $line]} {
    lappend sources rtl/$line
  }
}
read_slang -top mch_top -I rtl {*}$overrides {*}$sources
link_design mch_top
read_sdc syn/mch_top.sdc
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 8
}
synthesize -removed $out/removed.txt
report_checks -path_count 400 -format end > $out/timing.rpt
report_checks > $out/worst_path.rpt
report_design_area > $out/area.rpt
write_register_record $out/registers.txt
