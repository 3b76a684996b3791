# ============================================================================
# agr_path.sdc: clock and port timing of one path built alone
# ============================================================================

# ----------------------------------------------------------------------------
# Figures (ps)
# ----------------------------------------------------------------------------
set clock_period 2560
set input_max    512
set input_min    50
set output_max   512
set output_min   20
set clock_margin 20

# ----------------------------------------------------------------------------
# Clock and ports
# ----------------------------------------------------------------------------
create_clock -name path_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_margin [all_clocks]

# The time inputs come straight from the time-of-day registers, so they get
# a small delay instead of the port budget.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock path_clk $data_inputs
set_input_delay -min $input_min -clock path_clk $data_inputs
set_input_delay -max 100 -clock path_clk [get_ports {i_corr_time* i_tod*}]
set_output_delay -max $output_max -clock path_clk [all_outputs]
set_output_delay -min $output_min -clock path_clk [all_outputs]
