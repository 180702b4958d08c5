// ============================================================================
// dsl_crc32.v : two-stage CRC-32 over flit bytes 0 to 123
// ============================================================================

module dsl_crc32 #(
    // Fixed by dsl_crc_table.vh, keep the default
    parameter DATA_WIDTH = 992,
    // Sideband carried alongside the CRC with the same two-cycle latency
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

  `include "dsl_crc_table.vh"

  localparam SLICES = 8;
  localparam SLICE_WIDTH = CRC_DATA_WIDTH / SLICES;

  // --------------------------------------------------------------------------
  // Stage 1: partial reductions per slice
  // --------------------------------------------------------------------------

  wire [SLICES*CRC_WIDTH-1:0] part_next;
  reg  [SLICES*CRC_WIDTH-1:0] part_s1;
  reg  [      SIDE_WIDTH-1:0] side_s1;
  reg                         valid_s1;

  genvar slice;
  genvar bit_index;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [SLICE_WIDTH-1:0] slice_data = in_data[slice*SLICE_WIDTH+:SLICE_WIDTH];

      for (bit_index = 0; bit_index < CRC_WIDTH; bit_index = bit_index + 1) begin : g_bit
        localparam [SLICE_WIDTH-1:0] MASK =
            CRC_MASKS[bit_index*CRC_DATA_WIDTH+slice*SLICE_WIDTH+:SLICE_WIDTH];

        assign part_next[slice*CRC_WIDTH+bit_index] = ^(slice_data & MASK);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      part_s1 <= part_next;
      side_s1 <= in_side;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: combine the partials
  // --------------------------------------------------------------------------

  reg [CRC_WIDTH-1:0] crc_next;
  reg [CRC_WIDTH-1:0] crc_s2;
  reg [SIDE_WIDTH-1:0] side_s2;
  reg valid_s2;

  integer part;

  always @(*) begin
    crc_next = CRC_CONST;
    for (part = 0; part < SLICES; part = part + 1) begin
      crc_next = crc_next ^ part_s1[part*CRC_WIDTH+:CRC_WIDTH];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      crc_s2  <= crc_next;
      side_s2 <= side_s1;
    end
  end

  assign out_valid = valid_s2;
  assign out_crc   = crc_s2;
  assign out_side  = side_s2;

endmodule
