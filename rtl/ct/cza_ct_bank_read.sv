module cza_ct_bank_read #(
  parameter cza_ct_pkg::cza_ct_cfg_t CFG = cza_ct_pkg::CT_CFG_SHIPPED,
  localparam int unsigned ADDR_W = cza_ct_pkg::ct_clog2(CFG.rows)
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // issue and compare stages
  input  logic                                    issue_i,
  input  cza_ct_bank_pkg::cza_ct_op_t             issue_op_i,
  input  logic                                    c_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t             c_op_i,
  input  logic                                    replay_i,

  // write-back
  input  logic                                    w_valid_i,
  input  cza_ct_bank_pkg::cza_ct_op_t             w_op_i,
  input  logic [cza_ct_pkg::WAYS-1:0]             w_write_i,
  input  cza_ct_bank_pkg::cza_ct_pair_t           w_rows_i,

  // relocation
  input  logic                                    relocate_start_i,
  input  logic                                    relocate_busy_i,
  input  logic [cza_ct_pkg::WAYS-1:0]             relocate_enable_i,
  input  logic [cza_ct_pkg::WAYS-1:0]             relocate_write_i,
  input  logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] relocate_address_i,
  input  logic [cza_ct_pkg::WAYS-1:0]             relocate_far_i,
  input  logic                                    far_load_i,
  input  cza_ct_bank_pkg::cza_ct_pair_t           far_rows_i,

  output cza_ct_bank_pkg::cza_ct_pair_t           read_data_o,
  output cza_ct_bank_pkg::cza_ct_pair_t           u_rows_o,
  output cza_ct_bank_pkg::cza_ct_location_t       u_location_o,

  // has-room flags
  output logic [cza_ct_pkg::WAYS-1:0]             ram_write_o,
  output logic [cza_ct_pkg::WAYS-1:0][ADDR_W-1:0] room_address_o,
  output logic [cza_ct_pkg::WAYS-1:0]             room_value_o,

  output logic                                    init_busy_o,
  output logic [cza_ct_pkg::ROW_W:0]              init_row_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  logic [WAYS-1:0] ram_enable;
  logic [WAYS-1:0] ram_write;
  logic [WAYS-1:0][ADDR_W-1:0] ram_address;
  logic [WAYS-1:0][ADDR_W-1:0] room_address;
  cza_ct_pair_t ram_write_data;
  cza_ct_pair_t read_data;

  cza_ct_location_t c_location;
  cza_ct_pair_t u_rows;
  cza_ct_location_t u_location;

  logic [ROW_W:0] init_row;
  logic init_busy;

  // way rams; the has-room flags take room_address, which no read of the issue stage drives
  always_comb begin
    ram_enable = '0;
    ram_write = '0;
    room_address = '0;
    ram_write_data = w_rows_i;
    if (init_busy) begin
      ram_enable = '1;
      ram_write = '1;
      room_address = {WAYS{init_row[ADDR_W-1:0]}};
      ram_write_data = '0;
    end else if (relocate_busy_i) begin
      ram_enable = relocate_enable_i;
      ram_write = relocate_write_i;
      room_address = relocate_address_i;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (relocate_far_i[way]) begin
          ram_write_data[way] = u_rows[way];
        end
      end
    end else begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        ram_write[way] = w_valid_i && w_write_i[way];
        ram_enable[way] = ram_write[way] || (issue_i && issue_op_i.source == SOURCE_RAM);
        room_address[way] = ct_op_row(w_op_i, way[0])[ADDR_W-1:0];
      end
    end
    ram_address = room_address;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (!init_busy && !relocate_busy_i && !ram_write[way]) begin
        ram_address[way] = ct_op_row(issue_op_i, way[0])[ADDR_W-1:0];
      end
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    cza_ram_sp #(
      .DEPTH(CFG.rows),
      .WIDTH(ROW_DATA_W)
    ) u_ram (
      .clk_i(clk_i),
      .enable_i(ram_enable[way]),
      .write_i(ram_write[way]),
      .address_i(ram_address[way]),
      .write_data_i(ram_write_data[way]),
      .read_data_o(read_data[way])
    );

    assign room_value_o[way] = ct_free_count(ram_write_data[way]) != '0;
  end

  assign read_data_o = read_data;
  assign ram_write_o = ram_write;
  assign room_address_o = room_address;

  // compare: the key against the eight slots on the ram output
  always_comb begin
    c_location = '0;
    if (c_op_i.kind == KIND_COMMAND && c_op_i.command == MAINT_READ) begin
      c_location = '{present: 1'b1, way: c_op_i.way, slot: c_op_i.slot};
    end else if (ct_has_key(c_op_i)) begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        for (int slot = SLOTS - 1; slot >= 0; slot--) begin
          if (read_data[way][slot].valid && read_data[way][slot].key == c_op_i.key) begin
            c_location = '{present: 1'b1, way: way[0], slot: SLOT_W'(slot)};
          end
        end
      end
    end
  end

  // update stage rows, from the rams or from the far row of a relocation
  always_ff @(posedge clk_i) begin
    if (c_valid_i && !replay_i && !relocate_start_i) begin
      u_rows <= read_data;
      u_location <= c_location;
    end else if (far_load_i) begin
      u_rows <= far_rows_i;
    end
  end

  assign u_rows_o = u_rows;
  assign u_location_o = u_location;

  // initialisation walk, one row of both ways per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row <= '0;
    end else if (init_busy) begin
      init_row <= init_row + 1'b1;
    end
  end

  assign init_busy = 32'(init_row) < CFG.rows;
  assign init_busy_o = init_busy;
  assign init_row_o = init_row;

endmodule
