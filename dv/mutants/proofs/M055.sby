# ============================================================================
# M055.sby: FCS start flag reset value, unbounded equivalence
# ============================================================================

# The product FCS unit equals the mutant copy at its output in every cycle
# after a first reset cycle, for every input sequence, with the CRC register
# of each copy starting from its own free value. The output is the unit's only
# port, so agr_path with the mutant is equal to the product.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top M055_fcs_miter gold/agr_pkg.sv gold/agr_fcs.sv gate/agr_fcs.sv M055_fcs_miter.sv
prep -top M055_fcs_miter
flatten
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
gold/agr_pkg.sv gold/agr_pkg.sv
gold/agr_fcs.sv gold/agr_fcs.sv
gate/agr_fcs.sv gate/agr_fcs.sv
M055_fcs_miter.sv
