# ============================================================================
# mailbox.sby: delivery, order and free time of the ingress mailbox
# ============================================================================

# Multi-clock proofs at every time step, unbounded, of one mailbox whose
# entries carry two data bits. The clocks alternate, and either one may rise
# twice in a row once in every four core cycles, far more often than clocks
# within 100 ppm slip. The prove task holds the core reset for the minimum of
# five cycles of each clock and prove_reset4 for four, one cycle less. The cover task
# reaches a delivered entry, a reset of either side and a tracked entry
# offered after it and delivered, within 80 steps (each clock cycle takes
# at least two). Gated banks and latch banks are read as their flip-flop
# models, which bank.sby and latch_bank.sby prove equal to the wrappers.

[tasks]
prove         spec
prove_reset4  long
cover         long

[options]
prove: mode prove
prove_reset4: mode prove
cover: mode cover
cover: depth 80
multiclock on

[engines]
prove: abc pdr
prove_reset4: abc pdr
cover: smtbmc yices

[script]
spec: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_mailbox -G MAX_RUN=2 -G SLIP_GAP=4 -G CORE_RESET_MIN=5 agr_pkg.sv agr_fv_bank_model.sv agr_fv_latch_bank_model.sv agr_sync.sv agr_tsq_mailbox.sv agr_fv_mailbox.sv
long: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_mailbox -G MAX_RUN=2 -G SLIP_GAP=4 -G CORE_RESET_MIN=4 agr_pkg.sv agr_fv_bank_model.sv agr_fv_latch_bank_model.sv agr_sync.sv agr_tsq_mailbox.sv agr_fv_mailbox.sv
prep -top agr_fv_mailbox
flatten
# the harness registers on i_step_clk advance at every formal time step
select -set step w:i_step_clk %co:+[CLK] t:$dff %i
formalff -clk2ff @step

[files]
../../rtl/agr_pkg.sv
agr_fv_bank_model.sv
agr_fv_latch_bank_model.sv
../../rtl/agr_sync.sv
../../rtl/agr_tsq_mailbox.sv
agr_fv_mailbox.sv
