# ============================================================================
# constraints.sdc : 62.4 MHz clock and port delays
# ============================================================================
current_design $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_name   core_clock
set clk_port   clk
set clk_period 16.026

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]
set_clock_uncertainty 0.20 [get_clocks $clk_name]

# ----------------------------------------------------------------------------
# Port delays, ns
# ----------------------------------------------------------------------------
# The surrounding chip is taken to use a quarter of the cycle on each side.
set in_max  4.00
set in_min  0.80
set out_max 4.00
set out_min 0.80

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max $in_max  -clock $clk_name $data_inputs
set_input_delay  -min $in_min  -clock $clk_name $data_inputs
set_output_delay -max $out_max -clock $clk_name $data_outputs
set_output_delay -min $out_min -clock $clk_name $data_outputs

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 $data_outputs
