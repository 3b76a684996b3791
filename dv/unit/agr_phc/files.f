rtl/agr_pkg.sv
rtl/agr_phc.sv
dv/unit/agr_phc/tb_agr_phc.sv
