+incdir+dv/unit/common
rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_latch_bank.sv
rtl/agr_ram.sv
rtl/agr_tsq_mailbox.sv
rtl/agr_tsq.sv
dv/checkers/agr_tsq_mailbox_check.sv
dv/checkers/agr_tsq_mailbox_bind.sv
dv/unit/agr_tsq/tb_agr_tsq.sv
dv/unit/agr_tsq_p1d8/tb_agr_tsq_p1d8.sv
