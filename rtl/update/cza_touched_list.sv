module cza_touched_list
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type record_t = cza_update_pkg::cza_record_t,
  localparam int unsigned RECORDS = CFG.touched_records,
  localparam int unsigned INDEX_W = cza_clog2(RECORDS),
  localparam int unsigned COUNT_W = $clog2(RECORDS + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               append_i,
  input  record_t            append_record_i,
  input  logic               read_i,
  input  logic [INDEX_W-1:0] read_index_i,
  output record_t            read_record_o,
  input  logic               clear_i,
  output logic [COUNT_W-1:0] count_o,
  output logic               full_o
);

  logic [COUNT_W-1:0] count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
    end else if (clear_i) begin
      count <= '0;
    end else if (append_i) begin
      count <= count + 1'b1;
    end
  end

  cza_ram_sp #(
    .DEPTH(RECORDS),
    .WIDTH($bits(record_t))
  ) u_records (
    .clk_i(clk_i),
    .enable_i(append_i || read_i),
    .write_i(append_i),
    .address_i(append_i ? INDEX_W'(count) : read_index_i),
    .write_data_i(append_record_i),
    .read_data_o(read_record_o)
  );

  assign count_o = count;
  assign full_o = (32'(count) == RECORDS);

`ifndef SYNTHESIS
  never_overflows_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    append_i |-> !full_o);
  one_access_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(append_i && read_i));
  no_append_on_clear_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(append_i && clear_i));
  read_in_list_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i |-> (32'(read_index_i) < 32'(count)));
`endif

endmodule
