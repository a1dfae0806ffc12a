# =============================================================================
# signoff.tcl : routed unit, both corners, routing completeness
# =============================================================================

set platform $::env(FLOW_HOME)/platforms/asap7
set results  $::env(RESULTS_DIR)

# Corners
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  foreach lib [glob $platform/lib/NLDM/*RVT_${tag}_nldm*] {
    read_liberty -corner $corner $lib
  }
  foreach macro {fakeregfile_64x64 fakeregfile_32x46} {
    read_liberty -corner $corner $platform/lib/NLDM/$macro.lib
  }
}

read_db   $results/6_final.odb
read_sdc  $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Slack per corner and check
foreach corner {WC BC} {
  foreach {check kind} {max setup min hold} {
    puts "$kind slack $corner"
    report_checks -path_delay $check -scenes $corner -format slack_only -digits 1
  }
}

# Setup TNS per corner, summed over the failing endpoints
foreach corner {WC BC} {
  set total 0.0
  foreach path_end [find_timing_paths -path_delay max -scenes $corner \
      -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [$path_end slack]}]
  }
  puts [format "setup tns %s %.1f" $corner [expr {$total * 1e12}]]
}

# Every signal net with two or more pins carries wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"
puts "instances [llength [[ord::get_db_block] getInsts]]"
