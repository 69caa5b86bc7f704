module fakeregfile_128x64 (
  input             rclk,
  input             ren_in,
  input      [6:0]  raddr_in,
  output reg [63:0] rdata_out,
  input             wclk,
  input             wen_in,
  input      [6:0]  waddr_in,
  input      [63:0] wdata_in,
  input      [63:0] wmask_in
);

  reg [63:0] memory [0:127];
  integer word;

  // an unknown enable or address corrupts what it may have touched
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < 128; word = word + 1) memory[word] <= 64'bx;
      end else if (wen_in === 1'b1) begin
        memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        memory[waddr_in] <= 64'bx;
      end
    end
  end

  // a read of the word being written returns undefined data
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && ^raddr_in !== 1'bx
          && !(wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in)))
        rdata_out <= memory[raddr_in];
      else
        rdata_out <= 64'bx;
    end
  end

endmodule
