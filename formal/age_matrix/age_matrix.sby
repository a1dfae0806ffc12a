# =============================================================================
# age_matrix.sby : insertions and moves of opd_age_matrix
# =============================================================================

# Run from the repository root. prove is an unbounded proof by k-induction
# on six entries, cover reaches a move in the cycle of a write.

[tasks]
prove : default
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top opd_age_matrix_harness opd_age_matrix.sv opd_age_matrix_harness.sv
prep -top opd_age_matrix_harness

[files]
rtl/opd_age_matrix.sv
formal/age_matrix/opd_age_matrix_harness.sv
