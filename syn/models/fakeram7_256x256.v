// ============================================================================
// fakeram7_256x256.v : simulation model of the fakeram7_256x256 macro
// ============================================================================

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:255];

  // rd_out holds while ce_in is low. A write leaves it unknown, because the
  // PDK model returns the old word there and the wrapper does not promise it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= {256{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
