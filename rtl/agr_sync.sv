// ============================================================================
// agr_sync.sv: multi-stage level synchronizer
// ============================================================================
module agr_sync #(
    parameter int               WIDTH       = 1,
    parameter int               STAGES      = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  // Every bit has its own chain, so a multi-bit input must be a Gray code,
  // a set of independent levels or a value held stable around its change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = stage_r[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (STAGES < 2) begin : g_stages_check
    $error("agr_sync needs at least two stages");
  end
`endif

endmodule
