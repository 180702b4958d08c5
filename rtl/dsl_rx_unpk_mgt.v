// ============================================================================
// dsl_rx_unpk_mgt.v : management message assembly
// ============================================================================

module dsl_rx_unpk_mgt (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lnk_loss,
    input  wire [959:0] cont_body,
    input  wire [959:0] start_body,
    input  wire         cont_valid,
    input  wire         cont_done,
    input  wire         cont_err,
    input  wire [  3:0] cont_lim,
    input  wire [  5:0] cont_k0,
    input  wire         start_here,
    input  wire         start_done,
    input  wire         start_err,
    input  wire [  3:0] start_pos,
    output wire         out_valid,
    output wire [319:0] out_msg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                 cont_here = cont_valid && !lnk_loss;
  wire                 deliver_cont = cont_here && cont_done;
  wire                 deliver_start = start_here && start_done;
  wire                 deliver = deliver_cont || deliver_start;
  wire                 err = deliver_cont ? cont_err : start_err;

  wire [MGT_MSG_W-1:0] message;
  reg  [MGT_MSG_W-1:0] msg_q;
  reg                  valid_q;

  // --------------------------------------------------------------------------
  // Message quanta from the bodies
  // --------------------------------------------------------------------------
  // One register assembles the message and is the output, as for the lines
  genvar k;
  generate
    for (k = 0; k < MGT_MSG_QUANTA; k = k + 1) begin : g_quantum
      localparam [6:0] K7 = k;
      wire [4:0] start_index = {1'b0, start_pos} + k[4:0];
      wire [6:0] body_index = K7 - {1'b0, cont_k0};
      wire [3:0] cont_index = body_index[3:0];
      wire cont_valid_quantum = (K7 >= {1'b0, cont_k0}) && (body_index < {3'd0, cont_lim});
      wire [QUANT_W-1:0] start_word;
      wire [QUANT_W-1:0] cont_word;
      assign start_word = (start_index < 5'd15) ?
          start_body[start_index[3:0]*QUANT_W+:QUANT_W] : {QUANT_W{1'b0}};
      assign cont_word = (cont_index != 4'd15) ?
          cont_body[cont_index*QUANT_W+:QUANT_W] : {QUANT_W{1'b0}};
      assign message[k*QUANT_W+:QUANT_W] = (cont_here && cont_valid_quantum) ? cont_word :
          start_here ? start_word : msg_q[k*QUANT_W+:QUANT_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= deliver && !lnk_loss;
    end
  end

  // A malformed message reaches the agent with a zero opcode, so its slot is
  // freed there without a response
  always @(posedge clk) begin
    if (deliver) begin
      msg_q <= {message[MGT_MSG_W-1:MQ_OPC_W], err ? OPC_PAD : message[MQ_OPC_W-1:0]};
    end else if (cont_here || start_here) begin
      msg_q <= message;
    end
  end

  assign out_valid = valid_q;
  assign out_msg   = msg_q;

endmodule
