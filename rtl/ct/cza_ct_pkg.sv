package cza_ct_pkg;

  // configuration
  typedef struct packed {
    int unsigned banks;
    int unsigned rows;
    int unsigned queue_depth;
    int unsigned inflight;
    int unsigned result_fifo_depth;
    int unsigned event_buffer_depth;
    int unsigned event_fifo_entries;
    int unsigned cmd_fifo_words;
    int unsigned rsp_fifo_words;
  } cza_ct_cfg_t;

  localparam cza_ct_cfg_t CT_CFG_SHIPPED = '{
    banks: 8,
    rows: 256,
    queue_depth: 8,
    inflight: 64,
    result_fifo_depth: 8,
    event_buffer_depth: 8,
    event_fifo_entries: 64,
    cmd_fifo_words: 64,
    rsp_fifo_words: 64
  };

  localparam cza_ct_cfg_t CT_CFG_PROOF = '{
    banks: 2,
    rows: 4,
    queue_depth: 8,
    inflight: 16,
    result_fifo_depth: 4,
    event_buffer_depth: 8,
    event_fifo_entries: 4,
    cmd_fifo_words: 16,
    rsp_fifo_words: 16
  };

  // fixed geometry
  localparam int unsigned WAYS = 2;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned TIMEOUT_CLASSES = 16;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned MAINT_INTERVAL = 64;

  // field widths, sized for the largest build
  localparam int unsigned MAX_BANKS = 16;
  localparam int unsigned MAX_ROWS = 512;
  localparam int unsigned MAX_INFLIGHT = 64;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned ROW_W = 9;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned ZONE_W = 16;
  localparam int unsigned MARK_W = 32;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned HASH_W = 22;
  localparam int unsigned OPCODE_W = 8;
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned KEY_WORDS = 10;
  localparam int unsigned MAX_PAYLOAD = 12;
  localparam int unsigned MAX_RESULT_WORDS = 12;
  localparam logic [7:0] PROTOCOL_ICMP = 8'd1;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam logic [7:0] PROTOCOL_ICMPV6 = 8'd58;

  // request and canonical key
  typedef struct packed {
    logic syn;
    logic ack;
    logic fin;
    logic rst;
  } cza_ct_flags_t;

  typedef struct packed {
    logic [ZONE_W-1:0] zone;
    logic family;
    logic [7:0] protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    cza_ct_flags_t flags;
    logic commit;
    logic [MARK_W-1:0] mark;
  } cza_ct_req_t;

  typedef struct packed {
    logic [ZONE_W-1:0] zone;
    logic family;
    logic [7:0] protocol;
    logic [127:0] addr_lo;
    logic [127:0] addr_hi;
    logic [15:0] port_lo;
    logic [15:0] port_hi;
  } cza_ct_key_t;

  localparam int unsigned KEY_W = $bits(cza_ct_key_t);

  // protocol state, in the order of the timeout classes of tcp
  typedef enum logic [3:0] {
    STATE_NONE = 4'd0,
    STATE_SYN_SENT = 4'd1,
    STATE_SYN_SENT2 = 4'd2,
    STATE_SYN_RECV = 4'd3,
    STATE_ESTABLISHED = 4'd4,
    STATE_FIN_WAIT = 4'd5,
    STATE_CLOSE_WAIT = 4'd6,
    STATE_LAST_ACK = 4'd7,
    STATE_TIME_WAIT = 4'd8,
    STATE_CLOSE = 4'd9,
    STATE_UNREPLIED = 4'd10,
    STATE_REPLIED = 4'd11
  } cza_ct_state_e;

  typedef enum logic [2:0] {
    CLASS_SYN = 3'd0,
    CLASS_SYN_ACK = 3'd1,
    CLASS_FIN = 3'd2,
    CLASS_ACK = 3'd3,
    CLASS_RST = 3'd4,
    CLASS_NONE = 3'd5
  } cza_ct_flag_class_e;

  // handle of a slot
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic way;
    logic [ROW_W-1:0] row;
    logic [SLOT_W-1:0] slot;
  } cza_ct_handle_t;

  // stored entry, 377 bits; a row holds SLOTS of them and is written whole
  typedef struct packed {
    logic valid;
    cza_ct_key_t key;
    logic orientation;
    logic [ROW_W-1:0] alternate;
    cza_ct_state_e state;
    logic established;
    logic [TICK_W-1:0] last_seen;
    logic [MARK_W-1:0] mark;
  } cza_ct_entry_t;

  localparam int unsigned ENTRY_W = $bits(cza_ct_entry_t);

  typedef cza_ct_entry_t [SLOTS-1:0] cza_ct_row_t;

  localparam int unsigned ROW_DATA_W = $bits(cza_ct_row_t);

  // result
  typedef enum logic [2:0] {
    RESULT_HIT = 3'd0,
    RESULT_CREATED = 3'd1,
    RESULT_MISS = 3'd2,
    RESULT_FULL = 3'd3,
    RESULT_INVALID = 3'd4
  } cza_ct_result_status_e;

  typedef struct packed {
    cza_ct_result_status_e status;
    logic reply;
    cza_ct_handle_t handle;
    cza_ct_state_e state;
    logic established;
    logic [MARK_W-1:0] mark;
  } cza_ct_result_t;

  // event
  typedef enum logic [1:0] {
    EVENT_CREATE = 2'd0,
    EVENT_EXPIRE = 2'd1
  } cza_ct_event_kind_e;

  localparam int unsigned EVENT_KINDS = 2;

  typedef struct packed {
    cza_ct_event_kind_e kind;
    cza_ct_handle_t handle;
    cza_ct_key_t key;
    logic orientation;
    cza_ct_state_e state;
    logic [MARK_W-1:0] mark;
  } cza_ct_event_t;

  // request after key intake
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cza_ct_key_t key;
    logic swapped;
    cza_ct_flags_t flags;
    logic commit;
    logic [MARK_W-1:0] mark;
  } cza_ct_canon_t;

  // request after the hash, as queued for its bank
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cza_ct_key_t key;
    logic swapped;
    cza_ct_flags_t flags;
    logic commit;
    logic [MARK_W-1:0] mark;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row0;
    logic [ROW_W-1:0] row1;
  } cza_ct_packet_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cza_ct_result_t result;
  } cza_ct_bank_result_t;

  // maintenance operations of a bank, from the command processor
  typedef enum logic [2:0] {
    MAINT_INSERT = 3'd0,
    MAINT_DELETE = 3'd1,
    MAINT_LOOKUP = 3'd2,
    MAINT_READ = 3'd3,
    MAINT_SET_MARK = 3'd4,
    MAINT_FLUSH_ROW = 3'd5
  } cza_ct_maint_op_e;

  typedef struct packed {
    cza_ct_maint_op_e op;
    cza_ct_key_t key;
    logic orientation;
    logic [ROW_W-1:0] row0;
    logic [ROW_W-1:0] row1;
    logic way;
    logic [SLOT_W-1:0] slot;
    cza_ct_state_e state;
    logic established;
    logic [MARK_W-1:0] mark;
    logic zone_only;
    logic [ZONE_W-1:0] zone;
  } cza_ct_maint_req_t;

  typedef enum logic [1:0] {
    MAINT_OK = 2'd0,
    MAINT_NOT_FOUND = 2'd1,
    MAINT_EXISTS = 2'd2,
    MAINT_FULL = 2'd3
  } cza_ct_maint_status_e;

  typedef struct packed {
    cza_ct_maint_status_e status;
    cza_ct_handle_t handle;
    cza_ct_entry_t entry;
    logic [3:0] removed;
  } cza_ct_maint_rsp_t;

  // flush state seen by every bank while a flush runs
  typedef struct packed {
    logic active;
    logic zone_only;
    logic [ZONE_W-1:0] zone;
  } cza_ct_flush_t;

  // per-bank counter pulses for the register block
  typedef struct packed {
    logic packet;
    logic hit;
    logic created;
    logic full;
    logic invalid;
    logic miss;
    logic expired;
  } cza_ct_bank_counts_t;

  // commands and responses
  typedef enum logic [OPCODE_W-1:0] {
    OPCODE_INSERT = 8'h01,
    OPCODE_DELETE = 8'h02,
    OPCODE_LOOKUP = 8'h03,
    OPCODE_READ = 8'h04,
    OPCODE_SET_MARK = 8'h05,
    OPCODE_FLUSH = 8'h06
  } cza_ct_opcode_e;

  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK = 8'h00,
    STATUS_BAD_OPCODE = 8'h01,
    STATUS_BAD_LENGTH = 8'h02,
    STATUS_BAD_ARGUMENT = 8'h03,
    STATUS_FULL = 8'h04,
    STATUS_EXISTS = 8'h05,
    STATUS_NOT_FOUND = 8'h06,
    STATUS_ABORTED = 8'h08
  } cza_ct_status_e;

  // parsed command; framing is OK, or ABORTED or BAD_LENGTH when the parser already knows
  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [LENGTH_W-1:0] length;
    logic [TAG_W-1:0] tag;
    cza_ct_status_e framing;
    logic [MAX_PAYLOAD-1:0][31:0] payload;
  } cza_ct_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cza_ct_status_e status;
    logic [3:0] words;
    logic [MAX_RESULT_WORDS-1:0][31:0] result;
  } cza_ct_rsp_t;

  // axi4-lite
  localparam int unsigned AXIL_ADDR_W = 12;

  typedef enum logic [1:0] {
    AXIL_OKAY = 2'b00,
    AXIL_SLVERR = 2'b10
  } cza_ct_axil_resp_e;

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
  } cza_ct_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    cza_ct_axil_resp_e b_resp;
    logic ar_ready;
    logic r_valid;
    logic [31:0] r_data;
    cza_ct_axil_resp_e r_resp;
  } cza_ct_axil_rsp_t;

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG0 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG1 = 12'h00c;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONTROL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_STICKY = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_HEADER = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_DATA = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_FREE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RSP_DATA = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RSP_LEVEL = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_TICK_PERIOD = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_TICK = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_OCCUPANCY = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_FIFO_LEVELS = 12'h04c;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIMEOUT = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_PACKETS = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_HITS = 12'h104;
  localparam logic [AXIL_ADDR_W-1:0] REG_CREATED = 12'h108;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_FULL = 12'h10c;
  localparam logic [AXIL_ADDR_W-1:0] REG_INVALID = 12'h110;
  localparam logic [AXIL_ADDR_W-1:0] REG_MISSES = 12'h114;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXPIRED = 12'h118;
  localparam logic [AXIL_ADDR_W-1:0] REG_EVENTS = 12'h11c;
  localparam logic [AXIL_ADDR_W-1:0] REG_CREATE_DROPS = 12'h120;
  localparam logic [AXIL_ADDR_W-1:0] REG_EXPIRE_DROPS = 12'h124;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMANDS = 12'h128;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMAND_ERRORS = 12'h12c;
  localparam logic [AXIL_ADDR_W-1:0] REG_MATRIX = 12'h800;
  localparam logic [31:0] ID_VALUE = 32'h435a_4354;
  localparam logic [15:0] VERSION_MAJOR = 16'd0;
  localparam logic [15:0] VERSION_MINOR = 16'd1;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // control register reset values
  localparam logic [31:0] TICK_PERIOD_RESET = 32'd575_000_000;

  typedef logic [TIMEOUT_CLASSES-1:0][TICK_W-1:0] cza_ct_timeouts_t;

  localparam cza_ct_timeouts_t TIMEOUTS_RESET = '{
    16'd600,
    16'd600,
    16'd30,
    16'd30,
    16'd120,
    16'd30,
    16'd10,
    16'd120,
    16'd30,
    16'd60,
    16'd120,
    16'd7200,
    16'd60,
    16'd120,
    16'd120,
    16'd0
  };

  // helper functions take whole structs and use only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // the scan must finish a pass of every row pair within one tick
  function automatic int unsigned ct_min_tick_period(input int unsigned rows);
    return rows * 256;
  endfunction

  // timeout class of an entry
  function automatic logic [CLASS_W-1:0] ct_timeout_class(input logic [7:0] protocol,
                                                         input cza_ct_state_e state);
    logic replied;
    replied = (state == STATE_REPLIED);
    if (protocol == PROTOCOL_TCP) begin
      return CLASS_W'(state);
    end else if (protocol == PROTOCOL_UDP) begin
      return replied ? 4'd11 : 4'd10;
    end else if (protocol == PROTOCOL_ICMP || protocol == PROTOCOL_ICMPV6) begin
      return replied ? 4'd13 : 4'd12;
    end
    return replied ? 4'd15 : 4'd14;
  endfunction

  // flag class, rst first
  function automatic cza_ct_flag_class_e ct_flag_class(input cza_ct_flags_t flags);
    if (flags.rst) begin
      return CLASS_RST;
    end else if (flags.syn) begin
      return flags.ack ? CLASS_SYN_ACK : CLASS_SYN;
    end else if (flags.fin) begin
      return CLASS_FIN;
    end else if (flags.ack) begin
      return CLASS_ACK;
    end
    return CLASS_NONE;
  endfunction

  // canonical order: the smaller endpoint {address, port} goes first
  function automatic logic ct_swapped(input cza_ct_req_t req);
    return {req.src_addr, req.src_port} > {req.dst_addr, req.dst_port};
  endfunction

  function automatic cza_ct_key_t ct_canonical_key(input cza_ct_req_t req, input logic swapped);
    cza_ct_key_t key;
    key.zone = req.zone;
    key.family = req.family;
    key.protocol = req.protocol;
    key.addr_lo = swapped ? req.dst_addr : req.src_addr;
    key.addr_hi = swapped ? req.src_addr : req.dst_addr;
    key.port_lo = swapped ? req.dst_port : req.src_port;
    key.port_hi = swapped ? req.src_port : req.dst_port;
    return key;
  endfunction

  // keyed hash: reset matrix from splitmix64
  localparam logic [63:0] CT_H3_SEED = 64'h2545_f491_4f6c_dd1d;

  typedef logic [KEY_W-1:0][HASH_W-1:0] cza_ct_matrix_t;

  function automatic logic [63:0] ct_splitmix64(input logic [63:0] state);
    logic [63:0] z;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic cza_ct_matrix_t ct_reset_matrix();
    cza_ct_matrix_t matrix;
    logic [63:0] value;
    for (int unsigned i = 0; i < KEY_W; i++) begin
      value = ct_splitmix64(CT_H3_SEED + 64'h9e37_79b9_7f4a_7c15 * 64'(i + 1));
      matrix[i] = value[HASH_W-1:0];
    end
    return matrix;
  endfunction

  localparam cza_ct_matrix_t CT_MATRIX_RESET = ct_reset_matrix();

  // hash fields
  function automatic logic [BANK_W-1:0] ct_hash_bank(input logic [HASH_W-1:0] hash,
                                                     input int unsigned banks);
    return hash[3:0] & BANK_W'(banks - 1);
  endfunction

  function automatic logic [ROW_W-1:0] ct_hash_row0(input logic [HASH_W-1:0] hash,
                                                    input int unsigned rows);
    return hash[12:4] & ROW_W'(rows - 1);
  endfunction

  function automatic logic [ROW_W-1:0] ct_hash_row1(input logic [HASH_W-1:0] hash,
                                                    input int unsigned rows);
    return hash[21:13] & ROW_W'(rows - 1);
  endfunction

  function automatic int unsigned ct_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
