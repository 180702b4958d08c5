// ============================================================================
// dsl_reg_slice.v : valid/ready register slice with skid buffer
// ============================================================================

module dsl_reg_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             in_fire;
  wire             out_load;

  assign in_fire  = in_valid & ~skid_valid_q;
  assign out_load = out_ready | ~out_valid_q;

  // Valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q  <= skid_valid_q | in_fire;
        skid_valid_q <= 1'b0;
      end else if (in_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Data. The skid register loads whenever it is empty, so out_ready reaches
  // only the output register enable.
  always @(posedge clk) begin
    if (~skid_valid_q) begin
      skid_data_q <= in_data;
    end
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  assign in_ready  = ~skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
