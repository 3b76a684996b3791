+incdir+rtl
rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_latch_bank.sv
rtl/agr_ram.sv
rtl/agr_gmii.sv
rtl/agr_parse.sv
rtl/agr_tscalc.sv
rtl/agr_csum.sv
rtl/agr_fcs.sv
rtl/agr_place.sv
rtl/agr_edit.sv
rtl/agr_path.sv
rtl/agr_reg_decode.sv
rtl/agr_phc.sv
rtl/agr_event.sv
rtl/agr_regs.sv
rtl/agr_rxcfg.sv
rtl/agr_tfollow.sv
rtl/agr_tfwatch.sv
rtl/agr_tsq_mailbox.sv
rtl/agr_tsq.sv
rtl/agr_top.sv
