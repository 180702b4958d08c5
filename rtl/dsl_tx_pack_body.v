// ============================================================================
// dsl_tx_pack_body.v : body rotators, segment merge and body output
// ============================================================================

module dsl_tx_pack_body (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          lnk_up,
    input  wire          plan_valid,
    input  wire [   2:0] plan_start,
    input  wire [  11:0] plan_pos,
    input  wire [   2:0] plan_slot,
    input  wire [   1:0] plan_cvc,
    input  wire [   7:0] plan_ccnt,
    input  wire [ 127:0] req_hdr0,
    input  wire [ 127:0] req_hdr1,
    input  wire [   1:0] req_has_line,
    input  wire [2303:0] req_data,
    input  wire [2111:0] rsp_stream,
    input  wire [ 319:0] mgt_msg0,
    input  wire [ 319:0] mgt_msg1,
    input  wire [ 959:0] cont_body,
    output wire          out_valid,
    input  wire          out_ready,
    output wire [ 959:0] out_body,
    output wire [   1:0] out_cvc,
    output wire [   7:0] out_ccnt
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OUT_W = BODY_W + VC_W + CCNT_W;

  // --------------------------------------------------------------------------
  // Rotators, first body of each placed stream
  // --------------------------------------------------------------------------
  wire [BODY_W-1:0] req_placed;
  wire [BODY_W-1:0] rsp_placed;
  wire [BODY_W-1:0] mgt_placed;

  dsl_tx_pack_rot #(
      .STREAM_W(REQ_STREAM_W),
      .MAX_POS (PK_SHIFT_Q - 1),
      .SLOTS   (2),
      .KEEP_LSB(REQ_HDR_W),
      .OUT_LSB (0),
      .OUT_W   (BODY_W)
  ) u_req_rot (
      .start (plan_start[PK_REQ]),
      .slot  (plan_slot[PK_REQ]),
      .pos   (plan_pos[PK_REQ*POS_W+:POS_W]),
      .keep  (req_has_line),
      .slots ({req_data, req_hdr1, req_data, req_hdr0}),
      .placed(req_placed)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(RSP_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (1),
      .OUT_LSB (0),
      .OUT_W   (BODY_W)
  ) u_rsp_rot (
      .start (plan_start[PK_RSP]),
      .slot  (plan_slot[PK_RSP]),
      .pos   (plan_pos[PK_RSP*POS_W+:POS_W]),
      .keep  (1'b1),
      .slots (rsp_stream),
      .placed(rsp_placed)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(MGT_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (2),
      .OUT_LSB (0),
      .OUT_W   (BODY_W)
  ) u_mgt_rot (
      .start (plan_start[PK_MGT]),
      .slot  (plan_slot[PK_MGT]),
      .pos   (plan_pos[PK_MGT*POS_W+:POS_W]),
      .keep  (2'b11),
      .slots ({mgt_msg1, mgt_msg0}),
      .placed(mgt_placed)
  );

  // Each placed stream is zero past its message, so segments merge by OR
  wire [BODY_W-1:0] body;

  assign body = cont_body | req_placed | rsp_placed | mgt_placed;

  // --------------------------------------------------------------------------
  // Output register with skid
  // --------------------------------------------------------------------------
  // The skid register loads whenever it is empty, so the ready input reaches
  // only the output register enable. A body is handed on only while lnk_up
  // is high, which dsl_tx_rply applies to the same handshake. dsl_tx_pack_ctl
  // keeps its own copy of both valid flags.
  reg              out_valid_q;
  reg  [OUT_W-1:0] out_q;
  reg              skid_valid_q;
  reg  [OUT_W-1:0] skid_q;
  wire [OUT_W-1:0] in_data;
  wire             advance;
  wire             out_load;

  assign advance  = plan_valid && !skid_valid_q;
  assign in_data  = {plan_ccnt, plan_cvc, body};
  assign out_load = !out_valid_q || (out_ready && lnk_up);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || advance;
      skid_valid_q <= 1'b0;
    end else if (advance) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!skid_valid_q) begin
      skid_q <= in_data;
    end
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_body  = out_q[BODY_W-1:0];
  assign out_cvc   = out_q[BODY_W+:VC_W];
  assign out_ccnt  = out_q[BODY_W+VC_W+:CCNT_W];

endmodule
