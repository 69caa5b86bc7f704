module cza_ct_relocate_search #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,

  input  cza_ct_bank_pkg::cza_ct_relocate_step_e       step_i,
  input  logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0]      bucket_address_i,

  // alternate rows of the residents, and the valid flags and alternate rows of the rows read
  input  logic [cza_ct_pkg::WAYS-1:0][cza_ct_pkg::SLOTS-1:0][cza_ct_pkg::ROW_W-1:0]
                                                       resident_alternate_i,
  input  logic [cza_ct_pkg::WAYS-1:0][cza_ct_pkg::SLOTS-1:0]
                                                       read_valid_i,
  input  logic [cza_ct_pkg::WAYS-1:0][cza_ct_pkg::SLOTS-1:0][ADDR_W-1:0]
                                                       read_alternate_i,
  input  logic [cza_ct_pkg::WAYS-1:0][CFG.rows-1:0]    room_i,

  // one step
  output logic                                         direct_any_o,
  output logic [cza_ct_bank_pkg::RESIDENT_W-1:0]       direct_index_o,

  // two steps
  output logic                                         search_last_o,
  output logic                                         choice_any_o,
  output logic [cza_ct_bank_pkg::RESIDENT_W-1:0]       choice_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]                choice_slot_o,
  output logic [ADDR_W-1:0]                            choice_alternate_o,

  // three steps
  output logic                                         deep_last_o,
  output logic [cza_ct_pkg::WAYS-1:0]                  deep_found_o,
  output logic                                         deep_way_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]                deep_slot_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]                deep_slot2_o,
  output logic [ADDR_W-1:0]                            deep_alternate2_o,
  output logic [cza_ct_pkg::SLOT_W-1:0]                deep_slot3_o,
  output logic [ADDR_W-1:0]                            deep_alternate3_o,

  // alternate row of the resident chosen in this step
  output logic [cza_ct_pkg::ROW_W-1:0]                 alternate_o,

  // ram reads of the search and probe steps
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0]      search_address_o,
  output logic                                         deep_enable_o,
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0]      deep_address_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  localparam int unsigned PROBES = SLOTS * SLOTS;
  localparam int unsigned PROBE_W = $clog2(PROBES + 1);
  localparam int unsigned PROBE_INDEX_W = 2 * SLOT_W;

  logic [SLOT_W-1:0] index;
  logic evaluate;
  logic [SLOT_W-1:0] evaluate_index;
  logic [PROBE_W-1:0] probe;
  logic probe_evaluate;
  logic [PROBE_INDEX_W-1:0] probe_evaluate_index;

  logic [RESIDENTS-1:0] found;
  logic [RESIDENTS-1:0][SLOT_W-1:0] found_slot;
  logic [RESIDENTS-1:0][ADDR_W-1:0] found_alternate;

  logic [RESIDENTS-1:0] direct;
  logic direct_any;
  logic [RESIDENT_W-1:0] direct_index;

  logic [WAYS-1:0] hit_any;
  logic [WAYS-1:0][SLOT_W-1:0] hit_slot;
  logic [WAYS-1:0][ADDR_W-1:0] hit_alternate;
  logic [RESIDENTS-1:0] found_now;
  logic [RESIDENT_W-1:0] choice;
  logic choice_any;

  // second-level entries by resident way, then resident slot and second-level slot
  logic [WAYS-1:0][PROBES-1:0][ADDR_W-1:0] level2_alternate;
  logic [WAYS-1:0][PROBES-1:0] level2_usable;
  logic [WAYS-1:0] deep_hit;
  logic [WAYS-1:0] deep_found;
  logic [WAYS-1:0][PROBE_INDEX_W-1:0] deep_index;
  logic [WAYS-1:0][SLOT_W-1:0] deep_slot;
  logic [WAYS-1:0][ADDR_W-1:0] deep_alternate;
  logic deep_way;

  // step 1: the first resident whose alternate row has room
  always_comb begin
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      direct[r] = room_i[1 - r / SLOTS][resident_alternate_i[r / SLOTS][r % SLOTS][ADDR_W-1:0]];
    end
    direct_any = direct != '0;
    direct_index = '0;
    for (int r = RESIDENTS - 1; r >= 0; r--) begin
      if (direct[r]) begin
        direct_index = RESIDENT_W'(r);
      end
    end
  end

  // step 2: a second-level row read for resident i of way w sits in way 1 - w
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit_any[w] = 1'b0;
      hit_slot[w] = '0;
      hit_alternate[w] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (read_valid_i[1 - w][s] && room_i[w][read_alternate_i[1 - w][s]]) begin
          hit_any[w] = 1'b1;
          hit_slot[w] = SLOT_W'(s);
          hit_alternate[w] = read_alternate_i[1 - w][s];
        end
      end
    end
    found_now = found;
    if (evaluate) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        found_now[w * SLOTS + 32'(evaluate_index)] = hit_any[w];
      end
    end
    choice_any = found_now != '0;
    choice = '0;
    for (int r = RESIDENTS - 1; r >= 0; r--) begin
      if (found_now[r]) begin
        choice = RESIDENT_W'(r);
      end
    end
  end

  // step 3: a third-level row read for resident way w sits in way w, so the step 2 check of
  // way 1 - w applies to it
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      deep_hit[w] = probe_evaluate && level2_usable[w][probe_evaluate_index] && hit_any[1 - w];
    end
  end

  assign deep_way = !deep_found[0];

  // outcome of each step
  assign direct_any_o = direct_any;
  assign direct_index_o = direct_index;

  assign search_last_o = 32'(index) == SLOTS - 1;
  assign choice_any_o = choice_any;
  assign choice_o = choice;

  always_comb begin
    if (evaluate && 32'(choice % SLOTS) == 32'(evaluate_index)) begin
      choice_slot_o = hit_slot[choice[RESIDENT_W-1]];
      choice_alternate_o = hit_alternate[choice[RESIDENT_W-1]];
    end else begin
      choice_slot_o = found_slot[choice];
      choice_alternate_o = found_alternate[choice];
    end
  end

  assign deep_last_o = 32'(probe) == PROBES;
  assign deep_found_o = deep_found;
  assign deep_way_o = deep_way;
  assign deep_slot_o = deep_index[deep_way][PROBE_INDEX_W-1:SLOT_W];
  assign deep_slot2_o = deep_index[deep_way][SLOT_W-1:0];
  assign deep_alternate2_o = level2_alternate[deep_way][deep_index[deep_way]];
  assign deep_slot3_o = deep_slot[deep_way];
  assign deep_alternate3_o = deep_alternate[deep_way];

  always_comb begin
    unique case (step_i)
      STEP_FLAGS: begin
        alternate_o = resident_alternate_i[direct_index[RESIDENT_W-1]][direct_index[SLOT_W-1:0]];
      end
      STEP_CHOOSE: alternate_o = resident_alternate_i[choice[RESIDENT_W-1]][choice[SLOT_W-1:0]];
      default: alternate_o = resident_alternate_i[deep_way][deep_slot_o];
    endcase
  end

  // ram reads
  always_comb begin
    search_address_o[1] = resident_alternate_i[0][index][ADDR_W-1:0];
    search_address_o[0] = resident_alternate_i[1][index][ADDR_W-1:0];
    deep_enable_o = 32'(probe) < PROBES;
    for (int unsigned w = 0; w < WAYS; w++) begin
      deep_address_o[w] = level2_alternate[w][probe[PROBE_INDEX_W-1:0]];
    end
  end

  // search counters and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index <= '0;
      evaluate <= 1'b0;
      evaluate_index <= '0;
      probe <= '0;
      probe_evaluate <= 1'b0;
      probe_evaluate_index <= '0;
      found <= '0;
      deep_found <= '0;
    end else begin
      evaluate <= 1'b0;
      probe_evaluate <= 1'b0;
      if (probe_evaluate) begin
        deep_found <= deep_found | deep_hit;
      end
      unique case (step_i)
        STEP_FLAGS: begin
          found <= '0;
          if (!direct_any) begin
            index <= '0;
          end
        end
        STEP_SEARCH: begin
          found <= found_now;
          evaluate <= 1'b1;
          evaluate_index <= index;
          index <= index + 1'b1;
        end
        STEP_CHOOSE: begin
          found <= found_now;
          if (!choice_any) begin
            probe <= '0;
            deep_found <= '0;
          end
        end
        STEP_DEEP: begin
          probe_evaluate <= 32'(probe) < PROBES;
          probe_evaluate_index <= probe[PROBE_INDEX_W-1:0];
          probe <= probe + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // candidates of the second and third steps
  always_ff @(posedge clk_i) begin
    if (step_i == STEP_SEARCH || step_i == STEP_CHOOSE) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (evaluate) begin
          found_slot[w * SLOTS + 32'(evaluate_index)] <= hit_slot[w];
          found_alternate[w * SLOTS + 32'(evaluate_index)] <= hit_alternate[w];
        end
      end
    end

    // a second-level entry whose alternate row is the resident's own bucket cannot start a
    // third step, because the near write would be overwritten by the far write
    if (evaluate) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          level2_alternate[w][32'(evaluate_index) * SLOTS + s] <= read_alternate_i[1 - w][s];
          level2_usable[w][32'(evaluate_index) * SLOTS + s]
            <= read_valid_i[1 - w][s] && read_alternate_i[1 - w][s] != bucket_address_i[w];
        end
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (deep_hit[w] && !deep_found[w]) begin
        deep_index[w] <= probe_evaluate_index;
        deep_slot[w] <= hit_slot[1 - w];
        deep_alternate[w] <= hit_alternate[1 - w];
      end
    end
  end

`ifndef SYNTHESIS
  evaluate_in_search_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    evaluate |-> step_i == STEP_SEARCH || step_i == STEP_CHOOSE);
  probe_in_deep_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_evaluate |-> step_i == STEP_DEEP || step_i == STEP_PICK);
`endif

endmodule
