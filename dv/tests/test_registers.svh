typedef struct {
  string name;
  logic [AXIL_ADDR_W-1:0] address;
  logic [31:0] value;
  bit writable;
} register_t;

register_t registers[$];

function void register_add(string name, int unsigned address, logic [31:0] value, bit writable = 1'b0);
  register_t entry;
  entry.name = name;
  entry.address = AXIL_ADDR_W'(address);
  entry.value = value;
  entry.writable = writable;
  registers.push_back(entry);
endfunction

function bit register_offset(int unsigned address);
  foreach (registers[i]) if (registers[i].address == address) return 1'b1;
  return address == 32'(REG_CMD_HEADER) || address == 32'(REG_CMD_DATA);
endfunction

// the walk covers the Bloom words and both generations of the default table
function int unsigned register_walk();
  int unsigned default_words;
  default_words = 2 * ((CFG.default_sets + 31) / 32);
  return (CFG.bloom_words > default_words) ? CFG.bloom_words : default_words;
endfunction

// values after reset with no command and no key
function void register_table();
  registers.delete();
  // literals from the register map, so that a package constant that drifts from it is caught
  register_add("ID", 'h000, 32'h435a_4143);
  register_add("VERSION", 'h004, 32'h0001_0000);
  register_add("CONFIG0", 'h008, {8'(CFG.relocation_depth), 8'(CAM_ENTRIES), 8'(BANKS), 8'(TUPLES)});
  register_add("CONFIG1", 'h00c, {8'(CFG.queue_depth), 8'(CFG.bloom_words), 16'(CFG.rows)});
  register_add("STATE", 'h010, {16'(register_walk()), 16'd0});
  register_add("STICKY", 'h014, 32'd0, 1'b1);
  register_add("CMD_FREE", 'h028, 32'(CFG.cmd_fifo_words));
  register_add("RSP_HEAD", 'h030, 32'd0);
  register_add("RSP_RESULT", 'h034, 32'd0);
  register_add("RSP_LEVEL", 'h038, 32'd0);
  register_add("TABLE_USED", 'h040, 32'd0);
  register_add("CAM_USED", 'h044, 32'd0);
  register_add("TOUCHED_USED", 'h048, 32'd0);
  register_add("KEYS", 'h080, 32'd0);
  register_add("RESULTS", 'h084, 32'd0);
  register_add("HITS", 'h088, 32'd0);
  register_add("CAM_HITS", 'h08c, 32'd0);
  register_add("PROBES", 'h090, 32'd0);
  register_add("FALSE_PROBES", 'h094, 32'd0);
  register_add("EXTRA_READS", 'h098, 32'd0);
  register_add("COMMANDS", 'h09c, 32'd0);
  register_add("ERRORS", 'h0a0, 32'd0);
endfunction

task register_expect(string name, logic [AXIL_ADDR_W-1:0] address, logic [31:0] expected, string when);
  logic [31:0] value;
  cza_axil_resp_e resp;
  axil_read(address, value, resp);
  if (resp != AXIL_OKAY || value != expected)
    tb_error($sformatf("%s: %s (0x%03h) read 0x%08h with response %0d, expected 0x%08h", when, name, address, value,
                       resp, expected));
endtask

task register_all(string when);
  foreach (registers[i]) register_expect(registers[i].name, registers[i].address, registers[i].value, when);
endtask

task register_refused(logic [AXIL_ADDR_W-1:0] address, bit read, string what);
  logic [31:0] value;
  cza_axil_resp_e resp;
  if (read) begin
    axil_read(address, value, resp);
    if (resp != AXIL_SLVERR || value != '0)
      tb_error($sformatf("%s: read of 0x%03h answered %0d with 0x%08h, expected SLVERR and zero", what, address, resp,
                         value));
  end else begin
    axil_write(address, 32'hffff_ffff, resp);
    if (resp != AXIL_SLVERR) tb_error($sformatf("%s: write of 0x%03h answered %0d, expected SLVERR", what, address, resp));
  end
endtask

function void register_set(string name, logic [31:0] value);
  foreach (registers[i]) if (registers[i].name == name) registers[i].value = value;
endfunction

task test_registers();
  logic [31:0] value;
  logic [31:0] progress;
  logic [AXIL_ADDR_W-1:0] address;
  logic [AXIL_ADDR_W-1:0] reserved[$];
  cza_axil_resp_e resp;
  tb_command command;
  tb_command sent[$];
  cza_key_t keys[$];
  int unsigned polls;
  int unsigned taken;

  register_table();

  // initialisation walk
  tb_reset();
  axil_read(REG_STATE, value, resp);
  if (resp != AXIL_OKAY || !value[0]) tb_error($sformatf("STATE 0x%08h just after reset, expected busy", value));
  progress = 0;
  polls = 0;
  while (value[0]) begin
    if (value[31:16] < progress[31:16]) tb_error($sformatf("initialisation progress went back to %0d", value[31:16]));
    progress = value;
    axil_read(REG_STATE, value, resp);
    if (++polls > 2000) tb_fail("initialisation walk did not finish");
  end
  $display("[%0d] walk finished after %0d polls, STATE 0x%08h", cycle, polls, value);

  register_all("after reset");

  // read-only registers refuse writes
  foreach (registers[i]) if (!registers[i].writable) register_refused(registers[i].address, 1'b0, registers[i].name);
  register_all("after writes to read-only registers");

  // write-only registers refuse reads
  register_refused(REG_CMD_HEADER, 1'b1, "CMD_HEADER");
  register_refused(REG_CMD_DATA, 1'b1, "CMD_DATA");

  // reserved offsets: the gaps, every unaligned neighbour of a register and a random sample
  for (int unsigned a = 0; a < 'h100; a += 4) if (!register_offset(a)) reserved.push_back(AXIL_ADDR_W'(a));
  foreach (registers[i]) for (int b = 1; b < 4; b++) reserved.push_back(registers[i].address + AXIL_ADDR_W'(b));
  for (int b = 1; b < 4; b++) begin
    reserved.push_back(REG_CMD_HEADER + AXIL_ADDR_W'(b));
    reserved.push_back(REG_CMD_DATA + AXIL_ADDR_W'(b));
  end
  reserved.push_back(12'h100);
  reserved.push_back(12'h400);
  reserved.push_back(12'h800);
  reserved.push_back(12'hffc);
  reserved.push_back(12'hffd);
  reserved.push_back(12'hfff);
  for (int n = 0; n < 48; n++) reserved.push_back(AXIL_ADDR_W'($urandom_range('hfff, 'h100)));
  foreach (reserved[i]) begin
    register_refused(reserved[i], 1'b1, "reserved");
    register_refused(reserved[i], 1'b0, "reserved");
  end
  repeat (50) @(posedge vif.clk);
  register_all("after reserved accesses");
  $display("[%0d] %0d reserved offsets refused", cycle, reserved.size());

  // framing bit from a payload word with no open command
  reg_write(REG_CMD_DATA, 32'h1234_5678);
  repeat (20) @(posedge vif.clk);
  register_set("STICKY", 32'h2);
  register_all("after a stray payload word");
  reg_write(REG_STICKY, 32'h0);
  reg_write(REG_STICKY, 32'h1);
  register_expect("STICKY", REG_STICKY, 32'h2, "after writing 0 and 1");

  // overflow bit: responses are not read, so the processor stops and the command FIFO fills
  taken = 0;
  for (int n = 0; n < CFG.cmd_fifo_words + CFG.rsp_fifo_entries + 16; n++) begin
    command = cmd_status();
    cmd_write(command, 1'b0);
    if (!command.header_dropped) begin
      sent.push_back(command);
      taken++;
    end
  end
  $display("[%0d] %0d of %0d status headers taken", cycle, taken, CFG.cmd_fifo_words + CFG.rsp_fifo_entries + 16);
  if (taken == CFG.cmd_fifo_words + CFG.rsp_fifo_entries + 16) tb_error("no header was refused");
  repeat (50) @(posedge vif.clk);
  register_expect("STICKY", REG_STICKY, 32'h3, "after refused headers");
  register_expect("STICKY", REG_STICKY, 32'h3, "read again");
  register_expect("RSP_LEVEL", REG_RSP_LEVEL, 32'(CFG.rsp_fifo_entries), "with responses unread");
  register_expect("RSP_HEAD", REG_RSP_HEAD, {8'h80, 8'(STATUS_OK), sent[0].tag}, "with responses unread");
  register_expect("CMD_FREE", REG_CMD_FREE, 32'd0, "with the processor stopped");
  for (int b = 1; b < 4; b++) register_refused(REG_STICKY + AXIL_ADDR_W'(b), 1'b0, "next to STICKY");
  register_expect("STICKY", REG_STICKY, 32'h3, "after writes next to it");
  reg_write(REG_STICKY, 32'hffff_fffc);
  register_expect("STICKY", REG_STICKY, 32'h3, "after writing only unused bits");
  reg_write(REG_STICKY, 32'h1);
  register_expect("STICKY", REG_STICKY, 32'h2, "after clearing bit 0");
  reg_write(REG_STICKY, 32'h2);
  register_expect("STICKY", REG_STICKY, 32'h0, "after clearing bit 1");
  register_set("STICKY", 32'h0);

  // every taken header answers once
  foreach (sent[i]) outstanding.push_back(sent[i]);
  rsp_drain();
  repeat (20) @(posedge vif.clk);
  register_set("COMMANDS", 32'(taken));
  register_all("after the responses were read");

  // key counters
  for (int n = 0; n < 10; n++) keys.push_back(random_key());
  send_keys(keys);
  wait_results();
  register_set("KEYS", 32'd10);
  register_set("RESULTS", 32'd10);
  register_all("after ten keys");
  foreach (registers[i]) if (!registers[i].writable) register_refused(registers[i].address, 1'b0, registers[i].name);
  register_all("after writes to the counters");
  if (checked != 10) tb_error($sformatf("%0d of 10 keys checked", checked));
endtask
