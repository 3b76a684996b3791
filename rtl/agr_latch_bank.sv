// ============================================================================
// agr_latch_bank.sv: one-row latch bank for held state
// ============================================================================
module agr_latch_bank #(
    parameter int               WIDTH       = 1,
    parameter bit               CHECK_HOLD  = 1'b1,
    parameter bit               RESET       = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic             en_r;
  logic             clk_n;
  logic             bank_clk;
  logic [WIDTH-1:0] bank_d;
  logic [WIDTH-1:0] bank_word;

  // The enable is registered, and the gate on the inverted clock opens the
  // latches in the low phase of the cycle after the enable. They close at the
  // next rising edge, so every register samples the new value from that edge
  // on, as it would from a register bank. Nothing samples at the falling
  // edge, so both simulators agree. The writer must hold i_d through the
  // cycle after the enable. A write in reset is dropped. A bank without a
  // reset holds no value until its first write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= RESET;
    end else begin
      en_r <= i_en;
    end
  end

  // reset value
  // A bank with a reset stays open through the reset and takes the reset
  // value while the registered reset is seen, which covers the first cycle
  // after the reset ends. Readers then see it from the second cycle on.
  if (RESET) begin : g_reset
    logic reset_r;

    always_ff @(posedge i_clk) begin
      reset_r <= !i_rst_n;
    end

    assign bank_d = reset_r ? RESET_VALUE : i_d;
  end else begin : g_data
    assign bank_d = i_d;
  end

  assign clk_n = ~i_clk;

  agr_clock_gate u_gate (
      .i_clk(clk_n),
      .i_en (en_r),
      .o_clk(bank_clk)
  );

  always_latch begin
    if (bank_clk) begin
      bank_word = bank_d;
    end
  end

  assign o_q = bank_word;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The written value stays at the input while the latches are open. An owner
  // that clears CHECK_HOLD must check its own use of a copy written from a
  // moving input.
  if (CHECK_HOLD) begin : g_check_hold
    a_data_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en === 1'b1 |=> $stable(i_d));
  end

  // Sampled at the rising edges, the bank changes only at the edge that ends
  // the cycle after an enabled one, and then to the value of that cycle. The
  // checks start at the second edge, because before the first one the gate
  // may hold any power-up value.
  a_hold :
  assert property (@(posedge i_clk) ##1 en_r === 1'b0 |-> $stable(o_q));

  a_load :
  assert property (@(posedge i_clk) ##1 en_r === 1'b1 |-> o_q === bank_d);
`endif

endmodule
