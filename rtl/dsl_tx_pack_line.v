// ============================================================================
// dsl_tx_pack_line.v : request line register
// ============================================================================

module dsl_tx_pack_line (
    input  wire          clk,
    input  wire          load,
    input  wire          partial,
    input  wire [   5:0] quanta,
    input  wire [   4:0] offset,
    input  wire [2303:0] rd_data,
    output wire [2303:0] data
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = REQ_DATA_Q * QUANT_W;

  // Data quanta from the line at addr[7:3], then the WRP mask, then zeros
  function automatic [DATA_W-1:0] linearize;
    input is_partial;
    input [QLEN_W-1:0] data_quanta;
    input [4:0] start;
    input [LINE_MASK_W-1:0] line;
    reg [4:0] index;
    reg [DATA_W-1:0] data_part;
    reg [DATA_W-1:0] mask_part;
    integer i;
    begin
      data_part = {DATA_W{1'b0}};
      for (i = 0; i < LINE_QUANTA; i = i + 1) begin
        index = start + i[4:0];
        if (i < data_quanta) begin
          data_part[i*QUANT_W+:QUANT_W] = line[index*QUANT_W+:QUANT_W];
        end
      end
      mask_part = {{(DATA_W - MASK_W) {1'b0}}, line[LINE_W+:MASK_W]} << (data_quanta * QUANT_W);
      linearize = is_partial ? (data_part | mask_part) : data_part;
    end
  endfunction

  // The load and the layout are registered in dsl_tx_pack_req one cycle
  // after the copy decision, while the SRAM output register still holds
  // the line
  reg [DATA_W-1:0] data_q;

  always @(posedge clk) begin
    if (load) begin
      data_q <= linearize(partial, quanta, offset, rd_data);
    end
  end

  assign data = data_q;

endmodule
