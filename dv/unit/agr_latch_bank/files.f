+incdir+dv/unit/common
rtl/agr_clock_gate.sv
rtl/agr_latch_bank.sv
dv/unit/agr_latch_bank/tb_agr_latch_bank.sv
