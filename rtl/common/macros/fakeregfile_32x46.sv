// Simulation model of the ASAP7 fakeregfile_32x46 macro (32 words of 46 bits, 1R1W)
module fakeregfile_32x46 (
    input  logic [ 4:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    output logic [45:0] rdata_out,
    input  logic [ 4:0] waddr_in,
    input  logic        wen_in,
    input  logic        wclk,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] words[32];

  // An unknown write enable or address spoils the whole array, as the macro gives no guarantee
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < 32; i++) begin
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
