+incdir+dv/unit/common
rtl/agr_pkg.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_csum.sv
dv/unit/agr_csum/tb_agr_csum.sv
