# ============================================================================
# path_fields.sby: bytes outside the declared fields of agr_path
# ============================================================================

# Bounded proofs. The gap tasks add three idle words after every terminate.
# The _short tasks stop at depth 20 (about 13 words) to fit the regression.
# The vlan2 tasks build the path at MAX_VLAN 2, the default, to the same
# depth, and the others at MAX_VLAN 0. Gated banks are read as their
# flip-flop model, which bank.sby proves equal to the wrapper.

[tasks]
egress             egress_v0 full
ingress            ingress_v0 full
egress_gap         egress_gap_v0 full
ingress_gap        ingress_gap_v0 full
egress_short       egress_v0 short
ingress_short      ingress_v0 short
egress_gap_short   egress_gap_v0 short
ingress_gap_short  ingress_gap_v0 short
egress_vlan2       egress_v2 short
ingress_vlan2      ingress_v2 short
egress_gap_vlan2   egress_gap_v2 short
ingress_gap_vlan2  ingress_gap_v2 short

[options]
mode bmc
full: depth 30
short: depth 20

[engines]
smtbmc yices

[script]
egress_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
egress_gap_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_gap_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
egress_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
egress_gap_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=0 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_gap_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=1 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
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
agr_fv_bank_model.sv
../../rtl/agr_gmii.sv
../../rtl/agr_parse.sv
../../rtl/agr_tscalc.sv
../../rtl/agr_csum.sv
../../rtl/agr_fcs.sv
../../rtl/agr_place.sv
../../rtl/agr_edit.sv
../../rtl/agr_path.sv
agr_fv_frame_map.sv
agr_fv_path_shadow.sv
agr_fv_path_fields.sv
