module cza_ct_bank_retire #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned OCCUPANCY_W = cza_ct_pkg::ct_clog2(2 * CFG.rows * 4 + 1)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // write-back
  input  logic                                  w_valid_i,
  input  logic                                  w_result_valid_i,
  input  cza_ct_pkg::cza_ct_bank_result_t       w_result_i,
  input  logic                                  w_response_valid_i,
  input  cza_ct_pkg::cza_ct_maint_rsp_t         w_response_i,
  input  logic                                  w_created_i,
  input  logic [cza_ct_bank_pkg::RESIDENTS-1:0] w_removed_i,

  // relocation
  input  logic                                  relocate_done_i,
  input  cza_ct_bank_pkg::cza_ct_kind_e         relocate_kind_i,
  input  logic [cza_ct_pkg::SEQ_W-1:0]          relocate_seq_i,
  input  logic                                  relocate_created_i,
  input  cza_ct_pkg::cza_ct_handle_t            relocate_handle_i,
  input  cza_ct_pkg::cza_ct_entry_t             relocate_entry_i,
  input  logic                                  relocate_removed_i,
  input  logic                                  relocate_flush_removed_i,

  input  logic                                  expired_i,
  input  logic                                  event_valid_i,

  output logic                                  result_valid_o,
  output cza_ct_pkg::cza_ct_bank_result_t       result_o,
  output logic                                  cmd_rsp_valid_o,
  output cza_ct_pkg::cza_ct_maint_rsp_t         cmd_rsp_o,
  output cza_ct_pkg::cza_ct_bank_counts_t       counts_o,
  output logic                                  flush_removed_o,
  output logic [OCCUPANCY_W-1:0]                occupancy_o,
  output logic [1:0]                            events_recent_o,
  output logic                                  results_out_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned REMOVED_W = $clog2(RESIDENTS + 1);

  logic [REMOVED_W-1:0] removed_count;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [OCCUPANCY_W-1:0] occupancy_base;
  logic [OCCUPANCY_W-1:0] occupancy_next;
  logic relocate_added;

  // results, responses and counters leave from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      cmd_rsp_valid_o <= 1'b0;
      flush_removed_o <= 1'b0;
      counts_o <= '0;
      events_recent_o <= '0;
      results_out_o <= '0;
    end else begin
      result_valid_o <= (w_valid_i && w_result_valid_i)
                        || (relocate_done_i && relocate_kind_i == KIND_PACKET);
      cmd_rsp_valid_o <= (w_valid_i && w_response_valid_i)
                         || (relocate_done_i && relocate_kind_i == KIND_COMMAND);
      flush_removed_o <= relocate_flush_removed_i;
      counts_o <= '0;
      if (w_valid_i && w_result_valid_i) begin
        counts_o.packet <= 1'b1;
        counts_o.hit <= w_result_i.result.status == RESULT_HIT;
        counts_o.created <= w_result_i.result.status == RESULT_CREATED;
        counts_o.miss <= w_result_i.result.status == RESULT_MISS;
        counts_o.invalid <= w_result_i.result.status == RESULT_INVALID;
      end else if (relocate_done_i && relocate_kind_i == KIND_PACKET) begin
        counts_o.packet <= 1'b1;
        counts_o.created <= relocate_created_i;
        counts_o.full <= !relocate_created_i;
      end
      counts_o.expired <= expired_i;
      events_recent_o <= {events_recent_o[0], event_valid_i};
      results_out_o <= result_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_i) begin
      result_o <= w_result_i;
      cmd_rsp_o <= w_response_i;
    end else if (relocate_done_i) begin
      result_o <= '0;
      result_o.seq <= relocate_seq_i;
      cmd_rsp_o <= '0;
      if (relocate_created_i) begin
        result_o.result.status <= RESULT_CREATED;
        result_o.result.handle <= relocate_handle_i;
        result_o.result.state <= relocate_entry_i.state;
        result_o.result.mark <= relocate_entry_i.mark;
        cmd_rsp_o.status <= MAINT_OK;
        cmd_rsp_o.handle <= relocate_handle_i;
        cmd_rsp_o.entry <= relocate_entry_i;
      end else begin
        result_o.result.status <= RESULT_FULL;
        cmd_rsp_o.status <= MAINT_FULL;
      end
    end
  end

  // occupancy
  always_comb begin
    removed_count = '0;
    if (w_valid_i) begin
      for (int unsigned r = 0; r < RESIDENTS; r++) begin
        removed_count = removed_count + REMOVED_W'(w_removed_i[r]);
      end
    end
    occupancy_base = occupancy + OCCUPANCY_W'(w_valid_i && w_created_i)
                     - OCCUPANCY_W'(removed_count);
  end

  // the relocation's outcome comes from the ram data late in the cycle, so it only selects
  // among sums formed without it
  assign relocate_added = relocate_done_i && relocate_created_i;

  always_comb begin
    unique case ({relocate_added, relocate_removed_i})
      2'b10: occupancy_next = occupancy_base + 1'b1;
      2'b01: occupancy_next = occupancy_base - 1'b1;
      default: occupancy_next = occupancy_base;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy_next;
    end
  end

  assign occupancy_o = occupancy;

endmodule
