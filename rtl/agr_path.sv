// ============================================================================
// agr_path.sv: one direction of one port
// ============================================================================
module agr_path
  import agr_pkg::*;
#(
    parameter bit INGRESS  = 1'b0,
    parameter int MAX_VLAN = 2
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  gmii_word_t     i_word,
    output gmii_word_t     o_word,
    input  hint_t          i_hint,
    input  corr_t          i_corr_time,
    // the ingress instance has no time of day
    input  tod_t           i_tod = '0,
    input  epoch_t         i_epoch,
    input  logic           i_time_valid,
    input  path_settings_t i_settings,
    input  logic           i_settings_valid,
    output path_events_t   o_events,
    output logic           o_origin_nonzero,
    output logic           o_ts_valid,
    output frame_desc_t    o_ts_desc,
    output tod_ns_t        o_ts_tod,
    output corr_t          o_ts_corr,
    output epoch_t         o_ts_epoch
);

  localparam int DEPTH = 6;

  // ==========================================================================
  // Delay line
  // ==========================================================================
  gmii_word_t [   DEPTH:1] line_r;
  gmii_word_t [   DEPTH:1] line;
  logic       [ DEPTH-2:1] filled_r;
  gmii_word_t              fcs_word;
  gmii_word_t              last_nxt;
  logic       [DATA_W-1:0] direct;
  logic       [ LANES-1:0] direct_mask;

  // R1 to R4 carry no reset. R5 takes idles until the first word that
  // entered after reset reaches it, so no word of the reset reaches R5, R6 or
  // the trackers and edits behind them.
  //
  // R2, R4, R5 and R6 hold the complement of their word. The library's
  // flip-flop has an inverting output only, so the chain then needs no
  // inverter between stages, and these stages (o_word among them) are read
  // from that output directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= {filled_r[DEPTH-3:1], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    line_r[1] <= i_word;
    line_r[2] <= ~line[1];
    line_r[3] <= line[2];
    line_r[4] <= ~line[3];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r[DEPTH-1] <= ~GMII_IDLE;
      line_r[DEPTH]   <= ~GMII_IDLE;
    end else begin
      line_r[DEPTH-1] <= ~(filled_r[DEPTH-2] ? line[DEPTH-2] : GMII_IDLE);
      line_r[DEPTH]   <= ~last_nxt;
    end
  end

  always_comb begin
    line = line_r;
    line[2] = ~line_r[2];
    line[4] = ~line_r[4];
    line[5] = ~line_r[5];
    line[6] = ~line_r[6];
  end

  assign o_word = line[DEPTH];

  // The start of the word that R5 takes, from a register, for the late gates
  // of the checksum unit. The decode of R5 itself is too slow for them.
  logic out_sof_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sof_r <= 1'b0;
    end else begin
      out_sof_r <= filled_r[DEPTH-2] &&
          ((line[DEPTH-2].ctrl[0] && line[DEPTH-2].data[7:0] == CH_START) ||
           (line[DEPTH-2].ctrl[4] && line[DEPTH-2].data[39:32] == CH_START));
    end
  end

  // L2 correction bytes added in this cycle
  always_comb begin
    last_nxt = fcs_word;
    for (int lane = 0; lane < LANES; lane++) begin
      if (direct_mask[lane]) last_nxt.data[8*lane+:8] = direct[8*lane+:8];
    end
  end

  // ==========================================================================
  // Stream trackers
  // ==========================================================================
  logic        in_sof;
  logic        in_sof_lane4;
  logic        in_lane4;
  logic        in_data;
  widx_t       in_widx;
  logic  [7:0] in_ctrl_lanes;
  logic        in_term;
  // the frame length is read from the control lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [2:0] in_term_lane;
  logic  [7:0] in_term_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        out_sof;
  logic        out_data;
  widx_t       out_widx;
  logic        out_term;
  logic  [7:0] out_term_lanes;

  agr_gmii u_in_gmii (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (i_word),
      .o_sof       (in_sof),
      .o_sof_lane4 (in_sof_lane4),
      .o_lane4     (in_lane4),
      .o_data      (in_data),
      .o_widx      (in_widx),
      .o_term      (in_term),
      .o_term_lane (in_term_lane),
      .o_ctrl_lanes(in_ctrl_lanes),
      .o_term_lanes(in_term_lanes)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic       out_sof_lane4;
  logic       out_lane4;
  logic [2:0] out_term_lane;
  logic [7:0] out_ctrl_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

  agr_gmii u_out_gmii (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (line[5]),
      .o_sof       (out_sof),
      .o_sof_lane4 (out_sof_lane4),
      .o_lane4     (out_lane4),
      .o_data      (out_data),
      .o_widx      (out_widx),
      .o_term      (out_term),
      .o_term_lane (out_term_lane),
      .o_ctrl_lanes(out_ctrl_lanes),
      .o_term_lanes(out_term_lanes)
  );

  // ==========================================================================
  // Parser
  // ==========================================================================
  frame_desc_t desc;
  logic        hdr_valid;
  // the tag is complete by the frame end, when the queue takes it
  /* verilator lint_off UNUSEDSIGNAL */
  logic        tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  agr_parse #(
      .MAX_VLAN(MAX_VLAN)
  ) u_parse (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (i_word),
      .i_sof       (in_sof),
      .i_sof_lane4 (in_sof_lane4),
      .i_data      (in_data),
      .i_widx      (in_widx),
      .i_ctrl_lanes(in_ctrl_lanes),
      .o_desc      (desc),
      .o_hdr_valid (hdr_valid),
      .o_tag_valid (tag_valid)
  );

  // ==========================================================================
  // Time operands
  // ==========================================================================
  logic    sample;
  logic    corr_load;
  corr_t   corr_value;
  corr_t   operand;
  corr_t   operand_n;
  corr_t   corr_held;
  logic    hand_off;
  logic    ts_older;
  tod_ns_t tod_op;

  agr_tscalc #(
      .INGRESS(INGRESS)
  ) u_tscalc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sample    (sample),
      .i_corr_time (i_corr_time),
      .i_tod       (i_tod),
      .i_hint      (i_hint),
      .i_latency   (i_settings.latency),
      .i_corr_load (corr_load),
      .i_corr_value(corr_value),
      .o_operand   (operand),
      .o_operand_n (operand_n),
      .o_corr_held (corr_held),
      .o_tod_op    (tod_op),
      .i_epoch     (i_epoch),
      .i_keep      (hand_off),
      .i_older     (ts_older),
      .o_ts_corr   (o_ts_corr),
      .o_ts_epoch  (o_ts_epoch)
  );

  // ==========================================================================
  // Editor
  // ==========================================================================
  frame_desc_t              csum_desc;
  logic                     corr_en;
  logic                     flags_clr;
  logic                     origin_en;
  logic                     cancel;
  asym_t                    asym_term;
  logic                     add_plus;
  logic                     add_sub;
  logic                     add_asym;
  logic        [       1:0] corr_wraps;
  logic                     corr_old_ones;
  logic                     csum_write;
  logic        [      15:0] csum_value;
  gmii_word_t               edit_word;
  logic        [ LANES-1:0] edit_mask;
  logic        [DATA_W-1:0] fold_data;
  logic        [ LANES-1:0] fold_lanes;
  logic                     force_error;
  // read by the ingress checks and the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     corr_write;
  logic                     lead_superseded;
  /* verilator lint_on UNUSEDSIGNAL */

  agr_edit #(
      .INGRESS(INGRESS)
  ) u_edit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_line           (line[5:1]),
      .i_in_sof         (in_sof),
      .i_in_data        (in_data),
      .i_in_lane4       (in_lane4),
      .i_in_widx        (in_widx),
      .i_in_ctrl_lanes  (in_ctrl_lanes),
      .i_in_ctrl        (i_word.ctrl),
      .i_out_sof        (out_sof),
      .i_out_data       (out_data),
      .i_out_widx       (out_widx),
      .i_out_term       (out_term),
      .i_desc           (desc),
      .i_hdr_valid      (hdr_valid),
      .i_settings       (i_settings),
      .i_settings_valid (i_settings_valid),
      .i_time_valid     (i_time_valid),
      .o_sample         (sample),
      .i_operand        (operand),
      .i_operand_n      (operand_n),
      .i_corr_held      (corr_held),
      .i_tod_op         (tod_op),
      .o_corr_load      (corr_load),
      .o_corr_value     (corr_value),
      .o_csum_desc      (csum_desc),
      .o_corr_en        (corr_en),
      .o_flags_clr      (flags_clr),
      .o_origin_en      (origin_en),
      .o_cancel         (cancel),
      .o_asym_term      (asym_term),
      .o_add_plus       (add_plus),
      .o_add_sub        (add_sub),
      .o_add_asym       (add_asym),
      .o_corr_wraps     (corr_wraps),
      .o_corr_old_ones  (corr_old_ones),
      .i_csum_write     (csum_write),
      .i_csum_value     (csum_value),
      .o_edit           (edit_word),
      .o_edit_mask      (edit_mask),
      .o_fold_data      (fold_data),
      .o_fold_lanes     (fold_lanes),
      .o_direct         (direct),
      .o_direct_mask    (direct_mask),
      .o_force_error    (force_error),
      .o_events         (o_events),
      .o_origin_nonzero (o_origin_nonzero),
      .o_ts_valid       (o_ts_valid),
      .o_ts_desc        (o_ts_desc),
      .o_ts_older       (ts_older),
      .o_hand_off       (hand_off),
      .o_corr_write     (corr_write),
      .o_lead_superseded(lead_superseded)
  );

  // ==========================================================================
  // Checksum and FCS
  // ==========================================================================
  agr_csum #(
      .INGRESS(INGRESS)
  ) u_csum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_r3_inverted  (~line[3].data),
      .i_out_widx     (out_widx),
      .i_out_data     (out_data),
      .i_out_sof      (out_sof),
      .i_out_sof_r    (out_sof_r),
      .i_desc         (csum_desc),
      .i_corr_en      (corr_en),
      .i_flags_clr    (flags_clr),
      .i_origin_en    (origin_en),
      .i_cancel       (cancel),
      .i_operand      (operand),
      .i_asym_term    (asym_term),
      .i_add_plus     (add_plus),
      .i_add_sub      (add_sub),
      .i_add_asym     (add_asym),
      .i_corr_wraps   (corr_wraps),
      .i_corr_old_ones(corr_old_ones),
      .i_corr_new     (corr_held),
      .i_origin_new   (tod_op),
      .o_csum_write   (csum_write),
      .o_csum_value   (csum_value)
  );

  agr_fcs u_fcs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_old        (line[5]),
      .i_term_old   (out_term_lanes),
      .i_next       (line[4]),
      .i_ahead_n    (~line[3]),
      .i_edit       (edit_word),
      .i_edit_mask  (edit_mask),
      .i_fold_data  (fold_data),
      .i_fold_lanes (fold_lanes),
      .i_last       (line[DEPTH]),
      .i_sof        (out_sof),
      .i_force_error(force_error),
      .o_word       (fcs_word)
  );

  // ==========================================================================
  // Timestamp outputs
  // ==========================================================================
  assign o_ts_tod = tod_op;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // the registered start follows the decode of R5
  a_out_sof_early :
  assert property (out_sof_r == out_sof);

  // previous cycle, for the checks below
  gmii_word_t              last_r5;
  gmii_word_t              last_edit;
  logic                    last_data;
  logic                    last_filled;
  // read by the ingress check only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    last_force;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [DATA_W-1:0] last_ctrl_bits;
  logic       [ LANES-1:0] added_ctrl;

  always_ff @(posedge i_clk) begin
    last_r5     <= line[5];
    last_edit   <= last_nxt;
    last_data   <= out_data;
    last_force  <= force_error;
    last_filled <= i_rst_n && filled_r[DEPTH-2];
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      last_ctrl_bits[8*lane+:8] = {8{last_r5.ctrl[lane]}};
    end
  end

  assign added_ctrl = o_word.ctrl & ~last_r5.ctrl;

  // the leaving tracker repeats the entering one
  a_out_repeats_in :
  assert property (last_filled |-> {out_sof, out_data, out_widx, out_term} == $past(
      {in_sof, in_data, in_widx, in_term}, DEPTH - 1
  ));

  // fixed latency, R6 being the edited R5 of the cycle before
  a_fixed_latency :
  assert property (last_filled |-> o_word == last_edit);

  // idles until the first word entered after reset leaves
  a_idle_after_reset :
  assert property (!last_filled |-> o_word == GMII_IDLE);

  // the word of a direct sum holds no FCS byte
  a_direct_no_fcs :
  assert property (direct_mask != '0 |-> fcs_word == edit_word);

  // words outside frame data leave exactly as they entered
  a_outside_unchanged :
  assert property (last_filled && !last_data |-> o_word == last_r5);

  // no control character is removed, and one is added only as the error
  // character of the ingress rule
  a_ctrl_kept :
  assert property (last_filled |-> (last_r5.ctrl & ~o_word.ctrl) == '0);

  if (INGRESS) begin : g_error_character
    a_ctrl_added :
    assert property (last_filled && added_ctrl != '0 |-> last_force && $onehot(added_ctrl));
  end else begin : g_no_error_character
    a_ctrl_added :
    assert property (last_filled |-> added_ctrl == '0);
  end

  // control lanes keep their character
  a_ctrl_data_kept :
  assert property (last_filled |-> ((o_word.data ^ last_r5.data) & last_ctrl_bits) == '0);

  // On close ingress frames the correction add of a frame may read the time
  // operands in the cycle of the next frame's sample, never after it. A UDP
  // frame places its registered sum later, so only the add is checked.
  if (INGRESS) begin : g_close_frames
    a_close_frames :
    assert property (corr_load |-> !lead_superseded);
  end
`endif

endmodule
