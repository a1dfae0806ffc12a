# =============================================================================
# constraint.sdc : 400 MHz controller clock, ASAP7 (ps)
# =============================================================================

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

# Hold keeps 20 ps of the 50 ps. Launch and capture share one edge, so the
# cycle jitter in the setup figure cancels, and after CTS the skew is
# propagated rather than estimated. The 20 ps covers the parasitics that
# change after the last hold repair.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The flops that drive and sample the ports sit on the same clock tree as
# this block's own, so port delays count from the clock at one of the block's
# flops. After CTS that reference carries the propagated insertion delay of
# each corner, and only the skew within the tree is left to repair. Ideal
# before CTS, so synthesis times the ports as from the clock edge.
#
# The reference is the first flop by instance name, so that every run of a
# unit picks the same one. Macros are left out because their clock pins hang
# on a tree of their own, with the delay buffers that balance it.
set flops {}
foreach cell [get_cells -quiet -filter "ref_name =~ DFF*" [all_registers -edge_triggered]] {
  lappend flops [get_full_name $cell]
}
set reference [get_pins [lindex [lsort $flops] 0]/CLK]

# The SoC side and the PHY take the rest of the cycle. A flop on the same
# tree as the reference changes its output no earlier than its fastest CLK to
# QN (DFFHQNx1_ASAP7_75t_R in the FF library, 32.2 ps at 5 ps slew and the
# smallest load). The reference carries the insertion delay already, so none
# is added. Outputs are held for the same 32 ps, the input budget of the
# receiving unit.
set hold_min 32
set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max 500        -clock clk -reference_pin $reference $inputs
set_input_delay  -min $hold_min  -clock clk -reference_pin $reference $inputs
set_output_delay -max 500        -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min -$hold_min -clock clk -reference_pin $reference [all_outputs]

# Reset is released synchronously by the integrator and is timed as a data
# input before placement; the flow buffers it later
set_input_delay  -max 500       -clock clk -reference_pin $reference [get_ports rst_ni]
set_input_delay  -min $hold_min -clock clk -reference_pin $reference [get_ports rst_ni]
