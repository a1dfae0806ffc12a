# =============================================================================
# elab.tcl : whole-design elaboration checks
# =============================================================================

yosys read_slang -f rtl/opd_top.f --top opd_top
yosys hierarchy -check -top opd_top
yosys proc
yosys flatten

# No latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# No combinational loop, undriven or multiply driven net
yosys check -assert
