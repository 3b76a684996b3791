# ============================================================================
# agr_phc.sdc: clock and port timing of the time-of-day clock built alone
# ============================================================================

# ----------------------------------------------------------------------------
# Figures (ps)
# ----------------------------------------------------------------------------
set clock_period   2560
set input_max      512
set input_min      50
set output_max     512
set output_min     20
set clock_margin   20
set spare          256
set access_max     900
set gate_margin    20

# ----------------------------------------------------------------------------
# Clock and ports
# ----------------------------------------------------------------------------
create_clock -name core_clk -period $clock_period [get_ports i_clk]
# A tenth of the period is kept spare on top of the clock margin.
set_clock_uncertainty [expr {$clock_margin + $spare}] [all_clocks]
set_clock_gating_check -setup $gate_margin -hold $gate_margin

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# A register access passes the APB port and the register file decode on the
# way in and the read mux on the way out, so the unit keeps what is left.
set_input_delay -max $access_max -clock core_clk [get_ports i_reg*]
set_output_delay -max $access_max -clock core_clk [get_ports {o_reg_rdata* o_reg_err}]
