rtl/agr_pkg.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_gmii.sv
rtl/agr_parse.sv
dv/unit/agr_parse/tb_agr_parse.sv
