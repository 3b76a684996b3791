// ============================================================================
// agr_fv_path_fields.sv: path bytes outside the declared fields
// ============================================================================
`ifndef AGR_FV_MIN_GAP
`define AGR_FV_MIN_GAP -1
`endif

bind agr_path agr_fv_path_shadow #(
    .INGRESS (INGRESS),
    .MAX_VLAN(MAX_VLAN),
    .FIELDS  (1'b1),
    .MIN_GAP (`AGR_FV_MIN_GAP),
    .CHECKS  (3'b111)
) u_fv_path_fields (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_word (i_word),
    .o_word (o_word)
);
