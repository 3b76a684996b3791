rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_latch_bank.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_ram.sv
rtl/agr_rxcfg.sv
rtl/agr_regs.sv
dv/unit/agr_regs/tb_agr_regs.sv
