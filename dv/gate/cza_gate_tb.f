+incdir+dv/tests
rtl/pkg/cza_pkg.sv
dv/model/cza_ref_model.sv
dv/tb/cza_tb_if.sv
dv/tb/cza_tb_top.sv
dv/gate/cza_gate_shim.sv
