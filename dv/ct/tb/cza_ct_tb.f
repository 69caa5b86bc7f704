dv/ct/model/cza_ct_model_pkg.sv
dv/ct/tb/cza_ct_tb_if.sv
dv/ct/tb/cza_ct_tb_top.sv
+incdir+dv/ct/tests
dv/ct/coverage/cza_ct_cover_points.sv
dv/ct/tb/cza_ct_slot_checks.sv
dv/ct/formal/cza_ct_properties_bind.sv
