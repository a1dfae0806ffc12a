# =============================================================================
# repair_budget.tcl : larger buffer share for timing repair
# =============================================================================

# Hold repair at the fast corner buffers most input-to-register paths of the
# larger units and stops at the resizer's default share of 20% of the
# instances, so the repair in CTS and global route may use up to half.
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper {args} {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 50
}
