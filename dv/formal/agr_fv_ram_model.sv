// ============================================================================
// agr_fv_ram_model.sv: flip-flop model of the register file for proofs
// ============================================================================
// The shipped agr_ram is a latch array on gated clocks, which the single-clock
// proofs cannot read. This model stands in for the array behind the wrapper
// and keeps its port timing: a write at the rising edge, a combinational read,
// and the old word for a read of the row being written. ram.sby proves the two
// equal at every rising edge for every row written since start.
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

  logic [WIDTH-1:0] word_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      word_r[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = word_r[i_rd_addr];

endmodule
