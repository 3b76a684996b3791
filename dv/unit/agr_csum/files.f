+incdir+dv/unit/common
rtl/agr_pkg.sv
rtl/agr_csum.sv
dv/unit/agr_csum/tb_agr_csum.sv
