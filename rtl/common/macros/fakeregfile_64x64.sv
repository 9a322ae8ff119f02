// Simulation model of the ASAP7 fakeregfile_64x64 macro (64 words of 64 bits, 1R1W)
module fakeregfile_64x64 (
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    output logic [63:0] rdata_out,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic        wclk,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] words[64];

  // An unknown write enable or address spoils the whole array, as the macro gives no guarantee
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < 64; i++) begin
        words[i] <= 'x;
      end
    end else if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data holds until the next read
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= words[raddr_in];
    end
  end

endmodule
