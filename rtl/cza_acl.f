rtl/pkg/cza_pkg.sv
rtl/update/cza_update_pkg.sv
rtl/prim/cza_reset_sync.sv
rtl/prim/cza_fifo.sv
rtl/prim/cza_ram_sp.sv
rtl/prim/cza_ram_1r1w.sv
rtl/lookup/cza_h3_unit.sv
rtl/lookup/cza_mask_hash.sv
rtl/lookup/cza_bloom_filter.sv
rtl/lookup/cza_dispatch_channel.sv
rtl/lookup/cza_bank_dispatch.sv
rtl/lookup/cza_entry_compare.sv
rtl/lookup/cza_max_tree.sv
rtl/lookup/cza_overflow_cam.sv
rtl/lookup/cza_reorder_resolve.sv
rtl/lookup/cza_default_table.sv
rtl/update/cza_cmd_frontend.sv
rtl/update/cza_bloom_counters.sv
rtl/update/cza_cam_lookup.sv
rtl/update/cza_cmd_decode.sv
rtl/update/cza_bank_port.sv
rtl/update/cza_bank_channel.sv
rtl/update/cza_generation.sv
rtl/update/cza_touched_list.sv
rtl/update/cza_init_walk.sv
rtl/update/cza_relocation.sv
rtl/update/cza_cleanup.sv
rtl/update/cza_table_update.sv
rtl/update/cza_cmd_processor.sv
rtl/update/cza_update_engine.sv
rtl/cza_acl_top.sv
