module cza_cmd_processor
  import cza_pkg::*;
  import cza_update_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type cmd_t = cza_cmd_t,
  parameter type rsp_t = cza_rsp_t,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  parameter type cam_write_t = cza_cam_write_t,
  parameter type default_write_t = cza_default_write_t,
  localparam int unsigned TUPLES = CFG.tuples,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned ROWS = CFG.rows,
  localparam int unsigned CAM = CFG.cam_entries
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             init_busy_i,
  input  logic                             cmd_valid_i,
  input  cmd_t                             cmd_i,
  output logic                             cmd_ready_o,
  output logic                             rsp_valid_o,
  output rsp_t                             rsp_o,
  input  logic                             rsp_ready_i,
  output cza_engine_status_t               status_o,
  input  logic                             key_accept_i,
  input  logic                             key_accept_generation_i,
  input  logic                             key_emit_i,
  input  logic                             key_emit_generation_i,
  output logic                             generation_o,
  output cza_tuple_cfg_t [TUPLES-1:0]      tuple_cfg_o,
  output logic                             default_write_valid_o,
  output default_write_t                   default_write_o,
  output logic                             cam_write_valid_o,
  output cam_write_t                       cam_write_o,
  input  logic [CAM-1:0][1:0]              cam_entry_valid_i,
  output logic [CAM_W-1:0]                 cam_read_index_o,
  input  cza_cam_entry_t                   cam_read_entry_i,
  output logic                             op_valid_o,
  input  logic                             op_ready_i,
  output logic                             op_increment_o,
  output logic [TUPLE_W-1:0]               op_tuple_o,
  output cza_bloom_index_t                 op_index_o,
  input  logic                             op_done_i,
  output logic [BANKS-1:0]                 bank_req_valid_o,
  output bank_req_t [BANKS-1:0]            bank_req_o,
  input  logic [BANKS-1:0]                 bank_req_ready_i,
  input  logic [BANKS-1:0]                 bank_rsp_valid_i,
  input  bank_rsp_t [BANKS-1:0]            bank_rsp_i
);

  localparam int unsigned RECORDS = CFG.touched_records;
  localparam int unsigned INDEX_W = cza_clog2(RECORDS);
  localparam int unsigned COUNT_W = $clog2(RECORDS + 1);
  localparam int unsigned ENTRY_W = $clog2(BANKS * ROWS * 2 + CAM + 1);
  localparam int unsigned CAM_WAIT = 3;

  typedef enum logic [4:0] {
    PROC_IDLE,
    PROC_CHECK,
    PROC_TABLE,
    PROC_ADD_DONE,
    PROC_DELETE_DONE,
    PROC_CAM_FREE,
    PROC_CAM_ADD,
    PROC_CAM_SEARCH,
    PROC_CAM_CLEAR,
    PROC_SET_DEFAULT,
    PROC_COMMIT,
    PROC_RESPOND
  } proc_state_e;

  proc_state_e state;
  cmd_t command;
  rsp_t response;
  logic command_open;

  // command fields
  logic [OPCODE_W-1:0] opcode;
  logic [TUPLE_W-1:0] tuple;
  cza_action_e action;
  logic [PRIO_W-1:0] prio;
  logic [RULE_W-1:0] rule_id;
  cza_key_t key;
  cza_key_t ternary_mask;
  logic [CAM_W-1:0] command_index;
  cza_tuple_cfg_t new_tuple_cfg;
  logic [SET_W-1:0] set_id;
  cza_action_e default_action;

  cza_status_e check_status;

  // tables and counts
  cza_tuple_cfg_t [TUPLES-1:0] tuple_cfg;
  logic [TUPLES-1:0][ENTRY_W-1:0] entry_count;
  logic [15:0] table_used;
  logic [7:0] cam_used;

  // add and delete in the hash tables
  logic table_start;
  logic table_done;
  logic table_hit;
  cza_bucket_t place_bucket;
  logic place_slot;
  logic delete_released;
  logic [HASH_A_W-1:0] hash_a;
  cza_key_t masked_key;
  cza_key_t tuple_mask;
  logic table_op_valid;
  cza_bloom_index_t bloom_index;
  logic table_quiet;

  // cam
  logic cam_free_any;
  logic [CAM_W-1:0] cam_free_index;
  logic [1:0] cam_wait;
  logic [CAM_W-1:0] cam_index;
  logic cam_owned_entry;
  logic [TUPLE_W-1:0] cam_tuple;
  logic cam_released;
  logic lookup_start;
  logic lookup_busy;
  logic lookup_done;
  logic lookup_found;
  logic [CAM_W-1:0] lookup_index;
  logic lookup_owned;
  logic [TUPLE_W-1:0] lookup_tuple;
  logic lookup_released;

  // submodule wiring
  logic flip;
  logic [31:0] accepted_next;
  logic [31:0] emitted;
  logic old_drained;
  logic next_generation;
  logic append;
  cza_record_t append_record;
  logic touched_read;
  logic [INDEX_W-1:0] touched_read_index;
  cza_record_t touched_record;
  logic [COUNT_W-1:0] touched_count;
  logic touched_full;
  logic cleanup_busy;
  logic cleanup_done;
  logic [BANKS-1:0] cleanup_req_valid;
  bank_req_t [BANKS-1:0] cleanup_req;

  logic cleanup_cam_write_valid;
  cam_write_t cleanup_cam_write;
  logic cleanup_op_valid;
  logic [TUPLE_W-1:0] cleanup_op_tuple;
  cza_bloom_index_t cleanup_op_index;
  logic cleanup_default_valid;
  default_write_t cleanup_default_write;
  logic release_entry;
  logic [TUPLE_W-1:0] release_tuple;
  logic release_table;
  logic release_cam;

  logic entry_add;
  logic entry_drop;
  logic table_add;
  logic table_drop;
  logic cam_add;
  logic cam_drop;

  function automatic logic [31:0] table_location(input cza_bucket_t target, input logic slot);
    return {18'd0, target.bank, target.row, slot};
  endfunction

  assign next_generation = !generation_o;

  cza_cmd_decode #(
    .CFG(CFG),
    .cmd_t(cmd_t)
  ) u_decode (
    .command_i(command),
    .touched_full_i(touched_full),
    .tuple_busy_i(entry_count[tuple] != '0),
    .opcode_o(opcode),
    .tuple_o(tuple),
    .action_o(action),
    .prio_o(prio),
    .rule_id_o(rule_id),
    .key_o(key),
    .mask_o(ternary_mask),
    .cam_index_o(command_index),
    .tuple_cfg_o(new_tuple_cfg),
    .set_id_o(set_id),
    .default_action_o(default_action),
    .status_o(check_status)
  );

  assign cmd_ready_o = (state == PROC_IDLE) && !init_busy_i && !cleanup_busy && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= PROC_IDLE;
      command_open <= 1'b0;
      tuple_cfg <= '0;
      cam_wait <= '0;
      cam_index <= '0;
      cam_owned_entry <= '0;
      cam_released <= 1'b0;
      cam_tuple <= '0;
    end else begin
      command_open <= (cmd_valid_i && cmd_ready_o)
                      || (command_open && !(rsp_valid_o && rsp_ready_i));

      unique case (state)
        PROC_IDLE: begin
          if (cmd_valid_i && cmd_ready_o) begin
            state <= PROC_CHECK;
          end
        end

        PROC_CHECK: begin
          if (check_status != STATUS_OK) begin
            state <= PROC_RESPOND;
          end else begin
            unique case (opcode)
              OPCODE_ADD, OPCODE_DELETE: state <= PROC_TABLE;
              OPCODE_ADD_TERNARY: begin
                cam_wait <= '0;
                state <= PROC_CAM_FREE;
              end
              OPCODE_DELETE_TERNARY: state <= PROC_CAM_SEARCH;
              OPCODE_SET_TUPLE: begin
                tuple_cfg[tuple] <= new_tuple_cfg;
                state <= PROC_RESPOND;
              end
              OPCODE_SET_DEFAULT: state <= PROC_SET_DEFAULT;
              OPCODE_COMMIT: state <= PROC_COMMIT;
              default: state <= PROC_RESPOND;
            endcase
          end
        end

        PROC_TABLE: begin
          if (table_done) begin
            if (table_hit) begin
              state <= (opcode == OPCODE_ADD) ? PROC_ADD_DONE : PROC_DELETE_DONE;
            end else if (opcode == OPCODE_ADD) begin
              cam_wait <= '0;
              state <= PROC_CAM_FREE;
            end else begin
              state <= PROC_CAM_SEARCH;
            end
          end
        end

        PROC_CAM_FREE: begin
          cam_wait <= cam_wait + 1'b1;
          if (32'(cam_wait) == CAM_WAIT) begin
            state <= cam_free_any ? PROC_CAM_ADD : PROC_RESPOND;
            cam_index <= cam_free_index;
          end
        end

        PROC_CAM_SEARCH: begin
          if (lookup_done) begin
            cam_index <= lookup_index;
            cam_owned_entry <= lookup_owned;
            cam_tuple <= lookup_tuple;
            cam_released <= lookup_released;
            state <= lookup_found ? PROC_CAM_CLEAR : PROC_RESPOND;
          end
        end

        PROC_ADD_DONE, PROC_DELETE_DONE, PROC_CAM_ADD, PROC_CAM_CLEAR, PROC_SET_DEFAULT: begin
          state <= PROC_RESPOND;
        end

        PROC_COMMIT: begin
          if (table_quiet) begin
            state <= PROC_RESPOND;
          end
        end

        PROC_RESPOND: begin
          if (rsp_ready_i) begin
            state <= PROC_IDLE;
          end
        end

        default: state <= PROC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      command <= cmd_i;
    end
  end

  assign table_start = (state == PROC_CHECK) && (check_status == STATUS_OK)
                       && (opcode inside {OPCODE_ADD, OPCODE_DELETE});

  cza_table_update #(
    .CFG(CFG),
    .bank_req_t(bank_req_t),
    .bank_rsp_t(bank_rsp_t)
  ) u_table_update (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(table_start),
    .add_i(opcode == OPCODE_ADD),
    .tuple_i(tuple),
    .tuple_cfg_i(tuple_cfg[tuple]),
    .key_i(key),
    .prio_i(prio),
    .action_i(action),
    .rule_id_i(rule_id),
    .generation_i(generation_o),
    .accepted_next_i(accepted_next),
    .emitted_i(emitted),
    .done_o(table_done),
    .hit_o(table_hit),
    .bucket_o(place_bucket),
    .slot_o(place_slot),
    .released_o(delete_released),
    .hash_a_o(hash_a),
    .masked_key_o(masked_key),
    .tuple_mask_o(tuple_mask),
    .op_valid_o(table_op_valid),
    .op_ready_i(op_ready_i && !cleanup_busy),
    .op_index_o(bloom_index),
    .op_done_i(op_done_i && !cleanup_busy),
    .quiet_o(table_quiet),
    .cleanup_req_valid_i(cleanup_req_valid),
    .cleanup_req_i(cleanup_req),
    .bank_req_valid_o(bank_req_valid_o),
    .bank_req_o(bank_req_o),
    .bank_req_ready_i(bank_req_ready_i),
    .bank_rsp_valid_i(bank_rsp_valid_i),
    .bank_rsp_i(bank_rsp_i)
  );

  assign flip = (state == PROC_COMMIT) && table_quiet;

  cza_generation #(
    .CFG(CFG)
  ) u_generation (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .key_accept_i(key_accept_i),
    .key_accept_generation_i(key_accept_generation_i),
    .key_emit_i(key_emit_i),
    .key_emit_generation_i(key_emit_generation_i),
    .flip_i(flip),
    .generation_o(generation_o),
    .accepted_next_o(accepted_next),
    .emitted_o(emitted),
    .old_drained_o(old_drained)
  );

  // touched records
  always_comb begin
    append = 1'b0;
    append_record = '0;
    append_record.tuple = tuple;
    append_record.hash_a = hash_a;
    append_record.bank = place_bucket.bank;
    append_record.row = place_bucket.row;
    append_record.slot = place_slot;
    append_record.cam_index = cam_index;
    append_record.set_id = set_id;
    append_record.action = default_action;
    unique case (state)
      PROC_ADD_DONE: begin
        append = 1'b1;
        append_record.kind = RECORD_ADD_SLOT;
      end
      PROC_DELETE_DONE: begin
        append = 1'b1;
        append_record.kind = RECORD_DELETE_SLOT;
        append_record.released = delete_released;
      end
      PROC_CAM_ADD: begin
        append = 1'b1;
        append_record.kind = RECORD_ADD_CAM;
        append_record.owned = (opcode == OPCODE_ADD);
      end
      PROC_CAM_CLEAR: begin
        append = 1'b1;
        append_record.kind = RECORD_DELETE_CAM;
        append_record.owned = cam_owned_entry;
        append_record.tuple = cam_owned_entry ? cam_tuple : tuple;
        append_record.released = cam_released;
      end
      PROC_SET_DEFAULT: begin
        append = 1'b1;
        append_record.kind = RECORD_DEFAULT;
      end
      default: ;
    endcase
  end

  cza_touched_list #(
    .CFG(CFG),
    .record_t(cza_record_t)
  ) u_touched (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .append_i(append),
    .append_record_i(append_record),
    .read_i(touched_read),
    .read_index_i(touched_read_index),
    .read_record_o(touched_record),
    .clear_i(cleanup_done),
    .count_o(touched_count),
    .full_o(touched_full)
  );

  cza_cleanup #(
    .CFG(CFG),
    .bank_req_t(bank_req_t),
    .cam_write_t(cam_write_t),
    .default_write_t(default_write_t),
    .record_t(cza_record_t)
  ) u_cleanup (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(flip),
    .record_count_i(touched_count),
    .generation_i(generation_o),
    .old_drained_i(old_drained),
    .busy_o(cleanup_busy),
    .done_o(cleanup_done),
    .read_o(touched_read),
    .read_index_o(touched_read_index),
    .record_i(touched_record),
    .bank_req_valid_o(cleanup_req_valid),
    .bank_req_o(cleanup_req),
    .bank_req_ready_i(bank_req_ready_i),
    .bank_rsp_valid_i(bank_rsp_valid_i),
    .cam_write_valid_o(cleanup_cam_write_valid),
    .cam_write_o(cleanup_cam_write),
    .cam_entry_valid_i(cam_entry_valid_i),
    .op_valid_o(cleanup_op_valid),
    .op_ready_i(op_ready_i),
    .op_tuple_o(cleanup_op_tuple),
    .op_index_o(cleanup_op_index),
    .op_done_i(op_done_i && cleanup_busy),
    .default_write_valid_o(cleanup_default_valid),
    .default_write_o(cleanup_default_write),
    .release_entry_o(release_entry),
    .release_tuple_o(release_tuple),
    .release_table_o(release_table),
    .release_cam_o(release_cam)
  );

  // cam entries: lowest free one, tuple-rule scan and the delete ternary check
  assign lookup_start = ((state == PROC_TABLE) && table_done && !table_hit
                         && (opcode == OPCODE_DELETE))
                        || ((state == PROC_CHECK) && (check_status == STATUS_OK)
                            && (opcode == OPCODE_DELETE_TERNARY));

  cza_cam_lookup #(
    .CFG(CFG)
  ) u_cam_lookup (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cam_entry_valid_i(cam_entry_valid_i),
    .cam_read_index_o(cam_read_index_o),
    .cam_read_entry_i(cam_read_entry_i),
    .generation_i(generation_o),
    .free_any_o(cam_free_any),
    .free_index_o(cam_free_index),
    .start_i(lookup_start),
    .single_i(opcode == OPCODE_DELETE_TERNARY),
    .index_i(command_index),
    .tuple_i(tuple),
    .value_i(masked_key),
    .mask_i(tuple_mask),
    .rule_id_i(rule_id),
    .busy_o(lookup_busy),
    .done_o(lookup_done),
    .found_o(lookup_found),
    .found_index_o(lookup_index),
    .found_owned_o(lookup_owned),
    .found_tuple_o(lookup_tuple),
    .found_released_o(lookup_released),
    .own_i(state == PROC_CAM_ADD),
    .own_index_i(cam_index),
    .own_tuple_rule_i(opcode == OPCODE_ADD),
    .own_tuple_i(tuple)
  );

  // counting bloom ops: increments from adds, decrements from cleanup
  assign op_valid_o = cleanup_busy ? cleanup_op_valid : table_op_valid;
  assign op_increment_o = !cleanup_busy;
  assign op_tuple_o = cleanup_busy ? cleanup_op_tuple : tuple;
  assign op_index_o = cleanup_busy ? cleanup_op_index : bloom_index;

  // staging writes
  always_comb begin
    cam_write_valid_o = cleanup_cam_write_valid;
    cam_write_o = cleanup_cam_write;
    if (state == PROC_CAM_ADD) begin
      cam_write_valid_o = 1'b1;
      cam_write_o = '0;
      cam_write_o.index = cam_index;
      cam_write_o.write_entry = 1'b1;
      cam_write_o.entry.value = (opcode == OPCODE_ADD) ? masked_key : key;
      cam_write_o.entry.mask = (opcode == OPCODE_ADD) ? tuple_mask : ternary_mask;
      cam_write_o.entry.prio = prio;
      cam_write_o.entry.action = action;
      cam_write_o.entry.rule_id = rule_id;
      cam_write_o.valid[next_generation] = 1'b1;
    end else if (state == PROC_CAM_CLEAR) begin
      cam_write_valid_o = 1'b1;
      cam_write_o = '0;
      cam_write_o.index = cam_index;
      cam_write_o.valid[generation_o] = !cam_released;
    end
  end

  assign default_write_valid_o = (state == PROC_SET_DEFAULT) || cleanup_default_valid;
  assign default_write_o = cleanup_default_valid ? cleanup_default_write
                           : cza_default_field(set_id, default_action, next_generation,
                                               CFG.default_sets);

  // occupancy
  assign entry_add = (state == PROC_ADD_DONE) || ((state == PROC_CAM_ADD) && (opcode == OPCODE_ADD));
  assign entry_drop = ((state == PROC_DELETE_DONE) && delete_released)
                      || ((state == PROC_CAM_CLEAR) && cam_released && cam_owned_entry);
  assign table_add = (state == PROC_ADD_DONE);
  assign table_drop = ((state == PROC_DELETE_DONE) && delete_released) || release_table;
  assign cam_add = (state == PROC_CAM_ADD);
  assign cam_drop = ((state == PROC_CAM_CLEAR) && cam_released) || release_cam;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_count <= '0;
      table_used <= '0;
      cam_used <= '0;
    end else begin
      for (int t = 0; t < TUPLES; t++) begin
        entry_count[t] <= entry_count[t]
                          + ENTRY_W'(entry_add && (32'(tuple) == t))
                          - ENTRY_W'(entry_drop && (32'(append_record.tuple) == t))
                          - ENTRY_W'(release_entry && (32'(release_tuple) == t));
      end
      table_used <= table_used + 16'(table_add) - 16'(table_drop);
      cam_used <= cam_used + 8'(cam_add) - 8'(cam_drop);
    end
  end

  // responses
  always_ff @(posedge clk_i) begin
    if (state == PROC_CHECK) begin
      response.tag <= command.tag;
      response.status <= check_status;
      response.result <= '0;
      if (check_status == STATUS_OK && opcode == OPCODE_STATUS) begin
        response.result <= {table_used, cam_used, 6'd0, cleanup_busy, generation_o};
      end
    end
    if (state inside {PROC_ADD_DONE, PROC_DELETE_DONE}) begin
      response.result <= table_location(place_bucket, place_slot);
    end
    if (state == PROC_CAM_FREE && 32'(cam_wait) == CAM_WAIT && !cam_free_any) begin
      response.status <= STATUS_FULL;
    end
    if (state == PROC_CAM_ADD) begin
      response.result <= {(opcode == OPCODE_ADD), 25'd0, cam_index};
    end
    if (state == PROC_CAM_SEARCH && lookup_done && !lookup_found) begin
      response.status <= STATUS_NOT_FOUND;
    end
    if (state == PROC_CAM_CLEAR) begin
      response.result <= {(opcode == OPCODE_DELETE), 25'd0, cam_index};
    end
    if (flip) begin
      response.result <= accepted_next;
    end
  end

  assign rsp_valid_o = (state == PROC_RESPOND);
  assign rsp_o = response;
  assign tuple_cfg_o = tuple_cfg;

  always_comb begin
    status_o = '0;
    status_o.generation = generation_o;
    status_o.commit_pending = cleanup_busy || (state == PROC_COMMIT);
    status_o.processor_busy = (state != PROC_IDLE) || cleanup_busy;
    status_o.table_used = table_used;
    status_o.cam_used = cam_used;
    status_o.touched_used = 16'(touched_count);
  end

`ifndef SYNTHESIS
  table_done_while_waiting_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_done |-> (state == PROC_TABLE));
  flip_only_on_commit_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (generation_o != $past(generation_o)) |-> $past(flip));
  flip_when_clean_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flip |-> !cleanup_busy);
  one_response_per_command_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> command_open);
  no_command_while_open_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_o |-> !command_open);
  response_fifo_room_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o |-> rsp_ready_i);
  no_command_during_cleanup_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cleanup_busy |-> (state == PROC_IDLE) || (state == PROC_RESPOND));
  no_append_when_full_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    append |-> !touched_full);
  for (genvar t = 0; t < TUPLES; t++) begin : g_entry
    entry_count_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_drop && (32'(append_record.tuple) == t)) || (release_entry && (32'(release_tuple) == t))
        |-> (entry_count[t] != '0));
  end
  table_used_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_drop |-> (table_used != '0));
  cam_used_no_underflow_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cam_drop |-> (cam_used != '0));
  lookup_only_in_search_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_busy |-> (state == PROC_CAM_SEARCH));
  cam_write_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(cleanup_cam_write_valid && (state inside {PROC_CAM_ADD, PROC_CAM_CLEAR})));
`endif

endmodule
