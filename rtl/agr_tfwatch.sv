// ============================================================================
// agr_tfwatch.sv: core-side heartbeat watch and lock status of a follower
// ============================================================================
module agr_tfwatch (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_heartbeat,
    input  logic i_locked,
    input  logic i_snap_req,
    output logic o_snap_req,
    input  logic i_snap_ack,
    output logic o_hold,
    output logic o_locked,
    output logic o_lock_lost
);

  localparam int SYNC_STAGES = 2;
  localparam int TIMER_W = 11;

  // The timer is an LFSR (x^11 + x^9 + 1) in place of a counter. Its seed
  // reaches all ones after 1,562 steps, in the last cycle of the 4 us
  // without a heartbeat change.
  localparam logic [TIMER_W-1:0] TIMER_SEED = 11'h381;

  // ==========================================================================
  // Crossings from the receive domain
  // ==========================================================================
  logic heartbeat_sync;
  logic locked_sync;

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_heartbeat_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_heartbeat),
      .o_q    (heartbeat_sync)
  );

  // resets high, so that only a low level seen after the reset counts
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_locked_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_locked),
      .o_q    (locked_sync)
  );

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_snap_req),
      .o_q    (o_snap_req)
  );

  // ==========================================================================
  // Heartbeat timer and hold
  // ==========================================================================
  // An acknowledge rise also restarts the timer: the follower can only have
  // asked for it with its clock running.
  logic heartbeat_prev_r;
  logic ack_prev_r;
  logic [TIMER_W-1:0] timer_r, timer_nxt;
  logic hold_r, hold_nxt;
  logic toggle;
  logic ack_rise;
  logic timeout;

  assign toggle   = heartbeat_sync ^ heartbeat_prev_r;
  assign ack_rise = i_snap_ack & ~ack_prev_r;
  assign timeout  = (&timer_r) & ~toggle & ~ack_rise;

  // The timer runs on past the timeout. It comes back to all ones only while
  // the hold is high, and the hold falls only on a restart.
  always_comb begin
    timer_nxt = {timer_r[TIMER_W-2:0], timer_r[TIMER_W-1] ^ timer_r[TIMER_W-3]};
    if (toggle || ack_rise) begin
      timer_nxt = TIMER_SEED;
    end
  end

  assign hold_nxt = timeout | (hold_r & ~ack_rise);

  // ==========================================================================
  // Lock status
  // ==========================================================================
  // After the core reset and through each hold the lock level is trusted
  // again only once it has been seen low.
  logic seen_low_r, seen_low_nxt;
  logic locked_r, locked_nxt;
  logic lost_r;

  assign seen_low_nxt = ~locked_sync | (seen_low_r & ~hold_r);
  assign locked_nxt   = locked_sync & seen_low_r & ~hold_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      heartbeat_prev_r <= 1'b0;
      ack_prev_r       <= 1'b0;
      timer_r          <= TIMER_SEED;
      hold_r           <= 1'b0;
      seen_low_r       <= 1'b0;
      locked_r         <= 1'b0;
      lost_r           <= 1'b0;
    end else begin
      heartbeat_prev_r <= heartbeat_sync;
      ack_prev_r       <= i_snap_ack;
      timer_r          <= timer_nxt;
      hold_r           <= hold_nxt;
      seen_low_r       <= seen_low_nxt;
      locked_r         <= locked_nxt;
      lost_r           <= locked_r & ~locked_nxt;
    end
  end

  assign o_hold      = hold_r;
  assign o_locked    = locked_r;
  assign o_lock_lost = lost_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // hold and lock status
  a_no_lock_in_hold :
  assert property (o_hold |-> !o_locked);
  a_hold_kept :
  assert property (hold_r && !ack_rise |=> hold_r);
  a_hold_rise :
  assert property (!hold_r && hold_nxt |-> &timer_r);
  a_timer_live :
  assert property (timer_r != '0);
  a_lost_on_fall :
  assert property (o_locked && !locked_nxt |=> o_lock_lost);
  a_lost_only_on_fall :
  assert property (o_lock_lost |-> $past(o_locked) && !o_locked);
  a_lock_trusted :
  assert property ($rose(o_locked) |-> $past(seen_low_r));
`endif

endmodule
