module cza_cam_lookup
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  localparam int unsigned CAM = CFG.cam_entries,
  localparam int unsigned CAM_INDEX_W = cza_clog2(CAM)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [CAM-1:0][1:0]   cam_entry_valid_i,
  output logic [CAM_W-1:0]      cam_read_index_o,
  // priority and action of a cam entry do not identify a rule
  /* verilator lint_off UNUSEDSIGNAL */
  input  cza_cam_entry_t        cam_read_entry_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  generation_i,
  output logic                  free_any_o,
  output logic [CAM_W-1:0]      free_index_o,
  input  logic                  start_i,
  input  logic                  single_i,
  input  logic [CAM_W-1:0]      index_i,
  input  logic [TUPLE_W-1:0]    tuple_i,
  input  cza_key_t              value_i,
  input  cza_key_t              mask_i,
  input  logic [RULE_W-1:0]     rule_id_i,
  output logic                  busy_o,
  output logic                  done_o,
  output logic                  found_o,
  output logic [CAM_W-1:0]      found_index_o,
  output logic                  found_owned_o,
  output logic [TUPLE_W-1:0]    found_tuple_o,
  output logic                  found_released_o,
  input  logic                  own_i,
  // the index field is sized for the largest cam
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [CAM_W-1:0]      own_index_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  own_tuple_rule_i,
  input  logic [TUPLE_W-1:0]    own_tuple_i
);

  // tuple rules placed in the cam, so a delete can tell them from ternary rules
  logic [CAM-1:0] owned;
  logic [CAM-1:0][TUPLE_W-1:0] owner;

  logic [CAM-1:0] free;
  logic active;
  logic issue;
  logic single;
  logic [CAM_W:0] next_index;
  logic read_valid;
  logic [CAM_W-1:0] read_index;
  cza_key_t read_value;
  cza_key_t read_mask;
  logic [RULE_W-1:0] read_rule_id;
  logic [1:0] read_entry_valid;
  logic read_owned;
  logic [TUPLE_W-1:0] read_owner;
  logic hit_valid;
  logic hit;
  logic [CAM_W-1:0] hit_index;
  logic hit_owned;
  logic [TUPLE_W-1:0] hit_owner;
  logic hit_released;
  logic next_generation;

  assign next_generation = !generation_i;
  assign cam_read_index_o = CAM_W'(next_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned <= '0;
    end else if (own_i) begin
      owned[CAM_INDEX_W'(own_index_i)] <= own_tuple_rule_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_i) begin
      owner[CAM_INDEX_W'(own_index_i)] <= own_tuple_i;
    end
  end

  // lowest free entry, two stages
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CAM; i++) begin
      free[i] <= (cam_entry_valid_i[i] == 2'b00);
    end
    free_any_o <= |free;
    free_index_o <= '0;
    for (int i = CAM - 1; i >= 0; i--) begin
      if (free[i]) begin
        free_index_o <= CAM_W'(i);
      end
    end
  end

  // entry scan: read one entry per cycle, compare in the next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
      issue <= 1'b0;
      single <= 1'b0;
      next_index <= '0;
      read_valid <= 1'b0;
      hit_valid <= 1'b0;
      done_o <= 1'b0;
      found_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      read_valid <= issue;
      hit_valid <= read_valid;
      if (start_i) begin
        active <= 1'b1;
        issue <= 1'b1;
        single <= single_i;
        next_index <= single_i ? {1'b0, index_i} : '0;
      end else if (active) begin
        if (issue) begin
          next_index <= next_index + 1'b1;
          if (single || (32'(next_index) == CAM - 1)) begin
            issue <= 1'b0;
          end
        end
        if (hit_valid && hit) begin
          active <= 1'b0;
          issue <= 1'b0;
          read_valid <= 1'b0;
          hit_valid <= 1'b0;
          done_o <= 1'b1;
          found_o <= 1'b1;
        end else if (!issue && !read_valid && !hit_valid) begin
          active <= 1'b0;
          done_o <= 1'b1;
          found_o <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_index <= CAM_W'(next_index);
    read_value <= cam_read_entry_i.value;
    read_mask <= cam_read_entry_i.mask;
    read_rule_id <= cam_read_entry_i.rule_id;
    read_entry_valid <= cam_entry_valid_i[CAM_INDEX_W'(next_index)];
    read_owned <= owned[CAM_INDEX_W'(next_index)];
    read_owner <= owner[CAM_INDEX_W'(next_index)];

    hit_index <= read_index;
    hit_owned <= read_owned;
    hit_owner <= read_owner;
    hit_released <= !read_entry_valid[generation_i];
    hit <= read_entry_valid[next_generation] && (read_rule_id == rule_id_i)
           && (single || (read_owned && (read_owner == tuple_i) && (read_value == value_i)
                          && (read_mask == mask_i)));

    if (hit_valid && hit) begin
      found_index_o <= hit_index;
      found_owned_o <= hit_owned;
      found_tuple_o <= hit_owner;
      found_released_o <= hit_released;
    end
  end

  assign busy_o = active;

`ifndef SYNTHESIS
  start_when_idle_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !busy_o);
  index_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> (32'(next_index) < CAM));
  done_only_when_active_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> $past(active));
  one_done_per_start_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |=> !done_o);
`endif

endmodule
