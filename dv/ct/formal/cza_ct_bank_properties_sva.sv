module cza_ct_bank_properties_sva
  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;
#(
  parameter cza_ct_cfg_t CFG = CT_CFG_SHIPPED,
  localparam int unsigned ADDR_W = ct_clog2(CFG.rows),
  localparam int unsigned OCCUPANCY_W = ct_clog2(WAYS * CFG.rows * SLOTS + 1)
) (
  input logic                              clk_i,
  input logic                              rst_ni,
  input logic [WAYS-1:0]                   ram_enable_i,
  input logic [WAYS-1:0]                   ram_write_i,
  input logic [WAYS-1:0][ADDR_W-1:0]       ram_address_i,
  input cza_ct_pair_t                      ram_data_i,
  input logic                              init_busy_i,
  input logic [OCCUPANCY_W-1:0]            occupancy_i,
  input logic                              u_valid_i,
  input cza_ct_op_t                        u_op_i,
  input cza_ct_pair_t                      u_rows_i,
  input cza_ct_location_t                  u_location_i,
  input logic                              relocate_start_i,
  input logic                              relocate_busy_i,
  input logic                              relocate_done_i,
  input logic                              relocate_created_i,
  input cza_ct_entry_t                     relocate_entry_i,
  input logic                              relocate_removed_i,
  input cza_ct_key_t                       relocate_removed_key_i
);

  localparam int unsigned ROWS = CFG.rows;

  // shadow of the way rams, from their write ports
  cza_ct_row_t shadow_q [WAYS][ROWS];
  logic [WAYS-1:0] write;

  assign write = ram_enable_i & ram_write_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (write[w]) begin
        shadow_q[w][ram_address_i[w]] <= ram_data_i[w];
      end
    end
  end

  // a row as it stands after this cycle's writes
  function automatic cza_ct_row_t row_after(input logic way, input logic [ROW_W-1:0] row);
    if (write[way] && ram_address_i[way] == row[ADDR_W-1:0]) begin
      return ram_data_i[way];
    end
    return shadow_q[way][row[ADDR_W-1:0]];
  endfunction

  // slots holding a key in its two candidate rows
  function automatic logic [3:0] copies(input cza_ct_key_t key, input logic [ROW_W-1:0] row0,
                                        input logic [ROW_W-1:0] row1);
    cza_ct_row_t rows [WAYS];
    logic [3:0] count;
    rows[0] = row_after(1'b0, row0);
    rows[1] = row_after(1'b1, row1);
    count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        count += 4'(rows[w][s].valid && rows[w][s].key == key);
      end
    end
    return count;
  endfunction

  // every entry just written has exactly one copy in its two candidate rows
  logic written_once;
  logic [ROW_W-1:0] candidate [WAYS];

  always_comb begin
    written_once = 1'b1;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (write[w]) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (ram_data_i[w][s].valid) begin
            candidate[w] = ROW_W'(ram_address_i[w]);
            candidate[1 - w] = ram_data_i[w][s].alternate;
            written_once &= copies(ram_data_i[w][s].key, candidate[0], candidate[1]) == 4'd1;
          end
        end
      end
    end
  end

  // the entry the operation in U sees for its key, against the last one written
  logic keyed;
  logic expect_present;
  cza_ct_location_t expect_location;
  cza_ct_entry_t expect_entry;
  cza_ct_row_t expect_rows [WAYS];

  assign keyed = u_valid_i && ct_has_key(u_op_i);

  always_comb begin
    expect_rows[0] = row_after(1'b0, u_op_i.row0);
    expect_rows[1] = row_after(1'b1, u_op_i.row1);
    expect_present = 1'b0;
    expect_location = '0;
    expect_entry = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (expect_rows[w][s].valid && expect_rows[w][s].key == u_op_i.key) begin
          expect_present = 1'b1;
          expect_location = '{present: 1'b1, way: w[0], slot: SLOT_W'(s)};
          expect_entry = expect_rows[w][s];
        end
      end
    end
  end

  // valid slots, counted from the walk on
  logic [OCCUPANCY_W-1:0] valid_q;
  logic [OCCUPANCY_W-1:0] valid_next;

  always_comb begin
    valid_next = valid_q;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (write[w]) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          valid_next = valid_next + OCCUPANCY_W'(ram_data_i[w][s].valid)
                       - OCCUPANCY_W'(shadow_q[w][ram_address_i[w]][s].valid);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (!init_busy_i) begin
      valid_q <= valid_next;
    end
  end

  // residents of a relocation, each kept once in its own rows unless it was removed
  cza_ct_entry_t [RESIDENTS-1:0] resident_q;
  logic [RESIDENTS-1:0][ROW_W-1:0] resident_row_q;
  logic [RESIDENTS-1:0] resident_removed_q;
  logic residents_kept;
  logic [ROW_W-1:0] creating_row0_q;
  logic [ROW_W-1:0] creating_row1_q;

  always_ff @(posedge clk_i) begin
    if (relocate_start_i) begin
      creating_row0_q <= u_op_i.row0;
      creating_row1_q <= u_op_i.row1;
    end
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      if (relocate_start_i) begin
        resident_q[r] <= u_rows_i[r / SLOTS][r % SLOTS];
        resident_row_q[r] <= (r / SLOTS == 0) ? u_op_i.row0 : u_op_i.row1;
        resident_removed_q[r] <= 1'b0;
      end else if (relocate_removed_i && relocate_removed_key_i == resident_q[r].key) begin
        resident_removed_q[r] <= 1'b1;
      end
    end
  end

  always_comb begin
    residents_kept = 1'b1;
    for (int unsigned r = 0; r < RESIDENTS; r++) begin
      if (resident_q[r].valid && !resident_removed_q[r]) begin
        residents_kept &= (r / SLOTS == 0)
          ? copies(resident_q[r].key, resident_row_q[r], resident_q[r].alternate) == 4'd1
          : copies(resident_q[r].key, resident_q[r].alternate, resident_row_q[r]) == 4'd1;
      end
    end
  end

  // a key in one slot of its bank, during and after a relocation
  key_written_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && write != '0 |-> written_once);
  key_seen_once_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && keyed |-> copies(u_op_i.key, u_op_i.row0, u_op_i.row1) <= 4'd1);

  // no lost update: the entry seen in U, from the ram or forwarded, is the last one written
  seen_presence_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && keyed |-> u_location_i.present == expect_present);
  seen_entry_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && keyed && expect_present
    |-> u_location_i.way == expect_location.way && u_location_i.slot == expect_location.slot
        && u_rows_i[u_location_i.way][u_location_i.slot] == expect_entry);

  // occupancy and relocation
  occupancy_matches_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && !relocate_busy_i |-> occupancy_i == valid_q);
  relocation_keeps_residents_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && relocate_done_i |-> residents_kept);
  relocation_places_new_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_i && relocate_done_i && relocate_created_i
    |-> copies(relocate_entry_i.key, creating_row0_q, creating_row1_q) == 4'd1);

endmodule
