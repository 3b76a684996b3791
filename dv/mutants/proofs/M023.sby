# ============================================================================
# M023.sby: checksum write_r reset value, unbounded equivalence
# ============================================================================

# The csum task proves the product checksum unit equal to the mutant copy at
# both outputs for every input sequence in which the data flag is low in the
# cycle after a reset cycle. The path tasks prove that agr_path gives its
# checksum unit exactly such inputs, in both directions. The mutant changes
# nothing else, so agr_path with the mutant is equal to the product at every
# port. All tasks are unbounded.

[tasks]
csum
path_egress
path_ingress

[options]
mode prove

[engines]
csum: abc pdr
path_egress: smtbmc yices
path_ingress: smtbmc yices

[script]
csum: read_slang -D SYNTHESIS --top M023_csum_miter gold/agr_pkg.sv agr_fv_bank_model.sv gold/agr_csum.sv gate/agr_fv_bank_model.sv gate/agr_csum.sv M023_csum_miter.sv
path_egress: read_slang -D SYNTHESIS --top M023_path_reset -G INGRESS=0 -G MAX_VLAN=2 gold/agr_pkg.sv gold/agr_gmii.sv gold/agr_parse.sv gold/agr_tscalc.sv gold/agr_csum.sv gold/agr_fcs.sv agr_fv_bank_model.sv gold/agr_place.sv gold/agr_edit.sv gold/agr_path.sv M023_path_reset.sv
path_ingress: read_slang -D SYNTHESIS --top M023_path_reset -G INGRESS=1 -G MAX_VLAN=2 gold/agr_pkg.sv gold/agr_gmii.sv gold/agr_parse.sv gold/agr_tscalc.sv gold/agr_csum.sv gold/agr_fcs.sv agr_fv_bank_model.sv gold/agr_place.sv gold/agr_edit.sv gold/agr_path.sv M023_path_reset.sv
csum: prep -top M023_csum_miter
path_egress: prep -top M023_path_reset
path_ingress: prep -top M023_path_reset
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
agr_fv_bank_model.sv
gold/agr_place.sv gold/agr_place.sv
gold/agr_edit.sv gold/agr_edit.sv
gold/agr_path.sv gold/agr_path.sv
gate/agr_csum.sv gate/agr_csum.sv
gate/agr_fv_bank_model.sv gate/agr_fv_bank_model.sv
M023_csum_miter.sv
M023_path_reset.sv
