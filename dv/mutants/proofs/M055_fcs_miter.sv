// ============================================================================
// M055_fcs_miter.sv: FCS unit against its mutant copy
// ============================================================================
module M055_fcs_miter
  import agr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input gmii_word_t              i_old,
    input logic       [ LANES-1:0] i_term_old,
    input gmii_word_t              i_next,
    input gmii_word_t              i_ahead_n,
    input gmii_word_t              i_edit,
    input logic       [DATA_W-1:0] i_fold_data,
    input logic       [ LANES-1:0] i_fold_lanes,
    input logic       [ LANES-1:0] i_edit_mask,
    input gmii_word_t              i_last,
    input logic                    i_sof,
    input logic                    i_force_error
);

  // ==========================================================================
  // Both copies
  // ==========================================================================
  gmii_word_t gold_word;
  gmii_word_t gate_word;

  agr_fcs gold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_old        (i_old),
      .i_term_old   (i_term_old),
      .i_next       (i_next),
      .i_ahead_n    (i_ahead_n),
      .i_edit       (i_edit),
      .i_fold_data  (i_fold_data),
      .i_fold_lanes (i_fold_lanes),
      .i_edit_mask  (i_edit_mask),
      .i_last       (i_last),
      .i_sof        (i_sof),
      .i_force_error(i_force_error),
      .o_word       (gold_word)
  );

  gate_agr_fcs gate (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_old        (i_old),
      .i_term_old   (i_term_old),
      .i_next       (i_next),
      .i_ahead_n    (i_ahead_n),
      .i_edit       (i_edit),
      .i_fold_data  (i_fold_data),
      .i_fold_lanes (i_fold_lanes),
      .i_edit_mask  (i_edit_mask),
      .i_last       (i_last),
      .i_sof        (i_sof),
      .i_force_error(i_force_error),
      .o_word       (gate_word)
  );

  // ==========================================================================
  // Common start
  // ==========================================================================
  // Both copies are reset in the first cycle. The CRC register has no reset,
  // and its start value is left free and unequal in the two copies, because
  // the mutant changes only which cycle first ignores it.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  always_comb begin
    if (!first_r) assert (gold_word == gate_word);
  end

endmodule
