# =============================================================================
# rd_queue.sby : nothing lost, duplicated or starved in opd_rd_queue
# =============================================================================

# Run from the repository root. Every task builds a queue of four entries.
# prove checks the reference queue, same-line order, burst-age order and
# candidate order under any legal scheduler and any line age. present adds
# the fair environment, with lines at most 8 cycles late and never older than
# a DRAM read of their line other than the one they wait for, and checks that
# the oldest read is presented at least once in every 8 cycles. live adds the
# rule that the oldest read is picked by its fourth presentation and checks
# that every read is picked within 800 cycles. urgent is live with every
# read urgent, so the oldest urgent read is the one that must be picked by
# its fourth presentation. These four are unbounded proofs by k-induction at
# depth 2. cover is a bounded search of depth 10 and must reach every cover
# of the live environment.

[tasks]
prove : default
present
live
urgent
cover

[options]
prove: mode prove
present: mode prove
live: mode prove
urgent: mode prove
cover: mode cover
prove: depth 2
present: depth 2
live: depth 2
urgent: depth 2
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top opd_rd_queue_harness -G Depth=4 opd_pkg.sv opd_age_matrix.sv opd_age_pick.sv opd_rd_queue.sv opd_rd_queue_harness.sv
present: read_slang -DFORMAL -DSYNTHESIS --top opd_rd_queue_harness -G Depth=4 -G Fair=1 opd_pkg.sv opd_age_matrix.sv opd_age_pick.sv opd_rd_queue.sv opd_rd_queue_harness.sv
live: read_slang -DFORMAL -DSYNTHESIS --top opd_rd_queue_harness -G Depth=4 -G Fair=1 -G Passes=4 opd_pkg.sv opd_age_matrix.sv opd_age_pick.sv opd_rd_queue.sv opd_rd_queue_harness.sv
urgent: read_slang -DFORMAL -DSYNTHESIS --top opd_rd_queue_harness -G Depth=4 -G Fair=1 -G Passes=4 -G Urgent=1 opd_pkg.sv opd_age_matrix.sv opd_age_pick.sv opd_rd_queue.sv opd_rd_queue_harness.sv
cover: read_slang -DFORMAL -DSYNTHESIS --top opd_rd_queue_harness -G Depth=4 -G Fair=1 -G Passes=4 opd_pkg.sv opd_age_matrix.sv opd_age_pick.sv opd_rd_queue.sv opd_rd_queue_harness.sv
prep -top opd_rd_queue_harness

[files]
rtl/opd_pkg.sv
rtl/opd_age_matrix.sv
rtl/opd_age_pick.sv
rtl/opd_rd_queue.sv
formal/rd_queue/opd_rd_queue_harness.sv
