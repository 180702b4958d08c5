// ============================================================================
// link_crc_abs.v : CRC stand-in for the link proofs
// ============================================================================

// Same ports and two-stage latency as rtl/common/dsl_crc32.v, with a zero
// CRC. The proof channel marks a corrupted flit by a nonzero CRC field, so
// every corruption is detected. A corruption that the real CRC misses is
// outside the link proofs.
module dsl_crc32 #(
    parameter DATA_WIDTH = 992,
    parameter SIDE_WIDTH = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [DATA_WIDTH-1:0] in_data,
    input  wire [SIDE_WIDTH-1:0] in_side,
    output wire                  out_valid,
    output wire [          31:0] out_crc,
    output wire [SIDE_WIDTH-1:0] out_side
);

  reg                  valid_s1;
  reg                  valid_s2;
  reg [SIDE_WIDTH-1:0] side_s1;
  reg [SIDE_WIDTH-1:0] side_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      side_s1 <= in_side;
    end
    if (valid_s1) begin
      side_s2 <= side_s1;
    end
  end

  assign out_valid = valid_s2;
  assign out_crc   = 32'h0000_0000;
  assign out_side  = side_s2;

  wire unused_ok = &{1'b0, in_data};

endmodule
