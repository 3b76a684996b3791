+incdir+dv/unit/common
rtl/agr_pkg.sv
rtl/agr_sync.sv
rtl/agr_tfollow.sv
rtl/agr_tfwatch.sv
dv/unit/agr_tfollow/tb_agr_tfollow.sv
