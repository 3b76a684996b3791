// ============================================================================
// agr_clock_gate.sv: latch-based clock gate
// ============================================================================
module agr_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    output logic o_clk
);

  logic en_held;

  // The enable passes while the clock is low and holds through the high
  // phase, so the gated clock can only rise and fall with the clock.
  always_latch begin
    if (!i_clk) begin
      en_held = i_en;
    end
  end

  assign o_clk = i_clk & en_held;

endmodule
