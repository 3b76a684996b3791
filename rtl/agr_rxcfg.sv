// ============================================================================
// agr_rxcfg.sv: receive-domain ingress settings and event toggles
// ============================================================================
module agr_rxcfg
  import agr_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_core_rst_n,
    input  logic                 i_cfg_req,
    input  logic                 i_cfg_invalid,
    input  path_settings_t       i_cfg_data,
    input  tf_cfg_t              i_tf_cfg,
    output logic                 o_cfg_ack,
    output logic                 o_ready,
    output logic                 o_core_rst_n,
    output path_settings_t       o_settings,
    output logic                 o_settings_valid,
    output tf_cfg_t              o_tf_cfg,
    output logic           [4:0] o_kp_copy,
    input  path_events_t         i_events,
    output logic           [2:0] o_event_toggles
);

  localparam int SYNC_STAGES = 2;

  // ==========================================================================
  // Crossings from the core
  // ==========================================================================
  logic core_rst_n_sync;
  logic invalid_sync;

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_core_rst_n),
      .o_q    (core_rst_n_sync)
  );

  // resets to invalid so that nothing is trusted before the first sample
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_invalid_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_cfg_invalid),
      .o_q    (invalid_sync)
  );

  // ==========================================================================
  // Late copy of the receive reset
  // ==========================================================================
  // The ready level falls and the toggles clear two cycles into a receive
  // reset, so a toggle change made just before the reset reaches the core
  // while ready is still seen high, and the clearing arrives after ready is
  // seen low. A receive reset must therefore last at least five cycles.
  localparam int RESET_DELAY = 2;

  logic [RESET_DELAY-1:0] rst_delay_r;
  logic                   hold_rst_n;

  // plain delay line of the reset itself, so it has no reset of its own
  always_ff @(posedge i_clk) begin
    rst_delay_r <= {rst_delay_r[RESET_DELAY-2:0], i_rst_n};
  end

  assign hold_rst_n = i_rst_n | rst_delay_r[RESET_DELAY-1];

  // ==========================================================================
  // Handshake and settings copy
  // ==========================================================================
  // The follower takes the bits of TF_GAIN, TF_LOCK_BOUND and TF_LOCK_COUNT
  // that it uses in the same copy as the path settings.
  localparam int LOCK_LSB = 8;
  localparam int LOCK_W = 16 - LOCK_LSB;
  localparam logic [4:0] KP_SHIFT_MIN = 5'd3;
  localparam logic [4:0] KI_SHIFT_MIN = 5'd10;

  typedef struct packed {
    logic [4:0]        kp_shift;
    logic [4:0]        ki_shift;
    logic [LOCK_W-1:0] lock_bound;
    logic [LOCK_W-1:0] lock_count;
  } follow_cfg_t;

  typedef struct packed {
    path_settings_t path;
    follow_cfg_t    follow;
  } rx_cfg_t;

  localparam follow_cfg_t FOLLOW_RESET = '{
      kp_shift: TF_CFG_RESET.kp_shift,
      ki_shift: TF_CFG_RESET.ki_shift,
      lock_bound: TF_CFG_RESET.lock_bound[15:LOCK_LSB],
      lock_count: TF_CFG_RESET.lock_count[15:LOCK_LSB]
  };

  logic        settings_rst_n;
  logic        captured;
  logic        ready_r;
  logic        valid_r;
  logic        valid;
  rx_cfg_t     cfg_in;
  rx_cfg_t     cfg;
  follow_cfg_t follow;

  assign settings_rst_n = i_rst_n & core_rst_n_sync;

  assign cfg_in.path = i_cfg_data;

  // Shifts below the minimum act as the minimum. They are raised here, on the
  // core side of the copy, to keep the compare out of the follower's loop.
  assign cfg_in.follow = '{
          kp_shift: (i_tf_cfg.kp_shift < KP_SHIFT_MIN) ? KP_SHIFT_MIN : i_tf_cfg.kp_shift,
          ki_shift: (i_tf_cfg.ki_shift < KI_SHIFT_MIN) ? KI_SHIFT_MIN : i_tf_cfg.ki_shift,
          lock_bound: i_tf_cfg.lock_bound[15:LOCK_LSB],
          lock_count: i_tf_cfg.lock_count[15:LOCK_LSB]
      };

  agr_sync_hs #(
      .WIDTH ($bits(rx_cfg_t)),
      .STAGES(SYNC_STAGES)
  ) u_cfg_hs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data_rst_n(core_rst_n_sync),
      .i_req       (i_cfg_req),
      .i_data      (cfg_in),
      .o_ack       (o_cfg_ack),
      .o_data      (cfg),
      .o_captured  (captured)
  );

  always_ff @(posedge i_clk) begin
    if (!hold_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Valid rises one cycle after the copy. A request left over from a timed
  // out commit can be copied late, after the core has changed the shadow,
  // and the core raises the invalid level before it unlocks the shadow, so
  // the extra cycle lets that level through before valid can show.
  always_ff @(posedge i_clk) begin
    if (!settings_rst_n) begin
      valid_r <= 1'b0;
    end else if (captured) begin
      valid_r <= 1'b1;
    end
  end

  // The synchronized core reset also masks valid, so a late first stage of
  // its synchronizer cannot leave a stale copy valid for the cycle before
  // valid_r clears.
  assign valid = valid_r & ~invalid_sync & core_rst_n_sync;

  // The follower runs on the reset values whenever the copy is not valid,
  // so a dropped or stale copy never reaches it.
  assign follow = valid ? cfg.follow : FOLLOW_RESET;

  assign o_ready = ready_r;
  assign o_core_rst_n = core_rst_n_sync;
  assign o_settings = cfg.path;
  assign o_settings_valid = valid;
  assign o_kp_copy = cfg.follow.kp_shift;

  always_comb begin
    o_tf_cfg = '0;
    o_tf_cfg.kp_shift = follow.kp_shift;
    o_tf_cfg.ki_shift = follow.ki_shift;
    o_tf_cfg.lock_bound[15:LOCK_LSB] = follow.lock_bound;
    o_tf_cfg.lock_count[15:LOCK_LSB] = follow.lock_count;
  end

  // bits 7:0 of LOCK_BOUND and LOCK_COUNT are not used
  logic unused_tf_cfg;
  assign unused_tf_cfg = ^{i_tf_cfg.lock_bound[LOCK_LSB-1:0], i_tf_cfg.lock_count[LOCK_LSB-1:0]};

  // ==========================================================================
  // Event toggles
  // ==========================================================================
  logic [2:0] toggle_r;
  logic [2:0] toggle_events;

  // events are taken only outside reset, also while the clearing waits
  assign toggle_events = i_events & {3{i_rst_n}};

  always_ff @(posedge i_clk) begin
    if (!hold_rst_n) begin
      toggle_r <= '0;
    end else begin
      toggle_r <= toggle_r ^ toggle_events;
    end
  end

  assign o_event_toggles = toggle_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_valid_after_capture :
  assert property (@(posedge i_clk) disable iff (!settings_rst_n) !valid_r && !captured |=> !valid_r);

  a_valid_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) invalid_sync |-> !o_settings_valid);

  a_follow_reset_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_settings_valid |-> follow == FOLLOW_RESET);

  a_reset_length :
  assert property (@(posedge i_clk) $fell(i_rst_n) |=> !i_rst_n [* 4]);

  a_toggles_held_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && hold_rst_n |=> $stable(toggle_r));

  a_cleared_late :
  assert property (@(posedge i_clk) !hold_rst_n |=> !ready_r && toggle_r == '0);
`endif

endmodule
