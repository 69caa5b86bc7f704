package cza_pkg;

  // configuration
  typedef struct packed {
    int unsigned tuples;
    int unsigned banks;
    int unsigned rows;
    int unsigned cam_entries;
    int unsigned bloom_words;
    int unsigned queue_depth;
    int unsigned reorder_entries;
    int unsigned update_interval;
    int unsigned touched_records;
    int unsigned relocation_depth;
    int unsigned default_sets;
    int unsigned cmd_fifo_words;
    int unsigned rsp_fifo_entries;
  } cza_cfg_t;

  localparam cza_cfg_t CZA_CFG_SHIPPED = '{
    tuples: 32,
    banks: 16,
    rows: 512,
    cam_entries: 64,
    bloom_words: 128,
    queue_depth: 8,
    reorder_entries: 64,
    update_interval: 16,
    touched_records: 512,
    relocation_depth: 3,
    default_sets: 4096,
    cmd_fifo_words: 64,
    rsp_fifo_entries: 16
  };

  localparam cza_cfg_t CZA_CFG_PROOF = '{
    tuples: 4,
    banks: 2,
    rows: 8,
    cam_entries: 4,
    bloom_words: 8,
    queue_depth: 8,
    reorder_entries: 64,
    update_interval: 16,
    touched_records: 16,
    relocation_depth: 1,
    default_sets: 4,
    cmd_fifo_words: 32,
    rsp_fifo_entries: 4
  };

  // field widths, sized for the largest build
  localparam int unsigned MAX_TUPLES = 32;
  localparam int unsigned MAX_BANKS = 16;
  localparam int unsigned MAX_CAM = 64;
  localparam int unsigned TUPLE_W = 5;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned HALF_W = 3;
  localparam int unsigned ROW_W = 9;
  localparam int unsigned ALT_W = HALF_W + ROW_W;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned CAM_W = 6;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned BIT_W = 6;
  localparam int unsigned BLOOM_BITS = 64;
  localparam int unsigned SET_W = 12;
  localparam int unsigned PRIO_W = 16;
  localparam int unsigned RULE_W = 20;
  localparam int unsigned ACTION_W = 2;
  localparam int unsigned RANK_W = 1 + PRIO_W + RULE_W;
  localparam int unsigned HASH_A_W = 22;
  localparam int unsigned HASH_B_W = 30;
  localparam int unsigned HASH_W = HASH_A_W + HASH_B_W;
  localparam int unsigned SELECT_W = 6;
  localparam int unsigned COUNTER_W = 4;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned OPCODE_W = 8;
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned MAX_PAYLOAD = 22;
  localparam int unsigned KEY_WORDS = 10;

  // keys allowed between acceptance and the end of their dispatch
  localparam int unsigned KEY_CREDITS = 8;

  // key and tuple
  typedef struct packed {
    logic [SET_W-1:0] set_id;
    logic direction;
    logic family;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [7:0] protocol;
    logic [15:0] src_port;
    logic [15:0] dst_port;
  } cza_key_t;

  localparam int unsigned KEY_W = $bits(cza_key_t);

  typedef struct packed {
    logic [7:0] src_len;
    logic [7:0] dst_len;
    logic [4:0] src_port_len;
    logic [4:0] dst_port_len;
    logic protocol_match;
  } cza_tuple_cfg_t;

  typedef enum logic [ACTION_W-1:0] {
    ACTION_ALLOW = 2'd0,
    ACTION_DENY = 2'd1,
    ACTION_LOG = 2'd2,
    ACTION_RESERVED = 2'd3
  } cza_action_e;

  typedef struct packed {
    logic hit;
    cza_action_e action;
    logic [PRIO_W-1:0] prio;
    logic [RULE_W-1:0] rule_id;
  } cza_result_t;

  // key with its pipeline tag
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic generation;
    cza_key_t key;
  } cza_key_tag_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
  } cza_bucket_t;

  typedef struct packed {
    cza_bucket_t left;
    cza_bucket_t right;
  } cza_bucket_pair_t;

  // slot contents, 365 bits
  typedef struct packed {
    cza_key_t key;
    logic [TUPLE_W-1:0] tuple;
    logic [PRIO_W-1:0] prio;
    cza_action_e action;
    logic [RULE_W-1:0] rule_id;
    logic [ALT_W-1:0] alternate;
  } cza_slot_t;

  // probe from the dispatcher to one bank
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic generation;
    logic last;
    logic [TUPLE_W-1:0] tuple;
    cza_tuple_cfg_t tuple_cfg;
    logic [ROW_W-1:0] row;
    cza_key_t key;
  } cza_probe_t;

  // update access to one bank
  typedef enum logic [2:0] {
    BANK_OP_SEARCH = 3'd0,
    BANK_OP_READ = 3'd1,
    BANK_OP_WRITE = 3'd2,
    BANK_OP_VALID_WRITE = 3'd3,
    BANK_OP_SETTLE = 3'd4
  } cza_bank_op_e;

  typedef struct packed {
    cza_bank_op_e op;
    logic [ROW_W-1:0] row;
    logic slot;
    logic [1:0] valid;
    logic generation;
    cza_slot_t data;
  } cza_bank_req_t;

  typedef struct packed {
    cza_bank_op_e op;
    logic [1:0][1:0] valid;
    logic [1:0] match;
    logic [1:0][ALT_W-1:0] alternate;
    cza_slot_t data;
  } cza_bank_rsp_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cza_result_t result;
  } cza_bank_result_t;

  // overflow cam
  typedef struct packed {
    cza_key_t value;
    cza_key_t mask;
    logic [PRIO_W-1:0] prio;
    cza_action_e action;
    logic [RULE_W-1:0] rule_id;
  } cza_cam_entry_t;

  typedef struct packed {
    logic [CAM_W-1:0] index;
    logic write_entry;
    cza_cam_entry_t entry;
    logic [1:0] valid;
  } cza_cam_write_t;

  // register-file writes from the update engine
  typedef struct packed {
    logic [TUPLE_W-1:0] tuple;
    logic [WORD_W-1:0] word;
    logic [BLOOM_BITS-1:0] data;
    logic [BLOOM_BITS-1:0] mask;
  } cza_bloom_write_t;

  typedef struct packed {
    logic generation;
    logic [WORD_W-1:0] word;
    logic [63:0] data;
    logic [63:0] mask;
  } cza_default_write_t;

  // commands and responses
  typedef enum logic [OPCODE_W-1:0] {
    OPCODE_ADD = 8'h01,
    OPCODE_ADD_TERNARY = 8'h02,
    OPCODE_DELETE = 8'h03,
    OPCODE_DELETE_TERNARY = 8'h04,
    OPCODE_SET_TUPLE = 8'h05,
    OPCODE_SET_DEFAULT = 8'h06,
    OPCODE_COMMIT = 8'h07,
    OPCODE_STATUS = 8'h08
  } cza_opcode_e;

  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK = 8'h00,
    STATUS_BAD_OPCODE = 8'h01,
    STATUS_BAD_LENGTH = 8'h02,
    STATUS_BAD_ARGUMENT = 8'h03,
    STATUS_FULL = 8'h04,
    STATUS_TRANSACTION_FULL = 8'h05,
    STATUS_NOT_FOUND = 8'h06,
    STATUS_TUPLE_BUSY = 8'h07,
    STATUS_ABORTED = 8'h08
  } cza_status_e;

  // framing is OK, or ABORTED or BAD_LENGTH when the parser already knows the answer
  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [LENGTH_W-1:0] length;
    logic [TAG_W-1:0] tag;
    cza_status_e framing;
    logic [MAX_PAYLOAD-1:0][31:0] payload;
  } cza_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cza_status_e status;
    logic [31:0] result;
  } cza_rsp_t;

  // helper functions take whole words and structs and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // engine state for the register block
  typedef struct packed {
    logic init_busy;
    logic [15:0] init_progress;
    logic generation;
    logic commit_pending;
    logic processor_busy;
    logic [15:0] table_used;
    logic [7:0] cam_used;
    logic [15:0] touched_used;
  } cza_engine_status_t;

  // axi4-lite
  localparam int unsigned AXIL_ADDR_W = 12;

  typedef enum logic [1:0] {
    AXIL_OKAY = 2'b00,
    AXIL_SLVERR = 2'b10
  } cza_axil_resp_e;

  typedef struct packed {
    logic aw_valid;
    logic [AXIL_ADDR_W-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic w_valid;
    logic [31:0] w_data;
    logic [3:0] w_strb;
    logic b_ready;
    logic ar_valid;
    logic [AXIL_ADDR_W-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic r_ready;
  } cza_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    cza_axil_resp_e b_resp;
    logic ar_ready;
    logic r_valid;
    logic [31:0] r_data;
    cza_axil_resp_e r_resp;
  } cza_axil_rsp_t;

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG0 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG1 = 12'h00c;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STICKY = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_HEADER = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_DATA = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_FREE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RSP_HEAD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RSP_RESULT = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_RSP_LEVEL = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_USED = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAM_USED = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_TOUCHED_USED = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_KEYS = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_RESULTS = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_HITS = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAM_HITS = 12'h08c;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROBES = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_FALSE_PROBES = 12'h094;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXTRA_READS = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMANDS = 12'h09c;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERRORS = 12'h0a0;
  localparam logic [31:0] ID_VALUE = 32'h435a_4143;
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd0;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // prefix masks
  function automatic logic [127:0] cza_prefix128(input logic [7:0] length);
    logic [127:0] mask;
    for (int i = 0; i < 128; i++) begin
      mask[127-i] = (i < int'(length));
    end
    return mask;
  endfunction

  function automatic logic [15:0] cza_prefix16(input logic [4:0] length);
    logic [15:0] mask;
    for (int i = 0; i < 16; i++) begin
      mask[15-i] = (i < int'(length));
    end
    return mask;
  endfunction

  function automatic cza_key_t cza_tuple_mask(input cza_tuple_cfg_t cfg);
    cza_key_t mask;
    mask.set_id = '1;
    mask.direction = 1'b1;
    mask.family = 1'b1;
    mask.src_addr = cza_prefix128(cfg.src_len);
    mask.dst_addr = cza_prefix128(cfg.dst_len);
    mask.protocol = {8{cfg.protocol_match}};
    mask.src_port = cza_prefix16(cfg.src_port_len);
    mask.dst_port = cza_prefix16(cfg.dst_port_len);
    return mask;
  endfunction

  function automatic cza_key_t cza_mask_key(input cza_key_t key, input cza_tuple_cfg_t cfg);
    return key & cza_tuple_mask(cfg);
  endfunction

  // h3 matrix and tuple constants from splitmix64
  localparam logic [63:0] H3_SEED = 64'h0123_4567_89ab_cdef;

  typedef logic [KEY_W-1:0][HASH_W-1:0] cza_h3_matrix_t;
  typedef logic [MAX_TUPLES-1:0][HASH_W-1:0] cza_h3_constants_t;

  function automatic logic [63:0] cza_splitmix64(input logic [63:0] state);
    logic [63:0] z;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [HASH_W-1:0] cza_h3_word(input int unsigned index);
    logic [63:0] value;
    value = cza_splitmix64(H3_SEED + 64'h9e37_79b9_7f4a_7c15 * 64'(index + 1));
    return {value[61:32], value[21:0]};
  endfunction

  function automatic cza_h3_matrix_t cza_h3_matrix();
    cza_h3_matrix_t matrix;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      matrix[i] = cza_h3_word(i);
    end
    return matrix;
  endfunction

  function automatic cza_h3_constants_t cza_h3_constants();
    cza_h3_constants_t constants;
    for (int unsigned t = 0; t < MAX_TUPLES; t++) begin
      constants[t] = cza_h3_word(KEY_W + t);
    end
    return constants;
  endfunction

  localparam cza_h3_matrix_t H3_MATRIX = cza_h3_matrix();
  localparam cza_h3_constants_t H3_CONSTANTS = cza_h3_constants();

  // hash of an already masked key; bits [21:0] are hash a, [51:22] hash b
  function automatic logic [HASH_W-1:0] cza_h3(input cza_key_t masked, input logic [TUPLE_W-1:0] tuple);
    logic [HASH_W-1:0] hash;
    hash = H3_CONSTANTS[tuple];
    for (int unsigned i = 0; i < KEY_W; i++) begin
      if (masked[i]) begin
        hash ^= H3_MATRIX[i];
      end
    end
    return hash;
  endfunction

  // bloom word and bit positions from hash a
  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic [2:0][BIT_W-1:0] position;
  } cza_bloom_index_t;

  function automatic cza_bloom_index_t cza_bloom_index(input logic [HASH_A_W-1:0] hash_a,
                                                       input int unsigned bloom_words);
    cza_bloom_index_t index;
    index.word = hash_a[WORD_W-1:0] & WORD_W'(bloom_words - 1);
    index.position[0] = hash_a[12:7];
    index.position[1] = hash_a[12:7] ^ {hash_a[17:13], 1'b1};
    index.position[2] = hash_a[12:7] ^ {hash_a[21:18], 2'b10};
    return index;
  endfunction

  function automatic logic [BLOOM_BITS-1:0] cza_bloom_bits(input cza_bloom_index_t index);
    logic [BLOOM_BITS-1:0] bits;
    bits = '0;
    for (int p = 0; p < 3; p++) begin
      bits[index.position[p]] = 1'b1;
    end
    return bits;
  endfunction

  // d-left buckets from hash b; the bank within a half is a multiply-shift range reduction
  function automatic logic [HALF_W-1:0] cza_bank_in_half(input logic [SELECT_W-1:0] select,
                                                         input int unsigned banks);
    logic [SELECT_W+HALF_W:0] product;
    product = (SELECT_W + HALF_W + 1)'(select) * (SELECT_W + HALF_W + 1)'(banks / 2);
    return product[SELECT_W+:HALF_W];
  endfunction

  function automatic cza_bucket_pair_t cza_buckets(input logic [HASH_B_W-1:0] hash_b,
                                                   input int unsigned banks,
                                                   input int unsigned rows);
    cza_bucket_pair_t pair;
    pair.left.bank = BANK_W'(cza_bank_in_half(hash_b[5:0], banks));
    pair.left.row = hash_b[14:6] & ROW_W'(rows - 1);
    pair.right.bank = BANK_W'(cza_bank_in_half(hash_b[20:15], banks)) + BANK_W'(banks / 2);
    pair.right.row = hash_b[29:21] & ROW_W'(rows - 1);
    return pair;
  endfunction

  // rank: hit first, then priority, then the lower rule id
  function automatic logic [RANK_W-1:0] cza_rank(input cza_result_t result);
    return {result.hit, result.prio, ~result.rule_id};
  endfunction

  function automatic int unsigned cza_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
