module cza_table_update
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned ROWS = CFG.rows
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             start_i,
  input  logic                             add_i,
  input  logic [TUPLE_W-1:0]               tuple_i,
  input  cza_tuple_cfg_t                   tuple_cfg_i,
  input  cza_key_t                         key_i,
  input  logic [PRIO_W-1:0]                prio_i,
  input  cza_action_e                      action_i,
  input  logic [RULE_W-1:0]                rule_id_i,
  input  logic                             generation_i,
  input  logic [31:0]                      accepted_next_i,
  input  logic [31:0]                      emitted_i,
  output logic                             done_o,
  output logic                             hit_o,
  output cza_bucket_t                      bucket_o,
  output logic                             slot_o,
  output logic                             released_o,
  output logic [HASH_A_W-1:0]              hash_a_o,
  output cza_key_t                         masked_key_o,
  output cza_key_t                         tuple_mask_o,
  output logic                             op_valid_o,
  input  logic                             op_ready_i,
  output cza_bloom_index_t                 op_index_o,
  input  logic                             op_done_i,
  output logic                             quiet_o,
  input  logic [BANKS-1:0]                 cleanup_req_valid_i,
  input  bank_req_t [BANKS-1:0]            cleanup_req_i,
  output logic [BANKS-1:0]                 bank_req_valid_o,
  output bank_req_t [BANKS-1:0]            bank_req_o,
  input  logic [BANKS-1:0]                 bank_req_ready_i,
  input  logic [BANKS-1:0]                 bank_rsp_valid_i,
  input  bank_rsp_t [BANKS-1:0]            bank_rsp_i
);

  localparam logic [BANK_W-1:0] HALF = BANK_W'(BANKS / 2);

  typedef enum logic [2:0] {
    TABLE_IDLE,
    TABLE_MASK,
    TABLE_HASH,
    TABLE_BUCKETS,
    TABLE_ACCESS,
    TABLE_PLACE,
    TABLE_RELOCATE,
    TABLE_FIND
  } table_state_e;

  // what the bank accesses under way are for
  typedef enum logic [1:0] {
    ACCESS_PLACE,
    ACCESS_FIND,
    ACCESS_WRITE,
    ACCESS_CLEAR
  } access_e;

  table_state_e state;
  access_e access_return;
  logic next_generation;

  // add and delete
  cza_key_t masked_key;
  cza_key_t tuple_mask;
  logic hash_wait;
  logic [TUPLE_W-1:0] hash_tuple;
  logic [HASH_W-1:0] hash;
  logic [HASH_A_W-1:0] hash_a;
  cza_bucket_t [1:0] bucket;
  cza_bloom_index_t bloom_index;
  logic place_channel;
  logic place_slot;
  logic delete_released;
  logic [1:0][1:0] slot_free;
  logic [1:0][1:0] free_count;
  logic [1:0][1:0] slot_hit;

  // bank accesses
  logic [1:0] access_mask;
  logic [1:0] access_issued;
  logic [1:0] access_answered;
  logic access_complete;
  logic [1:0][BANK_W-1:0] access_bank;
  bank_req_t [1:0] access_req;
  logic [1:0] command_issue_valid;
  logic op_pending;
  logic op_waiting;

  logic [1:0] channel_issue_ready;
  logic [1:0] channel_rsp_valid;
  bank_rsp_t [1:0] channel_rsp;
  logic [1:0] channel_busy;

  // relocation
  logic relocation_start;
  logic relocation_busy;
  logic relocation_done;
  logic relocation_found;
  logic relocation_root;
  logic relocation_slot;
  logic relocation_issue_valid;
  logic [BANK_W-1:0] relocation_issue_bank;
  bank_req_t relocation_issue_req;

  function automatic logic [ALT_W-1:0] alternate_of(input cza_bucket_t target);
    logic [HALF_W-1:0] bank_in_half;
    bank_in_half = HALF_W'((target.bank >= HALF) ? target.bank - HALF : target.bank);
    return {bank_in_half, target.row};
  endfunction

  assign next_generation = !generation_i;

  // bucket choice: more free slots, left on a tie, slot 0 first
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < 2; s++) begin
        slot_free[c][s] = (channel_rsp[c].valid[s] == 2'b00);
        slot_hit[c][s] = channel_rsp[c].match[s] && channel_rsp[c].valid[s][next_generation];
      end
      free_count[c] = 2'(slot_free[c][0]) + 2'(slot_free[c][1]);
    end
  end

  assign access_complete = (((access_answered | channel_rsp_valid) & access_mask) == access_mask)
                           && !op_pending && !(op_waiting && !op_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= TABLE_IDLE;
      access_return <= ACCESS_PLACE;
      access_mask <= '0;
      access_issued <= '0;
      access_answered <= '0;
      op_pending <= 1'b0;
      op_waiting <= 1'b0;
      hash_wait <= 1'b0;
      hash_tuple <= '0;
      delete_released <= 1'b0;
      place_channel <= 1'b0;
      place_slot <= 1'b0;
    end else begin
      // counter op handshake
      if (op_pending && op_ready_i) begin
        op_pending <= 1'b0;
        op_waiting <= 1'b1;
      end
      if (op_waiting && op_done_i) begin
        op_waiting <= 1'b0;
      end

      unique case (state)
        TABLE_IDLE: begin
          if (start_i) begin
            state <= TABLE_MASK;
          end
        end

        TABLE_MASK: begin
          hash_tuple <= tuple_i;
          state <= TABLE_HASH;
        end

        // two cycles for the hash, and the toggle leaves hash_wait clear for the next command
        TABLE_HASH: begin
          hash_wait <= !hash_wait;
          if (hash_wait) begin
            state <= TABLE_BUCKETS;
          end
        end

        TABLE_BUCKETS: begin
          access_mask <= 2'b11;
          access_issued <= '0;
          access_answered <= '0;
          access_return <= add_i ? ACCESS_PLACE : ACCESS_FIND;
          state <= TABLE_ACCESS;
        end

        TABLE_ACCESS: begin
          access_issued <= access_issued | (command_issue_valid & channel_issue_ready);
          access_answered <= access_answered | (access_mask & channel_rsp_valid);
          if (access_complete) begin
            access_mask <= '0;
            unique case (access_return)
              ACCESS_PLACE: state <= TABLE_PLACE;
              ACCESS_FIND: state <= TABLE_FIND;
              default: state <= TABLE_IDLE;
            endcase
          end
        end

        TABLE_PLACE: begin
          if ((free_count[0] != '0) || (free_count[1] != '0)) begin
            place_channel <= (free_count[1] > free_count[0]);
            place_slot <= (free_count[1] > free_count[0]) ? !slot_free[1][0] : !slot_free[0][0];
            op_pending <= 1'b1;
            access_mask <= (free_count[1] > free_count[0]) ? 2'b10 : 2'b01;
            access_issued <= '0;
            access_answered <= '0;
            access_return <= ACCESS_WRITE;
            state <= TABLE_ACCESS;
          end else begin
            state <= TABLE_RELOCATE;
          end
        end

        TABLE_RELOCATE: begin
          if (relocation_done) begin
            if (relocation_found) begin
              place_channel <= relocation_root;
              place_slot <= relocation_slot;
              op_pending <= 1'b1;
              access_mask <= relocation_root ? 2'b10 : 2'b01;
              access_issued <= '0;
              access_answered <= '0;
              access_return <= ACCESS_WRITE;
              state <= TABLE_ACCESS;
            end else begin
              state <= TABLE_IDLE;
            end
          end
        end

        TABLE_FIND: begin
          if (|slot_hit) begin
            place_channel <= !(|slot_hit[0]);
            place_slot <= (|slot_hit[0]) ? !slot_hit[0][0] : !slot_hit[1][0];
            delete_released <= (|slot_hit[0])
                               ? !channel_rsp[0].valid[!slot_hit[0][0]][generation_i]
                               : !channel_rsp[1].valid[!slot_hit[1][0]][generation_i];
            access_mask <= (|slot_hit[0]) ? 2'b01 : 2'b10;
            access_issued <= '0;
            access_answered <= '0;
            access_return <= ACCESS_CLEAR;
            state <= TABLE_ACCESS;
          end else begin
            state <= TABLE_IDLE;
          end
        end

        default: state <= TABLE_IDLE;
      endcase
    end
  end

  // outcome: placed or cleared, or no room or no match
  always_comb begin
    done_o = 1'b0;
    hit_o = 1'b0;
    unique case (state)
      TABLE_ACCESS: begin
        done_o = access_complete && (access_return inside {ACCESS_WRITE, ACCESS_CLEAR});
        hit_o = 1'b1;
      end
      TABLE_RELOCATE: begin
        done_o = relocation_done && !relocation_found;
      end
      TABLE_FIND: begin
        done_o = !(|slot_hit);
      end
      default: ;
    endcase
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    if (state == TABLE_MASK) begin
      masked_key <= cza_mask_key(key_i, tuple_cfg_i);
      tuple_mask <= cza_tuple_mask(tuple_cfg_i);
    end
    if (state == TABLE_BUCKETS) begin
      hash_a <= hash[HASH_A_W-1:0];
      bloom_index <= cza_bloom_index(hash[HASH_A_W-1:0], CFG.bloom_words);
      {bucket[0], bucket[1]} <= cza_buckets(hash[HASH_W-1:HASH_A_W], BANKS, ROWS);
    end
  end

  // bank requests
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      command_issue_valid[c] = (state == TABLE_ACCESS) && access_mask[c] && !access_issued[c];
      access_bank[c] = bucket[c].bank;
      access_req[c] = '0;
      access_req[c].row = bucket[c].row;
      access_req[c].generation = generation_i;
      access_req[c].data.key = masked_key;
      access_req[c].data.tuple = tuple_i;
      access_req[c].data.rule_id = rule_id_i;
      access_req[c].slot = place_slot;
      if (access_return == ACCESS_WRITE) begin
        access_req[c].op = BANK_OP_WRITE;
        access_req[c].valid[generation_i] = 1'b0;
        access_req[c].valid[next_generation] = 1'b1;
        access_req[c].data.prio = prio_i;
        access_req[c].data.action = action_i;
        access_req[c].data.alternate = alternate_of(bucket[1-c]);
      end else if (access_return == ACCESS_CLEAR) begin
        access_req[c].op = BANK_OP_VALID_WRITE;
        access_req[c].valid[generation_i] = !delete_released;
        access_req[c].valid[next_generation] = 1'b0;
      end else begin
        access_req[c].op = BANK_OP_SEARCH;
      end
    end
  end

  cza_bank_port #(
    .CFG(CFG),
    .bank_req_t(bank_req_t),
    .bank_rsp_t(bank_rsp_t)
  ) u_bank_port (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .relocation_select_i(relocation_busy),
    .command_valid_i(command_issue_valid),
    .command_bank_i(access_bank),
    .command_req_i(access_req),
    .relocation_valid_i(relocation_issue_valid),
    .relocation_bank_i(relocation_issue_bank),
    .relocation_req_i(relocation_issue_req),
    .cleanup_valid_i(cleanup_req_valid_i),
    .cleanup_req_i(cleanup_req_i),
    .ready_o(channel_issue_ready),
    .rsp_valid_o(channel_rsp_valid),
    .rsp_o(channel_rsp),
    .busy_o(channel_busy),
    .bank_req_valid_o(bank_req_valid_o),
    .bank_req_o(bank_req_o),
    .bank_req_ready_i(bank_req_ready_i),
    .bank_rsp_valid_i(bank_rsp_valid_i),
    .bank_rsp_i(bank_rsp_i)
  );

  cza_h3_unit #(
    .CFG(CFG)
  ) u_hash (
    .clk_i(clk_i),
    .masked_key_i(masked_key),
    .tuple_i(hash_tuple),
    .hash_o(hash)
  );

  assign relocation_start = (state == TABLE_PLACE) && (free_count[0] == '0)
                            && (free_count[1] == '0);

  cza_relocation #(
    .CFG(CFG),
    .bank_req_t(bank_req_t),
    .bank_rsp_t(bank_rsp_t)
  ) u_relocation (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(relocation_start),
    .root_bucket_i(bucket),
    .root_valid_i({channel_rsp[1].valid, channel_rsp[0].valid}),
    .root_alternate_i({channel_rsp[1].alternate, channel_rsp[0].alternate}),
    .busy_o(relocation_busy),
    .done_o(relocation_done),
    .found_o(relocation_found),
    .root_o(relocation_root),
    .slot_o(relocation_slot),
    .issue_valid_o(relocation_issue_valid),
    .issue_ready_i(channel_issue_ready[0]),
    .issue_bank_o(relocation_issue_bank),
    .issue_req_o(relocation_issue_req),
    .rsp_valid_i(channel_rsp_valid[0]),
    .rsp_i(channel_rsp[0]),
    .accepted_next_i(accepted_next_i),
    .emitted_i(emitted_i)
  );

  assign bucket_o = bucket[place_channel];
  assign slot_o = place_slot;
  assign released_o = delete_released;
  assign hash_a_o = hash_a;
  assign masked_key_o = masked_key;
  assign tuple_mask_o = tuple_mask;
  assign op_valid_o = op_pending;
  assign op_index_o = bloom_index;
  assign quiet_o = (channel_busy == '0) && !op_pending && !op_waiting;

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state == TABLE_IDLE));
  relocation_while_placing_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    relocation_busy |-> (state == TABLE_RELOCATE));
  op_done_answers_op_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_done_i |-> op_waiting);
`endif

endmodule
