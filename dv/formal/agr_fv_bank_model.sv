// ============================================================================
// agr_fv_bank_model.sv: flip-flop model of the gated bank for proofs
// ============================================================================
// The proofs read this in place of rtl/agr_bank.sv, whose latch clock gate
// needs a multi-clock model. bank.sby proves the two equal.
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
