// ============================================================================
// dsl_tx_pack_rsp_data.v : response slot header and data register
// ============================================================================

module dsl_tx_pack_rsp_data (
    input  wire          clk,
    input  wire          in_valid,
    input  wire          in_ready,
    input  wire [  63:0] in_hdr,
    input  wire [2047:0] in_data,
    output wire [2111:0] slot_stream
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Data quanta from the line at offset[7:3], zeros after them
  function automatic [LINE_W-1:0] linearize;
    input [QLEN_W-1:0] len;
    input [4:0] offset;
    input [LINE_W-1:0] line;
    reg [QLEN_W-1:0] data_quanta;
    reg [4:0] index;
    integer i;
    begin
      data_quanta = len - 6'd1;
      linearize   = {LINE_W{1'b0}};
      for (i = 0; i < LINE_QUANTA; i = i + 1) begin
        index = offset + i[4:0];
        if (i < data_quanta) begin
          linearize[i*QUANT_W+:QUANT_W] = line[index*QUANT_W+:QUANT_W];
        end
      end
    end
  endfunction

  // The ready comes from the slot state of dsl_tx_pack_rsp, which loads the
  // slot in the same cycle
  reg  [RSP_HDR_W-1:0] hdr_q;
  reg  [   LINE_W-1:0] data_q;
  wire                 load_fire;

  assign load_fire = in_valid && in_ready;

  always @(posedge clk) begin
    if (load_fire) begin
      hdr_q  <= in_hdr;
      data_q <= linearize(in_hdr[MQ_LEN_LSB+:QLEN_W], in_hdr[RS_OFFS_LSB+3+:5], in_data);
    end
  end

  assign slot_stream = {data_q, hdr_q};

endmodule
