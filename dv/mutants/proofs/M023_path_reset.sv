// ============================================================================
// M023_path_reset.sv: R5 data flag low after every path reset cycle
// ============================================================================
module M023_path_reset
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

  /* verilator lint_off PINCONNECTEMPTY */
  agr_path #(
      .INGRESS (INGRESS),
      .MAX_VLAN(MAX_VLAN)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_word          (i_word),
      .o_word          (),
      .i_hint          (i_hint),
      .i_corr_time     (i_corr_time),
      .i_tod           (i_tod),
      .i_epoch         (i_epoch),
      .i_time_valid    (i_time_valid),
      .i_settings      (i_settings),
      .i_settings_valid(i_settings_valid),
      .o_events        (),
      .o_origin_nonzero(),
      .o_ts_valid      (),
      .o_ts_desc       (),
      .o_ts_tod        (),
      .o_ts_corr       (),
      .o_ts_epoch      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic reset_last_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_last_r <= !i_rst_n;
  end

  // the checksum unit sees no data word in the cycle after a reset cycle
  always_comb begin
    if (reset_last_r) assert (!dut.u_csum.i_out_data);
  end

endmodule
