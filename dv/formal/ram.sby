# ============================================================================
# ram.sby: latch register file equal to its flip-flop model
# ============================================================================

# Multi-clock proofs at every time step, unbounded, of a 2-bit file of 4
# rows and of 3 rows. The inputs change only with the rising clock, as they
# come from registers of i_clk. A row is compared in every low phase once it
# has been written, because the latch array has no reset and the next rising
# edge samples the read there. Each row has its own gate and latches behind
# the shared write registers, and each bit its own latch, so a larger file
# repeats the same argument row by row and bit by bit.

[tasks]
depth4
depth3

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL -D SYNTHESIS --top agr_ram -G WIDTH=2 -G DEPTH=4 agr_fv_ram_model.sv
depth3: read_slang -D FORMAL -D SYNTHESIS --top agr_ram -G WIDTH=2 -G DEPTH=3 agr_fv_ram_model.sv
rename agr_ram agr_fv_ram_ref
depth4: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_ram_equiv -G WIDTH=2 -G DEPTH=4 agr_clock_gate.sv agr_ram.sv agr_fv_ram_equiv.sv
depth3: read_slang -D FORMAL -D SYNTHESIS --top agr_fv_ram_equiv -G WIDTH=2 -G DEPTH=3 agr_clock_gate.sv agr_ram.sv agr_fv_ram_equiv.sv
prep -top agr_fv_ram_equiv
flatten
# the harness registers on i_step_clk advance at every formal time step
select -set step w:i_step_clk %co:+[CLK] t:$dff %i
formalff -clk2ff @step
memory -nomap

[files]
agr_fv_ram_model.sv
../../rtl/agr_clock_gate.sv
../../rtl/agr_ram.sv
agr_fv_ram_equiv.sv
