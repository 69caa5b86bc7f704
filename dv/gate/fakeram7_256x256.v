module fakeram7_256x256 (
  input              clk,
  input              ce_in,
  input              we_in,
  input      [7:0]   addr_in,
  input      [255:0] wd_in,
  output reg [255:0] rd_out
);

  reg [255:0] memory [0:255];
  integer word;

  // an unknown enable, write enable or address corrupts what it may have touched
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < 256; word = word + 1) memory[word] <= 256'bx;
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        memory[addr_in] <= wd_in;
      end else begin
        memory[addr_in] <= 256'bx;
      end
    end

    // read data is held through writes and idle cycles
    if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) rd_out <= memory[addr_in];
      else rd_out <= 256'bx;
    end
  end

endmodule
