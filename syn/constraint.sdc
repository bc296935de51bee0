# =============================================================================
# constraint.sdc
# Timing constraints for the DSP top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period 8000

create_clock -name clk -period $clk_period [get_ports clk]

# The slave's symbol clock follows phase_code, which may move one step of
# 1/128 symbol in any clock, so one period can be 62.5 ps short.
set_clock_uncertainty -setup 62.5 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

set input_delay_max  2000
set input_delay_min  100
set output_delay_max 2000
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------

# Resets reach only clear pins and, at the top, the reset synchronizer, whose
# flops assert and release every domain on clk. The ports carry no timing.
set reset_ports [get_ports -quiet {rst_n presetn core_rst_n apb_rst_n por_rst_n}]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

# link_enable and master_select come from PHY control on another clock and
# enter two-stage synchronizers.
set async_ports [get_ports -quiet {link_enable master_select}]
if { [llength $async_ports] > 0 } {
  set_false_path -from $async_ports
}
