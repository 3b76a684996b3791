# ============================================================================
# path_ctrl.sby: control characters, latency and early bytes of agr_path
# ============================================================================

# Control bits are proved unbounded. Control-character data and the early
# bytes are checked to a bounded depth, with every frame ending in a
# terminate (AGR_FV_MIN_GAP 0). The vlan2 tasks build the path at MAX_VLAN 2,
# the default, and run their bounded tasks to depth 40. The others build it at
# MAX_VLAN 0. Gated banks are read as their flip-flop model, which bank.sby
# proves equal to the wrapper.

[tasks]
egress               egress_v0 unbounded
ingress              ingress_v0 unbounded
egress_vlan2         egress_v2 unbounded
ingress_vlan2        ingress_v2 unbounded
egress_bytes         egress_bytes_v0 bounded full
ingress_bytes        ingress_bytes_v0 bounded full
egress_bytes_short   egress_bytes_v0 bounded short
ingress_bytes_short  ingress_bytes_v0 bounded short
egress_bytes_vlan2   egress_bytes_v2 bounded deep
ingress_bytes_vlan2  ingress_bytes_v2 bounded deep

[options]
unbounded: mode prove
bounded: mode bmc
full: depth 30
short: depth 20
deep: depth 40

[engines]
unbounded: abc pdr
bounded: smtbmc yices

[script]
egress_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 -D AGR_FV_CHECKS=3'b001 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
ingress_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 -D AGR_FV_CHECKS=3'b001 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
egress_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 -D AGR_FV_CHECKS=3'b001 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
ingress_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 -D AGR_FV_CHECKS=3'b001 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
egress_bytes_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
ingress_bytes_v0: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=0 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
egress_bytes_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=0 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
ingress_bytes_v2: read_slang -D FORMAL -D SYNTHESIS --top agr_path -G MAX_VLAN=2 -G INGRESS=1 -D AGR_FV_MIN_GAP=0 agr_pkg.sv agr_fv_bank_model.sv agr_gmii.sv agr_parse.sv agr_tscalc.sv agr_csum.sv agr_fcs.sv agr_place.sv agr_edit.sv agr_path.sv agr_fv_frame_map.sv agr_fv_path_shadow.sv agr_fv_path_ctrl.sv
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
agr_fv_path_ctrl.sv
