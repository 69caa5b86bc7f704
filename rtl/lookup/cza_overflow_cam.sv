module cza_overflow_cam
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type key_tag_t = cza_pkg::cza_key_tag_t,
  parameter type write_t = cza_pkg::cza_cam_write_t,
  parameter type result_t = cza_pkg::cza_result_t,
  localparam int unsigned CAM = CFG.cam_entries
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                search_valid_i,
  input  key_tag_t            search_tag_i,
  output logic                result_valid_o,
  output logic [SEQ_W-1:0]    result_seq_o,
  output result_t             result_o,
  input  logic                write_valid_i,
  input  write_t              write_i,
  output logic [CAM-1:0][1:0] entry_valid_o,
  input  logic [CAM_W-1:0]    read_index_i,
  output cza_cam_entry_t      read_entry_o
);

  localparam int unsigned CHUNKS = 5;
  localparam int unsigned CHUNK_W = KEY_W / CHUNKS;
  localparam int unsigned LEVELS = $clog2(CAM);
  localparam int unsigned LATENCY = 2 + LEVELS;

  if (CHUNKS * CHUNK_W != KEY_W) begin : g_check_chunks
    $error("the key must split into equal compare chunks");
  end

  cza_cam_entry_t entry_q[CAM];
  logic [CAM-1:0][1:0] valid_q;
  logic [CAM-1:0] write_hit;

  logic [CAM-1:0][KEY_W-1:0] difference;
  logic [CAM-1:0][CHUNKS-1:0] chunk_equal_q;
  logic [CAM-1:0] live_q;
  logic compare_valid_q;
  logic [SEQ_W-1:0] compare_seq_q;

  logic [CAM-1:0] match_q;
  logic match_valid_q;
  logic [SEQ_W-1:0] match_seq_q;
  result_t [CAM-1:0] candidate;

  // entry writes
  for (genvar e = 0; e < CAM; e++) begin : g_entry
    assign write_hit[e] = write_valid_i && (write_i.index == CAM_W'(e));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[e] <= '0;
      end else if (write_hit[e]) begin
        valid_q[e] <= write_i.valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_hit[e] && write_i.write_entry) begin
        entry_q[e] <= write_i.entry;
      end
    end
  end

  assign entry_valid_o = valid_q;

  // engine read port
  always_comb begin
    read_entry_o = '0;
    for (int unsigned e = 0; e < CAM; e++) begin
      if (read_index_i == CAM_W'(e)) begin
        read_entry_o |= entry_q[e];
      end
    end
  end

  // ternary compare in chunks
  always_comb begin
    for (int unsigned e = 0; e < CAM; e++) begin
      difference[e] = (search_tag_i.key ^ entry_q[e].value) & entry_q[e].mask;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < CAM; e++) begin
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        chunk_equal_q[e][c] <= (difference[e][c*CHUNK_W+:CHUNK_W] == '0);
      end
      live_q[e] <= valid_q[e][search_tag_i.generation];
    end
    compare_seq_q <= search_tag_i.seq;
    match_seq_q <= compare_seq_q;
  end

  // match vector
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < CAM; e++) begin
      match_q[e] <= live_q[e] && (&chunk_equal_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      match_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= search_valid_i;
      match_valid_q <= compare_valid_q;
    end
  end

  // contents are read two cycles after the valid bits and still belong to the same rule, because
  // they are written only into a free entry and an entry is freed only after the keys that could
  // match it have drained
  always_comb begin
    for (int unsigned e = 0; e < CAM; e++) begin
      candidate[e] = '0;
      if (match_q[e]) begin
        candidate[e].hit = 1'b1;
        candidate[e].action = entry_q[e].action;
        candidate[e].prio = entry_q[e].prio;
        candidate[e].rule_id = entry_q[e].rule_id;
      end
    end
  end

  // best match
  cza_max_tree #(
    .result_t(result_t),
    .tag_t(logic [SEQ_W-1:0]),
    .LEAVES(CAM)
  ) u_best (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(match_valid_q),
    .in_tag_i(match_seq_q),
    .in_result_i(candidate),
    .out_valid_o(result_valid_o),
    .out_tag_o(result_seq_o),
    .out_result_o(result_o)
  );

`ifndef SYNTHESIS
  logic [CAM-1:0] occupied;

  for (genvar e = 0; e < CAM; e++) begin : g_occupied
    assign occupied[e] = |valid_q[e];
  end

  write_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i |-> (32'(write_i.index) < CAM));

  write_only_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i && write_i.write_entry |-> !(|(write_hit & occupied)));

  // searches since reset, so a search dropped by reset expects no result
  logic [LATENCY-1:0] search_history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_history <= '0;
    end else begin
      search_history <= {search_history[LATENCY-2:0], search_valid_i};
    end
  end

  result_latency_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o == search_history[LATENCY-1]);

  result_seq_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_o |-> (result_seq_o == $past(search_tag_i.seq, LATENCY)));
`endif

endmodule
