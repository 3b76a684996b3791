// ============================================================================
// M023_csum_miter.sv: checksum unit against its mutant copy
// ============================================================================
module M023_csum_miter
  import agr_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input gmii_word_t  [   5:1] i_line,
    input widx_t                i_out_widx,
    input logic                 i_out_data,
    input logic                 i_out_sof,
    input frame_desc_t          i_desc,
    input logic                 i_corr_en,
    input corr_t                i_corr_new,
    input logic                 i_flags_clr,
    input logic                 i_origin_en,
    input tod_ns_t              i_origin_new,
    input logic                 i_cancel
);

  // ==========================================================================
  // Both copies
  // ==========================================================================
  logic        gold_write;
  logic [15:0] gold_value;
  logic        gate_write;
  logic [15:0] gate_value;

  agr_csum gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line      (i_line),
      .i_out_widx  (i_out_widx),
      .i_out_data  (i_out_data),
      .i_out_sof   (i_out_sof),
      .i_desc      (i_desc),
      .i_corr_en   (i_corr_en),
      .i_corr_new  (i_corr_new),
      .i_flags_clr (i_flags_clr),
      .i_origin_en (i_origin_en),
      .i_origin_new(i_origin_new),
      .i_cancel    (i_cancel),
      .o_csum_write(gold_write),
      .o_csum_value(gold_value)
  );

  gate_agr_csum gate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line      (i_line),
      .i_out_widx  (i_out_widx),
      .i_out_data  (i_out_data),
      .i_out_sof   (i_out_sof),
      .i_desc      (i_desc),
      .i_corr_en   (i_corr_en),
      .i_corr_new  (i_corr_new),
      .i_flags_clr (i_flags_clr),
      .i_origin_en (i_origin_en),
      .i_origin_new(i_origin_new),
      .i_cancel    (i_cancel),
      .o_csum_write(gate_write),
      .o_csum_value(gate_value)
  );

  // ==========================================================================
  // Common start and the path's reset rule
  // ==========================================================================
  // Both copies are reset in the first cycle, and the registers without a
  // reset are then tied to one value in both. In agr_path the R5 tracker is
  // reset with this unit, so its data flag is low in the cycle after every
  // reset cycle (proved by the path task of M023.sby).
  logic first_r = 1'b1;
  logic tie_r = 1'b0;
  logic reset_last_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    tie_r        <= first_r;
    reset_last_r <= !i_rst_n;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (reset_last_r) assume (!i_out_data);
    if (tie_r) begin
      assume (gold.sum_r == gate.sum_r);
      assume (gold.trailer_lane_r == gate.trailer_lane_r);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    if (!first_r) begin
      assert (gold_write == gate_write);
      assert (gold_value == gate_value);
    end
  end

endmodule
