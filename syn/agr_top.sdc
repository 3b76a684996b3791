# ============================================================================
# agr_top.sdc: clocks and port timing of agr_top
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
set gate_margin    20

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
create_clock -name core_clk -period $clock_period [get_ports i_clk]

set num_ports [llength [get_ports {i_rx_clk[*]}]]
if {$num_ports == 0} {
  set num_ports [llength [get_ports i_rx_clk]]
}

set rx_clocks {}
for {set port 0} {$port < $num_ports} {incr port} {
  if {$num_ports == 1 && [llength [get_ports {i_rx_clk[*]}]] == 0} {
    set clock_port [get_ports i_rx_clk]
  } else {
    set clock_port [get_ports "i_rx_clk\[$port\]"]
  }
  create_clock -name rx_clk$port -period $clock_period $clock_port
  lappend rx_clocks rx_clk$port
}

set_clock_uncertainty $clock_margin [all_clocks]

# The core clock and each receive clock are asynchronous. Every crossing
# passes a synchronizer of two or more flip-flops (agr_sync), whose bits are
# Gray coded, independent levels or held stable around their change, or a
# handshake that holds its data until the far side has taken it
# (agr_sync_hs). No path between the domains is timed, so these groups are
# the synchronizers' exception and the only one they need.
set clock_groups [list -group core_clk]
foreach clock $rx_clocks {
  lappend clock_groups -group $clock
}
set_clock_groups -asynchronous {*}$clock_groups

# ----------------------------------------------------------------------------
# Port helpers
# ----------------------------------------------------------------------------
# Bits of one port's slice of a packed [NUM_PORTS][width] bus.
proc port_slice {name port width} {
  set bits {}
  for {set bit 0} {$bit < $width} {incr bit} {
    lappend bits "$name\[[expr {$port * $width + $bit}]\]"
  }
  return [get_ports $bits]
}

proc input_timing {clock ports} {
  global input_max input_min
  set_input_delay -clock $clock -max $input_max $ports
  set_input_delay -clock $clock -min $input_min $ports
}

proc output_timing {clock ports} {
  global output_max output_min
  set_output_delay -clock $clock -max $output_max $ports
  set_output_delay -clock $clock -min $output_min $ports
}

# ----------------------------------------------------------------------------
# Core domain
# ----------------------------------------------------------------------------
input_timing core_clk [get_ports {
  i_rst_n i_tx_mac_data* i_tx_mac_ctrl* i_tx_pcs_hint*
  i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
}]
output_timing core_clk [get_ports {
  o_tx_pcs_data* o_tx_pcs_ctrl* o_pready o_prdata* o_pslverr
  o_irq o_pps o_strobe
}]

# The event inputs are asynchronous and enter through a two-flop
# synchronizer, so only their delay to the first flop is left open.
input_timing core_clk [get_ports i_event*]
set_false_path -from [get_ports i_event*]

# ----------------------------------------------------------------------------
# Receive domains
# ----------------------------------------------------------------------------
for {set port 0} {$port < $num_ports} {incr port} {
  set clock rx_clk$port
  if {$num_ports == 1 && [llength [get_ports {i_rx_rst_n[*]}]] == 0} {
    input_timing $clock [get_ports i_rx_rst_n]
  } else {
    input_timing $clock [get_ports "i_rx_rst_n\[$port\]"]
  }
  input_timing $clock [port_slice i_rx_pcs_data $port 64]
  input_timing $clock [port_slice i_rx_pcs_ctrl $port 8]
  input_timing $clock [port_slice i_rx_pcs_hint $port 32]
  output_timing $clock [port_slice o_rx_mac_data $port 64]
  output_timing $clock [port_slice o_rx_mac_ctrl $port 8]
}

# ----------------------------------------------------------------------------
# Clock gates
# ----------------------------------------------------------------------------
# Every clock gate (agr_clock_gate, also behind each agr_bank) is a latch and
# an AND gate, because the library gate cells are on the dont-use list. The
# enable at the AND gate gets the setup and hold margin below, which a gate
# cell would hold inside itself. The gated clocks follow their source clock
# through the AND gates and need no clocks of their own. The row gates of the
# queue take their enable through the latch while it is open and borrow time
# from that phase by design, so their latches report a slack of zero, and the
# check at the AND gate bounds the borrowing.
set_clock_gating_check -setup $gate_margin -hold $gate_margin

# ----------------------------------------------------------------------------
# Queue latch array
# ----------------------------------------------------------------------------
# The latch array of agr_ram is timed without an exception. Its row gates run
# on the inverted clock, so a row's latches are open in the low phase after
# the write edge and close at the next rising edge, where setup and hold of
# the write data are checked. A word read in the cycle after its write comes
# through the open latch, so the half-cycle path from the falling edge to
# o_prdata and to the queue's registers is a real one and stays timed.
