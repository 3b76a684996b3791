# ============================================================================
# agr_tfollow.sdc: clock and ports of a follower or watch built alone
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
create_clock -name local_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_margin [all_clocks]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock local_clk $data_inputs
set_input_delay -min $input_min -clock local_clk $data_inputs
set_output_delay -max $output_max -clock local_clk [all_outputs]
set_output_delay -min $output_min -clock local_clk [all_outputs]

# Inputs from the other domain enter through synchronizers, or are held
# while an acknowledge is high (the snapshot), so they are not timed. The
# core reset level and the settings come from the port's settings crossing
# in the follower's own domain and are timed.
if {[llength [get_ports {i_res_gray*}]] > 0} {
  set_false_path -from [get_ports {i_res_gray* i_hold i_snap_ack i_snap*}]
} else {
  set_false_path -from [get_ports {i_heartbeat i_locked i_snap_req}]
}
