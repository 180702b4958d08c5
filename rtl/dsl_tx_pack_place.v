// ============================================================================
// dsl_tx_pack_place.v : segment merge, continuation and body output
// ============================================================================

module dsl_tx_pack_place (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          lnk_up,
    input  wire          plan_valid,
    input  wire          plan_spill,
    input  wire [   1:0] plan_spill_vc,
    input  wire [   1:0] plan_cvc,
    input  wire [   7:0] plan_ccnt,
    input  wire          plan_req_done,
    input  wire          plan_rsp_done,
    input  wire          plan_rsp_cont,
    input  wire [3263:0] req_placed,
    input  wire [3007:0] rsp_placed,
    input  wire [1215:0] mgt_placed,
    input  wire          rsp_staged,
    input  wire          rsp_taken_at_flush,
    output wire          skid_free,
    output wire          skid_free_next,
    output wire          out_valid,
    input  wire          out_ready,
    output wire [ 959:0] out_body,
    output wire [   1:0] out_cvc,
    output wire [   7:0] out_ccnt,
    output wire          out_req_done,
    output wire [   1:0] rsp_flush
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OUT_W = BODY_W + VC_W + CCNT_W + 2;

  // --------------------------------------------------------------------------
  // Continuation register
  // --------------------------------------------------------------------------
  // Each placed stream is zero past its message, so segments merge by OR.
  // The part beyond the body is the remainder of a message that spills.
  reg  [CONT_W-1:0] cont_q;
  reg  [CONT_W-1:0] cont_spill;
  wire [BODY_W-1:0] body;
  wire              advance;

  always @(*) begin
    case (plan_spill_vc)
      VC_REQ: cont_spill = req_placed[BODY_W+:CONT_W];
      VC_RSP: begin
        cont_spill = {
          {(CONT_W - (RSP_PLACED_W - BODY_W)) {1'b0}}, rsp_placed[RSP_PLACED_W-1:BODY_W]
        };
      end
      default: begin
        cont_spill = {
          {(CONT_W - (MGT_PLACED_W - BODY_W)) {1'b0}}, mgt_placed[MGT_PLACED_W-1:BODY_W]
        };
      end
    endcase
  end

  assign body = cont_q[BODY_W-1:0] | req_placed[BODY_W-1:0] | rsp_placed[BODY_W-1:0] |
      mgt_placed[BODY_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q <= {CONT_W{1'b0}};
    end else if (flush) begin
      cont_q <= {CONT_W{1'b0}};
    end else if (advance) begin
      cont_q <= plan_spill ? cont_spill : (cont_q >> BODY_W);
    end
  end

  // --------------------------------------------------------------------------
  // Output register with skid
  // --------------------------------------------------------------------------
  // The skid register loads whenever it is empty, so the ready input reaches
  // only the output register enable.
  reg              out_valid_q;
  reg  [OUT_W-1:0] out_q;
  reg              skid_valid_q;
  reg              skid_free_q;
  reg  [OUT_W-1:0] skid_q;
  wire [OUT_W-1:0] in_data;
  wire             out_load;

  assign advance   = plan_valid && !skid_valid_q;
  assign skid_free = skid_free_q;
  assign in_data   = {plan_rsp_done, plan_req_done, plan_ccnt, plan_cvc, body};
  assign out_load  = !out_valid_q || (out_ready && lnk_up);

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

  // Copy for the parent's advance and the slot releases, away from the
  // enable tree of the wide skid and continuation registers. It is kept
  // inverted so synthesis cannot merge it with skid_valid_q.
  assign skid_free_next = flush || out_load || (skid_free_q && !advance);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_free_q <= 1'b1;
    end else begin
      skid_free_q <= skid_free_next;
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

  // Nothing leaves while the link is not up
  assign out_valid = out_valid_q && lnk_up;
  assign out_body = out_q[BODY_W-1:0];
  assign out_cvc = out_q[BODY_W+:VC_W];
  assign out_ccnt = out_q[BODY_W+VC_W+:CCNT_W];

  // The request completing in this body, for the sent-request queue
  assign out_req_done = out_q[OUT_W-2];

  // --------------------------------------------------------------------------
  // Responses lost at a loss
  // --------------------------------------------------------------------------
  // A response taken from dsl_ib_exe is lost until its last quantum has been
  // handed on: in the slot, the continuation, the skid or the output body.
  // Each response is counted at one place, the slot until its first segment
  // is placed and then where its last quantum is. A body handed on in the
  // loss cycle has left.
  // Up to five can be lost at once, and the event port takes three per cycle,
  // so the count is handed on over two cycles when needed.
  reg        cont_rsp_q;
  reg  [2:0] flush_left_q;
  wire       out_rsp_lost;
  wire       skid_rsp_lost;
  wire [2:0] flush_found;
  wire [1:0] flush_emit;

  assign out_rsp_lost = out_valid_q && out_q[OUT_W-1] && !(out_valid && out_ready);
  assign skid_rsp_lost = skid_valid_q && skid_q[OUT_W-1];
  assign flush_found = {2'd0, rsp_staged} + {2'd0, rsp_taken_at_flush} + {2'd0, cont_rsp_q} +
      {2'd0, out_rsp_lost} + {2'd0, skid_rsp_lost};
  assign flush_emit = (flush_left_q > 3'd3) ? 2'd3 : flush_left_q[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_rsp_q   <= 1'b0;
      flush_left_q <= 3'd0;
    end else begin
      if (flush) begin
        cont_rsp_q <= 1'b0;
      end else if (advance) begin
        cont_rsp_q <= plan_rsp_cont;
      end
      flush_left_q <= flush_left_q - {1'b0, flush_emit} + (flush ? flush_found : 3'd0);
    end
  end

  assign rsp_flush = flush_emit;

endmodule
