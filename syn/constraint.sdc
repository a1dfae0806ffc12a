# =============================================================================
# constraint.sdc : 400 MHz controller clock, ASAP7 (ps)
# =============================================================================

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The flops that drive and sample the ports sit on the same clock tree as
# this block's own, so port delays count from the clock at one of the block's
# registers. After CTS that reference carries the propagated insertion delay
# of each corner, and only the skew within the tree is left to repair. Ideal
# before CTS, so synthesis times the ports as from the clock edge.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# The SoC side and the PHY take the rest of the cycle
set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max 500 -clock clk -reference_pin $reference $inputs
set_input_delay  -min 150 -clock clk -reference_pin $reference $inputs
set_output_delay -max 500 -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min 50  -clock clk -reference_pin $reference [all_outputs]

# Reset is released synchronously by the integrator and is timed as a data
# input before placement; the flow buffers it later
set_input_delay  -max 500 -clock clk -reference_pin $reference [get_ports rst_ni]
set_input_delay  -min 150 -clock clk -reference_pin $reference [get_ports rst_ni]
