// ============================================================================
// agr_ram.sv: one-write one-read register file
// ============================================================================
module agr_ram #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 16,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int MAX_FLOP_BITS = 4096;

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The read is combinational from the address. Words are read only after
  // they were written, so the array has no reset.
  logic [WIDTH-1:0] word_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      word_r[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = word_r[i_rd_addr];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_size_check
    $error("agr_ram holds at most 4096 bits as flip-flops");
  end

  a_write_addr :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
`endif

endmodule
