rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_latch_bank.sv
rtl/agr_reg_decode.sv
rtl/agr_phc.sv
rtl/agr_event.sv
dv/unit/agr_phc/tb_agr_phc.sv
