// ============================================================================
// agr_event.sv: 1PPS, strobe and event-input capture
// ============================================================================
module agr_event
  import agr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  reg_req_t                     i_reg,
    output logic      [            31:0] o_reg_rdata,
    output logic                         o_reg_err,
    input  tod_t                         i_tod,
    input  incr_t                        i_incr,
    input  epoch_t                       i_epoch,
    input  logic                         i_step_pulse,
    input  logic      [EVENT_INPUTS-1:0] i_event,
    output logic                         o_pps,
    output logic                         o_strobe,
    output logic      [EVENT_INPUTS-1:0] o_capture_valid,
    output tsq_time_t [EVENT_INPUTS-1:0] o_capture_time,
    output epoch_t    [EVENT_INPUTS-1:0] o_capture_epoch,
    output logic                         o_pps_irq,
    output logic                         o_strobe_disarm,
    output logic                         o_event_irq
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  // Time comparisons keep 8 fraction bits (2^-8 ns) of the time of day and
  // the increment.
  localparam int FINE_W = 8;
  localparam int FINE_NF_W = NSEC_W + FINE_W;
  localparam int LOW_W = 12;
  localparam int UP_W = FINE_NF_W - LOW_W;
  localparam int INCR_FINE_W = INCR_NS_W + FINE_W;
  localparam int LEAD_W = INCR_FINE_W + 2;
  localparam int STROBE_SEC_W = 32;
  localparam int PERIOD_SUM_W = NSEC_W + 2;
  localparam int PPS_WIDTH_W = 16;
  localparam int SYNC_STAGES = 2;
  localparam int SETTLE_W = SYNC_STAGES + 1;
  localparam int BORROW_W = 3;

  // one second in upper-part units, 10^9 being a multiple of 16
  localparam logic [UP_W-1:0] SECOND_UP = UP_W'(NSEC_PER_SEC >> (LOW_W - FINE_W));
  localparam logic [LOW_W-1:0] ROUND_HALF = LOW_W'(1) << (FINE_W - 1);
  localparam logic [NSEC_W-1:0] MIN_PERIOD = 30'd32;

  // A capture that borrows from the second lies less than 8 ns below it,
  // and 10^9 - 8 ends in three zero bits, so only the low bits are kept.
  localparam logic [NSEC_W-1:0] BORROW_NSEC = NSEC_PER_SEC - 30'd8;

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef enum logic [2:0] {
    REG_PPS_WIDTH     = 3'd0,
    REG_STROBE_SEC    = 3'd1,
    REG_STROBE_NSEC   = 3'd2,
    REG_STROBE_PERIOD = 3'd3,
    REG_STROBE_CTRL   = 3'd4,
    REG_EVENT_CTRL    = 3'd5
  } reg_word_e;

  typedef enum logic [2:0] {
    STROBE_IDLE   = 3'd0,
    STROBE_CHECK  = 3'd1,
    STROBE_WAIT   = 3'd2,
    STROBE_ADD    = 3'd3,
    STROBE_CARRY  = 3'd4,
    STROBE_SETTLE = 3'd5
  } strobe_state_e;

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [PPS_WIDTH_W-1:0] pps_width_r;
  logic [STROBE_SEC_W-1:0] strobe_sec_r, strobe_sec_nxt;
  nsec_t strobe_nsec_r, strobe_nsec_nxt;
  nsec_t strobe_period_r;
  logic [EVENT_INPUTS-1:0] event_enable_r;
  logic [EVENT_INPUTS-1:0] event_falling_r;

  strobe_state_e strobe_state_r, strobe_state_nxt;
  logic wrap_r, wrap_nxt;
  logic sec_carry_r, sec_carry_nxt;
  logic reached_r, reached_nxt;
  logic jump_r;
  logic pps_level_r, pps_level_nxt;
  logic pps_level_prev_r;
  logic [PPS_WIDTH_W-1:0] pps_count_r, pps_count_nxt;
  logic pps_r, pps_nxt;
  logic strobe_r, strobe_nxt;
  logic pps_irq_r;
  logic disarm_r, disarm_nxt;

  logic [EVENT_INPUTS-1:0] event_prev_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [EVENT_INPUTS-1:0] capture_valid_r;
  tsq_time_t capture_time_nxt;
  tsq_time_t [EVENT_INPUTS-1:0] capture_time_r;
  epoch_t [EVENT_INPUTS-1:0] capture_epoch_r;

  // ==========================================================================
  // Access decode and refusals
  // ==========================================================================
  localparam int REG_WORD_W = 3;
  localparam int REG_WORDS = int'(REG_EVENT_CTRL) + 1;

  logic armed;
  nsec_t nsec_written;
  logic nsec_bad;
  logic period_bad;
  logic [REG_WORDS-1:0] reg_refuse;
  logic [REG_WORDS-1:0][31:0] reg_rdata;
  logic [REG_WORDS-1:0] reg_write;

  assign armed = strobe_state_r != STROBE_IDLE;

  assign nsec_written = i_reg.wdata[NSEC_W-1:0];
  assign nsec_bad = nsec_written >= NSEC_PER_SEC;
  assign period_bad = ((nsec_written != '0) && (nsec_written < MIN_PERIOD))
      || (nsec_written > NSEC_PER_SEC);

  // refusals and read data by word
  always_comb begin
    reg_refuse = '0;
    reg_refuse[REG_STROBE_SEC] = armed;
    reg_refuse[REG_STROBE_NSEC] = armed | nsec_bad;
    reg_refuse[REG_STROBE_PERIOD] = armed | period_bad;

    reg_rdata = '0;
    reg_rdata[REG_PPS_WIDTH] = 32'(pps_width_r);
    reg_rdata[REG_STROBE_SEC] = strobe_sec_r;
    reg_rdata[REG_STROBE_NSEC] = 32'(strobe_nsec_r);
    reg_rdata[REG_STROBE_PERIOD] = 32'(strobe_period_r);
    reg_rdata[REG_STROBE_CTRL] = 32'(armed);
    reg_rdata[REG_EVENT_CTRL] = 32'({event_falling_r, event_enable_r});
  end

  agr_reg_decode #(
      .WORD_W(REG_WORD_W),
      .WORDS (REG_WORDS)
  ) u_decode (
      .i_reg   (i_reg),
      .i_refuse(reg_refuse),
      .i_rdata (reg_rdata),
      .o_write (reg_write),
      .o_rdata (o_reg_rdata),
      .o_err   (o_reg_err)
  );

  // accepted writes
  logic write_pps_width;
  logic write_strobe_sec;
  logic write_strobe_nsec;
  logic write_strobe_period;
  logic write_strobe_ctrl;
  logic write_event_ctrl;
  logic arm_write;
  logic disarm_write;

  assign write_pps_width = reg_write[REG_PPS_WIDTH];
  assign write_strobe_sec = reg_write[REG_STROBE_SEC];
  assign write_strobe_nsec = reg_write[REG_STROBE_NSEC];
  assign write_strobe_period = reg_write[REG_STROBE_PERIOD];
  assign write_strobe_ctrl = reg_write[REG_STROBE_CTRL];
  assign write_event_ctrl = reg_write[REG_EVENT_CTRL];
  assign arm_write = write_strobe_ctrl & i_reg.wdata[0];
  assign disarm_write = write_strobe_ctrl & ~i_reg.wdata[0];

  // ==========================================================================
  // Settings
  // ==========================================================================
  // PPS width and strobe period
  // These latch banks open in the cycle after their write and take the held
  // write word, because PWDATA may already carry the next transfer then.
  agr_latch_bank #(
      .WIDTH     (PPS_WIDTH_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_pps_width_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_pps_width),
      .i_d    (i_reg.wdata_held[PPS_WIDTH_W-1:0]),
      .o_q    (pps_width_r)
  );

  agr_latch_bank #(
      .WIDTH     (NSEC_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_period_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_strobe_period),
      .i_d    (i_reg.wdata_held[NSEC_W-1:0]),
      .o_q    (strobe_period_r)
  );

  // Event control is held inverted, so the inverted outputs of its
  // flip-flops give the true value with no inverter.
  logic [2*EVENT_INPUTS-1:0] event_ctrl_n;

  agr_bank #(
      .WIDTH      (2 * EVENT_INPUTS),
      .RESET      (1'b1),
      .RESET_VALUE('1)
  ) u_event_ctrl_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_event_ctrl),
      .i_d    (~i_reg.wdata[2*EVENT_INPUTS-1:0]),
      .o_q    (event_ctrl_n)
  );

  assign {event_falling_r, event_enable_r} = ~event_ctrl_n;

  // ==========================================================================
  // Edge lead
  // ==========================================================================
  // An output register is set two edges after the time of day it was decided
  // on, so a target is reached when the time of day plus 2.5 increments
  // passes it. The pulse then rises on the edge nearest the target.
  logic [INCR_FINE_W-1:0] incr_fine;
  logic [LEAD_W-1:0] lead_fine;
  logic [LEAD_W-1:0] lag_fine;
  logic [FINE_NF_W-1:0] tod_fine;

  assign incr_fine = {i_incr.nsec, i_incr.frac[FRAC_W-1-:FINE_W]};
  assign lead_fine = LEAD_W'({incr_fine, 1'b0}) + LEAD_W'(incr_fine >> 1);
  assign lag_fine  = LEAD_W'(incr_fine) + LEAD_W'(incr_fine >> 1);
  assign tod_fine  = {i_tod.nsec, i_tod.frac[FRAC_W-1-:FINE_W]};

  // ==========================================================================
  // Second and target compares
  // ==========================================================================
  // The lead is below 2^LOW_W, so it only moves the upper part of a time by
  // a carry of -1, 0 or +1. The upper parts are compared on their own and
  // the low sums pick the outcome.
  logic [LOW_W-1:0] tod_low;
  logic [UP_W-1:0] tod_up;
  logic [LOW_W-1:0] target_low;
  logic [UP_W-1:0] target_up;
  logic [LOW_W:0] ahead_low;
  logic low_below;
  logic same_carry_up;
  logic same_carry_down;
  logic [UP_W:0] up_gap;
  logic up_behind;
  logic up_near;
  logic up_same;
  logic up_next;
  logic same_reached;
  logic later_reached;

  assign tod_low = tod_fine[LOW_W-1:0];
  assign tod_up = tod_fine[FINE_NF_W-1:LOW_W];
  assign target_low = LOW_W'({strobe_nsec_r, {FINE_W{1'b0}}});
  assign target_up = strobe_nsec_r[NSEC_W-1:LOW_W-FINE_W];

  // time of day plus lead, low part
  assign ahead_low = {1'b0, tod_low} + (LOW_W + 1)'(lead_fine);

  // The time of day is below one second, so the sum reaches the next second
  // only from the last upper value, with a carry out of the low part.
  assign pps_level_nxt = ahead_low[LOW_W] & (tod_up == SECOND_UP - 1'b1);

  // same second: time of day plus lead against the target
  // The low sum with its carry out and its compare with the target low part
  // give the carry of the whole low difference into the upper parts.
  assign low_below = ahead_low[LOW_W-1:0] < target_low;
  assign same_carry_up = ahead_low[LOW_W] & ~low_below;
  assign same_carry_down = ~ahead_low[LOW_W] & low_below;
  assign up_gap = {1'b0, target_up} - {1'b0, tod_up};
  assign up_behind = up_gap[UP_W];
  assign up_near = up_gap[UP_W:1] == '0;
  assign up_same = up_near & ~up_gap[0];
  assign up_next = up_near & up_gap[0];
  assign same_reached = up_behind | (up_same & ~same_carry_down) | (up_next & same_carry_up);

  // next second: what is left past the second is the low sum alone
  assign later_reached = (target_up == '0) & ~low_below;

  // seconds 31:0 modulo 2^32
  logic [STROBE_SEC_W-1:0] sec_gap;
  logic sec_near;
  logic sec_same;
  logic sec_next;
  logic sec_behind;

  assign sec_gap = strobe_sec_r - i_tod.sec[STROBE_SEC_W-1:0];
  assign sec_near = sec_gap[STROBE_SEC_W-1:1] == '0;
  assign sec_same = sec_near & ~sec_gap[0];
  assign sec_next = sec_near & sec_gap[0];
  assign sec_behind = sec_gap[STROBE_SEC_W-1];

  assign reached_nxt = sec_behind
      | (pps_level_nxt ? (sec_same | (sec_next & later_reached)) : (sec_same & same_reached));

  // ==========================================================================
  // 1PPS
  // ==========================================================================
  // A second reached across a load or step edge gives no pulse. The count
  // starts at the width and o_pps stays high while it is above one, so the
  // width is loaded as written.
  logic pps_start;
  logic pps_active;
  logic pps_more;

  assign pps_start = pps_level_r & ~pps_level_prev_r & ~jump_r;
  assign pps_active = pps_count_r != '0;
  assign pps_more = pps_count_r[PPS_WIDTH_W-1:1] != '0;
  assign pps_nxt = pps_start ? (pps_width_r != '0) : pps_more;
  assign pps_count_nxt = pps_start ? pps_width_r : pps_count_r - 1'b1;

  agr_bank #(
      .WIDTH(PPS_WIDTH_W),
      .RESET(1'b1)
  ) u_pps_count_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (pps_start | pps_active),
      .i_d    (pps_count_nxt),
      .o_q    (pps_count_r)
  );

  // ==========================================================================
  // Strobe schedule
  // ==========================================================================
  // The next target is the current one plus the period. The sum less one
  // second is formed in every other state, and its sign picks whether the
  // add step subtracts the second and carries into the seconds.
  logic subtract_second;
  logic [PERIOD_SUM_W-1:0] period_sum;
  logic strobe_fire;
  logic strobe_missed;

  assign subtract_second = (strobe_state_r != STROBE_ADD) | wrap_r;
  assign period_sum = PERIOD_SUM_W'(strobe_nsec_r) + PERIOD_SUM_W'(strobe_period_r)
      - (subtract_second ? PERIOD_SUM_W'(NSEC_PER_SEC) : '0);
  assign wrap_nxt = (strobe_state_r == STROBE_ADD) ? wrap_r : ~period_sum[PERIOD_SUM_W-1];

  always_comb begin
    strobe_state_nxt = strobe_state_r;
    strobe_fire = 1'b0;
    strobe_missed = 1'b0;
    case (strobe_state_r)
      STROBE_IDLE: begin
        if (arm_write) begin
          strobe_state_nxt = STROBE_CHECK;
        end
      end
      STROBE_CHECK: begin
        strobe_missed = reached_r;
        strobe_state_nxt = reached_r ? STROBE_IDLE : STROBE_WAIT;
      end
      STROBE_WAIT: begin
        if (reached_r && jump_r) begin
          strobe_missed = 1'b1;
          strobe_state_nxt = STROBE_IDLE;
        end else if (reached_r) begin
          strobe_fire = 1'b1;
          strobe_state_nxt = (strobe_period_r == '0) ? STROBE_IDLE : STROBE_ADD;
        end
      end
      STROBE_ADD:    strobe_state_nxt = STROBE_CARRY;
      STROBE_CARRY:  strobe_state_nxt = STROBE_SETTLE;
      STROBE_SETTLE: strobe_state_nxt = STROBE_CHECK;
      default:       strobe_state_nxt = STROBE_IDLE;
    endcase

    // software disarm wins over a pulse or a miss in the same cycle
    if (disarm_write) begin
      strobe_state_nxt = STROBE_IDLE;
      strobe_fire = 1'b0;
      strobe_missed = 1'b0;
    end
  end

  assign strobe_nxt = strobe_fire;
  assign disarm_nxt = strobe_missed;

  // The nanosecond step and its carry into the seconds finish even when a
  // disarm write lands in between, so the target never reads half moved.
  logic strobe_add;

  assign strobe_add = strobe_state_r == STROBE_ADD;
  assign sec_carry_nxt = strobe_add & wrap_r;
  assign strobe_sec_nxt = write_strobe_sec ? i_reg.wdata : strobe_sec_r + 1'b1;
  assign strobe_nsec_nxt = write_strobe_nsec ? nsec_written : period_sum[NSEC_W-1:0];

  agr_bank #(
      .WIDTH(STROBE_SEC_W),
      .RESET(1'b1)
  ) u_target_sec_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_strobe_sec | sec_carry_r),
      .i_d    (strobe_sec_nxt),
      .o_q    (strobe_sec_r)
  );

  agr_bank #(
      .WIDTH(NSEC_W),
      .RESET(1'b1)
  ) u_target_nsec_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_strobe_nsec | strobe_add),
      .i_d    (strobe_nsec_nxt),
      .o_q    (strobe_nsec_r)
  );

  // ==========================================================================
  // Event inputs
  // ==========================================================================
  // Edges seen while the synchronizer refills after reset are ignored.
  logic [EVENT_INPUTS-1:0] event_level;
  logic [EVENT_INPUTS-1:0] event_rise;
  logic [EVENT_INPUTS-1:0] event_fall;
  logic [EVENT_INPUTS-1:0] event_hit;

  agr_sync #(
      .WIDTH (EVENT_INPUTS),
      .STAGES(SYNC_STAGES)
  ) u_event_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_event),
      .o_q    (event_level)
  );

  assign event_rise = event_level & ~event_prev_r;
  assign event_fall = ~event_level & event_prev_r;
  assign event_hit = {EVENT_INPUTS{settle_r[SETTLE_W-1]}} & event_enable_r
      & ((event_rise & ~event_falling_r) | (event_fall & event_falling_r));

  // ==========================================================================
  // Capture time
  // ==========================================================================
  // The first synchronizer stage took the new level at the edge before the
  // last one, so the change lies within the increment before that edge. Its
  // midpoint, 1.5 increments back, is rounded to the nanosecond. With an
  // increment of at least 1 ns the low sum stays below 2^LOW_W, so it can
  // only borrow from the upper part.
  logic [LOW_W+1:0] capture_low;
  logic capture_down;
  logic [UP_W-1:0] below_zero;
  logic [UP_W-1:0] capture_up;
  logic capture_borrow;

  assign capture_low  = {2'b00, tod_low} + (LOW_W + 2)'(ROUND_HALF) - (LOW_W + 2)'(lag_fine);
  assign capture_down = capture_low[LOW_W+1];

  // The decrement flips every bit whose lower bits are all zero. The mask is
  // built from the time of day alone, so the late borrow only gates it.
  always_comb begin
    logic all_zero;
    all_zero = 1'b1;
    for (int bit_index = 0; bit_index < UP_W; bit_index++) begin
      below_zero[bit_index] = all_zero;
      all_zero &= ~tod_up[bit_index];
    end
  end

  assign capture_up = tod_up ^ (below_zero & {UP_W{capture_down}});
  assign capture_borrow = capture_down & (tod_up == '0);

  always_comb begin
    capture_time_nxt.sec = i_tod.sec[1:0] - 2'(capture_borrow);
    if (capture_borrow) begin
      capture_time_nxt.nsec = {BORROW_NSEC[NSEC_W-1:BORROW_W], capture_low[FINE_W+:BORROW_W]};
    end else begin
      capture_time_nxt.nsec = {capture_up, capture_low[LOW_W-1:FINE_W]};
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_state_r   <= STROBE_IDLE;
      wrap_r           <= 1'b0;
      sec_carry_r      <= 1'b0;
      reached_r        <= 1'b0;
      jump_r           <= 1'b0;
      pps_level_r      <= 1'b0;
      pps_level_prev_r <= 1'b0;
      pps_r            <= 1'b0;
      strobe_r         <= 1'b0;
      pps_irq_r        <= 1'b0;
      disarm_r         <= 1'b0;
      event_prev_r     <= '0;
      settle_r         <= '0;
      capture_valid_r  <= '0;
    end else begin
      strobe_state_r   <= strobe_state_nxt;
      wrap_r           <= wrap_nxt;
      sec_carry_r      <= sec_carry_nxt;
      reached_r        <= reached_nxt;
      jump_r           <= i_step_pulse;
      pps_level_r      <= pps_level_nxt;
      pps_level_prev_r <= pps_level_r;
      pps_r            <= pps_nxt;
      strobe_r         <= strobe_nxt;
      pps_irq_r        <= pps_start;
      disarm_r         <= disarm_nxt;
      event_prev_r     <= event_level;
      settle_r         <= {settle_r[SETTLE_W-2:0], 1'b1};
      capture_valid_r  <= event_hit;
    end
  end

  // The capture time and epoch are read only under a valid pulse, so they
  // need no reset. Each input has its own bank, which keeps the word until
  // that input's next hit. An input level is held for two cycles to be
  // seen, so the queue can latch the word in the cycle after the valid.
  for (genvar input_index = 0; input_index < EVENT_INPUTS; input_index++) begin : g_capture
    // held inverted, as the settings are
    logic [$bits(tsq_time_t)+$bits(epoch_t)-1:0] capture_n;

    agr_bank #(
        .WIDTH($bits(tsq_time_t) + $bits(epoch_t)),
        .RESET(1'b0)
    ) u_capture_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (event_hit[input_index]),
        .i_d    (~{capture_time_nxt, i_epoch}),
        .o_q    (capture_n)
    );

    assign {capture_time_r[input_index], capture_epoch_r[input_index]} = ~capture_n;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_pps = pps_r;
  assign o_strobe = strobe_r;
  assign o_capture_valid = capture_valid_r;
  assign o_capture_time = capture_time_r;
  assign o_capture_epoch = capture_epoch_r;
  assign o_pps_irq = pps_irq_r;
  assign o_strobe_disarm = disarm_r;
  assign o_event_irq = capture_valid_r != '0;

  // seconds above bit 31 and the low fraction bits
  logic unused_inputs;
  assign unused_inputs = ^{
    i_tod.sec[SEC_W-1:STROBE_SEC_W],
    i_tod.frac[FRAC_W-FINE_W-1:0],
    i_incr.frac[FRAC_W-FINE_W-1:0]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // settings stay inside their legal ranges
  a_target_nsec :
  assert property (strobe_nsec_r < NSEC_PER_SEC);
  a_period_range :
  assert property (strobe_period_r == '0
      || (strobe_period_r >= MIN_PERIOD && strobe_period_r <= NSEC_PER_SEC));
  a_target_held :
  assert property (armed && !sec_carry_r && strobe_state_r != STROBE_ADD |=> $stable(
      {strobe_sec_r, strobe_nsec_r}
  ));
  a_period_held :
  assert property (armed |=> $stable(strobe_period_r));
  a_state_legal :
  assert property (strobe_state_r inside {STROBE_IDLE, STROBE_CHECK, STROBE_WAIT, STROBE_ADD,
                                          STROBE_CARRY, STROBE_SETTLE});

  // held write word of the latch settings
  // The word changes at the write edge and must not change again at the edge
  // that closes the latches.
  logic latch_write;

  assign latch_write = write_pps_width | write_strobe_period;

  a_write_word_held :
  assert property (latch_write |=> ##1 $stable(i_reg.wdata_held));
  a_write_word_value :
  assert property (latch_write |=> i_reg.wdata_held == $past(i_reg.wdata));

  // schedule step
  a_wrap_sum :
  assert property (strobe_state_r == STROBE_ADD |-> !period_sum[PERIOD_SUM_W-1]
      && period_sum[NSEC_W-1:0] < NSEC_PER_SEC);
  a_carry_after_add :
  assert property (sec_carry_r |-> $past(strobe_state_r) == STROBE_ADD);

  // outputs
  a_strobe_single :
  assert property (o_strobe |=> !o_strobe);
  a_strobe_armed :
  assert property (strobe_fire |-> strobe_state_r == STROBE_WAIT);
  a_pps_rise :
  assert property ($rose(o_pps) |-> o_pps_irq);
  a_pps_width :
  assert property (o_pps_irq && pps_width_r == $past(pps_width_r) |-> o_pps == (pps_width_r != '0));
  a_disarm_idle :
  assert property (o_strobe_disarm |-> !armed);

  // capture
  // The hold through the cycle after the valid relies on the two-cycle input
  // rule. Without it a change of edge between two hits could give hits in
  // consecutive cycles.
  for (genvar input_index = 0; input_index < EVENT_INPUTS; input_index++) begin : g_capture_check
    a_capture_nsec :
    assert property (o_capture_valid[input_index] |-> capture_time_r[input_index].nsec
        < NSEC_PER_SEC);
    a_capture_held :
    assert property (o_capture_valid[input_index] |=> $stable(
        {capture_time_r[input_index], capture_epoch_r[input_index]}
    ));
  end
  a_capture_enabled :
  assert property (o_capture_valid != '0 |-> ($past(
      event_enable_r
  ) & o_capture_valid) == o_capture_valid);
  a_capture_low :
  assert property (capture_low[LOW_W+1:LOW_W] != 2'b01);
  a_capture_borrow :
  assert property (capture_borrow |-> capture_low[LOW_W+1:FINE_W+BORROW_W] == '1);
  a_pps_level :
  assert property (pps_level_nxt
      == ((40'(tod_fine) + 40'(lead_fine)) >= (40'(NSEC_PER_SEC) << FINE_W)));

  // compares and capture against plain wide arithmetic
  localparam logic [40:0] CHECK_SECOND = 41'(NSEC_PER_SEC) << FINE_W;

  logic [40:0] check_ahead;
  logic [40:0] check_target;
  logic check_reached;
  logic signed [40:0] check_capture;
  logic check_borrow;
  logic [40:0] check_capture_fine;
  tsq_time_t check_capture_time;

  assign check_ahead = 41'(tod_fine) + 41'(lead_fine);
  assign check_target = 41'({strobe_nsec_r, {FINE_W{1'b0}}});
  assign check_reached = sec_behind | (sec_same & (check_ahead >= check_target))
      | (sec_next & (check_ahead >= CHECK_SECOND + check_target));
  assign check_capture = 41'(tod_fine) + 41'(ROUND_HALF) - 41'(lag_fine);
  assign check_borrow = check_capture < 0;
  assign check_capture_fine = check_borrow ? check_capture + CHECK_SECOND : check_capture;
  assign check_capture_time = '{
          sec: i_tod.sec[1:0] - 2'(check_borrow),
          nsec: NSEC_W'(check_capture_fine >> FINE_W)
      };

  a_incr_range :
  assert property (i_incr.nsec != '0);
  a_reached :
  assert property (i_tod.nsec < NSEC_PER_SEC |-> reached_nxt == check_reached);
  a_capture_time :
  assert property (i_tod.nsec < NSEC_PER_SEC |-> capture_time_nxt == check_capture_time
      && capture_time_nxt.nsec < NSEC_PER_SEC);
`endif

endmodule
