// ============================================================================
// agr_tscalc.sv: per-frame time operands of one path
// ============================================================================
module agr_tscalc
  import agr_pkg::*;
#(
    parameter bit INGRESS = 1'b0
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_sample,
    input  corr_t    i_corr_time,
    input  tod_t     i_tod,
    input  hint_t    i_hint,
    input  latency_t i_latency,
    input  logic     i_corr_load,
    input  corr_t    i_corr_value,
    output corr_t    o_operand,
    output corr_t    o_operand_n,
    output corr_t    o_corr_held,
    output tod_ns_t  o_tod_op,
    input  epoch_t   i_epoch,
    input  logic     i_keep,
    input  logic     i_older,
    output corr_t    o_ts_corr,
    output epoch_t   o_ts_epoch
);

  // fraction kept in 2^-16 ns, since the latency and hint have no finer bits
  localparam int FRAC_HI_W = FRAC_W / 2;
  localparam int HALF_NS = 1 << (FRAC_HI_W - 1);
  localparam int TS_LSB = 8;
  localparam int TS_W = 32;

  corr_t  operand_r;
  epoch_t epoch_r;

  // No carry runs through 64 bits. The ingress add covers the low half and
  // keeps its carries for the high half a cycle later, and the egress adds
  // form the high half for both carries in and pick one.
  localparam int HALF_OP_W = CORR_W / 2;
  localparam int QUARTER_W = HALF_OP_W / 2;

  typedef logic [HALF_OP_W-1:0] half_t;

  // A hint reaches the operand late in its cycle, so it meets 16-bit adds
  // only: the upper quarter is built for both carries in and kept apart from
  // the lower one.
  typedef logic [QUARTER_W:0] quarter_sum_t;

  // ==========================================================================
  // Stage flags
  // ==========================================================================
  // A runt can bring the next sample before the operands are done. The new
  // sample cancels the older stages, since that frame is never edited.
  // Ingress takes the hint with its start, egress a cycle later.
  logic hint_step_r;
  logic acc_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_step_r <= 1'b0;
      acc_step_r  <= 1'b0;
    end else begin
      hint_step_r <= i_sample;
      acc_step_r  <= hint_step_r && !i_sample;
    end
  end

  // Every operand register below is a data bank. Its readers wait for the
  // stage flags or the editor's frame state, which reset clears.
  if (INGRESS) begin : g_ingress
    // ========================================================================
    // Ingress operand
    // ========================================================================
    // F - L - H at the sample into the low half, as F + ~L + ~H + 2 through
    // one carry-save stage. Both carries out (no borrow) are kept, and the
    // high half takes them less two a cycle later.
    half_t                      latency_inverted;
    half_t                      hint_inverted;
    half_t                      partial_sum;
    half_t                      partial_carry;
    half_t                      carry_word;
    logic         [HALF_OP_W:0] low_sum;
    logic         [        1:0] carries_r;

    (* keep *)quarter_sum_t               sum_lower;
    (* keep *)quarter_sum_t               sum_upper;
    (* keep *)quarter_sum_t               sum_upper_carried;

    assign latency_inverted = ~HALF_OP_W'(i_latency);
    assign hint_inverted = ~i_hint;
    assign partial_sum = i_corr_time[HALF_OP_W-1:0] ^ latency_inverted ^ hint_inverted;
    assign partial_carry    = (i_corr_time[HALF_OP_W-1:0] & latency_inverted) |
        (i_corr_time[HALF_OP_W-1:0] & hint_inverted) | (latency_inverted & hint_inverted);

    // one of the two ones enters below the shifted carries, the other as the
    // carry in
    assign carry_word = {partial_carry[HALF_OP_W-2:0], 1'b1};

    assign sum_lower = quarter_sum_t'(partial_sum[QUARTER_W-1:0]) +
        quarter_sum_t'(carry_word[QUARTER_W-1:0]) + 1'b1;
    assign sum_upper = quarter_sum_t'(partial_sum[HALF_OP_W-1:QUARTER_W]) +
        quarter_sum_t'(carry_word[HALF_OP_W-1:QUARTER_W]);
    assign sum_upper_carried = quarter_sum_t'(partial_sum[HALF_OP_W-1:QUARTER_W]) +
        quarter_sum_t'(carry_word[HALF_OP_W-1:QUARTER_W]) + 1'b1;
    assign low_sum = {
      sum_lower[QUARTER_W] ? sum_upper_carried : sum_upper, sum_lower[QUARTER_W-1:0]
    };

    // sample values
    agr_bank #(
        .WIDTH(HALF_OP_W + 2 + EPOCH_W)
    ) u_sample_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample),
        .i_d    ({partial_carry[HALF_OP_W-1], low_sum, i_epoch}),
        .o_q    ({carries_r, operand_r[HALF_OP_W-1:0], epoch_r})
    );

    // two less the carries
    logic [1:0] taken;

    assign taken = {~|carries_r, ^carries_r};

    // The high half is taken less 0 to 2. The lower quarter subtracts, and the
    // upper quarter is either kept or taken less one beside it.
    (* keep *)quarter_sum_t                 high_lower;
    (* keep *)logic         [QUARTER_W-1:0] high_upper_less;
    half_t                        high_next;

    assign high_lower = quarter_sum_t'(operand_r[HALF_OP_W+:QUARTER_W]) - quarter_sum_t'(taken);
    assign high_upper_less = operand_r[CORR_W-1-:QUARTER_W] - 1'b1;
    assign high_next = {
      high_lower[QUARTER_W] ? high_upper_less : operand_r[CORR_W-1-:QUARTER_W],
      high_lower[QUARTER_W-1:0]
    };

    agr_bank #(
        .WIDTH(HALF_OP_W)
    ) u_high_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample || hint_step_r),
        .i_d    (i_sample ? i_corr_time[CORR_W-1:HALF_OP_W] : high_next),
        .o_q    (operand_r[CORR_W-1:HALF_OP_W])
    );

    // The next frame can be sampled while this one still leaves, so the new
    // correctionField has a register of its own. It is held inverted, since
    // synthesis then folds the complement into the editor's sum and reads the
    // bank's inverting outputs without a row of inverters.
    corr_t held_n;

    agr_bank #(
        .WIDTH(CORR_W)
    ) u_held_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_corr_load),
        .i_d    (~i_corr_value),
        .o_q    (held_n)
    );

    assign o_corr_held = ~held_n;
    assign o_tod_op    = '0;

    // ========================================================================
    // Queue operands
    // ========================================================================
    // The queue's share of the operand moves aside when a newer start enters,
    // because this frame's entry follows its end. It is held inverted, since
    // the operand's flip-flops give the complement, and so its select needs
    // no inverters.
    logic   [TS_W-1:0] ts_corr_n;
    epoch_t            ts_epoch_n;
    logic   [TS_W-1:0] ts_corr;

    agr_bank #(
        .WIDTH(TS_W + EPOCH_W)
    ) u_queue_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_keep),
        .i_d    (~{operand_r[TS_LSB+:TS_W], epoch_r}),
        .o_q    ({ts_corr_n, ts_epoch_n})
    );

    assign ts_corr    = i_older ? ~ts_corr_n : operand_r[TS_LSB+:TS_W];
    assign o_ts_corr  = CORR_W'(ts_corr) << TS_LSB;
    assign o_ts_epoch = i_older ? ~ts_epoch_n : epoch_r;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_egress;
    assign unused_egress = ^{i_tod, acc_step_r};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_egress
    // ========================================================================
    // Egress operand
    // ========================================================================
    // R + L at the sample, and R + L + H a cycle later, when the hint is
    // valid. The register then takes the new correctionField, since the next
    // sample comes only after the frame has left. Each step adds in the low
    // half and picks the high half or its increment by the carry, and both
    // steps share the increment.
    sec_t                       sec_r;
    logic         [HALF_OP_W:0] latency_low;
    logic         [HALF_OP_W:0] hint_low;
    half_t                      high_base;
    (* keep *)half_t                      high_carried;
    logic                       high_carry;
    half_t                      high_next;

    (* keep *)quarter_sum_t               hint_lower;
    (* keep *)quarter_sum_t               hint_upper;
    (* keep *)quarter_sum_t               hint_upper_carried;

    assign latency_low = {1'b0, i_corr_time[HALF_OP_W-1:0]} + (HALF_OP_W + 1)'(i_latency);
    assign hint_lower = quarter_sum_t'(operand_r[QUARTER_W-1:0]) +
        quarter_sum_t'(i_hint[QUARTER_W-1:0]);
    assign hint_upper = quarter_sum_t'(operand_r[HALF_OP_W-1:QUARTER_W]) +
        quarter_sum_t'(i_hint[HALF_OP_W-1:QUARTER_W]);
    assign hint_upper_carried = quarter_sum_t'(operand_r[HALF_OP_W-1:QUARTER_W]) +
        quarter_sum_t'(i_hint[HALF_OP_W-1:QUARTER_W]) + 1'b1;
    assign hint_low = {
      hint_lower[QUARTER_W] ? hint_upper_carried : hint_upper, hint_lower[QUARTER_W-1:0]
    };

    // The wrap step leaves the increment free, so the upper seconds take it.
    logic high_from_sec;
    logic high_from_operand;

    assign high_from_sec = acc_step_r && !i_sample;
    assign high_from_operand = !acc_step_r && !i_sample;
    assign high_base = ({HALF_OP_W{i_sample}} & i_corr_time[CORR_W-1:HALF_OP_W]) |
        ({HALF_OP_W{high_from_sec}} & sec_r[SEC_W-1-:HALF_OP_W]) |
        ({HALF_OP_W{high_from_operand}} & operand_r[CORR_W-1:HALF_OP_W]);
    assign high_carried = high_base + 1'b1;
    assign high_carry = i_sample ? latency_low[HALF_OP_W] : hint_low[HALF_OP_W];
    assign high_next = high_carry ? high_carried : high_base;

    agr_bank #(
        .WIDTH(EPOCH_W)
    ) u_sample_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample),
        .i_d    (i_epoch),
        .o_q    (epoch_r)
    );

    // A sample cancels the hint step of a runt before it. The correction load
    // never meets either, so each source is gated by its own strobe.
    logic  hint_take;
    logic  operand_en;
    corr_t operand_d;

    assign hint_take = hint_step_r && !i_sample;
    assign operand_en = i_sample || hint_step_r || i_corr_load;
    assign operand_d = ({CORR_W{i_sample}} & {high_next, latency_low[HALF_OP_W-1:0]}) |
        ({CORR_W{hint_take}} & {high_next, hint_low[HALF_OP_W-1:0]}) |
        ({CORR_W{i_corr_load}} & i_corr_value);

    agr_bank #(
        .WIDTH(CORR_W)
    ) u_operand_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (operand_en),
        .i_d    (operand_d),
        .o_q    (operand_r)
    );

    assign o_corr_held = operand_r;
    assign o_ts_corr   = '0;
    assign o_ts_epoch  = epoch_r;

    // ========================================================================
    // Time-of-day operand
    // ========================================================================
    // The nanoseconds and the upper fraction form one word in 2^-16 ns. It
    // takes L + 1/2 ns at the sample and H in the next cycle, which leaves the
    // rounded nanoseconds in its upper bits. The adds cover the lower 32 bits
    // only, and the upper bits take each carry out a cycle later. The wrap at
    // 10^9 is decided with the last carry. The nanoseconds wrap on the way
    // out, and the second register takes its carry at the same edge.
    localparam int TIME_W = NSEC_W + FRAC_HI_W;
    localparam int TIME_LOW_W = HINT_W;
    localparam int TIME_HIGH_W = TIME_W - TIME_LOW_W;
    // below 2^17 once wrapped, since the carry in is at most 65,793 ns
    localparam int WRAP_W = 17;
    localparam int SEC_LOW_W = SEC_W - HALF_OP_W;
    localparam logic [WRAP_W-1:0] WRAP_LESS = WRAP_W'(-(NSEC_W + 1)'(NSEC_PER_SEC));
    localparam nsec_t NSEC_CARRIED = NSEC_PER_SEC - (NSEC_W'(1) << (TIME_LOW_W - FRAC_HI_W));

    logic  [     TIME_W-1:0] time_r;
    logic  [ TIME_LOW_W-1:0] tod_low;
    logic  [ TIME_LOW_W-1:0] time_low_base;
    logic  [ TIME_LOW_W-1:0] time_low_add;
    logic  [   TIME_LOW_W:0] time_low_sum;
    logic  [TIME_HIGH_W-1:0] time_high_next;
    logic                    time_carry_r;
    nsec_t                   nsec_sum;
    logic                    wrap_next;
    logic                    wrap_r;
    logic  [     WRAP_W-1:0] nsec_less;

    // One adder serves both steps. It is idle in the wrap step, so its lower
    // bits then count the lower seconds.
    logic                 time_from_sec;
    logic                 time_from_hint;
    logic [SEC_LOW_W-1:0] sec_or_hint;
    logic [SEC_LOW_W-1:0] sec_or_time;

    assign time_from_sec = acc_step_r && !i_sample;
    assign time_from_hint = !acc_step_r && !i_sample;
    assign sec_or_hint = ({SEC_LOW_W{time_from_sec}} & SEC_LOW_W'(1)) |
        ({SEC_LOW_W{time_from_hint}} & i_hint[SEC_LOW_W-1:0]);
    assign sec_or_time = ({SEC_LOW_W{time_from_sec}} & sec_r[SEC_LOW_W-1:0]) |
        ({SEC_LOW_W{time_from_hint}} & time_r[SEC_LOW_W-1:0]);
    assign time_low_add = i_sample ? TIME_LOW_W'(i_latency) + TIME_LOW_W'(HALF_NS) :
        {i_hint[TIME_LOW_W-1:SEC_LOW_W], sec_or_hint};
    assign tod_low = {i_tod.nsec[TIME_LOW_W-FRAC_HI_W-1:0], i_tod.frac[FRAC_W-1:FRAC_HI_W]};
    assign time_low_base = i_sample ? tod_low : {time_r[TIME_LOW_W-1:SEC_LOW_W], sec_or_time};
    assign time_low_sum = (TIME_LOW_W + 1)'(time_low_base) + (TIME_LOW_W + 1)'(time_low_add);
    assign time_high_next = i_sample ? i_tod.nsec[NSEC_W-1-:TIME_HIGH_W] :
        time_r[TIME_W-1-:TIME_HIGH_W] + TIME_HIGH_W'(time_carry_r);

    agr_bank #(
        .WIDTH(TIME_LOW_W + 1)
    ) u_time_low_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample || hint_take),
        .i_d    (time_low_sum),
        .o_q    ({time_carry_r, time_r[TIME_LOW_W-1:0]})
    );

    assign nsec_sum = time_r[TIME_W-1-:NSEC_W];
    assign wrap_next = acc_step_r && !i_sample &&
        (time_carry_r ? nsec_sum >= NSEC_CARRIED : nsec_sum >= NSEC_PER_SEC);

    agr_bank #(
        .WIDTH(TIME_HIGH_W + 1)
    ) u_time_high_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample || hint_take || acc_step_r),
        .i_d    ({wrap_next, time_high_next}),
        .o_q    ({wrap_r, time_r[TIME_W-1-:TIME_HIGH_W]})
    );

    // The upper seconds take their carry only past all ones below.
    logic sec_low_ones;

    assign sec_low_ones = &sec_r[SEC_LOW_W-1:0];

    agr_bank #(
        .WIDTH(SEC_LOW_W)
    ) u_sec_low_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample || wrap_next),
        .i_d    (i_sample ? i_tod.sec[SEC_LOW_W-1:0] : time_low_sum[SEC_LOW_W-1:0]),
        .o_q    (sec_r[SEC_LOW_W-1:0])
    );

    agr_bank #(
        .WIDTH(HALF_OP_W)
    ) u_sec_high_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_sample || (wrap_next && sec_low_ones)),
        .i_d    (i_sample ? i_tod.sec[SEC_W-1-:HALF_OP_W] : high_carried),
        .o_q    (sec_r[SEC_W-1-:HALF_OP_W])
    );

    assign nsec_less = nsec_sum[WRAP_W-1:0] + WRAP_LESS;

    assign o_tod_op  = '{sec: sec_r, nsec: wrap_r ? NSEC_W'(nsec_less) : nsec_sum};

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ingress;
    assign unused_ingress = ^{i_tod.frac[FRAC_HI_W-1:0], i_keep, i_older};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign o_operand   = operand_r;
  assign o_operand_n = ~operand_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one frame in the operand pipeline at a time
  a_one_stage :
  assert property ($onehot0({hint_step_r, acc_step_r}));

  if (!INGRESS) begin : g_egress_checks
    // the shared register is never loaded while the operand is built
    a_load_after_operands :
    assert property (i_corr_load |-> !i_sample && !hint_step_r);

    a_nsec_range :
    assert property (acc_step_r |=> o_tod_op.nsec < NSEC_PER_SEC);

    // the two seconds banks step as one count
    a_sec_step :
    assert property (g_egress.wrap_next |=> o_tod_op.sec == $past(o_tod_op.sec) + 1'b1);
  end
`endif

endmodule
