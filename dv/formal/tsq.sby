# ============================================================================
# tsq.sby: conservation and order of the timestamp queue
# ============================================================================

# Two ports. The prove tasks are unbounded (k-induction), at depth 4 and at
# depth 6, where the pointers wrap short of a power of two. The cover task
# shows that a tracked entry is written, read and can leave a full queue.
# The register file is the flip-flop model of agr_fv_ram_model.sv, gated
# banks are read as agr_fv_bank_model.sv and latch banks as
# agr_fv_latch_bank_model.sv, since the shipped latch array, latch banks and
# clock gates need a multi-clock model. ram.sby, bank.sby and latch_bank.sby
# prove each model equal to the RTL it stands for.

[tasks]
prove
prove_odd
cover

[options]
prove: mode prove
prove: depth 3
prove_odd: mode prove
prove_odd: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top agr_tsq -G NUM_PORTS=2 -G TSQ_DEPTH=4 agr_pkg.sv agr_fv_bank_model.sv agr_fv_latch_bank_model.sv agr_fv_ram_model.sv agr_tsq.sv agr_fv_tsq.sv
prove_odd: read_slang -D FORMAL -D SYNTHESIS --top agr_tsq -G NUM_PORTS=2 -G TSQ_DEPTH=6 agr_pkg.sv agr_fv_bank_model.sv agr_fv_latch_bank_model.sv agr_fv_ram_model.sv agr_tsq.sv agr_fv_tsq.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top agr_tsq -G NUM_PORTS=2 -G TSQ_DEPTH=4 agr_pkg.sv agr_fv_bank_model.sv agr_fv_latch_bank_model.sv agr_fv_ram_model.sv agr_tsq.sv agr_fv_tsq.sv
# the tracked-entry pick is left undriven and becomes a free input here
hierarchy -top agr_tsq
setundef -undriven -anyseq
prep -top agr_tsq
flatten
memory -nomap
opt -fast
setundef -anyseq

[files]
../../rtl/agr_pkg.sv
agr_fv_bank_model.sv
agr_fv_latch_bank_model.sv
agr_fv_ram_model.sv
../../rtl/agr_tsq.sv
agr_fv_tsq.sv
