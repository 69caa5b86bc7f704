--top-module tb_dispatch
+incdir+dv/unit
rtl/pkg/cza_pkg.sv
rtl/prim/cza_fifo.sv
rtl/prim/cza_ram_1r1w.sv
rtl/prim/cza_ram_sp.sv
rtl/prim/cza_reset_sync.sv
rtl/lookup/cza_dispatch_channel.sv
rtl/lookup/cza_bank_dispatch.sv
dv/unit/dispatch/tb_dispatch_env.sv
dv/unit/dispatch/tb_dispatch.sv
