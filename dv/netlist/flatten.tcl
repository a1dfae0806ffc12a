# =============================================================================
# flatten.tcl : unit netlist to Liberty functions, one flat module
# =============================================================================

yosys -import

set lib     $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set unit    $::env(UNIT)
set variant $::env(VARIANT)

# Cell functions
foreach file [concat \
    [glob $lib/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz] \
    [list $lib/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib]] {
  read_liberty -ignore_miss_func $file
}
foreach file [glob $lib/fakeregfile_*.lib] {
  read_liberty -lib $file
}

read_verilog $::env(NETLIST)
hierarchy -check -top $unit
setattr -mod -unset keep_hierarchy
flatten -noscopeinfo
hierarchy -top $unit

# The wires left from the cell pins outnumber the cells several times and
# slow both simulators, so they are purged
opt_clean -purge

# A cell without a Liberty function is still an instance and fails the unit
select -assert-none {t:*} {t:$_*} %d {t:fakeregfile_*} %d

yosys rename $unit $variant
write_verilog -noattr $::env(GATES)
