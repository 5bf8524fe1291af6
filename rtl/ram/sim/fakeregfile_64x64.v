module fakeregfile_64x64 (
    input             rclk,
    input             wclk,
    output reg [63:0] rdata_out,
    input             wen_in,
    input             ren_in,
    input      [ 5:0] raddr_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] memory[0:63];
  integer word;

  // read keeps the old word when the same address is written in the same cycle
  always @(posedge rclk) begin
    if (ren_in === 1'bx) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

  // an unknown enable or address corrupts the whole array, so that a gate-level run cannot miss it
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < 64; word = word + 1) begin
        memory[word] <= {64{1'bx}};
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
