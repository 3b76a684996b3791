// ============================================================================
// agr_path_miter.sv: product path against its mutant copy
// ============================================================================
`define AGR_TIE(name) assume (gold.name == gate.name);

module agr_path_miter
  import agr_pkg::*;
#(
    parameter bit INGRESS  = 1'b0,
    parameter int MAX_VLAN = 2
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input gmii_word_t     i_word,
    input hint_t          i_hint,
    input corr_t          i_corr_time,
    input tod_t           i_tod,
    input epoch_t         i_epoch,
    input logic           i_time_valid,
    input path_settings_t i_settings,
    input logic           i_settings_valid
);

  // ==========================================================================
  // Both copies
  // ==========================================================================
  gmii_word_t   gold_word;
  path_events_t gold_events;
  logic         gold_origin_nonzero;
  logic         gold_ts_valid;
  frame_desc_t  gold_ts_desc;
  tod_ns_t      gold_ts_tod;
  corr_t        gold_ts_corr;
  epoch_t       gold_ts_epoch;
  gmii_word_t   gate_word;
  path_events_t gate_events;
  logic         gate_origin_nonzero;
  logic         gate_ts_valid;
  frame_desc_t  gate_ts_desc;
  tod_ns_t      gate_ts_tod;
  corr_t        gate_ts_corr;
  epoch_t       gate_ts_epoch;

  agr_path #(
      .INGRESS (INGRESS),
      .MAX_VLAN(MAX_VLAN)
  ) gold (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_word          (i_word),
      .o_word          (gold_word),
      .i_hint          (i_hint),
      .i_corr_time     (i_corr_time),
      .i_tod           (i_tod),
      .i_epoch         (i_epoch),
      .i_time_valid    (i_time_valid),
      .i_settings      (i_settings),
      .i_settings_valid(i_settings_valid),
      .o_events        (gold_events),
      .o_origin_nonzero(gold_origin_nonzero),
      .o_ts_valid      (gold_ts_valid),
      .o_ts_desc       (gold_ts_desc),
      .o_ts_tod        (gold_ts_tod),
      .o_ts_corr       (gold_ts_corr),
      .o_ts_epoch      (gold_ts_epoch)
  );

  gate_agr_path #(
      .INGRESS (INGRESS),
      .MAX_VLAN(MAX_VLAN)
  ) gate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_word          (i_word),
      .o_word          (gate_word),
      .i_hint          (i_hint),
      .i_corr_time     (i_corr_time),
      .i_tod           (i_tod),
      .i_epoch         (i_epoch),
      .i_time_valid    (i_time_valid),
      .i_settings      (i_settings),
      .i_settings_valid(i_settings_valid),
      .o_events        (gate_events),
      .o_origin_nonzero(gate_origin_nonzero),
      .o_ts_valid      (gate_ts_valid),
      .o_ts_desc       (gate_ts_desc),
      .o_ts_tod        (gate_ts_tod),
      .o_ts_corr       (gate_ts_corr),
      .o_ts_epoch      (gate_ts_epoch)
  );

  // ==========================================================================
  // Common start
  // ==========================================================================
  // Both copies are reset in the first cycle. Their logic is the same ahead of
  // the reset, so from a common power-up state every register without a reset
  // holds one value in both copies after it. Those registers are tied there by
  // name, to any such value. One left out only frees the copies further, so it
  // can fail the proof but never pass it.
  logic first_r = 1'b1;
  logic tie_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    tie_r   <= first_r;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (tie_r) begin
      `AGR_TIE(line_r)
      `AGR_TIE(u_edit.actions_r)
      `AGR_TIE(u_edit.asym_r)
      `AGR_TIE(u_edit.held_desc_r)
      `AGR_TIE(u_edit.held_long_r)
      `AGR_TIE(u_edit.held_action_r)
      `AGR_TIE(u_edit.held_set_ok_r)
      `AGR_TIE(u_edit.held_time_ok_r)
      `AGR_TIE(u_edit.add_plus_r)
      `AGR_TIE(u_edit.add_sub_r)
      `AGR_TIE(u_edit.add_asym_r)
      `AGR_TIE(u_edit.add_window_r)
      `AGR_TIE(u_csum.sum_r)
      `AGR_TIE(u_csum.lane_r)
      `AGR_TIE(u_fcs.crc_r)
      `AGR_TIE(u_tscalc.operand_r)
      `AGR_TIE(u_tscalc.epoch_r)
    end
  end

  if (INGRESS) begin : g_tie_ingress
    always_comb begin
      if (tie_r) begin
        `AGR_TIE(u_tscalc.g_ingress.held_r)
        `AGR_TIE(u_tscalc.g_ingress.ts_corr_r)
        `AGR_TIE(u_tscalc.g_ingress.ts_epoch_r)
      end
    end
  end else begin : g_tie_egress
    always_comb begin
      if (tie_r) begin
        `AGR_TIE(u_tscalc.g_egress.sec_r)
        `AGR_TIE(u_tscalc.g_egress.nsec_r)
        `AGR_TIE(u_tscalc.g_egress.round_r)
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    if (!first_r) begin
      assert (gold_word == gate_word);
      assert (gold_events == gate_events);
      assert (gold_origin_nonzero == gate_origin_nonzero);
      assert (gold_ts_valid == gate_ts_valid);
      assert (gold_ts_desc == gate_ts_desc);
      assert (gold_ts_tod == gate_ts_tod);
      assert (gold_ts_corr == gate_ts_corr);
      assert (gold_ts_epoch == gate_ts_epoch);
    end
  end

endmodule

`undef AGR_TIE
