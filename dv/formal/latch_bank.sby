# ============================================================================
# latch_bank.sby: latch bank equal to its flip-flop model
# ============================================================================

# Multi-clock proofs at every time step, unbounded, of a 2-bit bank with and
# without reset. The
# inputs change only with the rising clock, as they come from registers of
# i_clk, and the data is held through the cycle after an enable. The banks
# are compared in every low phase once a write has reached both. Each bit has
# its own latch behind the one gate, so the width does not change the
# argument.

[tasks]
data
reset

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
data: read_slang -D FORMAL -D SYNTHESIS --top agr_latch_bank -G WIDTH=2 -G RESET=0 agr_fv_latch_bank_model.sv
reset: read_slang -D FORMAL -D SYNTHESIS --top agr_latch_bank -G WIDTH=2 -G RESET=1 -G RESET_VALUE=2 agr_fv_latch_bank_model.sv
rename agr_latch_bank agr_fv_latch_bank_ref
data: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_latch_bank_equiv -G WIDTH=2 -G RESET=0 agr_clock_gate.sv agr_latch_bank.sv agr_fv_latch_bank_equiv.sv
reset: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_latch_bank_equiv -G WIDTH=2 -G RESET=1 -G RESET_VALUE=2 agr_clock_gate.sv agr_latch_bank.sv agr_fv_latch_bank_equiv.sv
prep -top agr_fv_latch_bank_equiv
flatten
# the harness registers on i_step_clk advance at every formal time step
select -set step w:i_step_clk %co:+[CLK] t:$dff %i
formalff -clk2ff @step

[files]
agr_fv_latch_bank_model.sv
../../rtl/agr_clock_gate.sv
../../rtl/agr_latch_bank.sv
agr_fv_latch_bank_equiv.sv
