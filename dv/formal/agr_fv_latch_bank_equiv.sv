// ============================================================================
// agr_fv_latch_bank_equiv.sv: latch bank against its flip-flop model
// ============================================================================
module agr_fv_latch_bank_equiv #(
    parameter int               WIDTH       = 2,
    parameter bit               RESET       = 1'b0,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    (* gclk *) input logic             i_step_clk,
               input logic             i_clk,
               input logic             i_rst_n,
               input logic             i_en,
               input logic [WIDTH-1:0] i_d
);

  logic [WIDTH-1:0] rtl_q;
  logic [WIDTH-1:0] model_q;

  agr_latch_bank #(
      .WIDTH      (WIDTH),
      .RESET      (RESET),
      .RESET_VALUE(RESET_VALUE)
  ) u_rtl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_d    (i_d),
      .o_q    (rtl_q)
  );

  // the model is read on its own with the same parameters and renamed
  agr_fv_latch_bank_ref u_model (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_d    (i_d),
      .o_q    (model_q)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic             first_r = 1'b1;
  logic             written_r = 1'b0;
  logic             clk_r;
  logic             rst_n_r;
  logic             en_r;
  logic [WIDTH-1:0] d_r;
  logic             rise;

  assign rise = i_clk && !clk_r;

  always_ff @(posedge i_step_clk) begin
    first_r   <= 1'b0;
    written_r <= written_r || (!first_r && rise && (rst_n_r ? en_r : RESET));
    clk_r     <= i_clk;
    rst_n_r   <= i_rst_n;
    en_r      <= i_en;
    d_r       <= i_d;
  end

  // Inputs come from registers of i_clk, so they change only in the step in
  // which i_clk rises. The first step has the clock low. The writer holds the
  // data through the cycle after an enable outside reset.
  always_comb begin
    if (first_r) begin
      assume (!i_clk);
    end else if (!rise) begin
      assume (i_rst_n == rst_n_r && i_en == en_r && i_d == d_r);
    end else if (en_r && rst_n_r) begin
      assume (i_d == d_r);
    end
  end

  // Every low phase after the first write, or after the first reset cycle of
  // a bank with a reset, shows the same word in both,
  // which is what the next rising edge samples. In the high phase after an
  // enable the latches still show the old word.
  always_comb begin
    if (!first_r && !i_clk && written_r) assert (rtl_q == model_q);
  end

endmodule
