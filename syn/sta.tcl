# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS_nldm*] {
  read_liberty $lib
}
foreach macro {fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(OPD_ROOT)/syn/constraint.sdc

# Data pins only before placement, because resets are not yet buffered
set_false_path -from [get_ports rst_ni]

report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -fields {slew cap} -digits 1
puts "worst slack [sta::worst_slack_cmd max]"
report_tns
