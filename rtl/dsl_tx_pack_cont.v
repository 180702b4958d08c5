// ============================================================================
// dsl_tx_pack_cont.v : continuation rotators and register, one bit range
// ============================================================================

module dsl_tx_pack_cont #(
    // Bit range of the continuation register held here
    parameter LSB   = 0,
    parameter WIDTH = 960
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             plan_valid,
    input  wire             skid_free,
    input  wire [      2:0] plan_start,
    input  wire [     11:0] plan_pos,
    input  wire [      2:0] plan_slot,
    input  wire             plan_spill,
    input  wire [      1:0] plan_spill_vc,
    input  wire [    127:0] req_hdr0,
    input  wire [    127:0] req_hdr1,
    input  wire [      1:0] req_has_line,
    input  wire [   2303:0] req_data,
    input  wire [   2111:0] rsp_stream,
    input  wire [    319:0] mgt_msg0,
    input  wire [    319:0] mgt_msg1,
    // Lowest body of the range above, and of this range
    input  wire [    959:0] shift_in,
    output wire [    959:0] shift_out
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REQ_CONT_W = REQ_PLACED_W - BODY_W;
  localparam integer RSP_CONT_W = RSP_PLACED_W - BODY_W;
  localparam integer MGT_CONT_W = MGT_PLACED_W - BODY_W;

  // Window of each placed stream that falls in this range, clipped at the
  // end of the stream. A stream that ends below the range has no rotator.
  localparam integer REQ_W = (REQ_CONT_W - LSB < WIDTH) ? REQ_CONT_W - LSB : WIDTH;
  localparam integer RSP_W = (RSP_CONT_W - LSB < WIDTH) ? RSP_CONT_W - LSB : WIDTH;
  localparam integer MGT_W = (MGT_CONT_W - LSB < WIDTH) ? MGT_CONT_W - LSB : WIDTH;

  // --------------------------------------------------------------------------
  // Rotators, placed streams past the first body
  // --------------------------------------------------------------------------
  wire [WIDTH-1:0] req_spill;
  wire [WIDTH-1:0] rsp_spill;
  wire [WIDTH-1:0] mgt_spill;

  generate
    if (REQ_W > 0) begin : g_req
      wire [REQ_W-1:0] placed;

      dsl_tx_pack_rot #(
          .STREAM_W(REQ_STREAM_W),
          .MAX_POS (PK_SHIFT_Q - 1),
          .SLOTS   (2),
          .KEEP_LSB(REQ_HDR_W),
          .OUT_LSB (BODY_W + LSB),
          .OUT_W   (REQ_W)
      ) u_req_rot (
          .start (plan_start[PK_REQ]),
          .slot  (plan_slot[PK_REQ]),
          .pos   (plan_pos[PK_REQ*POS_W+:POS_W]),
          .keep  (req_has_line),
          .slots ({req_data, req_hdr1, req_data, req_hdr0}),
          .placed(placed)
      );

      if (REQ_W < WIDTH) begin : g_pad
        assign req_spill = {{(WIDTH - REQ_W) {1'b0}}, placed};
      end else begin : g_full
        assign req_spill = placed;
      end
    end else begin : g_no_req
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_req = |{req_data, req_hdr1, req_hdr0, req_has_line};
      /* verilator lint_on UNUSEDSIGNAL */
      assign req_spill = {WIDTH{1'b0}};
    end

    if (RSP_W > 0) begin : g_rsp
      wire [RSP_W-1:0] placed;

      dsl_tx_pack_rot #(
          .STREAM_W(RSP_STREAM_W),
          .MAX_POS (PK_SHIFT_Q),
          .SLOTS   (1),
          .OUT_LSB (BODY_W + LSB),
          .OUT_W   (RSP_W)
      ) u_rsp_rot (
          .start (plan_start[PK_RSP]),
          .slot  (plan_slot[PK_RSP]),
          .pos   (plan_pos[PK_RSP*POS_W+:POS_W]),
          .keep  (1'b1),
          .slots (rsp_stream),
          .placed(placed)
      );

      if (RSP_W < WIDTH) begin : g_pad
        assign rsp_spill = {{(WIDTH - RSP_W) {1'b0}}, placed};
      end else begin : g_full
        assign rsp_spill = placed;
      end
    end else begin : g_no_rsp
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rsp = |rsp_stream;
      /* verilator lint_on UNUSEDSIGNAL */
      assign rsp_spill = {WIDTH{1'b0}};
    end

    if (MGT_W > 0) begin : g_mgt
      wire [MGT_W-1:0] placed;

      dsl_tx_pack_rot #(
          .STREAM_W(MGT_STREAM_W),
          .MAX_POS (PK_SHIFT_Q),
          .SLOTS   (2),
          .OUT_LSB (BODY_W + LSB),
          .OUT_W   (MGT_W)
      ) u_mgt_rot (
          .start (plan_start[PK_MGT]),
          .slot  (plan_slot[PK_MGT]),
          .pos   (plan_pos[PK_MGT*POS_W+:POS_W]),
          .keep  (2'b11),
          .slots ({mgt_msg1, mgt_msg0}),
          .placed(placed)
      );

      if (MGT_W < WIDTH) begin : g_pad
        assign mgt_spill = {{(WIDTH - MGT_W) {1'b0}}, placed};
      end else begin : g_full
        assign mgt_spill = placed;
      end
    end else begin : g_no_mgt
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_mgt = |{mgt_msg1, mgt_msg0, plan_start[PK_MGT], plan_slot[PK_MGT],
                          plan_pos[PK_MGT*POS_W+:POS_W]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mgt_spill = {WIDTH{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Continuation register
  // --------------------------------------------------------------------------
  // The part beyond the body is the remainder of the message that spills.
  // The advance is formed here from the plan valid flag and the skid copy of
  // dsl_tx_pack_ctl, both flops, the same as dsl_tx_pack_body forms it. On
  // an advance without a spill the range takes the body above it, which
  // comes from the register of the next range.
  reg  [WIDTH-1:0] cont_q;
  reg  [WIDTH-1:0] cont_spill;
  wire [WIDTH-1:0] cont_shift;
  wire             advance;

  always @(*) begin
    case (plan_spill_vc)
      VC_REQ:  cont_spill = req_spill;
      VC_RSP:  cont_spill = rsp_spill;
      default: cont_spill = mgt_spill;
    endcase
  end

  generate
    if (LSB + WIDTH >= CONT_W) begin : g_top
      // Nothing lies above the top range
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_shift = |shift_in;
      /* verilator lint_on UNUSEDSIGNAL */
      assign cont_shift = cont_q >> BODY_W;
    end else if (WIDTH > BODY_W) begin : g_wide
      assign cont_shift = {shift_in, cont_q[WIDTH-1:BODY_W]};
    end else begin : g_body
      assign cont_shift = shift_in;
    end
  endgenerate

  assign advance = plan_valid && skid_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q <= {WIDTH{1'b0}};
    end else if (flush) begin
      cont_q <= {WIDTH{1'b0}};
    end else if (advance) begin
      cont_q <= plan_spill ? cont_spill : cont_shift;
    end
  end

  assign shift_out = cont_q[BODY_W-1:0];

endmodule
