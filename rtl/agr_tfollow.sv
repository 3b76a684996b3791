// ============================================================================
// agr_tfollow.sv: receive-domain copy of the residence counter
// ============================================================================
module agr_tfollow
  import agr_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_core_rst_n,
    input  res_gray_t       i_res_gray,
    input  tf_cfg_t         i_cfg,
    input  logic            i_cfg_valid,
    input  logic      [4:0] i_kp_copy,
    input  logic            i_hold,
    output logic            o_snap_req,
    input  logic            i_snap_ack,
    input  corr_t           i_snap,
    output logic            o_heartbeat,
    output corr_t           o_time,
    output logic            o_locked
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam int SYNC_STAGES = 2;

  // compared bits of the counter, and its split at the increment width
  localparam int COARSE_W = RES_GRAY_LSB + RES_GRAY_W;
  localparam int INCR_W = 18;
  localparam int LOW_W = INCR_W;
  localparam int HIGH_W = CORR_W - LOW_W;
  localparam int ERR_W = 20;
  localparam int ERR_LSB = 2;
  localparam int INTEG_W = 9;
  localparam int SHIFT_W = 5;
  localparam int FILTER_W = 16;
  localparam int FILTER_DROP = ERR_W - FILTER_W;
  localparam int FILTER_SHIFT = 9;
  localparam int COUNT_W = 16;
  localparam int AGE_LSB = 24;
  localparam int HEARTBEAT_BIT = 25;

  // 2.56 ns in 2^-16 ns
  localparam logic [INCR_W-1:0] INCR_NOMINAL_UNITS = 18'd167772;

  // Mean lag of the compared counter behind the ideal value: one receive
  // cycle of synchronizer behind the compare, one cycle of lead of the
  // counter, 1.28 ns of core register phase and 1.92 ns of coarse
  // truncation (8.32 ns).
  localparam logic [COARSE_W-1:0] CROSSING_DELAY = 30'd545260;

  // value loaded by the phase set, one cycle later than the compare (10.88 ns)
  localparam logic [COARSE_W-1:0] ALIGN_LEAD = 30'd713032;

  // Smallest shifts: the proportional term stays within 1 ns, so the
  // increment stays above 1.5 ns, and the integral term within 2^9.
  localparam logic [SHIFT_W-1:0] KP_SHIFT_MIN = 5'd3;
  localparam logic [SHIFT_W-1:0] KI_SHIFT_MIN = 5'd10;
  localparam int INTEG_TERM_W = ERR_W - int'(KI_SHIFT_MIN);

  // cycles of proportional-only pull-in after the phase set, minus one
  localparam logic [COUNT_W-1:0] SETTLE_CYCLES = 16'd511;

  // The request state has a bit of its own, which drives o_snap_req, and the
  // two loop states share one.
  typedef enum logic [2:0] {
    ST_WAIT   = 3'b000,
    ST_ALIGN  = 3'b001,
    ST_SETTLE = 3'b010,
    ST_TRACK  = 3'b011,
    ST_REQ    = 3'b100
  } state_e;

  localparam int STATE_LOOP_BIT = 1;
  localparam int STATE_REQ_BIT = 2;

  // ==========================================================================
  // Crossings from the core
  // ==========================================================================
  // The core reset level and the settings arrive already in this clock
  // domain, from the port's settings crossing.
  logic hold_sync;
  logic ack_sync;
  res_gray_t res_gray_sync;

  // Hold and acknowledge reset high, so that only a level seen after the
  // reset counts, never the reset value itself.
  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_hold_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_hold),
      .o_q    (hold_sync)
  );

  agr_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_snap_ack),
      .o_q    (ack_sync)
  );

  agr_sync #(
      .WIDTH      (RES_GRAY_W),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_gray_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_res_gray),
      .o_q    (res_gray_sync)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LOCK_LSB = 8;
  localparam int LOCK_W = 16 - LOCK_LSB;

  logic [SHIFT_W-1:0] kp_shift;
  logic [SHIFT_W-1:0] ki_shift;
  logic [ LOCK_W-1:0] lock_bound;
  logic [ LOCK_W-1:0] lock_count;

  assign kp_shift   = i_cfg.kp_shift;
  assign ki_shift   = i_cfg.ki_shift;
  assign lock_bound = i_cfg.lock_bound[15:LOCK_LSB];
  assign lock_count = i_cfg.lock_count[15:LOCK_LSB];

  // bits 7:0 of LOCK_BOUND and LOCK_COUNT are not used
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.lock_bound[LOCK_LSB-1:0], i_cfg.lock_count[LOCK_LSB-1:0]};

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic ctrl_rst_n;

  state_e state_r, state_nxt;
  logic  snap_req;
  corr_t time_r;
  logic signed [INTEG_W-1:0] integ_r, integ_nxt;
  logic signed [ERR_W-1:ERR_LSB] err_r, err_nxt;
  logic [ERR_W-1:ERR_LSB] err_n_r;
  logic slip_r, slip_nxt;
  logic signed [FILTER_W-1:0] filter_r, filter_nxt;
  logic [FILTER_W-1:0] filter_n_r;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic locked_r, locked_nxt;

  assign ctrl_rst_n = i_rst_n & i_core_rst_n;

  // The error and the filter are kept inverted, as their subtracts and
  // shifts read them.
  assign err_r    = ~err_n_r;
  assign filter_r = ~filter_n_r;

  // the loop runs from the phase set on
  logic loop_run;
  assign loop_run = state_r[STATE_LOOP_BIT];
  assign snap_req = state_r[STATE_REQ_BIT];

  // ==========================================================================
  // Coarse compare
  // ==========================================================================
  // The phase error is the synchronized coarse time plus the crossing lag
  // minus the local counter, modulo the 16.384 us wrap of bits 29:18.
  function automatic logic [RES_GRAY_W-1:0] from_gray(input logic [RES_GRAY_W-1:0] gray);
    logic [RES_GRAY_W-1:0] binary;
    binary[RES_GRAY_W-1] = gray[RES_GRAY_W-1];
    for (int bit_index = RES_GRAY_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [RES_GRAY_W-1:0] coarse;
  logic [  COARSE_W-1:0] coarse_time;
  // bits 1:0 of the error are below every term, since both shifts are 3 or more
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  COARSE_W-1:0] err_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  err_over;
  logic [  COARSE_W-1:0] align_time;
  logic                  near_wrap;
  logic                  age_ok;

  assign coarse      = from_gray(res_gray_sync);
  assign coarse_time = {coarse, {RES_GRAY_LSB{1'b0}}};
  assign err_full    = coarse_time + CROSSING_DELAY - time_r[COARSE_W-1:0];

  // saturation to +-8 ns, which also marks a slip
  assign err_over    = (err_full[COARSE_W-1:ERR_W-1] != '0) && (err_full[COARSE_W-1:ERR_W-1] != '1);

  always_comb begin
    err_nxt  = err_full[ERR_W-1:ERR_LSB];
    slip_nxt = err_over;
    if (err_over) begin
      err_nxt = err_full[COARSE_W-1] ? {1'b1, {(ERR_W - ERR_LSB - 1) {1'b0}}}
          : {1'b0, {(ERR_W - ERR_LSB - 1) {1'b1}}};
    end
    if (!loop_run || !state_nxt[STATE_LOOP_BIT]) begin
      err_nxt  = '0;
      slip_nxt = 1'b0;
    end
  end

  // The phase set is taken only away from the wrap of bits 29:0, and only
  // from a snapshot younger than 256 ns, so bits 63:30 need no carry.
  assign align_time = coarse_time + ALIGN_LEAD;
  assign near_wrap = (&time_r[COARSE_W-1:AGE_LSB]) | (&coarse[RES_GRAY_W-1:AGE_LSB-RES_GRAY_LSB]);
  assign age_ok = err_full[COARSE_W-1:AGE_LSB] == '0;

  // ==========================================================================
  // Loop filter
  // ==========================================================================
  // Both gains shift the error right, rounding half up through the carry-in.
  logic [SHIFT_W-1:0] kp_used;
  logic [SHIFT_W-1:0] ki_used;
  logic [SHIFT_W-1:0] kp_offset;
  logic [SHIFT_W-1:0] ki_offset;
  logic signed [INTEG_TERM_W:0] err_integ;
  logic signed [INCR_W:0] prop_wide;
  logic signed [INTEG_TERM_W:0] integ_wide;
  logic signed [INCR_W-1:0] prop_term;
  logic [INCR_W-1:0] incr;
  logic signed [INTEG_TERM_W-1:0] integ_term;
  logic signed [INTEG_TERM_W+1:0] integ_sum;

  // The settings crossing raises smaller shifts to the minimum before the
  // copy, which keeps the compare off the shift selects.
  //
  // The proportional term shifts by the settings copy ahead of the select of
  // the reset gain, and the select follows the shift. The valid level
  // reaches the follower late in the cycle, and this keeps it off the shift
  // selects. The result equals a shift by kp_shift.
  logic signed [INCR_W:0] prop_copy;
  logic signed [INCR_W:0] prop_reset;

  assign kp_used = i_kp_copy;
  assign ki_used = ki_shift;

  // The shifters count from the smallest shifts, so they carry only the
  // error bits that a shift of 3 or 10 and more can reach. Bit 0 of each
  // result is the rounding half.
  assign kp_offset = kp_used - KP_SHIFT_MIN;
  assign ki_offset = ki_used - KI_SHIFT_MIN;

  // The last single-bit step of the copy's shift and the select of the
  // reset gain form one three-way select, so the valid level meets one
  // gate.
  logic signed [INCR_W:0] prop_even;
  assign prop_even = (INCR_W + 1)'(err_r >>> {kp_offset[SHIFT_W-1:1], 1'b0});
  assign prop_copy = kp_offset[0] ? prop_even >>> 1 : prop_even;
  assign prop_reset = (INCR_W + 1)'(err_r >>> (TF_CFG_RESET.kp_shift - KP_SHIFT_MIN));
  assign prop_wide = i_cfg_valid ? prop_copy : prop_reset;

  assign err_integ = err_r[ERR_W-1:int'(KI_SHIFT_MIN)-1];
  assign integ_wide = err_integ >>> ki_offset;

  // The error is at most 2^19, so a shift by 3 or more fits the increment.
  // The error register is cleared outside the loop states and on the way
  // out of them, so the terms need no gate of their own.
  assign prop_term = prop_wide[INCR_W:1];
  assign incr = INCR_NOMINAL_UNITS + INCR_W'(integ_r) + INCR_W'(prop_term) + INCR_W'(prop_wide[0]);

  assign integ_term = integ_wide[INTEG_TERM_W:1];
  assign integ_sum = (INTEG_TERM_W + 2)'(integ_r) + (INTEG_TERM_W + 2)'(integ_term)
      + (INTEG_TERM_W + 2)'({1'b0, integ_wide[0]});

  // Cleared outside TRACK. REQ, ALIGN and SETTLE are reached only through
  // WAIT, where it is already cleared, so this equals holding it there.
  always_comb begin
    integ_nxt = '0;
    if (state_r == ST_TRACK) begin
      if (integ_sum > (INTEG_TERM_W + 2)'($signed({1'b0, {(INTEG_W - 1) {1'b1}}}))) begin
        integ_nxt = {1'b0, {(INTEG_W - 1) {1'b1}}};
      end else if (integ_sum < (INTEG_TERM_W + 2)'($signed({1'b1, {(INTEG_W - 1) {1'b0}}}))) begin
        integ_nxt = {1'b1, {(INTEG_W - 1) {1'b0}}};
      end else begin
        integ_nxt = integ_sum[INTEG_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Lock detector
  // ==========================================================================
  // Exponential average of the error over 512 cycles, in 2^-12 ns. It spans
  // the loop response to a step of the sampling phase, which a beat of the
  // two clocks brings, so that step does not break lock.
  localparam int BOUND_LSB = LOCK_LSB - FILTER_DROP;
  localparam int BOUND_MSB = BOUND_LSB + LOCK_W - 1;

  logic signed [FILTER_W-1:0] err_coarse;
  logic signed [FILTER_W-1:0] filter_step;
  logic [FILTER_W-1:0] filter_mag;
  logic [LOCK_W:0] mag_bound_bits;
  logic in_bound;
  logic count_zero;
  logic [COUNT_W-1:0] lock_start;

  assign err_coarse = err_r[ERR_W-1:FILTER_DROP];
  assign filter_step = FILTER_W'(((FILTER_W + 1)'(err_coarse) - (FILTER_W + 1)'(filter_r))
      >>> FILTER_SHIFT);
  assign filter_nxt = loop_run ? filter_r + filter_step : '0;

  // |filter| <= bound, with the ones' complement for a negative value.
  // The bound has no bits below bit 4 and none above bit 11, so a negative
  // value or any of bits 3:0 of the magnitude counts as one half step above
  // the bits that are compared.
  assign filter_mag = filter_r ^ {FILTER_W{filter_r[FILTER_W-1]}};
  assign mag_bound_bits = {
    filter_mag[BOUND_MSB:BOUND_LSB], filter_r[FILTER_W-1] | (|filter_mag[BOUND_LSB-1:0])
  };
  assign in_bound = (filter_mag[FILTER_W-2:BOUND_MSB+1] == '0)
      && (mag_bound_bits <= {lock_bound, 1'b0});
  assign count_zero = count_r == '0;
  assign lock_start = COUNT_W'({lock_count, {LOCK_LSB{1'b0}}});

  // ==========================================================================
  // Acquisition and tracking
  // ==========================================================================
  logic load;
  logic align;
  logic low_carry;
  logic [LOW_W:0] low_sum;

  always_comb begin
    state_nxt  = state_r;
    count_nxt  = '0;
    locked_nxt = 1'b0;
    load       = 1'b0;
    align      = 1'b0;

    unique case (state_r)
      ST_WAIT: begin
        if (!ack_sync) begin
          state_nxt = ST_REQ;
        end
      end
      ST_REQ: begin
        if (ack_sync) begin
          load      = 1'b1;
          state_nxt = ST_ALIGN;
        end
      end
      ST_ALIGN: begin
        if (!age_ok) begin
          state_nxt = ST_WAIT;
        end else if (!near_wrap) begin
          align     = 1'b1;
          state_nxt = ST_SETTLE;
          count_nxt = SETTLE_CYCLES;
        end
      end
      ST_SETTLE: begin
        count_nxt = count_r - 1'b1;
        if (slip_r) begin
          state_nxt = ST_WAIT;
        end else if (count_zero) begin
          // a hold still seen here belongs to a snapshot from before it
          state_nxt = hold_sync ? ST_WAIT : ST_TRACK;
          count_nxt = lock_start;
        end
      end
      ST_TRACK: begin
        // the count runs down through in-bound cycles and restarts outside
        count_nxt = lock_start;
        if (hold_sync || slip_r) begin
          state_nxt = ST_WAIT;
        end else if (in_bound) begin
          count_nxt  = count_r - COUNT_W'(!count_zero);
          locked_nxt = count_zero;
        end
      end
      default: state_nxt = ST_WAIT;
    endcase
  end

  // Counter. The low part takes the increment, the high part only its
  // carry, in groups of 16 bits. Each group's increment and whether the
  // high bits below it are all ones are found from the registers while the
  // low sum settles. Both are kept as built, because synthesis otherwise
  // merges the increments into the carry path, and only an AND and a select
  // then follow the carry.
  localparam int GROUP_W = 16;
  localparam int GROUPS = (HIGH_W + GROUP_W - 1) / GROUP_W;
  localparam int PAD_W = GROUPS * GROUP_W;

  (* keep *) logic [PAD_W-1:0] high_inc;
  (* keep *) logic [GROUPS-1:0] below_ones;

  logic  [ PAD_W-1:0] high;
  // the padding above the counter is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ PAD_W-1:0] high_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [GROUPS-1:0] group_carry;
  corr_t              time_nxt;

  // The increment lies between 1.5 and 3.6 ns, so the terms are summed at
  // once, signed, and bit 18 of the sum is the carry into the high part.
  assign low_sum = LOW_W'(time_r[LOW_W-1:0]) + (LOW_W + 1)'(INCR_NOMINAL_UNITS)
      + (LOW_W + 1)'(integ_r) + (LOW_W + 1)'(prop_term) + (LOW_W + 1)'(prop_wide[0]);
  assign low_carry = low_sum[LOW_W];
  assign high = PAD_W'(time_r[CORR_W-1:LOW_W]);

  always_comb begin
    logic all_ones;
    all_ones = 1'b1;
    for (int group = 0; group < GROUPS; group++) begin
      high_inc[group*GROUP_W+:GROUP_W] = high[group*GROUP_W+:GROUP_W] + 1'b1;
      below_ones[group] = all_ones;
      all_ones &= &high[group*GROUP_W+:GROUP_W];
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_carry[group] = low_carry & below_ones[group];
      high_nxt[group*GROUP_W+:GROUP_W] = group_carry[group] ? high_inc[group*GROUP_W+:GROUP_W]
          : high[group*GROUP_W+:GROUP_W];
    end
  end

  always_comb begin
    if (load) begin
      time_nxt = i_snap;
    end else if (align) begin
      time_nxt = {time_r[CORR_W-1:COARSE_W], align_time};
    end else begin
      time_nxt = {high_nxt[HIGH_W-1:0], low_sum[LOW_W-1:0]};
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ctrl_rst_n) begin
      state_r    <= ST_WAIT;
      integ_r    <= '0;
      err_n_r    <= '1;
      slip_r     <= 1'b0;
      filter_n_r <= '1;
      count_r    <= '0;
      locked_r   <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      integ_r    <= integ_nxt;
      err_n_r    <= ~err_nxt;
      slip_r     <= slip_nxt;
      filter_n_r <= ~filter_nxt;
      count_r    <= count_nxt;
      locked_r   <= locked_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_snap_req  = snap_req;
  assign o_heartbeat = time_r[HEARTBEAT_BIT];
  assign o_time      = time_r;
  assign o_locked    = locked_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking

  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
  end

  // state bits
  a_state_legal :
  assert property (disable iff (!ctrl_rst_n) state_r inside {ST_WAIT, ST_REQ, ST_ALIGN, ST_SETTLE,
                                                             ST_TRACK});
  a_req_state :
  assert property (disable iff (!ctrl_rst_n) snap_req == (state_r == ST_REQ));
  a_loop_states :
  assert property (disable iff (!ctrl_rst_n)
      loop_run == (state_r == ST_SETTLE || state_r == ST_TRACK));

  // handshake order
  a_req_held :
  assert property (disable iff (!ctrl_rst_n) snap_req && !ack_sync |=> snap_req);
  a_req_after_ack_low :
  assert property (disable iff (!ctrl_rst_n) $rose(snap_req) |-> !$past(ack_sync));
  a_load_on_ack :
  assert property (disable iff (!ctrl_rst_n) load |-> snap_req && ack_sync);

  // hold and lock
  a_no_lock_in_hold :
  assert property (disable iff (!ctrl_rst_n) hold_sync |=> !locked_r);
  a_lock_tracking :
  assert property (disable iff (!ctrl_rst_n) locked_r |-> state_r == ST_TRACK);
  a_lock_after_count :
  assert property (disable iff (!ctrl_rst_n) $rose(locked_r) |-> $past(count_zero && in_bound));
  a_lock_reset :
  assert property (!ctrl_rst_n |=> !locked_r && !snap_req);

  // counter monotonic modulo wrap, by exactly the increment
  corr_t time_past_r;
  logic [INCR_W-1:0] incr_past_r;
  logic jump_past_r;

  always_ff @(posedge i_clk) begin
    time_past_r <= time_r;
    incr_past_r <= incr;
    jump_past_r <= load | align;
  end

  a_time_step :
  assert property (disable iff (!i_rst_n) past_valid_r && !jump_past_r
      |-> time_r - time_past_r == CORR_W'(incr_past_r));
  a_gains_raised :
  assert property (disable iff (!i_rst_n) kp_shift >= KP_SHIFT_MIN && ki_shift >= KI_SHIFT_MIN);

  // the copy and the valid level give the gain of the settings
  a_kp_copy :
  assert property (disable iff (!i_rst_n)
      kp_shift == (i_cfg_valid ? i_kp_copy : TF_CFG_RESET.kp_shift));
  a_incr_range :
  assert property (disable iff (!ctrl_rst_n) incr > INCR_W'(100_000));
  a_integ_idle :
  assert property (disable iff (!ctrl_rst_n)
      state_r inside {ST_REQ, ST_ALIGN, ST_SETTLE} |-> integ_r == '0);
  a_align_no_carry :
  assert property (disable iff (!ctrl_rst_n) align |-> align_time >= time_r[COARSE_W-1:0]);

  // the bound compare on bits 11:4 against the full compare of the magnitude
  logic [FILTER_W-1:0] bound_full;
  assign bound_full = FILTER_W'({lock_bound, {BOUND_LSB{1'b0}}});

  a_bound_compare :
  assert property (disable iff (!ctrl_rst_n) in_bound
      == (filter_r[FILTER_W-1] ? (filter_mag < bound_full) : (filter_mag <= bound_full)));
`endif

endmodule
