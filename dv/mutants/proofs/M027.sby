# ============================================================================
# M027.sby: set_ok_r reset value, path equivalence from reset
# ============================================================================

# gold/ holds the product sources and gate/ the mutant copy, whose modules the
# mutant runner renames with a gate_ prefix. Both copies are compared at every
# port of agr_path for 12 cycles from the reset, which covers a frame whose
# start enters up to six cycles after it, through the cycle after its settings
# sample. An unbounded run with abc pdr did not converge in the runner's time
# limit.

[tasks]
egress
ingress

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
egress: read_slang -D SYNTHESIS --top agr_path_miter -G INGRESS=0 -G MAX_VLAN=2 gold/agr_pkg.sv gold/agr_gmii.sv gold/agr_parse.sv gold/agr_tscalc.sv gold/agr_csum.sv gold/agr_fcs.sv gold/agr_place.sv gold/agr_edit.sv gold/agr_path.sv gate/agr_gmii.sv gate/agr_parse.sv gate/agr_tscalc.sv gate/agr_csum.sv gate/agr_fcs.sv gate/agr_place.sv gate/agr_edit.sv gate/agr_path.sv agr_path_miter.sv
ingress: read_slang -D SYNTHESIS --top agr_path_miter -G INGRESS=1 -G MAX_VLAN=2 gold/agr_pkg.sv gold/agr_gmii.sv gold/agr_parse.sv gold/agr_tscalc.sv gold/agr_csum.sv gold/agr_fcs.sv gold/agr_place.sv gold/agr_edit.sv gold/agr_path.sv gate/agr_gmii.sv gate/agr_parse.sv gate/agr_tscalc.sv gate/agr_csum.sv gate/agr_fcs.sv gate/agr_place.sv gate/agr_edit.sv gate/agr_path.sv agr_path_miter.sv
prep -top agr_path_miter
flatten
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
gold/agr_pkg.sv gold/agr_pkg.sv
gold/agr_gmii.sv gold/agr_gmii.sv
gold/agr_parse.sv gold/agr_parse.sv
gold/agr_tscalc.sv gold/agr_tscalc.sv
gold/agr_csum.sv gold/agr_csum.sv
gold/agr_fcs.sv gold/agr_fcs.sv
gold/agr_place.sv gold/agr_place.sv
gold/agr_edit.sv gold/agr_edit.sv
gold/agr_path.sv gold/agr_path.sv
gate/agr_gmii.sv gate/agr_gmii.sv
gate/agr_parse.sv gate/agr_parse.sv
gate/agr_tscalc.sv gate/agr_tscalc.sv
gate/agr_csum.sv gate/agr_csum.sv
gate/agr_fcs.sv gate/agr_fcs.sv
gate/agr_place.sv gate/agr_place.sv
gate/agr_edit.sv gate/agr_edit.sv
gate/agr_path.sv gate/agr_path.sv
agr_path_miter.sv
