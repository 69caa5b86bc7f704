module cza_relocation
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned DEPTH = CFG.relocation_depth,
  localparam int unsigned NODES = (4 << DEPTH) - 2,
  localparam int unsigned NODE_W = $clog2(NODES + 1)
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             start_i,
  input  cza_bucket_t [1:0]                root_bucket_i,
  input  logic [1:0][1:0][1:0]             root_valid_i,
  input  logic [1:0][1:0][ALT_W-1:0]       root_alternate_i,
  output logic                             busy_o,
  output logic                             done_o,
  output logic                             found_o,
  output logic                             root_o,
  output logic                             slot_o,
  output logic                             issue_valid_o,
  input  logic                             issue_ready_i,
  output logic [BANK_W-1:0]                issue_bank_o,
  output bank_req_t                        issue_req_o,
  input  logic                             rsp_valid_i,
  // the search match bits are not used by the chain search
  /* verilator lint_off UNUSEDSIGNAL */
  input  bank_rsp_t                        rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [31:0]                      accepted_next_i,
  input  logic [31:0]                      emitted_i
);

  localparam logic [BANK_W-1:0] HALF = BANK_W'(BANKS / 2);

  typedef enum logic [3:0] {
    RELOCATION_IDLE,
    RELOCATION_SCAN,
    RELOCATION_SEARCH,
    RELOCATION_SEARCH_WAIT,
    RELOCATION_READ,
    RELOCATION_READ_WAIT,
    RELOCATION_WRITE,
    RELOCATION_WRITE_WAIT,
    RELOCATION_BARRIER
  } relocation_state_e;

  if (DEPTH < 1 || DEPTH > 3) begin : g_depth_check
    $error("relocation depth out of range");
  end

  relocation_state_e state;
  logic [NODES-1:0] node_exists;
  cza_bucket_t [NODES-1:0] node_bucket;
  logic [NODE_W-1:0] cursor;
  logic [NODE_W-1:0] parent;
  logic destination_slot;
  cza_slot_t contents;
  logic [31:0] barrier_target;
  logic barrier_met;
  logic [1:0] free;
  logic children;

  // the bucket of a slot's alternate lies in the other half
  function automatic cza_bucket_t alternate_bucket(input logic [BANK_W-1:0] bank,
                                                   input logic [ALT_W-1:0] alternate);
    cza_bucket_t bucket;
    bucket.bank = BANK_W'(alternate[ALT_W-1:ROW_W]) + ((bank >= HALF) ? '0 : HALF);
    bucket.row = alternate[ROW_W-1:0];
    return bucket;
  endfunction

  function automatic logic [ALT_W-1:0] alternate_of(input cza_bucket_t bucket);
    logic [HALF_W-1:0] bank_in_half;
    bank_in_half = HALF_W'((bucket.bank >= HALF) ? bucket.bank - HALF : bucket.bank);
    return {bank_in_half, bucket.row};
  endfunction

  // two roots, and node n has the children 2n+2 (slot 0) and 2n+3 (slot 1)
  assign parent = (cursor - NODE_W'(2)) >> 1;
  assign children = (32'(cursor) * 2 + 3) < NODES;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      free[s] = (rsp_i.valid[s] == 2'b00);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= RELOCATION_IDLE;
      node_exists <= '0;
      cursor <= '0;
      destination_slot <= 1'b0;
      barrier_met <= 1'b0;
      done_o <= 1'b0;
      found_o <= 1'b0;
      root_o <= 1'b0;
      slot_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      barrier_met <= (state == RELOCATION_BARRIER) && ($signed(emitted_i - barrier_target) >= 0);
      unique case (state)
        RELOCATION_IDLE: begin
          if (start_i) begin
            node_exists <= '0;
            for (int r = 0; r < 2; r++) begin
              for (int s = 0; s < 2; s++) begin
                node_exists[2*r+2+s] <= (root_valid_i[r][s] == 2'b11);
              end
            end
            cursor <= NODE_W'(2);
            found_o <= 1'b0;
            state <= RELOCATION_SCAN;
          end
        end
        RELOCATION_SCAN: begin
          if (32'(cursor) == NODES) begin
            done_o <= 1'b1;
            state <= RELOCATION_IDLE;
          end else if (node_exists[cursor]) begin
            state <= RELOCATION_SEARCH;
          end else begin
            cursor <= cursor + 1'b1;
          end
        end
        RELOCATION_SEARCH: begin
          if (issue_ready_i) begin
            state <= RELOCATION_SEARCH_WAIT;
          end
        end
        RELOCATION_SEARCH_WAIT: begin
          if (rsp_valid_i) begin
            if (|free) begin
              destination_slot <= !free[0];
              state <= RELOCATION_READ;
            end else begin
              if (children) begin
                for (int s = 0; s < 2; s++) begin
                  node_exists[2*cursor+2+s] <= (rsp_i.valid[s] == 2'b11);
                end
              end
              cursor <= cursor + 1'b1;
              state <= RELOCATION_SCAN;
            end
          end
        end
        RELOCATION_READ: begin
          if (issue_ready_i) begin
            state <= RELOCATION_READ_WAIT;
          end
        end
        RELOCATION_READ_WAIT: begin
          if (rsp_valid_i) begin
            state <= RELOCATION_WRITE;
          end
        end
        RELOCATION_WRITE: begin
          if (issue_ready_i) begin
            state <= RELOCATION_WRITE_WAIT;
          end
        end
        RELOCATION_WRITE_WAIT: begin
          if (rsp_valid_i) begin
            state <= RELOCATION_BARRIER;
          end
        end
        RELOCATION_BARRIER: begin
          if (barrier_met) begin
            destination_slot <= cursor[0];
            cursor <= parent;
            if (parent < NODE_W'(2)) begin
              done_o <= 1'b1;
              found_o <= 1'b1;
              root_o <= parent[0];
              slot_o <= cursor[0];
              state <= RELOCATION_IDLE;
            end else begin
              state <= RELOCATION_READ;
            end
          end
        end
        default: state <= RELOCATION_IDLE;
      endcase
    end
  end

  // node buckets, barrier and moved contents
  always_ff @(posedge clk_i) begin
    if (state == RELOCATION_IDLE && start_i) begin
      for (int r = 0; r < 2; r++) begin
        node_bucket[r] <= root_bucket_i[r];
        for (int s = 0; s < 2; s++) begin
          node_bucket[2*r+2+s] <= alternate_bucket(root_bucket_i[r].bank, root_alternate_i[r][s]);
        end
      end
    end
    if (state == RELOCATION_SEARCH_WAIT && rsp_valid_i && !(|free) && children) begin
      for (int s = 0; s < 2; s++) begin
        node_bucket[2*cursor+2+s] <= alternate_bucket(node_bucket[cursor].bank,
                                                      rsp_i.alternate[s]);
      end
    end
    if (state == RELOCATION_READ_WAIT && rsp_valid_i) begin
      contents <= rsp_i.data;
      contents.alternate <= alternate_of(node_bucket[parent]);
    end
    if (state == RELOCATION_WRITE_WAIT && rsp_valid_i) begin
      barrier_target <= accepted_next_i;
    end
  end

  // channel requests
  always_comb begin
    issue_valid_o = 1'b0;
    issue_bank_o = node_bucket[cursor].bank;
    issue_req_o = '0;
    issue_req_o.row = node_bucket[cursor].row;
    unique case (state)
      RELOCATION_SEARCH: begin
        issue_valid_o = 1'b1;
        issue_req_o.op = BANK_OP_SEARCH;
      end
      RELOCATION_READ: begin
        issue_valid_o = 1'b1;
        issue_bank_o = node_bucket[parent].bank;
        issue_req_o.op = BANK_OP_READ;
        issue_req_o.row = node_bucket[parent].row;
        issue_req_o.slot = cursor[0];
      end
      RELOCATION_WRITE: begin
        issue_valid_o = 1'b1;
        issue_req_o.op = BANK_OP_WRITE;
        issue_req_o.slot = destination_slot;
        issue_req_o.valid = 2'b11;
        issue_req_o.data = contents;
      end
      default: ;
    endcase
  end

  assign busy_o = (state != RELOCATION_IDLE);

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state == RELOCATION_IDLE));
  moves_only_settled_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == RELOCATION_READ_WAIT) && rsp_valid_i |-> (rsp_i.valid[cursor[0]] == 2'b11));
  copy_into_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == RELOCATION_WRITE) |-> node_exists[cursor]);
  no_change_before_chain_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state inside {RELOCATION_SCAN, RELOCATION_SEARCH, RELOCATION_SEARCH_WAIT})
      && issue_valid_o |-> (issue_req_o.op == BANK_OP_SEARCH));
`endif

endmodule
