// ============================================================================
// fakeregfile_128x64.v : simulation model of the fakeregfile_128x64 macro
// ============================================================================

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire [63:0] wdata_in,
    input  wire        wclk
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is promised only in the cycle after a read, and a read of the
  // word being written returns unknown
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
