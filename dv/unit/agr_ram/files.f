+incdir+dv/unit/common
rtl/agr_clock_gate.sv
rtl/agr_ram.sv
dv/unit/agr_ram/tb_agr_ram.sv
