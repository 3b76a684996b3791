// ============================================================================
// agr_fv_ram_equiv.sv: latch register file against its flip-flop model
// ============================================================================
module agr_fv_ram_equiv #(
    parameter int WIDTH  = 2,
    parameter int DEPTH  = 4,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    (* gclk *) input logic   i_step_clk,
    input logic              i_clk,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,
    input logic [ADDR_W-1:0] i_rd_addr
);

  logic [WIDTH-1:0] rtl_data;
  logic [WIDTH-1:0] model_data;

  agr_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rtl (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rtl_data)
  );

  // the model is read on its own with the same parameters and renamed
  agr_fv_ram_ref u_model (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(model_data)
  );

  // ==========================================================================
  // Rows written since start
  // ==========================================================================
  logic [DEPTH-1:0] written = '0;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) written[i_wr_addr] <= 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic              first_r = 1'b1;
  logic              clk_r;
  logic              wr_en_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ WIDTH-1:0] wr_data_r;
  logic [ADDR_W-1:0] rd_addr_r;

  always_ff @(posedge i_step_clk) begin
    first_r   <= 1'b0;
    clk_r     <= i_clk;
    wr_en_r   <= i_wr_en;
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
    rd_addr_r <= i_rd_addr;
  end

  // Inputs come from registers of i_clk, so they change only in the step in
  // which i_clk rises. The first step has the clock low.
  always_comb begin
    assume (32'(i_wr_addr) < DEPTH && 32'(i_rd_addr) < DEPTH);
    if (first_r) begin
      assume (!i_clk);
    end else if (!(i_clk && !clk_r)) begin
      assume (i_wr_en == wr_en_r && i_wr_addr == wr_addr_r && i_wr_data == wr_data_r);
      assume (i_rd_addr == rd_addr_r);
    end
  end

  // A row written at one rising edge reads the same from both in the low
  // phase that follows, which is what the next rising edge samples. In the
  // high phase after its write edge the latch row still shows the old word.
  always_comb begin
    if (!first_r && !i_clk && written[i_rd_addr]) assert (rtl_data == model_data);
  end

endmodule
