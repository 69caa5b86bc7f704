package cza_ct_bank_pkg;

  import cza_ct_pkg::*;

  localparam int unsigned RESIDENTS = WAYS * SLOTS;
  localparam int unsigned RESIDENT_W = $clog2(RESIDENTS);

  // operation kinds in the bank pipeline
  typedef enum logic [1:0] {
    KIND_PACKET = 2'd0,
    KIND_SCAN = 2'd1,
    KIND_COMMAND = 2'd2
  } cza_ct_kind_e;

  // source of the rows in the update stage
  typedef enum logic [1:0] {
    SOURCE_RAM = 2'd0,
    SOURCE_WRITE = 2'd1,
    SOURCE_LAST = 2'd2
  } cza_ct_source_e;

  typedef struct packed {
    cza_ct_kind_e kind;
    cza_ct_maint_op_e command;
    logic [SEQ_W-1:0] seq;
    cza_ct_key_t key;
    logic swapped;
    cza_ct_flags_t flags;
    logic commit;
    logic [MARK_W-1:0] mark;
    logic [ROW_W-1:0] row0;
    logic [ROW_W-1:0] row1;
    logic way;
    logic [SLOT_W-1:0] slot;
    cza_ct_state_e state;
    logic established;
    logic zone_only;
    logic [ZONE_W-1:0] zone;
    cza_ct_source_e source;
  } cza_ct_op_t;

  typedef cza_ct_row_t [WAYS-1:0] cza_ct_pair_t;

  // where the key of an operation sits after it
  typedef struct packed {
    logic present;
    logic way;
    logic [SLOT_W-1:0] slot;
  } cza_ct_location_t;

  // relocation steps
  typedef enum logic [3:0] {
    STEP_IDLE = 4'd0,
    STEP_FLAGS = 4'd1,
    STEP_SEARCH = 4'd2,
    STEP_CHOOSE = 4'd3,
    STEP_DEEP = 4'd4,
    STEP_PICK = 4'd5,
    STEP_PATH = 4'd6,
    STEP_FETCH = 4'd7,
    STEP_PLACE = 4'd8,
    STEP_NEAR = 4'd9,
    STEP_FAR = 4'd10
  } cza_ct_relocate_step_e;

  // the fields of an entry that its event carries
  typedef struct packed {
    cza_ct_key_t key;
    logic orientation;
    cza_ct_state_e state;
    logic [MARK_W-1:0] mark;
  } cza_ct_event_entry_t;

  // helper functions take whole structs and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] ct_op_row(input cza_ct_op_t op, input logic way);
    if (op.kind == KIND_PACKET
        || (op.kind == KIND_COMMAND && op.command inside {MAINT_INSERT, MAINT_DELETE,
                                                          MAINT_LOOKUP, MAINT_SET_MARK})) begin
      return way ? op.row1 : op.row0;
    end
    return op.row0;
  endfunction

  function automatic logic ct_has_key(input cza_ct_op_t op);
    return op.kind == KIND_PACKET
           || (op.kind == KIND_COMMAND && op.command inside {MAINT_INSERT, MAINT_DELETE,
                                                             MAINT_LOOKUP, MAINT_SET_MARK});
  endfunction

  function automatic logic [SLOTS-1:0] ct_valid_bits(input cza_ct_row_t row);
    logic [SLOTS-1:0] bits;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      bits[s] = row[s].valid;
    end
    return bits;
  endfunction

  function automatic logic [SLOT_W-1:0] ct_lowest_free(input cza_ct_row_t row);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!row[s].valid) begin
        slot = SLOT_W'(s);
      end
    end
    return slot;
  endfunction

  function automatic logic [SLOT_W:0] ct_free_count(input cza_ct_row_t row);
    logic [SLOT_W:0] count;
    count = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      count = count + (SLOT_W + 1)'(!row[s].valid);
    end
    return count;
  endfunction

  // age strictly above the timeout of the entry's class
  function automatic logic ct_past_timeout(input cza_ct_entry_t entry,
                                           input logic [TICK_W-1:0] tick,
                                           input cza_ct_timeouts_t timeouts);
    logic [TICK_W-1:0] age;
    age = tick - entry.last_seen;
    return entry.valid && (age > timeouts[ct_timeout_class(entry.key.protocol, entry.state)]);
  endfunction

  function automatic logic ct_flush_match(input cza_ct_entry_t entry, input cza_ct_flush_t flush);
    return entry.valid && flush.active && (!flush.zone_only || entry.key.zone == flush.zone);
  endfunction

  // every slot of a row pair tested at once
  function automatic logic [WAYS-1:0][SLOTS-1:0] ct_pair_expired(
      input cza_ct_pair_t pair, input logic [TICK_W-1:0] tick, input cza_ct_timeouts_t timeouts);
    logic [WAYS-1:0][SLOTS-1:0] expired;
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        expired[w][s] = ct_past_timeout(pair[w][s], tick, timeouts);
      end
    end
    return expired;
  endfunction

  function automatic logic [WAYS-1:0][SLOTS-1:0] ct_pair_flush_match(input cza_ct_pair_t pair,
                                                                     input cza_ct_flush_t flush);
    logic [WAYS-1:0][SLOTS-1:0] matched;
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        matched[w][s] = ct_flush_match(pair[w][s], flush);
      end
    end
    return matched;
  endfunction

  function automatic cza_ct_event_entry_t ct_event_entry(input cza_ct_entry_t entry);
    return '{key: entry.key, orientation: entry.orientation, state: entry.state,
             mark: entry.mark};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
