--top-module tb_reorder
+incdir+dv/unit
rtl/pkg/cza_pkg.sv
rtl/prim/cza_fifo.sv
rtl/prim/cza_ram_1r1w.sv
rtl/prim/cza_ram_sp.sv
rtl/prim/cza_reset_sync.sv
rtl/lookup/cza_max_tree.sv
rtl/lookup/cza_reorder_resolve.sv
dv/unit/reorder/tb_reorder_env.sv
dv/unit/reorder/tb_reorder.sv
