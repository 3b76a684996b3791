// ============================================================================
// agr_fv_path_ctrl.sv: path control characters, latency and early bytes
// ============================================================================
`ifndef AGR_FV_MIN_GAP
`define AGR_FV_MIN_GAP -1
`endif
`ifndef AGR_FV_CHECKS
`define AGR_FV_CHECKS 3'b111
`endif

// AGR_FV_CHECKS picks the properties of one proof run
bind agr_path agr_fv_path_shadow #(
    .INGRESS (INGRESS),
    .MAX_VLAN(MAX_VLAN),
    .FIELDS  (1'b0),
    .MIN_GAP (`AGR_FV_MIN_GAP),
    .CHECKS  (`AGR_FV_CHECKS)
) u_fv_path_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_word (i_word),
    .o_word (o_word)
);
