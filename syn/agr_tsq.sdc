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
set gate_margin  20

# ----------------------------------------------------------------------------
# Clock and ports
# ----------------------------------------------------------------------------
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_margin [all_clocks]

# The time inputs come straight from the time-of-day registers, and the
# mailbox inputs from the core registers of the mailboxes, the drop through
# two gates, so both get a small delay instead of the port budget.
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_input_delay -max 100 -clock core_clk [get_ports {i_tod* i_res* i_epoch*}]
set_input_delay -max 150 -clock core_clk [get_ports {i_rx_valid* i_rx_tag* i_rx_corr* i_rx_epoch* i_rx_drop*}]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# ----------------------------------------------------------------------------
# Register file clock gates
# ----------------------------------------------------------------------------
# Each row of the queue's register file is clocked through a latch and an AND
# gate rather than a library gate cell, so the enable at the AND gate gets the
# setup and hold margin that such a cell would hold itself. The gated clocks
# follow the core clock through these gates and need no clocks of their own.
# The enable latches borrow time from the high phase by design and give it
# back at this check, half a cycle after the enable is launched.
set_clock_gating_check -setup $gate_margin -hold $gate_margin
