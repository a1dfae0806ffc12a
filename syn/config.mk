# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = opd_top
export DESIGN_NICKNAME     = opd_top

export VERILOG_FILES       = $(shell sed -e '/^[+-]/d' -e '/^\s*$$/d' -e 's|^|$(OPD_ROOT)/|' $(OPD_ROOT)/rtl/opd_top.f)
export VERILOG_INCLUDE_DIRS = $(OPD_ROOT)/rtl
export VERILOG_DEFINES     = -DSYNTHESIS -DOPD_ASAP7_MACROS
export SDC_FILE            = $(OPD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      :=
export SYNTH_HIERARCHICAL  = 1

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros used by the RAM wrapper
MACROS                     = fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.5
# The area script of ABC keeps mapping time practical on the 64-entry pick trees
export ABC_AREA           = 1

# Hold repair aims above zero, because the fast corner lands within a few ps
export HOLD_SLACK_MARGIN   = 20

# Buffer share of the repair steps
export PRE_CTS_TCL          = $(OPD_ROOT)/syn/repair_budget.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OPD_ROOT)/syn/repair_budget.tcl
