`include "dv/ct/formal/cza_ct_latency_pkg.sv"
`include "dv/ct/formal/cza_ct_properties_sva.sv"
`include "dv/ct/formal/cza_ct_bank_properties_sva.sv"

bind cza_ct_top cza_ct_properties_sva #(
  .CFG(CFG)
) u_properties (
  .clk_i(clk_i),
  .rst_ni(rst_n),
  .req_valid_i(req_valid_i),
  .req_ready_i(req_ready_o),
  .result_valid_i(result_valid_o),
  .result_ready_i(result_ready_i),
  .result_i(result_o),
  .bank_result_valid_i(bank_result_valid),
  .bank_result_i(bank_result),
  .event_valid_i(event_valid_o),
  .event_ready_i(event_ready_i),
  .event_free_i(event_free),
  .event_level_i(event_level),
  .drops_i(drops),
  .command_busy_i(command_busy)
);

bind cza_ct_bank cza_ct_bank_properties_sva #(
  .CFG(CFG)
) u_properties (
  .clk_i(clk_i),
  .rst_ni(rst_ni),
  .ram_enable_i({u_read.g_way[1].u_ram.enable_i, u_read.g_way[0].u_ram.enable_i}),
  .ram_write_i({u_read.g_way[1].u_ram.write_i, u_read.g_way[0].u_ram.write_i}),
  .ram_address_i({u_read.g_way[1].u_ram.address_i, u_read.g_way[0].u_ram.address_i}),
  .ram_data_i({u_read.g_way[1].u_ram.write_data_i, u_read.g_way[0].u_ram.write_data_i}),
  .init_busy_i(init_busy_o),
  .occupancy_i(occupancy_o),
  .u_valid_i(u_valid),
  .u_op_i(u_op),
  .u_rows_i(source_rows),
  .u_location_i(source_location),
  .relocate_start_i(relocate_start),
  .relocate_busy_i(relocate_busy),
  .relocate_done_i(relocate_done),
  .relocate_created_i(relocate_created),
  .relocate_entry_i(relocate_entry),
  .relocate_removed_i(relocate_removed),
  .relocate_removed_key_i(u_relocate.event_o.key)
);
