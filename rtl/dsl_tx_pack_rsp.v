// ============================================================================
// dsl_tx_pack_rsp.v : response staging slots
// ============================================================================

module dsl_tx_pack_rsp (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          accept_en,
    input  wire          flush,
    input  wire          in_valid,
    output wire          in_ready,
    input  wire [  63:0] in_hdr,
    input  wire [2047:0] in_data,
    output wire          head_ready,
    output wire [   5:0] head_len,
    output wire          head_slot,
    input  wire          claim,
    input  wire          release_valid,
    input  wire          release_slot,
    output wire [2111:0] slot0_stream,
    output wire [2111:0] slot1_stream,
    output wire          empty
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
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

  reg  [PK_SLOT_ST_W-1:0] state_q    [0:PK_SLOTS-1];
  reg  [   RSP_HDR_W-1:0] hdr_q      [0:PK_SLOTS-1];
  reg  [      LINE_W-1:0] data_q     [0:PK_SLOTS-1];
  reg  [      QLEN_W-1:0] len_q      [0:PK_SLOTS-1];
  reg                     load_ptr_q;
  reg                     head_ptr_q;

  wire [    PK_SLOTS-1:0] loadable;
  wire                    load_fire;
  wire                    claim_fire;

  genvar s;
  generate
    for (s = 0; s < PK_SLOTS; s = s + 1) begin : g_loadable
      assign loadable[s] = (state_q[s] == SLOT_FREE) ||
          ((state_q[s] == SLOT_CLAIMED) && release_valid && (release_slot == s));
    end
  endgenerate

  assign in_ready   = accept_en && loadable[load_ptr_q];
  assign load_fire  = in_valid && in_ready;
  assign claim_fire = claim && (state_q[head_ptr_q] == SLOT_READY);

  // --------------------------------------------------------------------------
  // Slot control
  // --------------------------------------------------------------------------
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        state_q[k] <= SLOT_FREE;
      end
      load_ptr_q <= 1'b0;
      head_ptr_q <= 1'b0;
    end else if (flush) begin
      // Loss drops every staged response, including one taken in this cycle
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        state_q[k] <= SLOT_FREE;
      end
      load_ptr_q <= 1'b0;
      head_ptr_q <= 1'b0;
    end else begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        if ((state_q[k] == SLOT_CLAIMED) && release_valid && (release_slot == k[0])) begin
          state_q[k] <= SLOT_FREE;
        end
      end
      if (claim_fire) begin
        state_q[head_ptr_q] <= SLOT_CLAIMED;
        head_ptr_q          <= ~head_ptr_q;
      end
      if (load_fire) begin
        state_q[load_ptr_q] <= SLOT_READY;
        load_ptr_q          <= ~load_ptr_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot contents
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (load_fire) begin
      hdr_q[load_ptr_q] <= in_hdr;
      data_q[load_ptr_q] <= linearize(
          in_hdr[MQ_LEN_LSB+:QLEN_W], in_hdr[RS_OFFS_LSB+3+:5], in_data
      );
      len_q[load_ptr_q] <= in_hdr[MQ_LEN_LSB+:QLEN_W];
    end
  end

  assign head_ready   = (state_q[head_ptr_q] == SLOT_READY);
  assign head_len     = len_q[head_ptr_q];
  assign head_slot    = head_ptr_q;
  assign slot0_stream = {data_q[0], hdr_q[0]};
  assign slot1_stream = {data_q[1], hdr_q[1]};
  assign empty        = (state_q[0] == SLOT_FREE) && (state_q[1] == SLOT_FREE);

endmodule
