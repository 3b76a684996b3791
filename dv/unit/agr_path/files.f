+incdir+rtl
rtl/agr_pkg.sv
rtl/agr_clock_gate.sv
rtl/agr_bank.sv
rtl/agr_gmii.sv
rtl/agr_parse.sv
rtl/agr_csum.sv
rtl/agr_fcs.sv
rtl/agr_tscalc.sv
rtl/agr_place.sv
rtl/agr_edit.sv
rtl/agr_path.sv
dv/formal/agr_fv_frame_map.sv
dv/formal/agr_fv_path_shadow.sv
dv/formal/agr_fv_path_ctrl.sv
dv/formal/agr_fv_path_fields.sv
dv/unit/agr_path/tb_agr_path.sv
