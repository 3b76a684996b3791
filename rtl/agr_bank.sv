// ============================================================================
// agr_bank.sv: clock-gated register bank
// ============================================================================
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

  logic             gate_en;
  logic             bank_clk;
  logic [WIDTH-1:0] bank_d;

  // load select
  // A bank with a reset keeps its clock running through reset, so the reset
  // value is taken without a hold path. A data bank leaves i_rst_n unused.
  if (RESET) begin : g_reset
    assign gate_en = i_en || !i_rst_n;
    assign bank_d  = i_rst_n ? i_d : RESET_VALUE;
  end else begin : g_data
    logic unused_reset;

    assign gate_en      = i_en;
    assign bank_d       = i_d;
    assign unused_reset = i_rst_n;
  end

  // gated clock and storage
  agr_clock_gate u_gate (
      .i_clk(i_clk),
      .i_en (gate_en),
      .o_clk(bank_clk)
  );

  always_ff @(posedge bank_clk) begin
    o_q <= bank_d;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // the bank changes only at an enabled edge, and then to the value of that
  // cycle, never to a later one
  a_hold :
  assert property (@(posedge i_clk) gate_en === 1'b0 |=> o_q === $past(o_q));

  a_load :
  assert property (@(posedge i_clk) gate_en === 1'b1 |=> o_q === $past(bank_d));
`endif

endmodule
