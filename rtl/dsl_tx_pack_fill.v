// ============================================================================
// dsl_tx_pack_fill.v : per-flit segment plan and virtual channel priority
// ============================================================================

module dsl_tx_pack_fill (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        enable,
    input  wire        advance,
    input  wire [ 2:0] head_ready,
    input  wire [ 2:0] avail,
    input  wire [ 5:0] req_len,
    input  wire [ 3:0] req_ncmin,
    input  wire [ 5:0] rsp_len,
    input  wire [ 3:0] rsp_ncmin,
    input  wire [ 2:0] head_slot,
    input  wire [ 7:0] req_tag,
    input  wire        req_write,
    input  wire        ret_valid,
    input  wire [ 1:0] ret_vc,
    input  wire [ 7:0] ret_cnt,
    output wire [ 2:0] claim,
    output wire        ret_taken,
    output wire        start,
    output wire        start_write,
    output wire [ 7:0] start_tag,
    output wire        plan_valid,
    output wire [ 2:0] plan_start,
    output wire [11:0] plan_pos,
    output wire [ 2:0] plan_slot,
    output wire        plan_spill,
    output wire [ 1:0] plan_spill_vc,
    output wire [ 1:0] plan_cvc,
    output wire [ 7:0] plan_ccnt,
    output wire        plan_req_done,
    output wire        cont_active
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [QPOS_W-1:0] LAST_POS = 4'd15;
  localparam [QLEN_W-1:0] BODY_LEN = 6'd15;
  localparam [QLEN_W-1:0] MGT_LEN = 6'd5;
  localparam [QPOS_W-1:0] MGT_NCMIN = 4'd11;

  // --------------------------------------------------------------------------
  // Loop state: the message in progress
  // --------------------------------------------------------------------------
  reg  [       REM_W-1:0] cont_rem_q;
  reg  [        VC_W-1:0] cont_vc_q;

  // Plan register
  reg                     plan_valid_q;
  reg  [      PK_VCS-1:0] plan_start_q;
  reg  [PK_VCS*POS_W-1:0] plan_pos_q;
  reg  [      PK_VCS-1:0] plan_slot_q;
  reg                     plan_spill_q;
  reg  [        VC_W-1:0] plan_spill_vc_q;
  reg  [        VC_W-1:0] plan_cvc_q;
  reg  [      CCNT_W-1:0] plan_ccnt_q;
  reg                     plan_req_done_q;
  reg                     start_q;
  reg                     start_write_q;
  reg  [       TAG_W-1:0] start_tag_q;

  wire [      QLEN_W-1:0] len             [0:PK_VCS-1];
  wire [      QPOS_W-1:0] ncmin           [0:PK_VCS-1];
  wire [      QPOS_W-1:0] fit_last        [0:PK_VCS-1];

  assign len[PK_REQ]      = req_len;
  assign len[PK_RSP]      = rsp_len;
  assign len[PK_MGT]      = MGT_LEN;
  assign ncmin[PK_REQ]    = req_ncmin;
  assign ncmin[PK_RSP]    = rsp_ncmin;
  assign ncmin[PK_MGT]    = MGT_NCMIN;
  assign fit_last[PK_REQ] = FIT_LAST_REQ;
  assign fit_last[PK_RSP] = FIT_LAST_RSP;
  assign fit_last[PK_MGT] = FIT_LAST_MGT;

  // --------------------------------------------------------------------------
  // Fill loop
  // --------------------------------------------------------------------------
  // The continuation comes first. Then, at each boundary, the highest VC that
  // is staged, has a credit, has not started in this flit, fits its header
  // and keeps one completion per VC starts. Management is highest.
  reg [      PK_VCS-1:0] fill_start;
  reg [PK_VCS*POS_W-1:0] fill_pos;
  reg                    fill_spill;
  reg [             1:0] fill_spill_idx;
  reg [       REM_W-1:0] fill_spill_rem;
  reg [       REM_W-1:0] cont_rem_next;

  reg [      QPOS_W-1:0] position;
  reg [      PK_VCS-1:0] completed;
  reg [      PK_VCS-1:0] eligible;
  reg                    done;
  reg [             1:0] pick;
  reg [       REM_W-1:0] sum;
  integer step, v;

  always @(*) begin
    fill_start     = {PK_VCS{1'b0}};
    fill_pos       = {PK_VCS * POS_W{1'b0}};
    fill_spill     = 1'b0;
    fill_spill_idx = 2'd0;
    fill_spill_rem = {REM_W{1'b0}};
    completed      = {PK_VCS{1'b0}};
    done           = 1'b0;
    pick           = 2'd0;
    sum            = {REM_W{1'b0}};
    eligible       = {PK_VCS{1'b0}};

    // Continuation
    if (cont_rem_q >= BODY_LEN) begin
      position = LAST_POS;
    end else begin
      position = cont_rem_q[QPOS_W-1:0];
    end
    if ((cont_rem_q != {REM_W{1'b0}}) && (cont_rem_q <= BODY_LEN)) begin
      completed[cont_vc_q-2'd1] = 1'b1;
    end

    // New messages
    for (step = 0; step < PK_VCS; step = step + 1) begin
      for (v = 0; v < PK_VCS; v = v + 1) begin
        eligible[v] = !done && head_ready[v] && avail[v] && !fill_start[v] &&
            (position <= fit_last[v]) && (!completed[v] || (position >= ncmin[v]));
      end
      if (!done) begin
        if (eligible[PK_MGT]) begin
          pick = PK_MGT[1:0];
        end else if (eligible[PK_RSP]) begin
          pick = PK_RSP[1:0];
        end else begin
          pick = PK_REQ[1:0];
        end
        if (eligible == {PK_VCS{1'b0}}) begin
          done = 1'b1;
        end else begin
          fill_start[pick]            = 1'b1;
          fill_pos[pick*POS_W+:POS_W] = position;
          sum                         = {2'd0, position} + len[pick];
          if (sum > BODY_LEN) begin
            fill_spill     = 1'b1;
            fill_spill_idx = pick;
            fill_spill_rem = sum - BODY_LEN;
            done           = 1'b1;
          end else begin
            completed[pick] = 1'b1;
            position        = sum[QPOS_W-1:0];
          end
        end
      end
    end

    // Message in progress after this flit
    if (fill_spill) begin
      cont_rem_next = fill_spill_rem;
    end else if (cont_rem_q > BODY_LEN) begin
      cont_rem_next = cont_rem_q - BODY_LEN;
    end else begin
      cont_rem_next = {REM_W{1'b0}};
    end
  end

  wire has_content;
  wire flit;
  wire req_done;

  assign has_content = (cont_rem_q != {REM_W{1'b0}}) || (fill_start != {PK_VCS{1'b0}});
  assign flit = enable && (has_content || ret_valid);
  assign claim = enable ? fill_start : {PK_VCS{1'b0}};
  assign ret_taken = flit && ret_valid;

  // At most one request completes in a body
  assign req_done = ((cont_vc_q == VC_REQ) && (cont_rem_q != {REM_W{1'b0}}) &&
                     (cont_rem_q <= BODY_LEN)) ||
      (fill_start[PK_REQ] && !(fill_spill && (fill_spill_idx == PK_REQ[1:0])));

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_rem_q      <= {REM_W{1'b0}};
      cont_vc_q       <= VC_NONE;
      plan_valid_q    <= 1'b0;
      plan_start_q    <= {PK_VCS{1'b0}};
      plan_pos_q      <= {PK_VCS * POS_W{1'b0}};
      plan_slot_q     <= {PK_VCS{1'b0}};
      plan_spill_q    <= 1'b0;
      plan_spill_vc_q <= VC_NONE;
      plan_cvc_q      <= VC_NONE;
      plan_ccnt_q     <= {CCNT_W{1'b0}};
      plan_req_done_q <= 1'b0;
      start_q         <= 1'b0;
      start_write_q   <= 1'b0;
      start_tag_q     <= {TAG_W{1'b0}};
    end else begin
      start_q <= claim[PK_REQ];
      if (claim[PK_REQ]) begin
        start_write_q <= req_write;
        start_tag_q   <= req_tag;
      end

      if (flush) begin
        cont_rem_q   <= {REM_W{1'b0}};
        cont_vc_q    <= VC_NONE;
        plan_valid_q <= 1'b0;
      end else if (flit) begin
        cont_rem_q <= cont_rem_next;
        if (fill_spill) begin
          cont_vc_q <= fill_spill_idx + 2'd1;
        end
        plan_valid_q    <= 1'b1;
        plan_start_q    <= fill_start;
        plan_pos_q      <= fill_pos;
        plan_slot_q     <= head_slot;
        plan_spill_q    <= fill_spill;
        plan_spill_vc_q <= fill_spill_idx + 2'd1;
        plan_cvc_q      <= ret_valid ? ret_vc : VC_NONE;
        plan_ccnt_q     <= ret_valid ? ret_cnt : {CCNT_W{1'b0}};
        plan_req_done_q <= req_done;
      end else if (advance) begin
        plan_valid_q <= 1'b0;
      end
    end
  end

  assign start         = start_q;
  assign start_write   = start_write_q;
  assign start_tag     = start_tag_q;
  assign plan_valid    = plan_valid_q;
  assign plan_start    = plan_start_q;
  assign plan_pos      = plan_pos_q;
  assign plan_slot     = plan_slot_q;
  assign plan_spill    = plan_spill_q;
  assign plan_spill_vc = plan_spill_vc_q;
  assign plan_cvc      = plan_cvc_q;
  assign plan_ccnt     = plan_ccnt_q;
  assign plan_req_done = plan_req_done_q;
  assign cont_active   = (cont_rem_q != {REM_W{1'b0}});

endmodule
