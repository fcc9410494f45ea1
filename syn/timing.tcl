# Setup timing of the synthesized netlist at the slow corner, one worst path per unit.

foreach name {LIBS NETLIST SDC SYNTH_SDC REPORT} {
  if {![info exists ::env($name)]} {
    puts stderr "timing: $name is not set"
    exit 1
  }
}

# DESIGN
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design jsl_top
read_sdc $::env(SDC)
read_sdc $::env(SYNTH_SDC)

# UNITS BY INSTANCE PATH
# The first pattern that matches an endpoint names its unit; ports come last.
set units {
  crc32c   {u_rx_parse.u_crc.* u_tx_build.u_asm.u_crc.*}
  rx_psn   {u_qp_ctx.u_rx_psn.*}
  rx_parse {u_rx_parse.*}
  qp_ctx   {u_qp_ctx.*}
  place    {u_place.*}
  cmpl     {u_cmpl.*}
  ack_gen  {u_ack_gen.*}
  tx_sched {u_tx_sched.*}
  retx     {u_retx.*}
  path_sel {u_path_sel.*}
  tx_build {u_tx_build.*}
  csr      {u_csr.*}
  axi_port {g_port*u_axi_port.*}
  top      {*}
}

proc unit_of {name} {
  foreach {unit patterns} $::units {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        return $unit
      }
    }
  }
  return top
}

# ENDPOINT SLACKS
set out [open $::env(REPORT) w]
set failing 0
set endpoints 0
array set worst {}
array set worst_pin {}
array set failing_in {}
array set group_worst {}
array set group_pin {}
array set group_count {}
foreach pin [sta::endpoints] {
  set name [get_full_name $pin]
  if {[string first / $name] >= 0 && [get_property $pin direction] eq "output"} {
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack > 1e29} {
    continue
  }
  incr endpoints
  set unit [unit_of $name]
  if {![info exists failing_in($unit)]} {
    set failing_in($unit) 0
  }
  if {$slack < 0} {
    incr failing
    incr failing_in($unit)
    set group [regsub -all {\[[0-9]+\]} [regsub {\$_.*$} $name ""] {[*]}]
    if {![info exists group_count($group)]} {
      set group_count($group) 0
    }
    incr group_count($group)
    if {![info exists group_worst($group)] || $slack < $group_worst($group)} {
      set group_worst($group) $slack
      set group_pin($group) $pin
    }
  }
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_pin($unit) $pin
  }
}

# SUMMARY
set cells [get_cells *]
set macros 0
set flops 0
foreach cell $cells {
  set ref [get_property $cell ref_name]
  if {[string match fake* $ref]} {
    incr macros
  } elseif {[string match DFF* $ref]} {
    incr flops
  }
}
puts $out "timing: worst_slack_ps [format %.1f [worst_slack -max]]"
puts $out "timing: tns_ps [format %.1f [total_negative_slack -max]]"
puts $out "timing: endpoints $endpoints"
puts $out "timing: failing_endpoints $failing"
puts $out "timing: cells [llength $cells]"
puts $out "timing: macros $macros"
puts $out "timing: flops $flops"
foreach {unit patterns} $units {
  if {[info exists worst($unit)]} {
    puts $out "unit: $unit worst_slack_ps [format %.1f $worst($unit)] failing $failing_in($unit) endpoint [get_full_name $worst_pin($unit)]"
  }
}

# FAILING ENDPOINTS BY REGISTER
# Bits of one register or macro pin bus form one group, worst first.
set groups {}
foreach group [array names group_count] {
  lappend groups [list $group_worst($group) $group]
}
set group_paths {}
array set shown {}
foreach item [lsort -real -index 0 $groups] {
  set group [lindex $item 1]
  set unit [unit_of [get_full_name $group_pin($group)]]
  if {![info exists shown($unit)]} {
    set shown($unit) 0
  }
  if {$shown($unit) < 5} {
    incr shown($unit)
    lappend group_paths $unit $group_pin($group)
  }
  puts $out "group: $unit worst_slack_ps [format %.1f $group_worst($group)] failing $group_count($group) endpoint [get_full_name $group_pin($group)]"
}
close $out

# WORST PATH OF EACH UNIT
sta::redirect_file_append_begin $::env(REPORT)
foreach {unit patterns} $units {
  if {[info exists worst($unit)]} {
    puts "path_of_unit: $unit"
    report_checks -path_delay max -to $worst_pin($unit) -fields {fanout cap slew} -digits 1
  }
}

# WORST PATHS OF THE WORST GROUPS OF EACH UNIT
foreach {unit pin} $group_paths {
  puts "path_of_group: $unit"
  report_checks -path_delay max -to $pin -fields {fanout cap slew} -digits 1
}
sta::redirect_file_end
