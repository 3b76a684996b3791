# ============================================================================
# path_fields.sby: bytes outside the declared fields of agr_path
# ============================================================================

# Bounded proofs. The gap tasks add three idle words after every terminate.

[tasks]
egress
ingress
egress_gap
ingress_gap

[options]
mode bmc
depth 30

[engines]
smtbmc yices

[script]
egress: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
egress_gap: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
ingress_gap: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=3 agr_pkg.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_fields.sv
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
../../rtl/agr_place.sv
../../rtl/agr_edit.sv
../../rtl/agr_path.sv
agr_fv_frame_map.sv
agr_fv_path_shadow.sv
agr_fv_path_fields.sv
