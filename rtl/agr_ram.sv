// ============================================================================
// agr_ram.sv: one-write one-read latch register file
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

  localparam int MAX_LATCH_BITS = 4096;

  // ==========================================================================
  // Write registers and row clocks
  // ==========================================================================
  logic              wr_en_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ WIDTH-1:0] wr_data_n_r;
  logic              clk_n;
  logic [ DEPTH-1:0] row_en;
  logic [ DEPTH-1:0] row_clk;

  // The port has no reset. After power-up the first cycle may open one row
  // with a drawn word, which is harmless because words are read only after
  // they were written. The library's flip-flops have an inverted output
  // only, so the data register holds the word inverted and drives the rows
  // without inverters.
  always_ff @(posedge i_clk) begin
    wr_en_r     <= i_wr_en;
    wr_addr_r   <= i_wr_addr;
    wr_data_n_r <= ~i_wr_data;
  end

  always_comb begin
    for (int row = 0; row < DEPTH; row++) begin
      row_en[row] = wr_en_r && (32'(wr_addr_r) == row);
    end
  end

  assign clk_n = ~i_clk;

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Each gate runs on the inverted clock, so a row's latches open in the low
  // phase after the write edge and close at the next rising edge. No register
  // reads at the falling edge, so a read of the row in its write cycle gets
  // the old word in every simulator, and the new word reaches the read port
  // half a cycle after the write edge. Hold at the closing edge rests on the
  // clock-to-output time of wr_data_n_r against the delay of the gate, which
  // the clock tree balances. Words are read only after they were written, so
  // the array has no reset.
  logic [WIDTH-1:0] word[DEPTH];

  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic [WIDTH-1:0] row_word;

    agr_clock_gate u_gate (
        .i_clk(clk_n),
        .i_en (row_en[row]),
        .o_clk(row_clk[row])
    );

    always_latch begin
      if (row_clk[row]) begin
        row_word = ~wr_data_n_r;
      end
    end

    assign word[row] = row_word;
  end

  assign o_rd_data = word[i_rd_addr];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (WIDTH * DEPTH > MAX_LATCH_BITS) begin : g_size_check
    $error("agr_ram holds at most 4096 bits as latches");
  end

  a_write_addr :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

  // Formatting is off for this property, because the formatter splits its
  // local variables apart.
  // verilog_format: off
  // a word written at one edge reads back in the next cycle
  property p_write_read;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] data;
    @(posedge i_clk) (i_wr_en, addr = i_wr_addr, data = i_wr_data) |=>
      i_rd_addr != addr || o_rd_data == data;
  endproperty
  // verilog_format: on

  a_write_read :
  assert property (p_write_read);
`endif

endmodule
