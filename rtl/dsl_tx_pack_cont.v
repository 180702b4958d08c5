// ============================================================================
// dsl_tx_pack_cont.v : continuation rotators and register
// ============================================================================

module dsl_tx_pack_cont (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          plan_valid,
    input  wire          skid_free,
    input  wire [   2:0] plan_start,
    input  wire [  11:0] plan_pos,
    input  wire [   2:0] plan_slot,
    input  wire          plan_spill,
    input  wire [   1:0] plan_spill_vc,
    input  wire [ 127:0] req_hdr0,
    input  wire [ 127:0] req_hdr1,
    input  wire [   1:0] req_has_line,
    input  wire [2303:0] req_data,
    input  wire [2111:0] rsp_stream,
    input  wire [ 319:0] mgt_msg0,
    input  wire [ 319:0] mgt_msg1,
    output wire [ 959:0] cont_body
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REQ_CONT_W = REQ_PLACED_W - BODY_W;
  localparam integer RSP_CONT_W = RSP_PLACED_W - BODY_W;
  localparam integer MGT_CONT_W = MGT_PLACED_W - BODY_W;

  // --------------------------------------------------------------------------
  // Rotators, placed streams past the first body
  // --------------------------------------------------------------------------
  wire [REQ_CONT_W-1:0] req_spill;
  wire [RSP_CONT_W-1:0] rsp_spill;
  wire [MGT_CONT_W-1:0] mgt_spill;

  dsl_tx_pack_rot #(
      .STREAM_W(REQ_STREAM_W),
      .MAX_POS (PK_SHIFT_Q - 1),
      .SLOTS   (2),
      .KEEP_LSB(REQ_HDR_W),
      .OUT_LSB (BODY_W),
      .OUT_W   (REQ_CONT_W)
  ) u_req_rot (
      .start (plan_start[PK_REQ]),
      .slot  (plan_slot[PK_REQ]),
      .pos   (plan_pos[PK_REQ*POS_W+:POS_W]),
      .keep  (req_has_line),
      .slots ({req_data, req_hdr1, req_data, req_hdr0}),
      .placed(req_spill)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(RSP_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (1),
      .OUT_LSB (BODY_W),
      .OUT_W   (RSP_CONT_W)
  ) u_rsp_rot (
      .start (plan_start[PK_RSP]),
      .slot  (plan_slot[PK_RSP]),
      .pos   (plan_pos[PK_RSP*POS_W+:POS_W]),
      .keep  (1'b1),
      .slots (rsp_stream),
      .placed(rsp_spill)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(MGT_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (2),
      .OUT_LSB (BODY_W),
      .OUT_W   (MGT_CONT_W)
  ) u_mgt_rot (
      .start (plan_start[PK_MGT]),
      .slot  (plan_slot[PK_MGT]),
      .pos   (plan_pos[PK_MGT*POS_W+:POS_W]),
      .keep  (2'b11),
      .slots ({mgt_msg1, mgt_msg0}),
      .placed(mgt_spill)
  );

  // --------------------------------------------------------------------------
  // Continuation register
  // --------------------------------------------------------------------------
  // The part beyond the body is the remainder of the message that spills.
  // The advance is formed here from the plan valid flag and the skid copy of
  // dsl_tx_pack_ctl, both flops, the same as dsl_tx_pack_body forms it.
  reg  [CONT_W-1:0] cont_q;
  reg  [CONT_W-1:0] cont_spill;
  wire              advance;

  always @(*) begin
    case (plan_spill_vc)
      VC_REQ:  cont_spill = req_spill;
      VC_RSP:  cont_spill = {{(CONT_W - RSP_CONT_W) {1'b0}}, rsp_spill};
      default: cont_spill = {{(CONT_W - MGT_CONT_W) {1'b0}}, mgt_spill};
    endcase
  end

  assign advance = plan_valid && skid_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q <= {CONT_W{1'b0}};
    end else if (flush) begin
      cont_q <= {CONT_W{1'b0}};
    end else if (advance) begin
      cont_q <= plan_spill ? cont_spill : (cont_q >> BODY_W);
    end
  end

  assign cont_body = cont_q[BODY_W-1:0];

endmodule
