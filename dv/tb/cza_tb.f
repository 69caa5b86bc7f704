dv/model/cza_ref_model.sv
dv/tb/cza_tb_if.sv
dv/tb/cza_tb_top.sv
+incdir+dv/tests
dv/formal/cza_properties_sva.sv
dv/formal/cza_properties_bind.sv
dv/coverage/cza_cover_points.sv
