+incdir+rtl
rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_sync_hs.sv
rtl/agr_gmii.sv
rtl/agr_parse.sv
rtl/agr_tscalc.sv
rtl/agr_csum.sv
rtl/agr_fcs.sv
rtl/agr_place.sv
rtl/agr_edit.sv
rtl/agr_path.sv
rtl/agr_phc.sv
rtl/agr_regs.sv
rtl/agr_rxcfg.sv
rtl/agr_top.sv
