+incdir+dv/ct/tests
rtl/ct/cza_ct_pkg.sv
dv/ct/model/cza_ct_model_pkg.sv
dv/ct/tb/cza_ct_tb_if.sv
dv/ct/tb/cza_ct_tb_top.sv
dv/ct/gate/cza_ct_gate_shim.sv
