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
    output hint_t    o_hint,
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
  localparam int CARRY_W = HINT_W - FRAC_HI_W + 2;
  localparam int HALF_W = LAT_W + 1;
  localparam logic [HALF_W-1:0] HALF_NS = HALF_W'(1) << (FRAC_HI_W - 1);
  localparam logic [NSEC_W:0] NSEC_MINUS_SEC = -(NSEC_W + 1)'(NSEC_PER_SEC);
  localparam int TS_LSB = 8;
  localparam int TS_W = 32;

  corr_t  operand_r;
  epoch_t epoch_r;

  // An add into the operand covers its low half and keeps the carry. The
  // high half takes the carry a cycle later, so no carry runs through 64
  // bits and the late latency and hint meet a 32-bit add only.
  localparam int HALF_OP_W = CORR_W / 2;

  logic                 carry_r;
  logic [HALF_OP_W-1:0] high_carried;

  assign high_carried = carry_r ? operand_r[CORR_W-1:HALF_OP_W] + 1'b1 :
      operand_r[CORR_W-1:HALF_OP_W];

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      epoch_r <= i_epoch;
    end
  end

  // ==========================================================================
  // Stage flags
  // ==========================================================================
  // A runt can bring the next sample before the operands are done. The new
  // sample cancels the older stages, since that frame is never edited.
  // Ingress takes the hint with its start, egress a cycle later.
  logic hint_step_r;
  logic acc_step_r;
  logic wrap_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hint_step_r <= 1'b0;
      acc_step_r  <= 1'b0;
      wrap_step_r <= 1'b0;
    end else begin
      hint_step_r <= i_sample;
      acc_step_r  <= hint_step_r && !i_sample;
      wrap_step_r <= acc_step_r && !i_sample;
    end
  end

  // The hint is registered with no logic ahead of it, because it arrives
  // from the PCS late in its cycle.
  hint_t hint_r;

  if (INGRESS) begin : g_ingress
    // ========================================================================
    // Ingress operand
    // ========================================================================
    // F - L at the sample, then - H. Each low-half difference keeps its
    // carry (no borrow), and the high half takes it less one a cycle later.
    // The two differences stay apart, because one shared add would take the
    // late start decode through its input select.
    (* keep *)logic [HALF_OP_W:0] latency_low;
    (* keep *)logic [HALF_OP_W:0] hint_low;

    assign latency_low = {1'b0, i_corr_time[HALF_OP_W-1:0]} + {1'b0, ~HALF_OP_W'(i_latency)} + 1'b1;
    assign hint_low = {1'b0, operand_r[HALF_OP_W-1:0]} + {1'b0, ~hint_r} + 1'b1;

    always_ff @(posedge i_clk) begin
      if (i_sample) begin
        hint_r <= i_hint;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_sample) begin
        operand_r <= {i_corr_time[CORR_W-1:HALF_OP_W], latency_low[HALF_OP_W-1:0]};
        carry_r   <= latency_low[HALF_OP_W];
      end else if (hint_step_r) begin
        operand_r <= {high_carried - 1'b1, hint_low[HALF_OP_W-1:0]};
        carry_r   <= hint_low[HALF_OP_W];
      end else if (acc_step_r) begin
        operand_r[CORR_W-1:HALF_OP_W] <= high_carried - 1'b1;
      end
    end

    // The next frame can be sampled while this one still leaves, so the new
    // correctionField has a register of its own.
    corr_t held_r;

    always_ff @(posedge i_clk) begin
      if (i_corr_load) begin
        held_r <= i_corr_value;
      end
    end

    assign o_corr_held = held_r;
    assign o_hint      = '0;
    assign o_tod_op    = '0;

    // ========================================================================
    // Queue operands
    // ========================================================================
    // The queue's share of the operand moves aside when a newer start enters,
    // because this frame's entry follows its end.
    logic   [TS_W-1:0] ts_corr_r;
    epoch_t            ts_epoch_r;

    always_ff @(posedge i_clk) begin
      if (i_keep) begin
        ts_corr_r  <= operand_r[TS_LSB+:TS_W];
        ts_epoch_r <= epoch_r;
      end
    end

    assign o_ts_corr  = CORR_W'(i_older ? ts_corr_r : operand_r[TS_LSB+:TS_W]) << TS_LSB;
    assign o_ts_epoch = i_older ? ts_epoch_r : epoch_r;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_egress;
    assign unused_egress = ^{i_tod, acc_step_r, wrap_step_r};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_egress
    // ========================================================================
    // Egress operand
    // ========================================================================
    // R + L at the sample, complete a cycle later. The hint joins the
    // correction add, and the register then takes the new correctionField,
    // since the next sample comes only after the frame has left.
    always_ff @(posedge i_clk) begin
      if (hint_step_r) begin
        hint_r <= i_hint;
      end
    end

    logic [HALF_OP_W:0] latency_low;

    assign latency_low = {1'b0, i_corr_time[HALF_OP_W-1:0]} + (HALF_OP_W + 1)'(i_latency);

    always_ff @(posedge i_clk) begin
      if (i_sample) begin
        operand_r <= {i_corr_time[CORR_W-1:HALF_OP_W], latency_low[HALF_OP_W-1:0]};
        carry_r   <= latency_low[HALF_OP_W];
      end else if (hint_step_r) begin
        operand_r[CORR_W-1:HALF_OP_W] <= high_carried;
      end else if (i_corr_load) begin
        operand_r <= i_corr_value;
      end
    end

    assign o_corr_held = operand_r;
    assign o_hint      = hint_r;
    assign o_ts_corr   = '0;
    assign o_ts_epoch  = epoch_r;

    // ========================================================================
    // Time-of-day operand
    // ========================================================================
    // frac + 1/2 ns + L at the sample and H once it is registered give the
    // carry into the nanoseconds, which then wrap at 10^9 with the sum and
    // the sum minus 10^9 side by side.
    sec_t                sec_r;
    nsec_t               nsec_r;
    logic  [ HALF_W-1:0] round_r;
    logic  [CARRY_W-1:0] round_carry;
    nsec_t               nsec_sum;
    logic  [   NSEC_W:0] nsec_wrap;

    assign round_carry = CARRY_W'(((HINT_W + 1)'(round_r) + (HINT_W + 1)'(hint_r)) >> FRAC_HI_W);
    assign nsec_sum = nsec_r + NSEC_W'(round_r[CARRY_W-1:0]);
    assign nsec_wrap = (NSEC_W + 1)'(nsec_r) + (NSEC_W + 1)'(round_r[CARRY_W-1:0]) + NSEC_MINUS_SEC;

    always_ff @(posedge i_clk) begin
      if (i_sample) begin
        sec_r   <= i_tod.sec;
        nsec_r  <= i_tod.nsec;
        round_r <= HALF_W'(i_tod.frac[FRAC_W-1:FRAC_HI_W]) + HALF_W'(i_latency) + HALF_NS;
      end else if (acc_step_r) begin
        round_r <= HALF_W'(round_carry);
      end else if (wrap_step_r) begin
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
    logic unused_ingress;
    assign unused_ingress = ^{i_tod.frac[FRAC_HI_W-1:0], i_keep, i_older};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign o_operand = operand_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one frame in the operand pipeline at a time
  a_one_stage :
  assert property ($onehot0({hint_step_r, acc_step_r, wrap_step_r}));

  if (!INGRESS) begin : g_egress_checks
    // the shared register is never loaded while the operand is built
    a_load_after_operands :
    assert property (i_corr_load |-> !i_sample && !hint_step_r);

    a_nsec_range :
    assert property (wrap_step_r |=> o_tod_op.nsec < NSEC_PER_SEC);
  end
`endif

endmodule
