// ============================================================================
// agr_phc.sv: time-of-day clock, residence counter and registers
// ============================================================================
module agr_phc
  import agr_pkg::*;
#(
    parameter int NUM_PORTS = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg,
    output logic     [         31:0] o_reg_rdata,
    output logic                     o_reg_err,
    output tod_t                     o_tod,
    output incr_t                    o_incr,
    output corr_t                    o_res,
    output logic     [         11:0] o_res_gray,
    output logic     [          1:0] o_epoch_gray,
    output logic                     o_step_pulse,
    input  logic     [NUM_PORTS-1:0] i_snap_req,
    output logic     [NUM_PORTS-1:0] o_snap_ack,
    output corr_t                    o_snap
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam int RES_HIDDEN_W = 16;
  localparam int RES_W = CORR_W + RES_HIDDEN_W;
  localparam int RES_LOW_W = $bits(incr_t);
  localparam int RES_HIGH_W = RES_W - RES_LOW_W;
  localparam int RES_GROUP_W = 8;
  localparam int RES_GROUPS = (RES_HIGH_W + RES_GROUP_W - 1) / RES_GROUP_W;
  localparam int RES_PAD_W = RES_GROUPS * RES_GROUP_W;
  localparam int SUM_W = 64;
  localparam int SLEW_TOTAL_W = 32;
  localparam int SLEW_RATE_W = 31;
  localparam int SLEW_MAG_W = SLEW_TOTAL_W + FRAC_W;
  localparam int SLEW_LOW_W = SLEW_MAG_W / 2;
  localparam int SLEW_HIGH_W = SLEW_MAG_W - SLEW_LOW_W;
  localparam int GRAY_LSB = RES_HIDDEN_W + RES_GRAY_LSB;
  localparam int HOLD_W = 6;
  localparam int BORROW_W = 9;

  // cycles after a load or step before the next may take effect
  localparam logic [HOLD_W-1:0] JUMP_HOLD = 6'd63;

  // one second in the nanosecond-fraction sum
  localparam logic [SUM_W-1:0] SUM_SECOND = {2'b00, NSEC_PER_SEC, {FRAC_W{1'b0}}};
  localparam logic [SUM_W-1:0] SUM_MINUS_ONE = -SUM_SECOND;
  localparam logic [SUM_W-1:0] SUM_MINUS_TWO = -(SUM_SECOND << 1);

  // The slew term enters as an offset 32-bit value, so its sign fans out to
  // one bit and the carry-in instead of the whole sign extension.
  localparam logic [SUM_W-1:0] SLEW_OFFSET = -(SUM_W'(1) << 31);
  localparam logic [SUM_W-1:0] KEEP_PLAIN = SLEW_OFFSET;
  localparam logic [SUM_W-1:0] KEEP_FOLD = SUM_MINUS_ONE + SLEW_OFFSET;
  localparam logic [SUM_W-1:0] WRAP_PLAIN = SUM_MINUS_ONE + SLEW_OFFSET;
  localparam logic [SUM_W-1:0] WRAP_FOLD = SUM_MINUS_TWO + SLEW_OFFSET;
  localparam int BIAS_LSB = 31;

  // Step nanoseconds at or above this fold into the next second, so the
  // update sum stays inside (-512 ns, 2 s).
  localparam logic [NSEC_W-1:0] FOLD_NSEC = NSEC_PER_SEC - 30'd256;

  // A negative sum is above -512 ns and 10^9 is a multiple of 512, so the
  // borrow result keeps the low nine bits and takes fixed upper bits.
  localparam logic [NSEC_W-1:0] BORROW_NSEC = NSEC_PER_SEC - 30'd512;

  // The keep and wrap biases differ by whole seconds, multiples of 2^41, so
  // both sums share their low bits and one carry out of them.
  localparam int SHARED_W = FRAC_W + BORROW_W;
  localparam int UPPER_W = SUM_W - SHARED_W;

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef enum logic [3:0] {
    REG_CMD        = 4'h0,
    REG_STATUS     = 4'h1,
    REG_INCR_FRAC  = 4'h2,
    REG_INCR_NS    = 4'h3,
    REG_SEC_HI     = 4'h4,
    REG_SEC_LO     = 4'h5,
    REG_NSEC       = 4'h6,
    REG_RES_HI     = 4'h7,
    REG_RES_LO     = 4'h8,
    REG_SLEW_TOTAL = 4'h9,
    REG_SLEW_RATE  = 4'hA
  } reg_word_e;

  localparam int CMD_CAPTURE = 0;
  localparam int CMD_LOAD = 1;
  localparam int CMD_STEP = 2;
  localparam int CMD_SLEW = 3;
  localparam int CMD_W = 4;

  typedef enum logic [1:0] {
    JUMP_IDLE  = 2'd0,
    JUMP_WAIT  = 2'd1,
    JUMP_ARMED = 2'd2,
    JUMP_FIRE  = 2'd3
  } jump_state_e;

  // ==========================================================================
  // Registers
  // ==========================================================================
  tod_t tod_r, tod_nxt;
  logic [RES_W-1:0] res_r, res_nxt;
  incr_t incr_r, incr_nxt;
  frac_t incr_stage_r;

  sec_t shadow_sec_r;
  nsec_t shadow_nsec_r;
  corr_t shadow_res_r;

  logic [SLEW_TOTAL_W-1:0] slew_total_r;
  logic [SLEW_RATE_W-1:0] slew_rate_r;
  logic [SLEW_MAG_W-1:0] slew_mag_r, slew_mag_nxt;
  // The slew sign is held twice, so that the copies split the load in front
  // of the time-of-day sum.
  logic [1:0] slew_neg_r;
  logic slew_neg_nxt;
  logic slew_extra_r, slew_extra_nxt;
  logic [SLEW_RATE_W-1:0] slew_delta_r;

  // Copies of the step flag, each gating one quarter of the step operands,
  // because a single flag with 78 loads put half a nanosecond on the
  // time-of-day sum.
  localparam int STEP_COPIES = 4;

  jump_state_e jump_state_r, jump_state_nxt;
  logic jump_load_r, jump_load_nxt;
  logic fire_step_r, fire_step_nxt;
  (* keep *) logic [STEP_COPIES-1:0] step_copy_r;
  nsec_t step_nsec_mask;
  sec_t step_sec_mask;
  logic fire_fold_r, fire_fold_nxt;
  logic [HOLD_W-1:0] hold_r, hold_nxt;
  logic [1:0] epoch_gray_r, epoch_gray_nxt;
  logic step_pulse_r;
  logic [RES_GRAY_W-1:0] res_gray_r, res_gray_nxt;
  logic [NUM_PORTS-1:0] snap_ack_r, snap_ack_nxt;
  corr_t snap_r;

  // ==========================================================================
  // Access decode and refusals
  // ==========================================================================
  localparam int REG_WORD_W = 4;
  localparam int REG_WORDS = int'(REG_SLEW_RATE) + 1;

  logic [CMD_W-1:0] cmd;
  logic cmd_several;
  logic cmd_jump;
  logic jump_pending;
  logic shadow_nsec_bad;
  logic cmd_refused;
  logic incr_ns_zero;
  logic slew_active;
  logic [1:0] epoch_binary;
  logic [REG_WORDS-1:0] reg_refuse;
  logic [REG_WORDS-1:0][31:0] reg_rdata;
  logic [REG_WORDS-1:0] reg_write;

  assign cmd = i_reg.wdata[CMD_W-1:0];
  assign cmd_several = (cmd & (cmd - 1'b1)) != '0;
  assign cmd_jump = cmd[CMD_LOAD] | cmd[CMD_STEP];
  assign jump_pending = jump_state_r != JUMP_IDLE;
  assign shadow_nsec_bad = shadow_nsec_r >= NSEC_PER_SEC;
  assign cmd_refused = cmd_several
      | (cmd_jump & (jump_pending | shadow_nsec_bad))
      | (cmd[CMD_CAPTURE] & jump_pending);
  assign incr_ns_zero = i_reg.wdata[INCR_NS_W-1:0] == '0;

  assign slew_active = (slew_mag_r != '0) | slew_extra_r;
  assign epoch_binary = {epoch_gray_r[1], epoch_gray_r[1] ^ epoch_gray_r[0]};

  // refusals and read data by word
  always_comb begin
    reg_refuse = '0;
    reg_refuse[REG_CMD] = cmd_refused;
    reg_refuse[REG_INCR_NS] = incr_ns_zero;
    reg_refuse[REG_SEC_HI] = jump_pending;
    reg_refuse[REG_SEC_LO] = jump_pending;
    reg_refuse[REG_NSEC] = jump_pending;

    reg_rdata = '0;
    reg_rdata[REG_STATUS] = {26'd0, epoch_binary, 2'd0, slew_active, jump_pending};
    reg_rdata[REG_INCR_FRAC] = incr_stage_r;
    reg_rdata[REG_INCR_NS] = {30'd0, incr_r.nsec};
    reg_rdata[REG_SEC_HI] = {16'd0, shadow_sec_r[SEC_W-1:32]};
    reg_rdata[REG_SEC_LO] = shadow_sec_r[31:0];
    reg_rdata[REG_NSEC] = {2'd0, shadow_nsec_r};
    reg_rdata[REG_RES_HI] = shadow_res_r[CORR_W-1:32];
    reg_rdata[REG_RES_LO] = shadow_res_r[31:0];
    reg_rdata[REG_SLEW_TOTAL] = slew_total_r;
    reg_rdata[REG_SLEW_RATE] = {1'b0, slew_rate_r};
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
  logic write_cmd;
  logic write_incr_frac;
  logic write_incr_ns;
  logic write_sec_hi;
  logic write_sec_lo;
  logic write_nsec;
  logic write_slew_total;
  logic write_slew_rate;
  logic do_capture;
  logic do_jump;
  logic do_slew;

  assign write_cmd = reg_write[REG_CMD];
  assign write_incr_frac = reg_write[REG_INCR_FRAC];
  assign write_incr_ns = reg_write[REG_INCR_NS];
  assign write_sec_hi = reg_write[REG_SEC_HI];
  assign write_sec_lo = reg_write[REG_SEC_LO];
  assign write_nsec = reg_write[REG_NSEC];
  assign write_slew_total = reg_write[REG_SLEW_TOTAL];
  assign write_slew_rate = reg_write[REG_SLEW_RATE];
  assign do_capture = write_cmd & cmd[CMD_CAPTURE];
  assign do_jump = write_cmd & cmd_jump;
  assign do_slew = write_cmd & cmd[CMD_SLEW];

  // read-only words ignore writes
  logic unused_writes;
  assign unused_writes = ^{reg_write[REG_STATUS], reg_write[REG_RES_HI], reg_write[REG_RES_LO]};

  // ==========================================================================
  // Increment and shadows
  // ==========================================================================
  assign incr_nxt = '{nsec: i_reg.wdata[INCR_NS_W-1:0], frac: incr_stage_r};

  agr_bank #(
      .WIDTH      ($bits(incr_t)),
      .RESET      (1'b1),
      .RESET_VALUE(INCR_NOMINAL)
  ) u_incr_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_incr_ns),
      .i_d    (incr_nxt),
      .o_q    (incr_r)
  );

  // APB-only settings
  // These latch banks open in the cycle after their write and take the held
  // write word, because PWDATA may already carry the next transfer then.
  agr_latch_bank #(
      .WIDTH      (FRAC_W),
      .CHECK_HOLD (1'b0),
      .RESET      (1'b1),
      .RESET_VALUE(INCR_NOMINAL.frac)
  ) u_incr_stage_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_incr_frac),
      .i_d    (i_reg.wdata_held),
      .o_q    (incr_stage_r)
  );

  // Shadow words take the time of day at a capture and the data at a write,
  // which come from different words and never meet. The data is selected by
  // the address alone, so the write strobe, which arrives late, drives only
  // the bank enables and not the 30 to 32 selects of each word.
  logic [REG_WORD_W-1:0] reg_word;
  logic [SEC_W-33:0] shadow_sec_high_nxt;
  logic [31:0] shadow_sec_low_nxt;
  nsec_t shadow_nsec_nxt;

  assign reg_word = i_reg.addr[REG_WORD_W+1:2];
  assign shadow_sec_high_nxt = (reg_word == REG_SEC_HI) ? i_reg.wdata[SEC_W-33:0]
      : tod_r.sec[SEC_W-1:32];
  assign shadow_sec_low_nxt = (reg_word == REG_SEC_LO) ? i_reg.wdata : tod_r.sec[31:0];
  assign shadow_nsec_nxt = (reg_word == REG_NSEC) ? i_reg.wdata[NSEC_W-1:0] : tod_r.nsec;

  agr_bank #(
      .WIDTH(SEC_W - 32),
      .RESET(1'b1)
  ) u_shadow_sec_high_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (do_capture | write_sec_hi),
      .i_d    (shadow_sec_high_nxt),
      .o_q    (shadow_sec_r[SEC_W-1:32])
  );

  agr_bank #(
      .WIDTH(32),
      .RESET(1'b1)
  ) u_shadow_sec_low_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (do_capture | write_sec_lo),
      .i_d    (shadow_sec_low_nxt),
      .o_q    (shadow_sec_r[31:0])
  );

  agr_bank #(
      .WIDTH(NSEC_W),
      .RESET(1'b1)
  ) u_shadow_nsec_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (do_capture | write_nsec),
      .i_d    (shadow_nsec_nxt),
      .o_q    (shadow_nsec_r)
  );

  // The captured counter has no reset of its own. It loads the counter
  // through reset, and the counter is clear from the first reset edge, so
  // the core reset of at least three cycles clears both.
  corr_t shadow_res_n;

  agr_bank #(
      .WIDTH(CORR_W),
      .RESET(1'b0)
  ) u_shadow_res_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (do_capture | ~i_rst_n),
      .i_d    (~res_r[RES_W-1:RES_HIDDEN_W]),
      .o_q    (shadow_res_n)
  );

  assign shadow_res_r = ~shadow_res_n;

  // ==========================================================================
  // Load and step scheduling
  // ==========================================================================
  // The load or step is decided a cycle before its edge, once the hold count
  // is about to reach zero, so the step operand and its select leave
  // flip-flops.
  logic jump_fire;
  logic fire_load;
  logic fire_soon;

  assign jump_fire = jump_state_r == JUMP_FIRE;
  assign fire_load = jump_fire & jump_load_r;
  assign fire_soon = ((jump_state_r == JUMP_WAIT) | (jump_state_r == JUMP_ARMED))
      & (hold_r[HOLD_W-1:1] == '0);
  assign fire_step_nxt = fire_soon & ~jump_load_r;
  assign fire_fold_nxt = fire_step_nxt & (shadow_nsec_r >= FOLD_NSEC);
  assign step_nsec_mask = {{(NSEC_W / 2) {step_copy_r[1]}}, {(NSEC_W / 2) {step_copy_r[0]}}};
  assign step_sec_mask = {{(SEC_W / 2) {step_copy_r[3]}}, {(SEC_W / 2) {step_copy_r[2]}}};

  always_comb begin
    jump_state_nxt = jump_state_r;
    jump_load_nxt  = jump_load_r;
    case (jump_state_r)
      JUMP_IDLE: begin
        if (do_jump) begin
          jump_state_nxt = JUMP_WAIT;
          jump_load_nxt  = cmd[CMD_LOAD];
        end
      end
      JUMP_WAIT, JUMP_ARMED: begin
        jump_state_nxt = fire_soon ? JUMP_FIRE : JUMP_ARMED;
      end
      JUMP_FIRE: jump_state_nxt = JUMP_IDLE;
      default:   jump_state_nxt = JUMP_IDLE;
    endcase
  end

  always_comb begin
    hold_nxt = hold_r;
    if (jump_fire) begin
      hold_nxt = JUMP_HOLD;
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - 1'b1;
    end
  end

  assign epoch_gray_nxt = jump_fire ? {epoch_gray_r[0], ~epoch_gray_r[1]} : epoch_gray_r;

  // ==========================================================================
  // Slew
  // ==========================================================================
  // The amount of the next edge, min(remainder, rate) after this edge, is
  // registered as a magnitude (slew_delta_r), and the sign is applied on the
  // way into the time-of-day sum. A rate write takes effect at once, so the
  // remainder is compared with the written data in its access cycle.
  // A negative total enters as its complement, its magnitude less one unit
  // of the high half, and slew_extra_r holds that unit.
  logic [SLEW_RATE_W-1:0] rate_written;
  logic [SLEW_LOW_W-1:0] mag_low;
  logic [SLEW_HIGH_W-1:0] mag_high;
  logic [SLEW_LOW_W:0] mag_low_left;
  logic mag_borrow;
  logic [SLEW_HIGH_W-1:0] mag_high_left;
  // The decremented high half is kept as built, because synthesis otherwise
  // ripples the low borrow through the decrement.
  (* keep *) logic [SLEW_HIGH_W-1:0] mag_high_less;
  logic [SLEW_MAG_W-1:0] mag_left;
  logic mag_high_set;
  logic [SLEW_RATE_W-1:0] rate_next;
  logic [SLEW_LOW_W+1:0] low_after_rate;
  // The compare is kept as built, because synthesis otherwise merges it into
  // a select with 32 loads, ahead of the select of the slew command.
  (* keep *) logic covers_rate;
  logic amount_rate;
  logic [SLEW_RATE_W-1:0] slew_delta_nxt;

  assign rate_written = i_reg.wdata[SLEW_RATE_W-1:0];

  agr_latch_bank #(
      .WIDTH     (SLEW_TOTAL_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_slew_total_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_slew_total),
      .i_d    (i_reg.wdata_held),
      .o_q    (slew_total_r)
  );

  agr_latch_bank #(
      .WIDTH     (SLEW_RATE_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_slew_rate_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_slew_rate),
      .i_d    (i_reg.wdata_held[SLEW_RATE_W-1:0]),
      .o_q    (slew_rate_r)
  );

  // Remainder after this edge, upper half by carry select. The first borrow
  // after a negative total takes the held unit instead of the high half.
  assign mag_low = slew_mag_r[SLEW_LOW_W-1:0];
  assign mag_high = slew_mag_r[SLEW_MAG_W-1:SLEW_LOW_W];
  assign mag_low_left = {1'b0, mag_low} - {2'b00, slew_delta_r};
  assign mag_borrow = mag_low_left[SLEW_LOW_W];
  assign mag_high_less = mag_high - 1'b1;
  assign mag_high_left = (mag_borrow & ~slew_extra_r) ? mag_high_less : mag_high;
  assign mag_left = {mag_high_left, mag_low_left[SLEW_LOW_W-1:0]};
  assign mag_high_set = (mag_high != '0) | slew_extra_r;

  // Without the high half the remainder is at least the amount, so what is
  // left after this edge is the low difference alone.
  // The rate enters the low difference as a third term, so it meets one carry
  // chain. Without the high half the low difference does not borrow.
  assign rate_next = write_slew_rate ? rate_written : slew_rate_r;
  assign low_after_rate = {2'b00, mag_low} - {3'b000, slew_delta_r} - {3'b000, rate_next};
  assign covers_rate = mag_high_set || !low_after_rate[SLEW_LOW_W+1];

  // A slew command takes the rate unless the total is zero, and the
  // remainder left is not read then.
  assign amount_rate = do_slew ? slew_total_r != '0 : covers_rate;
  assign slew_delta_nxt = amount_rate ? rate_next
      : mag_left[SLEW_RATE_W-1:0] & {SLEW_RATE_W{~do_slew}};

  always_comb begin
    slew_neg_nxt = slew_neg_r[0];
    if (do_slew) begin
      slew_mag_nxt = {slew_total_r ^ {SLEW_TOTAL_W{slew_total_r[SLEW_TOTAL_W-1]}}, {FRAC_W{1'b0}}};
      slew_extra_nxt = slew_total_r[SLEW_TOTAL_W-1];
      slew_neg_nxt = slew_total_r[SLEW_TOTAL_W-1];
    end else begin
      slew_mag_nxt   = mag_left;
      slew_extra_nxt = slew_extra_r & ~mag_borrow;
    end
  end

  // ==========================================================================
  // Time-of-day update
  // ==========================================================================
  // The sum and the sum minus one second are formed in parallel from a
  // carry-save tree, so only one carry chain sits before the select.
  function automatic logic [SUM_W-1:0] csa_sum(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                               input logic [SUM_W-1:0] c);
    return a ^ b ^ c;
  endfunction

  function automatic logic [SUM_W-1:0] csa_carry(
      input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b, input logic [SUM_W-1:0] c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic [SUM_W-1:0] tod_term;
  logic [SUM_W-1:0] incr_term;
  logic [FRAC_W-1:0] slew_term;
  logic [SLEW_RATE_W-1:0] slew_sign;
  // The step term has no fraction bits, which the slew term fills.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] step_term;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] keep_bias;
  logic [SUM_W-1:0] wrap_bias;
  logic [SUM_W-1:0] move_term;
  // The carry-save layer is kept as built, because synthesis otherwise
  // folds it into the adders behind it with a longer carry path.
  (* keep *) logic [SUM_W-1:0] first_sum;
  (* keep *) logic [SUM_W-1:0] first_carry;
  // Only the bits from BIAS_LSB up of the bias layer are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] bias_sum;
  logic [SUM_W-1:0] bias_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] keep_sum;
  logic [SUM_W-1:0] keep_carry;
  // The wrap sum shares its low bits with the keep sum, so only its upper
  // bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] wrap_sum;
  logic [SUM_W-1:0] wrap_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] sum_keep;
  logic [SUM_W-1:0] sum_wrap;
  logic wrap_up;
  logic wrap_down;

  // operands
  assign tod_term = {2'b00, tod_r.nsec, tod_r.frac};
  assign incr_term = SUM_W'(incr_r);
  assign slew_sign = {
    {SLEW_RATE_W - SLEW_RATE_W / 2{slew_neg_r[1]}}, {SLEW_RATE_W / 2{slew_neg_r[0]}}
  };
  assign slew_term = {~slew_neg_r[1], slew_delta_r ^ slew_sign};
  assign step_term = {2'b00, shadow_nsec_r & step_nsec_mask, {FRAC_W{1'b0}}};
  assign keep_bias = fire_fold_r ? KEEP_FOLD : KEEP_PLAIN;
  assign wrap_bias = fire_fold_r ? WRAP_FOLD : WRAP_PLAIN;

  // The slew term fills the fraction bits and the step term only the
  // nanosecond bits, so the two share one operand of the carry-save tree.
  assign move_term = {step_term[SUM_W-1:FRAC_W], slew_term};

  // carry-save tree, with the slew sign as the free carry bit
  assign first_sum = csa_sum(tod_term, incr_term, move_term);
  assign first_carry = csa_carry(tod_term, incr_term, move_term) | SUM_W'(slew_neg_r[0]);
  assign bias_sum = csa_sum(first_sum, first_carry, keep_bias);
  assign bias_carry = csa_carry(first_sum, first_carry, keep_bias);

  // Both biases are zero below BIAS_LSB, so there the first layer goes
  // straight to the adders and its carry out of the bit below stays in them.
  assign keep_sum = {bias_sum[SUM_W-1:BIAS_LSB], first_sum[BIAS_LSB-1:0]};
  assign keep_carry = {bias_carry[SUM_W-1:BIAS_LSB+1], 1'b0, first_carry[BIAS_LSB-1:0]};
  assign wrap_sum = csa_sum(first_sum, first_carry, wrap_bias);
  assign wrap_carry = csa_carry(first_sum, first_carry, wrap_bias);

  // The shared part is itself split in three, the middle and upper thirds
  // summed for both carries into them, so no carry runs through more than a
  // third of its bits. The split sums are kept as built, because synthesis
  // otherwise merges the selects back into one carry chain.
  localparam int SHARED_LOW_W = SHARED_W / 3;
  localparam int SHARED_MID_W = SHARED_W / 3;
  localparam int SHARED_HIGH_W = SHARED_W - SHARED_LOW_W - SHARED_MID_W;
  localparam int SHARED_MID_LSB = SHARED_LOW_W;
  localparam int SHARED_HIGH_LSB = SHARED_LOW_W + SHARED_MID_W;

  logic [SHARED_LOW_W:0] shared_low;
  (* keep *) logic [SHARED_MID_W:0] shared_mid_plain;
  (* keep *) logic [SHARED_MID_W:0] shared_mid_carry;
  (* keep *) logic [SHARED_HIGH_W:0] shared_high_plain;
  (* keep *) logic [SHARED_HIGH_W:0] shared_high_carry;
  logic [SHARED_MID_W:0] shared_mid;
  logic [SHARED_W:0] shared_total;
  logic shared_carry;

  assign shared_low = {1'b0, keep_sum[SHARED_LOW_W-1:0]} + {1'b0, keep_carry[SHARED_LOW_W-1:0]};
  assign shared_mid_plain = {1'b0, keep_sum[SHARED_HIGH_LSB-1:SHARED_MID_LSB]} +
      {1'b0, keep_carry[SHARED_HIGH_LSB-1:SHARED_MID_LSB]};
  assign shared_mid_carry = {1'b0, keep_sum[SHARED_HIGH_LSB-1:SHARED_MID_LSB]} +
      {1'b0, keep_carry[SHARED_HIGH_LSB-1:SHARED_MID_LSB]} + 1'b1;
  assign shared_high_plain = {1'b0, keep_sum[SHARED_W-1:SHARED_HIGH_LSB]} +
      {1'b0, keep_carry[SHARED_W-1:SHARED_HIGH_LSB]};
  assign shared_high_carry = {1'b0, keep_sum[SHARED_W-1:SHARED_HIGH_LSB]} +
      {1'b0, keep_carry[SHARED_W-1:SHARED_HIGH_LSB]} + 1'b1;
  assign shared_mid = shared_low[SHARED_LOW_W] ? shared_mid_carry : shared_mid_plain;
  assign shared_total = {
    shared_mid[SHARED_MID_W] ? shared_high_carry : shared_high_plain,
    shared_mid[SHARED_MID_W-1:0],
    shared_low[SHARED_LOW_W-1:0]
  };
  assign shared_carry = shared_total[SHARED_W];

  // Upper adders
  // The upper part is split at its half, and each half of the keep and wrap
  // sums is formed for both carries in. The halves are kept as built, because
  // otherwise synthesis rebuilds one 23-bit ripple behind the shared carry and
  // the wrap selects wait for it.
  localparam int UPPER_LOW_W = UPPER_W / 2;
  localparam int UPPER_HIGH_W = UPPER_W - UPPER_LOW_W;
  localparam int UPPER_HIGH_LSB = SHARED_W + UPPER_LOW_W;

  function automatic logic [UPPER_LOW_W:0] upper_low_add(
      input logic [UPPER_LOW_W-1:0] a, input logic [UPPER_LOW_W-1:0] b, input logic carry_in);
    return (UPPER_LOW_W + 1)'(({1'b0, a, carry_in} + {1'b0, b, carry_in}) >> 1);
  endfunction

  function automatic logic [UPPER_HIGH_W-1:0] upper_high_add(
      input logic [UPPER_HIGH_W-1:0] a, input logic [UPPER_HIGH_W-1:0] b, input logic carry_in);
    return UPPER_HIGH_W'(({a, carry_in} + {b, carry_in}) >> 1);
  endfunction

  (* keep *) logic [UPPER_LOW_W:0] keep_low_plain;
  (* keep *) logic [UPPER_LOW_W:0] keep_low_carry;
  (* keep *) logic [UPPER_LOW_W:0] wrap_low_plain;
  (* keep *) logic [UPPER_LOW_W:0] wrap_low_carry;
  (* keep *) logic [UPPER_HIGH_W-1:0] keep_high_plain;
  (* keep *) logic [UPPER_HIGH_W-1:0] keep_high_carry;
  (* keep *) logic [UPPER_HIGH_W-1:0] wrap_high_plain;
  (* keep *) logic [UPPER_HIGH_W-1:0] wrap_high_carry;
  logic [UPPER_LOW_W:0] keep_low;
  logic [UPPER_LOW_W:0] wrap_low;
  logic [UPPER_HIGH_W-1:0] keep_high;
  logic [UPPER_HIGH_W-1:0] wrap_high;

  assign keep_low_plain = upper_low_add(
      keep_sum[UPPER_HIGH_LSB-1:SHARED_W], keep_carry[UPPER_HIGH_LSB-1:SHARED_W], 1'b0
  );
  assign keep_low_carry = upper_low_add(
      keep_sum[UPPER_HIGH_LSB-1:SHARED_W], keep_carry[UPPER_HIGH_LSB-1:SHARED_W], 1'b1
  );
  assign wrap_low_plain = upper_low_add(
      wrap_sum[UPPER_HIGH_LSB-1:SHARED_W], wrap_carry[UPPER_HIGH_LSB-1:SHARED_W], 1'b0
  );
  assign wrap_low_carry = upper_low_add(
      wrap_sum[UPPER_HIGH_LSB-1:SHARED_W], wrap_carry[UPPER_HIGH_LSB-1:SHARED_W], 1'b1
  );
  assign keep_high_plain = upper_high_add(
      keep_sum[SUM_W-1:UPPER_HIGH_LSB], keep_carry[SUM_W-1:UPPER_HIGH_LSB], 1'b0
  );
  assign keep_high_carry = upper_high_add(
      keep_sum[SUM_W-1:UPPER_HIGH_LSB], keep_carry[SUM_W-1:UPPER_HIGH_LSB], 1'b1
  );
  assign wrap_high_plain = upper_high_add(
      wrap_sum[SUM_W-1:UPPER_HIGH_LSB], wrap_carry[SUM_W-1:UPPER_HIGH_LSB], 1'b0
  );
  assign wrap_high_carry = upper_high_add(
      wrap_sum[SUM_W-1:UPPER_HIGH_LSB], wrap_carry[SUM_W-1:UPPER_HIGH_LSB], 1'b1
  );

  // selects, the shared carry first
  assign keep_low = shared_carry ? keep_low_carry : keep_low_plain;
  assign wrap_low = shared_carry ? wrap_low_carry : wrap_low_plain;
  assign keep_high = keep_low[UPPER_LOW_W] ? keep_high_carry : keep_high_plain;
  assign wrap_high = wrap_low[UPPER_LOW_W] ? wrap_high_carry : wrap_high_plain;
  assign sum_keep = {keep_high, keep_low[UPPER_LOW_W-1:0], shared_total[SHARED_W-1:0]};
  assign sum_wrap = {wrap_high, wrap_low[UPPER_LOW_W-1:0], shared_total[SHARED_W-1:0]};
  assign wrap_up = ~sum_wrap[SUM_W-1];
  assign wrap_down = sum_keep[SUM_W-1];

  // An increment of at least 1 ns outweighs any slew amount, so only a
  // folded step can borrow, and then the seconds are the plain sum. The
  // other two outcomes are summed in parallel with the fold as the carry-in.
  //
  // The three sums split at the half, and one upper sum for each carry in
  // serves all three. Only the sum with one added needs a carry-save pair,
  // whose free carry bit takes that one.
  localparam int SEC_LOW_W = SEC_W / 2;
  localparam int SEC_HIGH_W = SEC_W - SEC_LOW_W;

  sec_t sec_step;
  logic [SEC_LOW_W-1:0] sec_sum;
  logic [SEC_LOW_W:0] sec_carry;
  logic [SEC_LOW_W-1:0] up_sum;
  logic [SEC_LOW_W-1:0] up_carry;
  sec_t sec_base;
  sec_t sec_up;
  sec_t sec_down;

  // The low and upper sums are kept as built, because synthesis otherwise
  // folds the selects back into one carry chain.
  (* keep *) logic [SEC_LOW_W:0] low_down;
  (* keep *) logic [SEC_LOW_W:0] low_base;
  (* keep *) logic [SEC_LOW_W:0] low_up;
  (* keep *) logic [SEC_HIGH_W-1:0] high_plain;
  (* keep *) logic [SEC_HIGH_W-1:0] high_carry;

  // low carry-save pairs of sec + step and of sec + step + 1
  assign sec_step = shadow_sec_r & step_sec_mask;
  assign sec_sum = tod_r.sec[SEC_LOW_W-1:0] ^ sec_step[SEC_LOW_W-1:0];
  assign sec_carry = {tod_r.sec[SEC_LOW_W-1:0] & sec_step[SEC_LOW_W-1:0], 1'b0};
  assign up_sum = sec_sum ^ SEC_LOW_W'(1);
  assign up_carry = sec_carry[SEC_LOW_W-1:0] | SEC_LOW_W'({tod_r.sec[0] | sec_step[0], 1'b0});

  assign low_down = {1'b0, tod_r.sec[SEC_LOW_W-1:0]} + {1'b0, sec_step[SEC_LOW_W-1:0]};
  assign low_base = {1'b0, tod_r.sec[SEC_LOW_W-1:0]} + {1'b0, sec_step[SEC_LOW_W-1:0]}
      + (SEC_LOW_W + 1)'(fire_fold_r);
  assign low_up = {1'b0, up_sum} + {sec_carry[SEC_LOW_W], up_carry} + (SEC_LOW_W + 1)'(fire_fold_r);
  assign high_plain = tod_r.sec[SEC_W-1:SEC_LOW_W] + sec_step[SEC_W-1:SEC_LOW_W];
  assign high_carry = tod_r.sec[SEC_W-1:SEC_LOW_W] + sec_step[SEC_W-1:SEC_LOW_W] + 1'b1;

  assign sec_down = {low_down[SEC_LOW_W] ? high_carry : high_plain, low_down[SEC_LOW_W-1:0]};
  assign sec_base = {low_base[SEC_LOW_W] ? high_carry : high_plain, low_base[SEC_LOW_W-1:0]};
  assign sec_up = {low_up[SEC_LOW_W] ? high_carry : high_plain, low_up[SEC_LOW_W-1:0]};

  always_comb begin
    if (fire_load) begin
      tod_nxt = '{sec: shadow_sec_r, nsec: shadow_nsec_r, frac: '0};
    end else if (wrap_up) begin
      tod_nxt = '{sec: sec_up, nsec: sum_wrap[SUM_W-3:FRAC_W], frac: sum_wrap[FRAC_W-1:0]};
    end else if (wrap_down) begin
      tod_nxt = '{
          sec: sec_down,
          nsec: {BORROW_NSEC[NSEC_W-1:BORROW_W], sum_keep[FRAC_W+BORROW_W-1:FRAC_W]},
          frac: sum_keep[FRAC_W-1:0]
      };
    end else begin
      tod_nxt = '{sec: sec_base, nsec: sum_keep[SUM_W-3:FRAC_W], frac: sum_keep[FRAC_W-1:0]};
    end
  end

  // ==========================================================================
  // Residence counter
  // ==========================================================================
  function automatic logic [RES_GRAY_W-1:0] to_gray(input logic [RES_GRAY_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // The low part takes the increment and the high part only its carry. The
  // flag that the high bits below a group are all ones comes from the
  // register alongside the low sum, so only an AND and a toggle sit behind
  // the carry.
  logic [RES_LOW_W:0] res_low_sum;
  logic res_carry;
  logic [RES_PAD_W-1:0] res_high;
  logic [RES_PAD_W-1:0] res_high_nxt;
  // The group carries are kept as built, because synthesis otherwise folds
  // the low carry into the front of the bit masks and ripples it through the
  // high bits.
  (* keep *) logic [RES_GROUPS-1:0] group_carry;

  logic [RES_PAD_W-1:0] toggle_mask;
  logic [RES_GROUPS-1:0] below_ones;

  // The low sum is split at its half, its upper half summed for both carries,
  // so the carry into the high groups passes half the bits. The halves are
  // kept as built, because synthesis otherwise merges them into one chain.
  localparam int RES_SPLIT_W = RES_LOW_W / 2;
  localparam int RES_TOP_W = RES_LOW_W - RES_SPLIT_W;

  logic [RES_SPLIT_W:0] res_split_sum;
  (* keep *)logic [  RES_TOP_W:0] res_top_plain;
  (* keep *)logic [  RES_TOP_W:0] res_top_carry;

  assign res_split_sum = {1'b0, res_r[RES_SPLIT_W-1:0]} + {1'b0, incr_r[RES_SPLIT_W-1:0]};
  assign res_top_plain = {1'b0, res_r[RES_LOW_W-1:RES_SPLIT_W]} +
      {1'b0, incr_r[RES_LOW_W-1:RES_SPLIT_W]};
  assign res_top_carry = {1'b0, res_r[RES_LOW_W-1:RES_SPLIT_W]} +
      {1'b0, incr_r[RES_LOW_W-1:RES_SPLIT_W]} + 1'b1;
  assign res_low_sum = {
    res_split_sum[RES_SPLIT_W] ? res_top_carry : res_top_plain, res_split_sum[RES_SPLIT_W-1:0]
  };
  assign res_carry = res_low_sum[RES_LOW_W];
  assign res_high = RES_PAD_W'(res_r[RES_W-1:RES_LOW_W]);

  // Group increments. A bit toggles with the carry when the bits below it in
  // its group are all ones, and those masks come from the register alone, so
  // no carry ripples through a group behind the low sum.
  always_comb begin
    below_ones = '0;
    below_ones[0] = 1'b1;
    for (int group = 1; group < RES_GROUPS; group++) begin
      below_ones[group] = below_ones[group-1] & (&res_high[(group-1)*RES_GROUP_W+:RES_GROUP_W]);
    end
    group_carry = below_ones & {RES_GROUPS{res_carry}};
    toggle_mask = '0;
    for (int bit_index = 0; bit_index < RES_PAD_W; bit_index++) begin
      if (bit_index % RES_GROUP_W == 0) begin
        toggle_mask[bit_index] = 1'b1;
      end else begin
        toggle_mask[bit_index] = toggle_mask[bit_index-1] & res_high[bit_index-1];
      end
      res_high_nxt[bit_index] = res_high[bit_index]
          ^ (group_carry[bit_index/RES_GROUP_W] & toggle_mask[bit_index]);
    end
  end

  assign res_nxt = RES_W'({res_high_nxt, res_low_sum[RES_LOW_W-1:0]});
  assign res_gray_nxt = to_gray(res_nxt[GRAY_LSB+:RES_GRAY_W]);

  // ==========================================================================
  // Acquisition snapshot
  // ==========================================================================
  // One register serves every follower, one handshake at a time. The
  // snapshot is taken only while no acknowledge is high, so it stays
  // unchanged for the whole handshake.
  logic snap_busy;
  logic [NUM_PORTS-1:0] snap_grant;
  logic snap_take;

  assign snap_busy = snap_ack_r != '0;
  assign snap_grant = i_snap_req & (~i_snap_req + 1'b1);
  assign snap_take = ~snap_busy & (i_snap_req != '0);
  assign snap_ack_nxt = snap_busy ? snap_ack_r & i_snap_req : snap_grant;

  // read only under an acknowledge, so it needs no reset
  corr_t snap_n;

  agr_bank #(
      .WIDTH(CORR_W),
      .RESET(1'b0)
  ) u_snap_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (snap_take),
      .i_d    (~o_res),
      .o_q    (snap_n)
  );

  assign snap_r = ~snap_n;

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_r        <= '0;
      res_r        <= '0;
      slew_mag_r   <= '0;
      slew_neg_r   <= '0;
      slew_extra_r <= 1'b0;
      slew_delta_r <= '0;
      jump_state_r <= JUMP_IDLE;
      jump_load_r  <= 1'b0;
      fire_step_r  <= 1'b0;
      step_copy_r  <= '0;
      fire_fold_r  <= 1'b0;
      hold_r       <= '0;
      epoch_gray_r <= '0;
      step_pulse_r <= 1'b0;
      res_gray_r   <= '0;
      snap_ack_r   <= '0;
    end else begin
      tod_r        <= tod_nxt;
      res_r        <= res_nxt;
      slew_mag_r   <= slew_mag_nxt;
      slew_neg_r   <= {2{slew_neg_nxt}};
      slew_extra_r <= slew_extra_nxt;
      slew_delta_r <= slew_delta_nxt;
      jump_state_r <= jump_state_nxt;
      jump_load_r  <= jump_load_nxt;
      fire_step_r  <= fire_step_nxt;
      step_copy_r  <= {STEP_COPIES{fire_step_nxt}};
      fire_fold_r  <= fire_fold_nxt;
      hold_r       <= hold_nxt;
      epoch_gray_r <= epoch_gray_nxt;
      step_pulse_r <= jump_fire;
      res_gray_r   <= res_gray_nxt;
      snap_ack_r   <= snap_ack_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_tod = tod_r;
  assign o_incr = incr_r;
  assign o_res = res_r[RES_W-1:RES_HIDDEN_W];
  assign o_res_gray = res_gray_r;
  assign o_epoch_gray = epoch_gray_r;
  assign o_step_pulse = step_pulse_r;
  assign o_snap_ack = snap_ack_r;
  assign o_snap = snap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic past_valid_r;
  logic [RES_GRAY_W-1:0] res_gray_past_r;
  logic [1:0] epoch_gray_past_r;
  logic res_gray_single;
  logic epoch_gray_single;
  logic epoch_moved;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
    res_gray_past_r <= o_res_gray;
    epoch_gray_past_r <= o_epoch_gray;
  end

  assign res_gray_single = $countones(o_res_gray ^ res_gray_past_r) <= 1;
  assign epoch_gray_single = $countones(o_epoch_gray ^ epoch_gray_past_r) <= 1;
  assign epoch_moved = o_epoch_gray != epoch_gray_past_r;

  // time of day
  a_nsec_range :
  assert property (tod_r.nsec < NSEC_PER_SEC);
  a_wrap_range :
  assert property (wrap_up |-> sum_wrap[SUM_W-1:SUM_W-2] == 2'b00);
  a_wrap_nsec :
  assert property (wrap_up |-> sum_wrap[SUM_W-3:FRAC_W] < NSEC_PER_SEC);
  a_borrow_range :
  assert property (wrap_down |-> &sum_keep[SUM_W-1:FRAC_W+BORROW_W]);
  a_borrow_fold :
  assert property (wrap_down |-> fire_fold_r);
  a_keep_sum :
  assert property (sum_keep == keep_sum + keep_carry);
  a_keep_terms :
  assert property (keep_sum + keep_carry == first_sum + first_carry + keep_bias);
  a_bias_low :
  assert property (((keep_bias | wrap_bias) & ((SUM_W'(1) << BIAS_LSB) - 1'b1)) == '0);
  a_wrap_sum :
  assert property (sum_wrap == wrap_sum + wrap_carry);

  // residence counter
  a_res_step :
  assert property (res_nxt == res_r + RES_W'(incr_r));
  a_res_gray_step :
  assert property (past_valid_r |-> res_gray_single);
  a_res_gray_value :
  assert property (o_res_gray == to_gray(o_res[RES_GRAY_LSB+:RES_GRAY_W]));

  // load and step
  a_epoch_step :
  assert property (past_valid_r |-> epoch_gray_single);
  a_epoch_pulse :
  assert property (past_valid_r |-> o_step_pulse == epoch_moved);
  a_jump_spacing :
  assert property (jump_fire |=> !jump_fire [* JUMP_HOLD]);
  a_jump_wait :
  assert property (jump_state_r == JUMP_WAIT |=> jump_state_r inside {JUMP_ARMED, JUMP_FIRE});
  a_jump_armed :
  assert property (jump_state_r == JUMP_ARMED |-> hold_r != '0);
  a_jump_fire_hold :
  assert property (jump_fire |-> hold_r == '0);
  a_step_copies :
  assert property (step_copy_r == {STEP_COPIES{fire_step_r}});
  a_fire_step :
  assert property (fire_step_r == (jump_fire & ~jump_load_r));
  a_fire_fold :
  assert property (fire_fold_r |-> fire_step_r && shadow_nsec_r >= FOLD_NSEC);
  a_jump_nsec :
  assert property (jump_pending |-> shadow_nsec_r < NSEC_PER_SEC);
  a_shadow_sec_hold :
  assert property (jump_pending |=> $stable(shadow_sec_r));
  a_shadow_nsec_hold :
  assert property (jump_pending |=> $stable(shadow_nsec_r));

  // slew, against the whole remainder
  logic [SLEW_MAG_W:0] slew_remainder;

  assign slew_remainder = {1'b0, slew_mag_r} + ((SLEW_MAG_W + 1)'(slew_extra_r) << SLEW_LOW_W);

  a_slew_amount :
  assert property (slew_delta_r == ((slew_remainder >= (SLEW_MAG_W + 1)'(slew_rate_r)) ?
      slew_rate_r : slew_remainder[SLEW_RATE_W-1:0]));
  a_slew_within :
  assert property ((SLEW_MAG_W + 1)'(slew_delta_r) <= slew_remainder);
  a_slew_shrinks :
  assert property (!do_slew |=> slew_remainder <= $past(slew_remainder));
  a_slew_extra :
  assert property (slew_extra_r |-> slew_neg_r[0]);
  a_slew_neg_copy :
  assert property (slew_neg_r[1] == slew_neg_r[0]);

  // acquisition snapshot
  a_snap_one :
  assert property ($onehot0(o_snap_ack));
  a_snap_hold :
  assert property (o_snap_ack != '0 |=> $stable(o_snap));
  a_snap_rise :
  assert property (past_valid_r |-> (o_snap_ack & ~$past(o_snap_ack) & ~$past(i_snap_req)) == '0);

  // held write word of the latch settings
  // The word changes at the write edge and must not change again at the edge
  // that closes the latches.
  logic latch_write;

  assign latch_write = write_incr_frac | write_slew_total | write_slew_rate;

  a_write_word_held :
  assert property (latch_write |=> ##1 $stable(i_reg.wdata_held));
  a_write_word_value :
  assert property (latch_write |=> i_reg.wdata_held == $past(i_reg.wdata));

  // increment from 1 ns to 4 ns less one fraction unit
  a_incr_range :
  assert property (incr_r.nsec != '0);
`endif

endmodule
