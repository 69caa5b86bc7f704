package cza_update_pkg;

  import cza_pkg::*;

  // touched-list record kinds
  typedef enum logic [2:0] {
    RECORD_ADD_SLOT = 3'd0,
    RECORD_DELETE_SLOT = 3'd1,
    RECORD_ADD_CAM = 3'd2,
    RECORD_DELETE_CAM = 3'd3,
    RECORD_DEFAULT = 3'd4
  } cza_record_kind_e;

  // released: the delete freed its entry at once, so cleanup leaves the occupancy counts alone
  // owned: the cam entry holds a tuple rule of the given tuple
  typedef struct packed {
    cza_record_kind_e kind;
    logic released;
    logic owned;
    logic [TUPLE_W-1:0] tuple;
    logic [HASH_A_W-1:0] hash_a;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic slot;
    logic [CAM_W-1:0] cam_index;
    logic [SET_W-1:0] set_id;
    cza_action_e action;
  } cza_record_t;

  // lookup events for the status counters, one bit per bank of the largest build
  typedef struct packed {
    logic key_accept;
    logic result_taken;
    logic result_hit;
    logic cam_valid;
    logic cam_hit;
    logic [MAX_BANKS-1:0] probe_valid;
    logic [MAX_BANKS-1:0] probe_match;
  } cza_count_events_t;

  // one set's field of the default table
  function automatic cza_default_write_t cza_default_field(input logic [SET_W-1:0] set_id,
                                                          input cza_action_e action,
                                                          input logic generation,
                                                          input int unsigned sets);
    cza_default_write_t write;
    logic [SET_W-1:0] set_index;
    set_index = set_id & SET_W'(sets - 1);
    write.generation = generation;
    write.word = WORD_W'(set_index >> 5);
    write.data = {32{action}};
    write.mask = 64'h3 << {set_index[4:0], 1'b0};
    return write;
  endfunction

endpackage
