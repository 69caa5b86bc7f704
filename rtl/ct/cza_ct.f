rtl/prim/cza_reset_sync.sv
rtl/prim/cza_fifo.sv
rtl/prim/cza_ram_sp.sv
rtl/prim/cza_ram_1r1w.sv
rtl/ct/cza_ct_pkg.sv
rtl/ct/cza_ct_bank_pkg.sv
rtl/ct/cza_ct_intake.sv
rtl/ct/cza_ct_hash.sv
rtl/ct/cza_ct_maint_slot.sv
rtl/ct/cza_ct_packet_queue.sv
rtl/ct/cza_ct_dispatch.sv
rtl/ct/cza_ct_tcp.sv
rtl/ct/cza_ct_room_flags.sv
rtl/ct/cza_ct_bank_issue.sv
rtl/ct/cza_ct_relocate_search.sv
rtl/ct/cza_ct_relocate_steps.sv
rtl/ct/cza_ct_relocate_resident.sv
rtl/ct/cza_ct_relocate_levels.sv
rtl/ct/cza_ct_relocate_far.sv
rtl/ct/cza_ct_relocate.sv
rtl/ct/cza_ct_bank_update.sv
rtl/ct/cza_ct_bank_events.sv
rtl/ct/cza_ct_bank_read.sv
rtl/ct/cza_ct_bank_forward.sv
rtl/ct/cza_ct_bank_stages.sv
rtl/ct/cza_ct_bank_retire.sv
rtl/ct/cza_ct_bank.sv
rtl/ct/cza_ct_resolve.sv
rtl/ct/cza_ct_aging.sv
rtl/ct/cza_ct_event_fifo.sv
rtl/ct/cza_ct_events.sv
rtl/ct/cza_ct_cmd_decode.sv
rtl/ct/cza_ct_cmd_flush.sv
rtl/ct/cza_ct_cmd_proc.sv
rtl/ct/cza_ct_sum_tree.sv
rtl/ct/cza_ct_axil.sv
rtl/ct/cza_ct_control_regs.sv
rtl/ct/cza_ct_hash_matrix.sv
rtl/ct/cza_ct_regs.sv
rtl/ct/cza_ct_counters.sv
rtl/ct/cza_ct_cmd_fifo.sv
rtl/ct/cza_ct_cmd_parser.sv
rtl/ct/cza_ct_rsp_fifo.sv
rtl/ct/cza_ct_cmd_frontend.sv
rtl/ct/cza_ct_top.sv
