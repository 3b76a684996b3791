// ============================================================================
// agr_fv_latch_bank_model.sv: flip-flop model of the latch bank
// ============================================================================
// Proofs read this in place of rtl/agr_latch_bank.sv, whose latches open on
// the inverted clock. latch_bank.sby proves the two equal in every low phase
// once the bank has been written, which is what every rising edge samples.
module agr_latch_bank #(
    parameter int               WIDTH       = 1,
    // read by the simulation checks of the RTL only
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

  // A register at the edge that ends the cycle after the enable samples the
  // new word from the latches, the same word that this register takes at
  // the enable edge, because the writer holds the data through that cycle.
  // A bank with a reset shows the reset value from the second reset cycle
  // on, as the latches do.
  always_ff @(posedge i_clk) begin
    if (RESET && !i_rst_n) begin
      o_q <= RESET_VALUE;
    end else if (i_rst_n && i_en) begin
      o_q <= i_d;
    end
  end

endmodule
