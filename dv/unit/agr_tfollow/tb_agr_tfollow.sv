// ============================================================================
// tb_agr_tfollow.sv: time follower and core watch against a time model
// ============================================================================
module tb_agr_tfollow;
  import agr_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  // One time unit is read as 1 ps. Every delay below is a whole number of
  // units, so the testbench runs alike under any default time scale.
  localparam longint CORE_HALF = 1280;
  localparam longint CORE_PERIOD = 2 * CORE_HALF;
  localparam real RX_HALF_NOMINAL = 1280.0;
  localparam longint TICKS_PER_NS = 1000;
  localparam longint TICKS_PER_US = 1_000_000;

  // residence counter increment, 2.56 ns in 2^-32 ns
  localparam logic [79:0] INCREMENT = 80'h2_8F5C_28F6;
  localparam real UNITS_PER_NS = 65536.0;
  localparam real INCREMENT_UNITS = real'(64'h2_8F5C_28F6) / 65536.0;

  // accuracy and lock targets
  localparam real TOLERANCE_NS = 2.56;
  localparam real MEAN_LIMIT_NS = 0.5;
  localparam int MEAN_MIN_PPM = 20;
  localparam longint LOCK_TIME = 20 * TICKS_PER_US;
  localparam longint MEASURE_TIME = 200 * TICKS_PER_US;
  localparam longint SHORT_MEASURE = 50 * TICKS_PER_US;
  localparam int HOLD_CYCLES = 1563;
  localparam longint HEARTBEAT_GAP = TICKS_PER_US;

  // Bounds chosen by the testbench where the specification gives none:
  // recovery after a phase step or at other gains, the time for a lock loss
  // to show after a phase step, and the crossing latencies of the levels.
  localparam longint RECOVER_TIME = 100 * TICKS_PER_US;
  localparam int SYNC_GRACE = 5;
  localparam int LOSS_WINDOW = 256;
  localparam int WATCH_SYNC = 5;
  localparam int HOLD_SLACK = 8;

  // receive clock disturbances
  localparam longint WRAP_TIME = 16_384 * TICKS_PER_NS;
  localparam longint LONG_STOP = 10 * WRAP_TIME;
  localparam longint SHORT_STOP = 10 * TICKS_PER_US;
  localparam longint PHASE_STEP = 40 * TICKS_PER_NS;
  localparam real WANDER_PPM = 3.0;
  localparam real OFFSET_LIMIT_PPM = 100.0;
  localparam real TWO_PI = 6.283185307179586;

  localparam int OFFSETS = 7;
  localparam int OFFSET_PPM[OFFSETS] = '{-100, -50, -20, 0, 20, 50, 100};
  localparam int MAX_REPORTS = 20;

  // Wire delay on the Gray bits in the layout: the budget of the data path,
  // and the skew bound between bits, which the skewed case spans exactly.
  localparam longint GRAY_BUDGET = 250;
  localparam longint GRAY_SKEW = 150;
  localparam int GRAY_OFFSETS = 6;
  localparam int GRAY_PPM[GRAY_OFFSETS] = '{-100, -50, -20, 20, 50, 100};
  localparam int GRAY_PROFILES = 3;
  localparam int GRAY_CASES = GRAY_PROFILES * GRAY_OFFSETS;

  // follower register values at reset, as the specification gives them
  localparam tf_cfg_t CFG_SPEC = '{
      kp_shift: 5'd6,
      ki_shift: 5'd14,
      lock_bound: 16'h8000,
      lock_count: 16'd4096
  };

  // a faster and a slower loop
  localparam tf_cfg_t CFG_FAST = '{
      kp_shift: 5'd5,
      ki_shift: 5'd12,
      lock_bound: 16'h8000,
      lock_count: 16'd2048
  };
  localparam tf_cfg_t CFG_SLOW = '{
      kp_shift: 5'd7,
      ki_shift: 5'd16,
      lock_bound: 16'hC000,
      lock_count: 16'd8192
  };

  `include "agr_tb_random.svh"

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic      clk;
  logic      rst_n;
  logic      rx_clk;
  logic      rx_rst_n;
  res_gray_t res_gray;
  tf_cfg_t   cfg;
  logic      hold;
  logic      follow_snap_req;
  logic      snap_ack;
  corr_t     snap;
  logic      heartbeat;
  corr_t     follow_time;
  logic      follow_locked;
  logic      watch_snap_req;
  logic      watch_locked;
  logic      lock_lost;
  logic      rx_core_rst_n;
  res_gray_t follow_gray;

  // The port's settings crossing gives the follower the core reset level
  // through a two-stage synchronizer, and the settings in the receive domain.
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (rx_clk),
      .i_rst_n(rx_rst_n),
      .i_d    (rst_n),
      .o_q    (rx_core_rst_n)
  );

  agr_tfollow u_follow (
      .i_clk       (rx_clk),
      .i_rst_n     (rx_rst_n),
      .i_core_rst_n(rx_core_rst_n),
      .i_res_gray  (follow_gray),
      .i_cfg       (cfg),
      .i_cfg_valid (1'b1),
      .i_kp_copy   (cfg.kp_shift),
      .i_hold      (hold),
      .o_snap_req  (follow_snap_req),
      .i_snap_ack  (snap_ack),
      .i_snap      (snap),
      .o_heartbeat (heartbeat),
      .o_time      (follow_time),
      .o_locked    (follow_locked)
  );

  agr_tfwatch u_watch (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_heartbeat(heartbeat),
      .i_locked   (follow_locked),
      .i_snap_req (follow_snap_req),
      .o_snap_req (watch_snap_req),
      .i_snap_ack (snap_ack),
      .o_hold     (hold),
      .o_locked   (watch_locked),
      .o_lock_lost(lock_lost)
  );

  // ==========================================================================
  // Reporting
  // ==========================================================================
  int    errors;
  string phase;
  string phase_note;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL at %0t (%s): %s", $time, phase, message);
  endfunction

  // ==========================================================================
  // Core side: residence counter, Gray code and snapshot responder
  // ==========================================================================
  // res holds the counter with its hidden fraction after the last core edge,
  // taken at res_time. Between edges the ideal value runs linearly.
  logic   [79:0] res;
  longint        res_time;
  logic          model_ack;
  corr_t         model_snap;
  int            grant_wait;
  int            n_grants;
  int            n_grants_waited;

  function automatic res_gray_t gray_of(input logic [RES_GRAY_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // other ports hold the snapshot now and then
  function automatic int draw_grant_wait();
    if (pick(0, 3) != 0) return 0;
    return pick(1, 40);
  endfunction

  task automatic core_clock_run();
    clk = 1'b0;
    forever begin
      #(CORE_HALF);
      clk = ~clk;
    end
  endtask

  always @(posedge clk) begin : core_model
    logic [79:0] previous;
    previous = res;
    if (!rst_n) begin
      model_ack  = 1'b0;
      grant_wait = 0;
      res        = '0;
    end else begin
      if (model_ack) begin
        if (!watch_snap_req) begin
          model_ack  = 1'b0;
          grant_wait = draw_grant_wait();
        end
      end else if (watch_snap_req) begin
        if (grant_wait > 0) begin
          grant_wait--;
          if (grant_wait == 0) n_grants_waited++;
        end else begin
          model_ack  = 1'b1;
          model_snap = previous[79:16];
          n_grants++;
        end
      end
      res = res + INCREMENT;
    end
    res_time = $time;
    res_gray <= gray_of(res[16+RES_GRAY_LSB+:RES_GRAY_W]);
    snap_ack <= model_ack;
    snap     <= model_ack ? model_snap : {next_random(), next_random()};
  end

  // ==========================================================================
  // Gray bits with a wire delay
  // ==========================================================================
  // Each bit is a transport delay of its own. Cases without a delay take the
  // register output directly, as the rest of the test does.
  longint gray_delay[RES_GRAY_W];
  bit     gray_delayed;
  logic   gray_wire[RES_GRAY_W];

  for (genvar index = 0; index < RES_GRAY_W; index++) begin : g_gray_wire
    always @(res_gray[index]) gray_wire[index] <= #(gray_delay[index]) res_gray[index];
    assign follow_gray[index] = gray_delayed ? gray_wire[index] : res_gray[index];
  end

  // mean delay of the compared count, from the share of steps that toggle
  // each Gray bit
  function automatic real gray_mean_delay();
    real sum;
    sum = 0.0;
    for (int index = 0; index < RES_GRAY_W; index++) begin
      sum += real'(gray_delay[index]) / real'(longint'(1) << ((index == RES_GRAY_W - 1) ? index : index + 1));
    end
    return sum;
  endfunction

  // ==========================================================================
  // Receive clock: offset, slow wander, stops and phase steps
  // ==========================================================================
  real    rx_ppm;
  real    wander_period;
  real    wander_phase;
  real    rx_edge_at;
  longint rx_gap;
  bit     rx_resumed;
  int     resume_grace;

  function automatic real rx_ppm_at(input real at);
    real ppm;
    ppm = rx_ppm + WANDER_PPM * $sin(TWO_PI * at / wander_period + wander_phase);
    if (ppm > OFFSET_LIMIT_PPM) ppm = OFFSET_LIMIT_PPM;
    if (ppm < -OFFSET_LIMIT_PPM) ppm = -OFFSET_LIMIT_PPM;
    return ppm;
  endfunction

  // Edge times are kept in real time and each delay is rounded, so the mean
  // frequency is exact to far below 1 ppm.
  task automatic rx_clock_run(input longint start);
    longint delay;
    rx_clk = 1'b0;
    rx_edge_at = real'(start);
    forever begin
      rx_edge_at += RX_HALF_NOMINAL / (1.0 + rx_ppm_at(rx_edge_at) * 1.0e-6);
      delay = longint'(rx_edge_at) - longint'($time);
      #(delay);
      rx_clk = ~rx_clk;
      if (!rx_clk && rx_gap != 0) begin
        rx_edge_at += real'(rx_gap);
        rx_gap = 0;
        rx_resumed = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Receive-side checks
  // ==========================================================================
  bit     rx_reset_edge;
  bit     core_reset_seen;
  int     grace_left;
  bit     expect_unlock;
  int     hold_rx_cycles;
  longint heartbeat_time;
  logic   heartbeat_rx;
  logic   locked_rx;
  longint lock_rise_time;
  longint rx_cycles;
  longint n_checked;
  real    worst_ns;

  // measurement of one stretch
  bit     measuring;
  bit     measure_lost;
  longint measure_count;
  real    measure_sum;
  real    measure_abs;
  real    measure_worst;
  real    measure_mean;

  function automatic real follow_error_ns();
    longint since;
    longint difference;
    real    units;
    since = longint'($time) - res_time;
    difference = longint'(follow_time - res[79:16]);
    units = real'(difference) - real'(res[15:0]) / UNITS_PER_NS;
    units = units - INCREMENT_UNITS * real'(since) / real'(CORE_PERIOD);
    return units / UNITS_PER_NS;
  endfunction

  always @(posedge rx_clk) begin : rx_checks
    real error_ns;
    real magnitude;
    rx_cycles++;

    // a stop or step ends: the follower needs its crossing latency
    if (rx_resumed) begin
      rx_resumed = 1'b0;
      grace_left = resume_grace;
      expect_unlock = 1'b1;
      heartbeat_time = $time;
    end

    // outputs after an edge that sampled the receive reset
    if (rx_reset_edge) begin
      if (follow_locked !== 1'b0) fail("follower locked in receive reset");
      if (follow_snap_req !== 1'b0) fail("snapshot request in receive reset");
      if (heartbeat !== 1'b0) fail("heartbeat set in receive reset");
      if (follow_time !== '0) fail("follower time not cleared in receive reset");
      heartbeat_time = $time;
    end

    // core reset reaches the follower through its synchronizer
    if (!rst_n && !core_reset_seen) begin
      core_reset_seen = 1'b1;
      grace_left = SYNC_GRACE;
      expect_unlock = 1'b1;
    end
    if (rst_n) core_reset_seen = 1'b0;
    if (core_reset_seen && grace_left == 0 && follow_locked) fail("follower locked in core reset");

    // heartbeat at least once per microsecond
    if (heartbeat !== heartbeat_rx) heartbeat_time = $time;
    heartbeat_rx = heartbeat;
    if (longint'($time) - heartbeat_time > HEARTBEAT_GAP + CORE_PERIOD) begin
      fail("no heartbeat toggle for 1 us");
      heartbeat_time = $time;
    end

    // held followers are in acquisition
    if (hold === 1'b1) hold_rx_cycles++;
    else hold_rx_cycles = 0;
    if (hold_rx_cycles > SYNC_GRACE && follow_locked) fail("follower locked while held");

    // lock must be gone once a disturbance has had time to show
    if (grace_left > 0) begin
      grace_left--;
      if (grace_left == 0 && expect_unlock && follow_locked) begin
        fail("follower still locked after a clock stop, phase step or core reset");
      end
    end
    if (grace_left == 0) expect_unlock = 1'b0;

    if (follow_locked && !locked_rx) lock_rise_time = $time;
    locked_rx = follow_locked;

    // accuracy in every locked cycle
    if (follow_locked === 1'b1 && grace_left == 0 && !core_reset_seen) begin
      error_ns  = follow_error_ns();
      magnitude = (error_ns < 0.0) ? -error_ns : error_ns;
      n_checked++;
      if (magnitude > worst_ns) worst_ns = magnitude;
      if (magnitude > TOLERANCE_NS) begin
        fail($sformatf("follower time %016h is %0.3f ns from the ideal", follow_time, error_ns));
      end
      if (measuring) begin
        measure_count++;
        measure_sum += error_ns;
        measure_abs += magnitude;
        if (magnitude > measure_worst) measure_worst = magnitude;
      end
    end
    if (measuring && follow_locked !== 1'b1 && !measure_lost) begin
      measure_lost = 1'b1;
      fail("lock lost in steady state");
    end

    rx_reset_edge = !rx_rst_n;
  end

  // ==========================================================================
  // Core-side checks of the watch
  // ==========================================================================
  bit           core_reset_edge;
  int           since_reset;
  logic         heartbeat_core;
  int           heartbeat_gap;
  bit           held_since_toggle;
  logic         hold_core;
  bit           ack_since_hold;
  int           hold_after_ack;
  logic         ack_core;
  logic   [7:0] follow_locked_history;
  logic   [7:0] follow_req_history;
  int           hold_low_cycles;
  logic         watch_locked_core;
  logic         lock_lost_core;
  bit           fall_pending;
  int           fall_age;
  bit           seen_unlocked;
  bit           relocked;
  int           n_lost;
  int           n_falls;
  int           n_holds;

  always @(posedge clk) begin : core_checks
    if (!rst_n) begin
      since_reset       = 0;
      heartbeat_gap     = 0;
      held_since_toggle = 1'b0;
      fall_pending      = 1'b0;
      seen_unlocked     = 1'b0;
      relocked          = 1'b0;
    end else begin
      since_reset++;
    end

    // outputs after an edge that sampled the core reset
    if (core_reset_edge) begin
      if (watch_locked !== 1'b0) fail("RX_LOCKED set in core reset");
      if (lock_lost !== 1'b0) fail("lock_lost in core reset");
      if (watch_snap_req !== 1'b0) fail("watch request in core reset");
    end

    if (rst_n && !core_reset_edge) begin
      // hold after 1,563 core cycles without a heartbeat toggle or a rising
      // acknowledge
      if (heartbeat !== heartbeat_core || snap_ack && !ack_core) begin
        heartbeat_gap = 0;
        held_since_toggle = 1'b0;
      end else begin
        heartbeat_gap++;
      end
      if (hold && !hold_core) begin
        n_holds++;
        if (heartbeat_gap < HOLD_CYCLES || heartbeat_gap > HOLD_CYCLES + HOLD_SLACK) begin
          fail($sformatf("hold rose %0d core cycles after the last heartbeat toggle", heartbeat_gap));
        end
        held_since_toggle = 1'b1;
        ack_since_hold = 1'b0;
        hold_after_ack = 0;
        seen_unlocked = 1'b0;
        relocked = 1'b0;
      end
      if (!hold && !held_since_toggle && heartbeat_gap == HOLD_CYCLES + HOLD_SLACK + 1) begin
        fail("no hold after 4 us without a heartbeat toggle");
      end

      // the hold ends with the first acknowledge after it rose
      if (hold && hold_core && snap_ack && !ack_core) ack_since_hold = 1'b1;
      if (!hold && hold_core && !ack_since_hold) fail("hold fell without a new snapshot");
      if (hold && ack_since_hold && !snap_ack) begin
        hold_after_ack++;
        if (hold_after_ack == HOLD_SLACK) fail("hold kept after the new snapshot");
      end

      // RX_LOCKED follows the follower, and never while held
      if (hold && watch_locked) fail("RX_LOCKED set while held");
      if (watch_locked && follow_locked_history[WATCH_SYNC-1:0] == '0) begin
        fail("RX_LOCKED set without a locked follower");
      end
      if (!follow_locked) seen_unlocked = 1'b1;
      if (follow_locked && seen_unlocked) relocked = 1'b1;
      if (watch_locked && !relocked) begin
        fail("RX_LOCKED set before the follower relocked after a core reset or a hold");
      end
      if (!watch_locked && &follow_locked_history && hold_low_cycles >= 8 && since_reset > 8 &&
          heartbeat_gap < HOLD_CYCLES) begin
        fail("RX_LOCKED clear while the follower is locked");
      end

      // the request passes through to the core
      if (since_reset > WATCH_SYNC) begin
        if (follow_req_history[WATCH_SYNC-1:0] == '1 && watch_snap_req !== 1'b1 ||
            follow_req_history[WATCH_SYNC-1:0] == '0 && watch_snap_req !== 1'b0) begin
          fail("watch request does not follow the follower request");
        end
      end

      // one lock_lost pulse for each fall of RX_LOCKED
      if (watch_locked_core && !watch_locked) begin
        n_falls++;
        fall_pending = 1'b1;
        fall_age = 0;
      end
      if (lock_lost) begin
        n_lost++;
        if (lock_lost_core) fail("lock_lost longer than one cycle");
        else if (!fall_pending) fail("lock_lost without a fall of RX_LOCKED");
        fall_pending = 1'b0;
      end
      if (fall_pending) begin
        fall_age++;
        if (fall_age > 2) begin
          fail("RX_LOCKED fell without lock_lost");
          fall_pending = 1'b0;
        end
      end
    end

    if (!hold) hold_low_cycles++;
    else hold_low_cycles = 0;
    follow_locked_history = {follow_locked_history[6:0], follow_locked === 1'b1};
    follow_req_history = {follow_req_history[6:0], follow_snap_req === 1'b1};
    heartbeat_core = heartbeat;
    hold_core = hold;
    ack_core = snap_ack;
    watch_locked_core = watch_locked;
    lock_lost_core = lock_lost;
    core_reset_edge = !rst_n;
  end

  a_lock_lost_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost |=> !lock_lost)
  else fail("lock_lost held for two cycles");

  a_hold_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !watch_locked)
  else fail("RX_LOCKED with hold");

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================
  task automatic core_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic rx_reset_begin();
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
  endtask

  task automatic rx_reset_end(input int cycles);
    repeat (cycles) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
  endtask

  task automatic wait_rx(input longint ticks);
    longint end_time;
    end_time = longint'($time) + ticks;
    while (longint'($time) < end_time) @(posedge rx_clk);
  endtask

  // waits for follower lock, then for RX_LOCKED, from the end of a reset
  task automatic wait_lock(input longint limit, input string what);
    longint start;
    longint waited;
    int cycles;
    start = $time;

    // an old lock must go first
    cycles = 0;
    while (follow_locked === 1'b1) begin
      @(posedge rx_clk);
      cycles++;
      if (cycles > LOSS_WINDOW + SYNC_GRACE) begin
        fail($sformatf("%s: the old lock never ended", what));
        return;
      end
    end

    while (follow_locked !== 1'b1) begin
      @(posedge rx_clk);
      if (longint'($time) - start > limit) begin
        fail($sformatf("%s: no lock within %0d us", what, limit / TICKS_PER_US));
        return;
      end
    end
    waited = longint'($time) - start;
    $display("  %s: lock after %0.2f us", what, real'(waited) / real'(TICKS_PER_US));
    cycles = 0;
    while (watch_locked !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles > 4 * WATCH_SYNC) begin
        fail($sformatf("%s: RX_LOCKED does not follow the lock", what));
        return;
      end
    end
  endtask

  task automatic expect_lost(input int lost_before, input int expected, input string what);
    if (n_lost - lost_before != expected) begin
      fail($sformatf("%s: %0d lock_lost pulses, expected %0d", what, n_lost - lost_before, expected));
    end
  endtask

  task automatic measure(input longint ticks, input int ppm, input bit check_mean);
    real mean;
    real mean_abs;
    measure_count = 0;
    measure_sum = 0.0;
    measure_abs = 0.0;
    measure_worst = 0.0;
    measure_lost = 1'b0;
    measuring = 1'b1;
    wait_rx(ticks);
    measuring = 1'b0;
    if (measure_count == 0) begin
      fail("no locked cycle measured");
      return;
    end
    mean = measure_sum / real'(measure_count);
    mean_abs = measure_abs / real'(measure_count);
    measure_mean = mean;
    $display("  offset %0d ppm over %0d us: worst %0.3f ns, mean %0.3f ns, mean magnitude %0.3f ns, %0d cycles",
             ppm, ticks / TICKS_PER_US, measure_worst, mean, mean_abs, measure_count);
    if (check_mean && (mean > MEAN_LIMIT_NS || mean < -MEAN_LIMIT_NS)) begin
      fail($sformatf("mean error %0.3f ns at %0d ppm", mean, ppm));
    end
  endtask

  // acquisition from a receive reset at a new offset, then a long stretch
  task automatic run_offset(input int ppm, input longint stretch);
    int lost_before;
    bit was_locked;
    phase = $sformatf("offset %0d ppm%s", ppm, phase_note);
    was_locked = watch_locked;
    lost_before = n_lost;
    rx_reset_begin();
    rx_ppm = real'(ppm);
    rx_reset_end(pick(5, 12));
    @(posedge rx_clk);
    wait_lock(LOCK_TIME, phase);
    expect_lost(lost_before, int'(was_locked), phase);
    measure(stretch, ppm, ppm >= MEAN_MIN_PPM || ppm <= -MEAN_MIN_PPM);
  endtask

  // the receive clock stops or slips and resumes with no reset
  task automatic clock_gap(input longint gap, input int grace, input longint limit,
                           input string what);
    int lost_before;
    phase = what;
    lost_before = n_lost;
    if (watch_locked !== 1'b1) fail("not locked lost_before the clock gap");
    resume_grace = grace;
    rx_gap = gap;
    while (rx_gap != 0) @(posedge clk);
    @(posedge rx_clk);
    wait_lock(limit, what);
    expect_lost(lost_before, 1, what);
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
  endtask

  task automatic core_reset_in_lock(input int cycles, input string what);
    int lost_before;
    phase = what;
    lost_before = n_lost;
    if (watch_locked !== 1'b1) fail("not locked lost_before the core reset");
    core_reset(cycles);
    @(posedge clk);
    wait_lock(LOCK_TIME, what);
    expect_lost(lost_before, 0, what);
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
  endtask

  // a receive reset while the snapshot is acknowledged, so that the reset
  // ends with the old acknowledge still high
  task automatic wait_ack();
    longint start;
    start = $time;
    while (snap_ack !== 1'b1) begin
      @(posedge clk);
      if (longint'($time) - start > LOCK_TIME) begin
        fail("no snapshot acknowledge after a receive reset");
        return;
      end
    end
  endtask

  task automatic rx_reset_in_handshake();
    int lost_before;
    bit was_locked;
    phase = "receive reset in a snapshot handshake";
    lost_before = n_lost;
    was_locked = watch_locked;
    rx_reset_begin();
    rx_reset_end(5);
    wait_ack();
    rx_reset_begin();
    rx_reset_end(5);
    @(posedge rx_clk);
    wait_lock(LOCK_TIME, phase);
    expect_lost(lost_before, int'(was_locked), phase);
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
  endtask

  task automatic core_reset_in_handshake();
    int lost_before;
    bit was_locked;
    phase = "core reset in a snapshot handshake";
    lost_before = n_lost;
    was_locked = watch_locked;
    rx_reset_begin();
    rx_reset_end(5);
    wait_ack();
    core_reset(4);
    @(posedge clk);
    wait_lock(LOCK_TIME, phase);
    expect_lost(lost_before, int'(was_locked), phase);
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
  endtask

  // A receive reset returns the settings to the reset values, and a commit
  // brings new ones at a receive edge some time after the reset.
  task automatic run_gains(input tf_cfg_t settings, input longint limit, input string what);
    int lost_before;
    bit was_locked;
    phase = what;
    lost_before = n_lost;
    was_locked = watch_locked;
    rx_reset_begin();
    cfg <= CFG_SPEC;
    rx_reset_end(pick(5, 12));
    repeat (pick(1, 600)) @(posedge rx_clk);
    cfg <= settings;
    @(posedge rx_clk);
    wait_lock(limit, what);
    expect_lost(lost_before, int'(was_locked), what);
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
  endtask

  // a commit of new settings to a locked follower, which keeps its lock
  task automatic gains_in_lock(input tf_cfg_t settings, input string what);
    int lost_before;
    phase = what;
    lost_before = n_lost;
    if (watch_locked !== 1'b1) fail("not locked before the settings change");
    @(posedge rx_clk);
    cfg <= settings;
    measure(SHORT_MEASURE, int'(rx_ppm), 1'b0);
    expect_lost(lost_before, 0, what);
  endtask

  // Every offset again with a wire delay on the Gray bits, measured against
  // the undelayed model counter. The bounds of the specification must hold
  // with the delay included.
  string gray_name       [GRAY_CASES];
  int    gray_case_ppm   [GRAY_CASES];
  real   gray_case_delay [GRAY_CASES];
  real   gray_case_worst [GRAY_CASES];
  real   gray_case_mean  [GRAY_CASES];
  int    gray_cases;

  task automatic set_gray_profile(input int profile, output string name);
    int low_bit;
    int high_bit;
    foreach (gray_delay[index]) gray_delay[index] = 0;
    case (profile)
      0: begin
        gray_delayed = 1'b0;
        name = "no delay";
      end
      1: begin
        gray_delayed = 1'b1;
        foreach (gray_delay[index]) gray_delay[index] = GRAY_BUDGET;
        name = $sformatf("%0d ps on every bit", GRAY_BUDGET);
      end
      default: begin
        // one bit at each end of the skew bound, the others drawn between
        gray_delayed = 1'b1;
        foreach (gray_delay[index]) begin
          gray_delay[index] = GRAY_BUDGET - GRAY_SKEW + longint'(pick(0, int'(GRAY_SKEW)));
        end
        low_bit = pick(0, 2);
        high_bit = (low_bit + pick(1, 2)) % 3;
        gray_delay[low_bit] = GRAY_BUDGET - GRAY_SKEW;
        gray_delay[high_bit] = GRAY_BUDGET;
        name = $sformatf("%0d to %0d ps, bit %0d low, bit %0d high", GRAY_BUDGET - GRAY_SKEW,
                         GRAY_BUDGET, low_bit, high_bit);
      end
    endcase
  endtask

  function automatic string signed_text(input string text, input bit negative);
    return negative ? text : {"+", text};
  endfunction

  task automatic run_gray_delays(input longint stretch, input bit one_offset, input int only_ppm);
    string name;
    for (int profile = 0; profile < GRAY_PROFILES; profile++) begin
      set_gray_profile(profile, name);
      phase_note = $sformatf(", Gray delay %s", name);
      $display("  Gray delay %s, mean %0.1f ps", name, gray_mean_delay());
      for (int offset = 0; offset < GRAY_OFFSETS; offset++) begin
        if (one_offset && GRAY_PPM[offset] != only_ppm) continue;
        run_offset(GRAY_PPM[offset], stretch);
        gray_name[gray_cases] = name;
        gray_case_ppm[gray_cases] = GRAY_PPM[offset];
        gray_case_delay[gray_cases] = gray_mean_delay();
        gray_case_worst[gray_cases] = measure_worst;
        gray_case_mean[gray_cases] = measure_mean;
        gray_cases++;
      end
    end
    gray_delayed = 1'b0;
    foreach (gray_delay[index]) gray_delay[index] = 0;
    phase_note = "";

    $display("tb_agr_tfollow: Gray delay cases, error against the undelayed counter");
    for (int index = 0; index < gray_cases; index++) begin
      $display("  %-38s mean delay %5.1f ps, %s ppm: worst %0.3f ns, mean %6s ns", gray_name[index],
               gray_case_delay[index], signed_text($sformatf("%0d", gray_case_ppm[index]), gray_case_ppm[index] < 0),
               gray_case_worst[index], signed_text($sformatf("%0.3f", gray_case_mean[index]), gray_case_mean[index] < 0.0));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int order[OFFSETS];
    int ppm;
    bit one_offset;
    longint stretch;
    seed_random();
    errors = 0;
    phase = "start";
    rx_cycles = 0;
    n_checked = 0;
    worst_ns = 0.0;
    n_lost = 0;
    n_falls = 0;
    n_holds = 0;
    n_grants = 0;
    n_grants_waited = 0;
    measuring = 1'b0;
    grace_left = 0;
    expect_unlock = 1'b0;
    resume_grace = SYNC_GRACE;
    rx_gap = 0;
    rx_resumed = 1'b0;
    res = '0;
    res_time = 0;
    model_ack = 1'b0;
    model_snap = '0;
    grant_wait = 0;
    heartbeat_time = 0;
    lock_rise_time = 0;
    gray_delayed = 1'b0;
    foreach (gray_delay[index]) gray_delay[index] = 0;
    gray_cases = 0;
    measure_mean = 0.0;
    phase_note = "";
    follow_locked_history = '0;
    follow_req_history = '0;
    hold_low_cycles = 0;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    cfg = CFG_SPEC;
    rx_ppm = real'(OFFSET_PPM[pick(0, OFFSETS - 1)]);
    wander_period = real'(pick(60, 200)) * real'(TICKS_PER_US);
    wander_phase = TWO_PI * real'(pick(0, 999)) / 1000.0;

    // long stretches: all offsets by default, or one stretch given by
    // +offset=PPM, or the short stretch alone with +short
    stretch = $test$plusargs("short") ? SHORT_MEASURE : MEASURE_TIME;
    if (TF_CFG_RESET != CFG_SPEC) fail("package follower reset values differ from the specification");

    fork
      core_clock_run();
      rx_clock_run(longint'(pick(0, 2 * int'(CORE_PERIOD))));
    join_none

    // both resets at start, released in either order
    phase = "first reset";
    repeat (pick(4, 12)) @(posedge clk);
    if (pick(0, 1) == 0) begin
      rst_n <= 1'b1;
      repeat (pick(1, 30)) @(posedge rx_clk);
      rx_rst_n <= 1'b1;
    end else begin
      @(posedge rx_clk);
      rx_rst_n <= 1'b1;
      repeat (pick(1, 30)) @(posedge clk);
      rst_n <= 1'b1;
    end
    @(posedge rx_clk);
    wait_lock(LOCK_TIME, phase);

    // every offset from a receive reset, in an order drawn from the seed
    foreach (order[index]) order[index] = index;
    for (int index = OFFSETS - 1; index > 0; index--) begin
      int other;
      int swap;
      other = pick(0, index);
      swap = order[index];
      order[index] = order[other];
      order[other] = swap;
    end
    one_offset = $value$plusargs("offset=%d", ppm);
    if (one_offset) begin
      run_offset(ppm, stretch);
    end else begin
      foreach (order[index]) run_offset(OFFSET_PPM[order[index]], stretch);
    end

    // core reset in lock, the shortest and a longer one
    core_reset_in_lock(5, "core reset of five cycles in lock");
    core_reset_in_lock(pick(5, 40), "core reset in lock");

    // loss of lock by a phase step, and two clock stops
    clock_gap(PHASE_STEP, LOSS_WINDOW, RECOVER_TIME, "phase step of 40 ns");
    clock_gap(LONG_STOP, SYNC_GRACE, LOCK_TIME, "clock stop of ten counter wraps");
    clock_gap(SHORT_STOP, SYNC_GRACE, LOCK_TIME, "clock stop of 10 us");

    // resets that cut a snapshot handshake
    rx_reset_in_handshake();
    core_reset_in_handshake();

    // other loop settings, then back to the reset values
    run_gains(CFG_FAST, RECOVER_TIME, "faster loop settings");
    run_gains(CFG_SLOW, RECOVER_TIME, "slower loop settings");
    run_gains(CFG_SPEC, LOCK_TIME, "reset loop settings");

    // settings committed while locked
    gains_in_lock(CFG_FAST, "faster loop settings in lock");
    gains_in_lock(CFG_SPEC, "reset loop settings in lock");

    // wire delay on the Gray bits
    run_gray_delays(stretch, one_offset, ppm);

    // every case the test must reach
    phase = "end";
    if (n_holds < 2) fail($sformatf("only %0d holds", n_holds));
    if (n_grants_waited == 0) fail("no snapshot grant was delayed");
    if (!one_offset && gray_cases != GRAY_CASES) fail($sformatf("only %0d Gray delay cases", gray_cases));
    if (n_falls != n_lost) fail($sformatf("%0d falls of RX_LOCKED, %0d lock_lost", n_falls, n_lost));
    $display("tb_agr_tfollow: %0d receive cycles, %0d checked in lock, worst %0.3f ns, %0d lock_lost, %0d holds, %0d snapshots",
             rx_cycles, n_checked, worst_ns, n_lost, n_holds, n_grants);
    if (errors != 0) $fatal(1, "tb_agr_tfollow: %0d errors", errors);
    $display("TEST PASSED tb_agr_tfollow");
    $finish;
  end

endmodule
