# Synthesis estimate of one unit at full size: gatesyn tools/synth_unit.tcl TOP FILE_LIST

if {[llength $argv] != 2} {
  puts stderr "usage: gatesyn tools/synth_unit.tcl TOP FILE_LIST"
  exit 1
}
lassign $argv top list
if {![info exists ::env(FLOW_HOME)]} {
  puts stderr "synth_unit: FLOW_HOME is not set"
  exit 1
}
set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# The same slow-corner cells and macros as synth.sh, macros last.
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeregfile_128x64.lib
  fakeregfile_64x64.lib
  fakeregfile_32x46.lib
  fakeram7_2048x39.lib
  fakeram7_256x256.lib
  fakeram_256x128.lib
  fakeram_256x64.lib
  fakeram_512x8.lib
} {
  if {![file exists $libs/$lib]} {
    puts stderr "synth_unit: missing library $libs/$lib"
    exit 1
  }
  read_liberty $libs/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set files {}
set handle [open $list]
foreach line [split [read $handle] \n] {
  set line [string trim $line]
  if {$line ne "" && ![string match #* $line]} {
    lappend files $line
  }
}
close $handle
read_rtl -top $top -define JSL_RAM_MACROS=1 {*}$files
link_design $top
read_sdc syn/jsl_top.sdc
read_sdc syn/jsl_top_synth.sdc
set_layout_estimate -figures {pin_trees 16}

# SYNTHESIS AND REPORTS
synthesize
report_results
report_estimate -path_count 4
