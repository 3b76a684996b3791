# ============================================================================
# agr_tsq.sdc: clock and port timing of the queue built alone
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
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_margin [all_clocks]

# The time inputs come straight from the time-of-day registers. The mailbox
# valid leaves a register through two gates, and the mailbox data is held
# stable from another domain, so both get a small delay instead of the port
# budget.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_input_delay -max 100 -clock core_clk [get_ports {i_tod* i_res* i_epoch*}]
set_input_delay -max 150 -clock core_clk [get_ports {i_rx_valid* i_rx_tag* i_rx_corr* i_rx_epoch*}]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
