# ============================================================================
# path_fields.sby: bytes outside the declared fields of agr_path
# ============================================================================

# Bounded proofs. The gap tasks add three idle words after every terminate.
# The _short tasks stop at depth 20 (about 13 words) to fit the regression.

[tasks]
egress egress_setup full
ingress ingress_setup full
egress_gap egress_gap_setup full
ingress_gap ingress_gap_setup full
egress_short egress_setup short
ingress_short ingress_setup short
egress_gap_short egress_gap_setup short
ingress_gap_short ingress_gap_setup short

[options]
mode bmc
full: depth 30
short: depth 20

[engines]
smtbmc yices

[script]
egress_setup: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_fv_bank_model.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_setup: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_fv_bank_model.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
egress_gap_setup: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_fv_bank_model.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_gap_setup: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_fv_bank_model.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
prep -top agr_path
flatten
# time operands and the checksum sum only carry values into edited bytes,
# so they are left free
cutpoint w:operand w:corr_held w:tod_op w:u_csum.sum_r
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/agr_pkg.sv
../../rtl/agr_gmii.sv
../../rtl/agr_parse.sv
../../rtl/agr_tscalc.sv
../../rtl/agr_csum.sv
../../rtl/agr_fcs.sv
agr_fv_bank_model.sv
../../rtl/agr_place.sv
../../rtl/agr_edit.sv
../../rtl/agr_path.sv
agr_fv_frame_map.sv
agr_fv_path_shadow.sv
agr_fv_path_fields.sv
