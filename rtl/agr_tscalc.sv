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
    output corr_t    o_op_a,
    output corr_t    o_op_b,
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
  localparam int ROUND_W = LAT_W + 1;
  localparam int CARRY_W = HINT_W - FRAC_HI_W + 2;
  localparam logic [ROUND_W-1:0] HALF_NS = ROUND_W'(1) << (FRAC_HI_W - 1);
  localparam logic [NSEC_W:0] NSEC_MINUS_SEC = -(NSEC_W + 1)'(NSEC_PER_SEC);

  // ==========================================================================
  // Stage flags
  // ==========================================================================
  // A runt can bring the next sample before the operands are done. The new
  // sample cancels the older stages, since that frame is never edited.
  logic sample_d1_r;
  logic sample_d2_r;
  logic sample_d3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_d1_r <= 1'b0;
      sample_d2_r <= 1'b0;
      sample_d3_r <= 1'b0;
    end else begin
      sample_d1_r <= i_sample;
      sample_d2_r <= sample_d1_r && !i_sample;
      sample_d3_r <= sample_d2_r && !i_sample;
    end
  end

  // ==========================================================================
  // Correction operand
  // ==========================================================================
  corr_t op_a_r;
  corr_t op_a_nxt;
  hint_t hint_r;

  // The hint is registered with no logic ahead of it, because the egress hint
  // arrives from the PCS late in its cycle.
  always_ff @(posedge i_clk) begin
    if ((INGRESS && i_sample) || (!INGRESS && sample_d1_r)) begin
      hint_r <= i_hint;
    end
  end

  // The hint is taken off the low half, and the high half picks its value
  // with or without the borrow, so no carry runs through all 64 bits.
  logic  [  CORR_W/2:0] low_diff;
  logic  [CORR_W/2-1:0] high_less;
  corr_t                hint_diff;

  assign low_diff = {1'b0, op_a_r[CORR_W/2-1:0]} - (CORR_W / 2 + 1)'(hint_r);
  assign high_less = op_a_r[CORR_W-1:CORR_W/2] - 1'b1;
  assign hint_diff = {
    low_diff[CORR_W/2] ? high_less : op_a_r[CORR_W-1:CORR_W/2], low_diff[CORR_W/2-1:0]
  };

  // Egress takes R alone at the sample and adds L a cycle later, because the
  // counter is shared by every port. Ingress takes F - L at once.
  always_comb begin
    op_a_nxt = op_a_r;
    if (i_sample) begin
      op_a_nxt = INGRESS ? i_corr_time - CORR_W'(i_latency) : i_corr_time;
    end else if (sample_d1_r) begin
      op_a_nxt = INGRESS ? hint_diff : op_a_r + CORR_W'(i_latency);
    end else if (!INGRESS && i_corr_load) begin
      op_a_nxt = i_corr_value;
    end
  end

  always_ff @(posedge i_clk) begin
    op_a_r <= op_a_nxt;
  end

  // ==========================================================================
  // New correctionField
  // ==========================================================================
  // Egress reuses the operand register, since its next sample comes only after
  // the frame has left. Ingress keeps its own, because the next frame can be
  // sampled while this one still leaves and the queue reads the operand.
  if (INGRESS) begin : g_held
    corr_t held_r;

    always_ff @(posedge i_clk) begin
      if (i_corr_load) begin
        held_r <= i_corr_value;
      end
    end

    assign o_corr_held = held_r;
    assign o_op_b      = '0;
  end else begin : g_shared
    assign o_corr_held = op_a_r;
    assign o_op_b      = CORR_W'(hint_r);
  end

  assign o_op_a = op_a_r;

  // ==========================================================================
  // Time-of-day operand
  // ==========================================================================
  if (INGRESS) begin : g_no_tod
    assign o_tod_op = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tod;
    assign unused_tod = ^{i_tod, sample_d2_r, sample_d3_r};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_tod
    sec_t                sec_r;
    nsec_t               nsec_r;
    logic  [ROUND_W-1:0] round_r;
    logic  [CARRY_W-1:0] carry;
    nsec_t               nsec_sum;
    logic  [   NSEC_W:0] nsec_wrap;

    // frac + 1/2 ns at the sample, then L, then H
    assign carry = CARRY_W'(((HINT_W + 1)'(round_r) + (HINT_W + 1)'(hint_r)) >> FRAC_HI_W);

    // sum and sum minus 10^9 side by side, so one add sets the cycle
    assign nsec_sum = nsec_r + NSEC_W'(round_r[CARRY_W-1:0]);
    assign nsec_wrap = (NSEC_W + 1)'(nsec_r) + (NSEC_W + 1)'(round_r[CARRY_W-1:0]) + NSEC_MINUS_SEC;

    always_ff @(posedge i_clk) begin
      if (i_sample) begin
        sec_r   <= i_tod.sec;
        nsec_r  <= i_tod.nsec;
        round_r <= ROUND_W'(i_tod.frac[FRAC_W-1:FRAC_HI_W]) + HALF_NS;
      end else if (sample_d1_r) begin
        round_r <= round_r + ROUND_W'(i_latency);
      end else if (sample_d2_r) begin
        round_r <= ROUND_W'(carry);
      end else if (sample_d3_r) begin
        if (!nsec_wrap[NSEC_W]) begin
          sec_r  <= sec_r + 1'b1;
          nsec_r <= nsec_wrap[NSEC_W-1:0];
        end else begin
          nsec_r <= nsec_sum;
        end
      end
    end

    assign o_tod_op = '{sec: sec_r, nsec: nsec_r};

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_frac;
    assign unused_frac = ^i_tod.frac[FRAC_HI_W-1:0];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ==========================================================================
  // Queue operands
  // ==========================================================================
  // An ingress frame can still be leaving when the next one is sampled, so the
  // queue's share of its operand moves aside when a newer start enters.
  localparam int TS_LSB = 8;
  localparam int TS_W = 32;

  epoch_t epoch_r;

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      epoch_r <= i_epoch;
    end
  end

  if (INGRESS) begin : g_ts_held
    logic   [TS_W-1:0] ts_corr_r;
    epoch_t            ts_epoch_r;

    always_ff @(posedge i_clk) begin
      if (i_keep) begin
        ts_corr_r  <= op_a_r[TS_LSB+:TS_W];
        ts_epoch_r <= epoch_r;
      end
    end

    assign o_ts_corr = CORR_W'(i_older ? ts_corr_r : op_a_r[TS_LSB+:TS_W]) << TS_LSB;
    assign o_ts_epoch = i_older ? ts_epoch_r : epoch_r;
  end else begin : g_ts_egress
    assign o_ts_corr  = '0;
    assign o_ts_epoch = epoch_r;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ts;
    assign unused_ts = ^{i_keep, i_older};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one frame in the operand pipeline at a time
  a_one_stage :
  assert property ($onehot0({sample_d1_r, sample_d2_r, sample_d3_r}));

  if (!INGRESS) begin : g_egress_checks
    // the shared register is never loaded while the operand is built
    a_load_after_operands :
    assert property (i_corr_load |-> !i_sample && !sample_d1_r);

    a_nsec_range :
    assert property (sample_d3_r |=> g_tod.nsec_r < NSEC_PER_SEC);
  end
`endif

endmodule
