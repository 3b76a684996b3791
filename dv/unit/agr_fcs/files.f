+incdir+dv/unit/common
rtl/agr_pkg.sv
rtl/agr_fcs.sv
dv/unit/agr_fcs/tb_agr_fcs.sv
