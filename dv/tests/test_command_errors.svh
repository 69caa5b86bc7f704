task test_command_errors();
  tb_command command;
  cza_key_t target;
  cza_key_t keys[$];
  cza_tuple_cfg_t shape;
  logic [31:0] value;
  int unsigned cam_index;

  tb_start();
  set_tuples(TUPLES);
  target = random_key(4);
  cmd_run(cmd_add(0, target, 16'd10, ACTION_ALLOW, 20'd7));
  cmd_run(cmd_add_ternary(target, '1, 16'd5, ACTION_LOG, 20'd8));
  cam_index = model.ternary_rules[0].index;
  cmd_run(cmd_set_default(12'd1, ACTION_LOG));
  commit_run();
  status_run();

  // opcode
  cmd_expect(cmd_raw(8'h00, 0, 0), STATUS_BAD_OPCODE);
  cmd_expect(cmd_raw(8'h09, 0, 0), STATUS_BAD_OPCODE);
  cmd_expect(cmd_raw(8'hff, 2, 2), STATUS_BAD_OPCODE);
  cmd_expect(cmd_raw(8'h0a, 5, 5), STATUS_BAD_OPCODE);

  // length, checked ahead of the arguments
  cmd_expect(cmd_raw(OPCODE_ADD, 11, 11), STATUS_BAD_LENGTH);
  cmd_expect(cmd_raw(OPCODE_ADD_TERNARY, 12, 12), STATUS_BAD_LENGTH);
  cmd_expect(cmd_raw(OPCODE_SET_DEFAULT, 0, 0), STATUS_BAD_LENGTH);
  cmd_expect(cmd_raw(OPCODE_COMMIT, 1, 1), STATUS_BAD_LENGTH);
  cmd_expect(cmd_raw(OPCODE_STATUS, 2, 2), STATUS_BAD_LENGTH);
  command = cmd_add(0, target, 16'd1, ACTION_RESERVED, 20'd9);
  command.length = 13;
  command.payload.push_back(32'd0);
  cmd_expect(command, STATUS_BAD_LENGTH);

  // arguments, checked ahead of the state
  cmd_expect(cmd_add(1, target, 16'd1, ACTION_RESERVED, 20'd9), STATUS_BAD_ARGUMENT);
  cmd_expect(cmd_add_ternary(target, '1, 16'd1, ACTION_RESERVED, 20'd9), STATUS_BAD_ARGUMENT);
  cmd_expect(cmd_set_default(12'd2, ACTION_RESERVED), STATUS_BAD_ARGUMENT);
  shape = tuple_shape(1);
  shape.src_len = 8'd129;
  cmd_expect(cmd_set_tuple(1, shape), STATUS_BAD_ARGUMENT);
  shape = tuple_shape(1);
  shape.dst_len = 8'd255;
  cmd_expect(cmd_set_tuple(1, shape), STATUS_BAD_ARGUMENT);
  shape = tuple_shape(1);
  shape.src_port_len = 5'd17;
  cmd_expect(cmd_set_tuple(1, shape), STATUS_BAD_ARGUMENT);
  shape = tuple_shape(1);
  shape.dst_port_len = 5'd31;
  cmd_expect(cmd_set_tuple(1, shape), STATUS_BAD_ARGUMENT);
  shape = tuple_shape(0);
  shape.src_len = 8'd200;
  cmd_expect(cmd_set_tuple(0, shape), STATUS_BAD_ARGUMENT);
  if (TUPLES < 32) begin
    cmd_expect(cmd_add(TUPLES, target, 16'd1, ACTION_ALLOW, 20'd9), STATUS_BAD_ARGUMENT);
    cmd_expect(cmd_delete(31, target, 20'd7), STATUS_BAD_ARGUMENT);
    cmd_expect(cmd_set_tuple(TUPLES, tuple_shape(1)), STATUS_BAD_ARGUMENT);
  end
  if (CAM_ENTRIES < 64) cmd_expect(cmd_delete_ternary(CAM_ENTRIES, 20'd8), STATUS_BAD_ARGUMENT);

  // state
  cmd_expect(cmd_set_tuple(0, tuple_shape(5)), STATUS_TUPLE_BUSY);
  cmd_expect(cmd_delete(0, target, 20'd6), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete(1, target, 20'd7), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary(cam_index, 20'd9), STATUS_NOT_FOUND);
  cmd_expect(cmd_delete_ternary((cam_index + 1) % CAM_ENTRIES, 20'd8), STATUS_NOT_FOUND);

  // nothing changed
  status_run();
  reg_read(REG_TABLE_USED, value);
  if (value != model.table_entries()) tb_error($sformatf("TABLE_USED %0d, expected %0d", value, model.table_entries()));
  reg_read(REG_CAM_USED, value);
  if (value != model.cam_entries()) tb_error($sformatf("CAM_USED %0d, expected %0d", value, model.cam_entries()));
  commit_run();
  for (int unsigned i = 0; i < 200; i++) begin
    case (i % 3)
      0: keys.push_back(target);
      1: keys.push_back((random_key(4) & ~model.tuple_mask[0]) | (target & model.tuple_mask[0]));
      default: keys.push_back(random_key(4));
    endcase
  end
  send_keys(keys, 10, 3);
  wait_results();
  if (checked != keys.size()) tb_error($sformatf("%0d of %0d keys checked", checked, keys.size()));
endtask
