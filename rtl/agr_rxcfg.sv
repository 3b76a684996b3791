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
  logic core_rst_level;
  logic invalid_sync;

  // not reset, so a receive reset leaves it alone, and it settles in two cycles of any core reset
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (i_core_rst_n),
      .o_q    (core_rst_level)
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
  // The ready level falls two cycles into a receive reset and rises at its
  // end, which sets the timing of RX_READY and of the drop it reports.
  localparam int RESET_DELAY = 2;

  logic [RESET_DELAY-1:0] rst_delay_r;
  logic                   hold_rst_n;
  logic                   core_rst_n_sync;

  // plain delay line of the reset itself, so it has no reset of its own
  always_ff @(posedge i_clk) begin
    rst_delay_r <= {rst_delay_r[RESET_DELAY-2:0], i_rst_n};
  end

  assign hold_rst_n = i_rst_n | rst_delay_r[RESET_DELAY-1];

  // The core reset level reads as in reset from the first edge of a receive
  // reset until two edges after it, as a synchronizer reset with it would.
  assign core_rst_n_sync = core_rst_level & (&rst_delay_r);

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
  logic        captured_r;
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
  // Both compares are decoded from the bits. A KP_SHIFT with bits 4:2 clear
  // is 3 or less, and setting bits 1:0 raises it to 3.
  logic kp_high_clear;
  logic ki_below_min;

  assign kp_high_clear = i_tf_cfg.kp_shift[4:2] == '0;
  assign ki_below_min = !i_tf_cfg.ki_shift[4] && (!i_tf_cfg.ki_shift[3] || i_tf_cfg.ki_shift[2:1] == '0);

  assign cfg_in.follow = '{
          kp_shift: i_tf_cfg.kp_shift | {3'b000, {2{kp_high_clear}}},
          ki_shift: ki_below_min ? KI_SHIFT_MIN : i_tf_cfg.ki_shift,
          lock_bound: i_tf_cfg.lock_bound[15:LOCK_LSB],
          lock_count: i_tf_cfg.lock_count[15:LOCK_LSB]
      };

  // commit request and acknowledge
  logic req_sync;
  logic ack_r;
  logic load;

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_cfg_req),
      .o_q    (req_sync)
  );

  assign load = req_sync & ~ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= req_sync;
    end
  end

  // captured_r is the registered enable of the copy bank, and synthesis
  // merges the two.
  always_ff @(posedge i_clk) begin
    if (!settings_rst_n) begin
      captured_r <= 1'b0;
    end else begin
      captured_r <= load;
    end
  end

  // The latency feeds the sample adder of the path and the shifts the
  // follower's loop, which need the whole cycle, so they are registered. The
  // rest is held in latches. Both take the copy at the same load, so every
  // register of this domain sees old and new fields change at the same edge.
  typedef struct packed {
    latency_t   latency;
    logic [4:0] kp_shift;
    logic [4:0] ki_shift;
  } deep_cfg_t;

  typedef struct packed {
    asym_t                     asym;
    action_t [EVENT_TYPES-1:0] actions;
    logic [LOCK_W-1:0]         lock_bound;
    logic [LOCK_W-1:0]         lock_count;
  } shallow_cfg_t;

  deep_cfg_t    deep_in;
  deep_cfg_t    deep_q;
  shallow_cfg_t shallow_in;
  shallow_cfg_t shallow_q;

  assign deep_in = '{
          latency: cfg_in.path.latency,
          kp_shift: cfg_in.follow.kp_shift,
          ki_shift: cfg_in.follow.ki_shift
      };

  assign shallow_in = '{
          asym: cfg_in.path.asym,
          actions: cfg_in.path.actions,
          lock_bound: cfg_in.follow.lock_bound,
          lock_count: cfg_in.follow.lock_count
      };

  agr_bank #(
      .WIDTH($bits(deep_cfg_t))
  ) u_cfg_deep (
      .i_clk  (i_clk),
      .i_rst_n(settings_rst_n),
      .i_en   (load),
      .i_d    (deep_in),
      .o_q    (deep_q)
  );

  // The core holds the shadow from its request until it has seen the
  // acknowledge, so the data is settled through the cycle after the load.
  // A late copy of a dropped commit can meet a shadow write while the
  // latches are open and keep a mixture of old and new bits. The bank's own
  // hold check is therefore off, and the checks below show that such a copy
  // is never used as valid. The copy has no reset and is read only while
  // valid.
  agr_latch_bank #(
      .WIDTH     ($bits(shallow_cfg_t)),
      .CHECK_HOLD(1'b0)
  ) u_cfg (
      .i_clk  (i_clk),
      .i_rst_n(settings_rst_n),
      .i_en   (load),
      .i_d    (shallow_in),
      .o_q    (shallow_q)
  );

  always_comb begin
    cfg.path.latency      = deep_q.latency;
    cfg.path.asym         = shallow_q.asym;
    cfg.path.actions      = shallow_q.actions;
    cfg.follow.kp_shift   = deep_q.kp_shift;
    cfg.follow.ki_shift   = deep_q.ki_shift;
    cfg.follow.lock_bound = shallow_q.lock_bound;
    cfg.follow.lock_count = shallow_q.lock_count;
  end

  assign o_cfg_ack = ack_r;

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
    end else if (captured_r) begin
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

  // Only the core reset clears the toggles. The path gives no event from the
  // first edge of a receive reset until it leaves it, so the toggles hold
  // through that reset, and the event of the cycle that its first edge ends
  // crosses like any other.
  always_ff @(posedge i_clk) begin
    if (!core_rst_level) begin
      toggle_r <= '0;
    end else begin
      toggle_r <= toggle_r ^ i_events;
    end
  end

  assign o_event_toggles = toggle_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_valid_after_capture :
  assert property (@(posedge i_clk) disable iff (!settings_rst_n) !valid_r && !captured_r |=> !valid_r);

  logic [4:0] kp_raised;
  logic [4:0] ki_raised;

  assign kp_raised = (i_tf_cfg.kp_shift < KP_SHIFT_MIN) ? KP_SHIFT_MIN : i_tf_cfg.kp_shift;
  assign ki_raised = (i_tf_cfg.ki_shift < KI_SHIFT_MIN) ? KI_SHIFT_MIN : i_tf_cfg.ki_shift;

  a_shifts_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cfg_in.follow.kp_shift == kp_raised && cfg_in.follow.ki_shift == ki_raised);

  a_ack_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ack_r == $past(req_sync));

  // The copy is written only at a new request, and the core holds the shadow
  // until it has seen the acknowledge, unless it has raised the invalid
  // level first. A core reset clears the shadow and the invalid level at once
  // but reaches this domain only through the synchronizer, so a source moved
  // while the core reset is low is excused. a_valid_core_reset covers that
  // copy.
  a_copy_once :
  assert property (@(posedge i_clk) disable iff (!settings_rst_n) captured_r |-> !load);
  a_copy_source_held :
  assert property (@(posedge i_clk) disable iff (!settings_rst_n)
                   load |=> $stable(cfg_in) || i_cfg_invalid || !i_core_rst_n);

  // Mixed latch copy
  // A copy whose source moved while its latches were open comes only from a
  // dropped commit (a_copy_source_held). Valid must be low from the fifth
  // cycle after its load until a later copy replaces it. The state below
  // serves the check only.
  localparam int LATE_COPY_CYCLES = 5;

  shallow_cfg_t       shallow_load_r;
  logic               mixed_r;
  logic         [2:0] mixed_age_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      shallow_load_r <= shallow_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!settings_rst_n) begin
      mixed_r     <= 1'b0;
      mixed_age_r <= '0;
    end else if (captured_r) begin
      mixed_r     <= shallow_in !== shallow_load_r;
      mixed_age_r <= 3'd1;
    end else if (mixed_age_r != '1) begin
      mixed_age_r <= mixed_age_r + 3'd1;
    end
  end

  a_mixed_copy_unused :
  assert property (@(posedge i_clk) disable iff (!settings_rst_n)
                   mixed_r && mixed_age_r >= 3'(LATE_COPY_CYCLES - 1) |-> !o_settings_valid);

  a_valid_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) invalid_sync |-> !o_settings_valid);

  // Valid is low from the third edge that sees the core reset, so a copy
  // that the reset met is never used, and it stays low until a later copy.
  a_valid_core_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_core_rst_n [* 3] |-> !o_settings_valid);

  a_follow_reset_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_settings_valid |-> follow == FOLLOW_RESET);

  a_reset_length :
  assert property (@(posedge i_clk) $fell(i_rst_n) |=> !i_rst_n [* 4]);

  // the path's events are registered and cleared by its reset
  a_no_event_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> i_events == '0);

  a_toggles_held_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 core_rst_level |=> $stable(toggle_r));

  a_toggles_core_reset :
  assert property (@(posedge i_clk) !core_rst_level |=> toggle_r == '0);

  a_cleared_late :
  assert property (@(posedge i_clk) !hold_rst_n |=> !ready_r);

  a_core_reset_seen :
  assert property (@(posedge i_clk) !i_rst_n || $past(!i_rst_n) |=> !o_core_rst_n);
`endif

endmodule
