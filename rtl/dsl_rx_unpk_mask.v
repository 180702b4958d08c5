// ============================================================================
// dsl_rx_unpk_mask.v : request byte mask assembly
// ============================================================================

module dsl_rx_unpk_mask (
    input  wire         clk,
    input  wire         lnk_loss,
    input  wire [959:0] cont_body,
    input  wire [959:0] start_body,
    input  wire         cont_valid,
    input  wire         cont_done,
    input  wire [  3:0] cont_lim,
    input  wire [  5:0] cont_k0,
    input  wire [  5:0] cont_dend,
    input  wire [  7:0] cont_lo,
    input  wire [  7:0] cont_hi,
    input  wire         cont_rd,
    input  wire         cont_wrp,
    input  wire         start_here,
    input  wire         start_done,
    input  wire [  3:0] start_mbase,
    input  wire [  7:0] start_lo,
    input  wire [  7:0] start_hi,
    input  wire         start_rd,
    input  wire         start_wrp,
    output wire [255:0] out_mask
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire              cont_here = cont_valid && !lnk_loss;
  wire              deliver_cont = cont_here && cont_done;
  wire              deliver_start = start_here && start_done;
  wire              deliver = deliver_cont || deliver_start;

  wire [MASK_W-1:0] message_mask;
  wire [MASK_W-1:0] range_mask;
  reg  [MASK_W-1:0] mask_q;

  // --------------------------------------------------------------------------
  // Mask quanta from the bodies
  // --------------------------------------------------------------------------
  // The register holds the mask quanta while the message is assembled and the
  // final byte mask once it is delivered. A continuation wins in its own
  // quanta over a start of the same message at the same edge. The mask
  // quanta of a start are not checked against the body end, because those
  // past it come with the continuation.
  genvar j;
  generate
    for (j = 0; j < REQ_MASK_QUANTA; j = j + 1) begin : g_quantum
      localparam [6:0] J7 = j;
      wire [6:0] msg_index = {1'b0, cont_dend} + J7;
      wire [6:0] body_index = msg_index - {1'b0, cont_k0};
      wire [3:0] cont_index = body_index[3:0];
      wire cont_valid_quantum = cont_wrp && (msg_index >= {1'b0, cont_k0}) &&
          (body_index < {3'd0, cont_lim});
      wire [3:0] start_index = start_mbase + J7[3:0];
      wire [QUANT_W-1:0] cont_word;
      wire [QUANT_W-1:0] start_word;
      assign cont_word  = (cont_index != 4'd15) ? cont_body[cont_index*QUANT_W+:QUANT_W] : {QUANT_W{1'b0}};
      assign start_word = (start_index != 4'd15) ? start_body[start_index*QUANT_W+:QUANT_W] : {QUANT_W{1'b0}};
      assign message_mask[j*QUANT_W+:QUANT_W] = (cont_here && cont_valid_quantum) ? cont_word :
          start_here ? start_word : mask_q[j*QUANT_W+:QUANT_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Byte range of the block
  // --------------------------------------------------------------------------
  // The range is chosen without the link loss, so the loss input does not
  // reach the 256 compares. A continuation and a start of requests never
  // complete at one edge, so the choice is the same whenever it is used.
  wire       cont_last = cont_valid && cont_done;
  wire [7:0] lo = cont_last ? cont_lo : start_lo;
  wire [7:0] hi = cont_last ? cont_hi : start_hi;
  wire       rd = cont_last ? cont_rd : start_rd;
  wire       wrp = cont_last ? cont_wrp : start_wrp;

  // The first and last bits compare against constants
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  genvar i;
  generate
    for (i = 0; i < MASK_W; i = i + 1) begin : g_range
      localparam [7:0] I8 = i;
      assign range_mask[i] = (I8 >= lo) && (I8 <= hi);
    end
  endgenerate
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on CMPCONST */

  always @(posedge clk) begin
    if (deliver) begin
      mask_q <= rd ? {MASK_W{1'b0}} : (wrp ? (message_mask & range_mask) : range_mask);
    end else if (cont_here || start_here) begin
      mask_q <= message_mask;
    end
  end

  assign out_mask = mask_q;

endmodule
