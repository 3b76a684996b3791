// ============================================================================
// agr_fv_bank_model.sv: flip-flop model of the register bank for proofs
// ============================================================================
// The shipped agr_bank clocks its flip-flops through a latch-based gate, which
// the single-clock proofs cannot read. This model loads on the enable at the
// rising edge instead, and a bank with a reset takes its reset value at every
// reset edge, as the gate held open in reset does.
module agr_bank #(
    parameter int               WIDTH       = 1,
    parameter bit               RESET       = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  always_ff @(posedge i_clk) begin
    if (RESET && !i_rst_n) begin
      o_q <= RESET_VALUE;
    end else if (i_en) begin
      o_q <= i_d;
    end
  end

endmodule
