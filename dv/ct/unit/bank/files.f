--top-module tb_ct_bank
+incdir+dv/unit
+incdir+dv/ct/unit/bank
-y rtl/ct
-y rtl/prim
rtl/ct/cza_ct_pkg.sv
rtl/ct/cza_ct_bank_pkg.sv
dv/ct/model/cza_ct_model_pkg.sv
dv/ct/unit/bank/tb_ct_bank_ref_pkg.sv
dv/ct/unit/bank/tb_ct_bank.sv
