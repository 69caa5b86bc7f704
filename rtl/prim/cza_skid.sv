module cza_skid #(
  parameter type data_t = logic [31:0]
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  in_valid_i,
  output logic  in_ready_o,
  input  data_t in_data_i,
  output logic  out_valid_o,
  input  logic  out_ready_i,
  output data_t out_data_o
);

  data_t main_data;
  data_t spare_data;
  logic main_valid;
  logic spare_valid;

  assign in_ready_o = !spare_valid;
  assign out_valid_o = main_valid;
  assign out_data_o = main_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid <= 1'b0;
      spare_valid <= 1'b0;
    end else if (!main_valid || out_ready_i) begin
      main_valid <= spare_valid || in_valid_i;
      spare_valid <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid || out_ready_i) begin
      main_data <= spare_valid ? spare_data : in_data_i;
    end
    if (in_valid_i && in_ready_o && main_valid && !out_ready_i) begin
      spare_data <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  hold_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
`endif

endmodule
