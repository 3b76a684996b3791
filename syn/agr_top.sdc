# ============================================================================
# agr_top.sdc: clocks, port timing and crossings of agr_top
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
set gray_max       180
set gray_min       30
set crossing_max   2560
set event_max      200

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

# The event inputs are asynchronous and enter a two-flop synchronizer. The
# delay to its first flop adds to the capture error, so it is bounded to
# event_max beyond the input delay, and the hold check is met by any path.
input_timing core_clk [get_ports i_event*]
set_max_delay [expr {$input_max + $event_max}] -ignore_clock_latency -from [get_ports i_event*]
set_min_delay 0 -ignore_clock_latency -from [get_ports i_event*]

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
# Clock crossings
# ----------------------------------------------------------------------------
# The core clock and each receive clock are asynchronous. No clock groups are
# set, because they would override every bound below. Each crossing is timed
# as a data path alone, from the launching clock pin to the capturing pin
# without either clock tree, and its hold check is met by any path.
#
# The Gray code of residence counter bits 29:18 enters each follower through
# u_gray_sync. Its delay, and the difference between the two clock trees,
# goes one for one into every ingress timestamp, so the bus is kept short,
# and the pair of bounds holds its skew within gray_max - gray_min (150 ps).
#
# The snapshot into the follower, the mailbox entry into the core latch bank
# and the settings copy into the receive banks are held until the far side
# acknowledges them, and are taken at least two capture edges after their
# request is first sampled. One core period keeps a cycle of that window.
#
# Every other crossing ends at the first stage of an agr_sync and carries a
# level, a toggle or the Gray step epoch. One core period keeps the cycle
# counts of their handshakes.

# cells of flat and kept hierarchy alike
proc cells {pattern} {
  return [get_cells -hierarchical $pattern]
}

set gray_from  [cells *res_gray_r*]
set gray_to    [cells *u_gray_sync.stage_r*]
set snap_from  [cells *u_snap_bank.o_q*]
set entry_from [cells *u_held.o_q*]
set entry_to   [cells *u_entry.bank_word*]
set cfg_to     [cells {*u_cfg.bank_word* *u_cfg_deep.o_q*}]

# each clock pair, then the held data
foreach clock $rx_clocks {
  foreach {from to} [list core_clk $clock $clock core_clk] {
    set_max_delay $crossing_max -ignore_clock_latency \
      -from [get_clocks $from] -to [get_clocks $to]
    set_min_delay 0 -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
  }
  set_max_delay $crossing_max -ignore_clock_latency -from $snap_from -to [get_clocks $clock]
}
set_max_delay $crossing_max -ignore_clock_latency -from $entry_from -to $entry_to
set_max_delay $crossing_max -ignore_clock_latency -from [get_clocks core_clk] -to $cfg_to

# Gray bus
set_max_delay $gray_max -ignore_clock_latency -from $gray_from -to $gray_to
set_min_delay $gray_min -ignore_clock_latency -from $gray_from -to $gray_to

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
