+incdir+dv/unit/common
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
dv/unit/agr_bank/tb_agr_bank.sv
