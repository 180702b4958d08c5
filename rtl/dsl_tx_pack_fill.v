// ============================================================================
// dsl_tx_pack_fill.v : per-flit segment plan and virtual channel priority
// ============================================================================

module dsl_tx_pack_fill (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        flush,
    input  wire        enable,
    input  wire        advance,
    input  wire        skid_free_next,
    input  wire [ 2:0] head_ready,
    input  wire [ 2:0] avail,
    input  wire [ 2:0] avail_more,
    input  wire [ 5:0] req_len,
    input  wire [ 5:0] rsp_len,
    input  wire [ 2:0] head_slot,
    input  wire [ 7:0] req_tag,
    input  wire        req_write,
    input  wire        ret_valid,
    input  wire [ 1:0] ret_vc,
    input  wire [ 7:0] ret_cnt,
    output wire [ 2:0] claim,
    output wire [ 2:0] consume,
    output wire        start,
    output wire        start_write,
    output wire [ 7:0] start_tag,
    output wire        plan_valid,
    output wire        plan_free,
    output wire [ 1:0] plan_req_release,
    output wire [ 1:0] plan_req_release_next,
    output wire        plan_rsp_release,
    output wire [ 1:0] plan_mgt_release,
    output wire [ 2:0] plan_start,
    output wire [11:0] plan_pos,
    output wire [ 2:0] plan_slot,
    output wire        plan_spill,
    output wire [ 1:0] plan_spill_vc,
    output wire [ 1:0] plan_cvc,
    output wire [ 7:0] plan_ccnt,
    output wire        plan_req_done,
    output wire        plan_rsp_done,
    output wire        plan_rsp_cont,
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
  reg                     plan_rsp_done_q;
  reg                     plan_rsp_cont_q;
  reg  [      PK_VCS-1:0] consume_q;
  reg                     start_q;
  reg                     start_write_q;
  reg  [       TAG_W-1:0] start_tag_q;

  // Release copies of the plan register
  reg                     plan_free_q;
  reg  [    PK_SLOTS-1:0] req_pend_q;
  reg                     rsp_pend_q;
  reg  [    PK_SLOTS-1:0] mgt_pend_q;
  reg  [    PK_SLOTS-1:0] req_release_q;
  reg                     rsp_release_q;
  reg  [    PK_SLOTS-1:0] mgt_release_q;

  wire [      QLEN_W-1:0] len             [0:PK_VCS-1];
  wire [      QPOS_W-1:0] fit_last        [0:PK_VCS-1];

  assign len[PK_REQ]      = req_len;
  assign len[PK_RSP]      = rsp_len;
  assign len[PK_MGT]      = MGT_LEN;
  assign fit_last[PK_REQ] = FIT_LAST_REQ;
  assign fit_last[PK_RSP] = FIT_LAST_RSP;
  assign fit_last[PK_MGT] = FIT_LAST_MGT;

  // --------------------------------------------------------------------------
  // End positions
  // --------------------------------------------------------------------------
  // Every position the loop can reach is the start position plus the lengths
  // of a set of VCs started before it. All eight sums and their compares are
  // formed in parallel, so the loop itself only selects among them.
  localparam integer SETS = 1 << PK_VCS;
  localparam integer END_W = REM_W + 1;
  localparam integer DECISION_W = 4 * PK_VCS + 3;

  wire [QPOS_W-1:0] base_pos;
  wire [PK_VCS-1:0] cont_done;
  wire [ END_W-1:0] end_pos   [  0:SETS-1];
  wire [  SETS-1:0] end_over;
  wire [  SETS-1:0] end_fits  [0:PK_VCS-1];
  wire [ END_W-1:0] req_mgt_len;
  wire [ END_W-1:0] rsp_len_x;

  assign base_pos = (cont_rem_q >= BODY_LEN) ? LAST_POS : cont_rem_q[QPOS_W-1:0];
  assign cont_done = ((cont_rem_q != {REM_W{1'b0}}) && (cont_rem_q <= BODY_LEN)) ?
      ({{(PK_VCS - 1) {1'b0}}, 1'b1} << (cont_vc_q - 2'd1)) : {PK_VCS{1'b0}};
  assign req_mgt_len = {1'b0, len[PK_REQ]} + {1'b0, len[PK_MGT]};
  assign rsp_len_x = {1'b0, len[PK_RSP]};

  // A presented response gives its length late from the port. Sets with the
  // response are therefore formed from the other members first, and the
  // length is compared against the limits left, not added before a compare.
  genvar y, f;
  generate
    for (y = 0; y < SETS; y = y + 1) begin : g_end
      wire [END_W-1:0] early_len;
      wire [END_W-1:0] early_pos;
      if ((y & 5) == 0) begin : g_none
        assign early_len = {END_W{1'b0}};
      end else if ((y & 5) == 1) begin : g_req
        assign early_len = {1'b0, len[PK_REQ]};
      end else if ((y & 5) == 4) begin : g_mgt
        assign early_len = {1'b0, len[PK_MGT]};
      end else begin : g_req_mgt
        assign early_len = req_mgt_len;
      end
      assign early_pos = {{(END_W - QPOS_W) {1'b0}}, base_pos} + early_len;

      if ((y & 2) == 0) begin : g_early
        assign end_pos[y]  = early_pos;
        assign end_over[y] = (end_pos[y] > {1'b0, BODY_LEN});
        for (f = 0; f < PK_VCS; f = f + 1) begin : g_fit
          assign end_fits[f][y] = (end_pos[y] <= {{(END_W - QPOS_W) {1'b0}}, fit_last[f]});
        end
      end else begin : g_late
        wire [END_W-1:0] over_room;
        assign over_room   = {1'b0, BODY_LEN} - early_pos;
        assign end_pos[y]  = early_pos + rsp_len_x;
        assign end_over[y] = (early_pos > {1'b0, BODY_LEN}) || (rsp_len_x > over_room);
        for (f = 0; f < PK_VCS; f = f + 1) begin : g_fit
          wire [END_W-1:0] fit_room;
          assign fit_room = {{(END_W - QPOS_W) {1'b0}}, fit_last[f]} - early_pos;
          assign end_fits[f][y] = (early_pos <= {{(END_W - QPOS_W) {1'b0}}, fit_last[f]}) &&
              (rsp_len_x <= fit_room);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Start decision
  // --------------------------------------------------------------------------
  // The continuation comes first. Then, at each boundary, the highest VC that
  // is staged, has a credit, has not started in this flit, fits its header
  // and keeps one completion per VC starts. Management is highest. The
  // decision is formed for all eight masks of staged heads with a credit, and
  // the mask itself, late from dsl_crd, only selects one of them.
  function automatic [DECISION_W-1:0] decide;
    input [PK_VCS-1:0] vc_mask;
    input [PK_VCS-1:0] done_vc;
    input [SETS-1:0] over;
    input [SETS-1:0] fit_req;
    input [SETS-1:0] fit_rsp;
    input [SETS-1:0] fit_mgt;
    reg [PK_VCS-1:0] started;
    reg [PK_VCS-1:0] eligible;
    reg [1:0] pick;
    reg stop;
    reg spill;
    reg [1:0] spill_idx;
    reg [3*PK_VCS-1:0] prior_sets;
    integer i;
    begin
      started    = {PK_VCS{1'b0}};
      stop       = 1'b0;
      spill      = 1'b0;
      spill_idx  = 2'd0;
      prior_sets = {3 * PK_VCS{1'b0}};
      for (i = 0; i < PK_VCS; i = i + 1) begin
        if (!stop) begin
          eligible[PK_REQ] = vc_mask[PK_REQ] && !started[PK_REQ] && fit_req[started] &&
              (!done_vc[PK_REQ] || over[started|3'b001]);
          eligible[PK_RSP] = vc_mask[PK_RSP] && !started[PK_RSP] && fit_rsp[started] &&
              (!done_vc[PK_RSP] || over[started|3'b010]);
          eligible[PK_MGT] = vc_mask[PK_MGT] && !started[PK_MGT] && fit_mgt[started] &&
              (!done_vc[PK_MGT] || over[started|3'b100]);
          if (eligible[PK_MGT]) begin
            pick = PK_MGT[1:0];
          end else if (eligible[PK_RSP]) begin
            pick = PK_RSP[1:0];
          end else begin
            pick = PK_REQ[1:0];
          end
          if (eligible == {PK_VCS{1'b0}}) begin
            stop = 1'b1;
          end else begin
            prior_sets[pick*3+:3] = started;
            started[pick]         = 1'b1;
            if (over[started]) begin
              spill     = 1'b1;
              spill_idx = pick;
              stop      = 1'b1;
            end
          end
        end
      end
      decide = {prior_sets, spill_idx, spill, started};
    end
  endfunction

  // The start of the last cycle is registered here and taken off the
  // counters of dsl_crd in this cycle, so the credit check subtracts it
  wire [PK_VCS-1:0] credit;
  wire [PK_VCS-1:0] ready_mask;
  wire [DECISION_W-1:0] mask_decision[0:SETS-1];
  wire [DECISION_W-1:0] decision;

  assign credit = avail_more | (avail & ~consume_q);
  assign ready_mask = head_ready & credit;

  genvar c;
  generate
    for (c = 0; c < SETS; c = c + 1) begin : g_dec
      assign mask_decision[c] = decide(
          c[PK_VCS-1:0], cont_done, end_over, end_fits[PK_REQ], end_fits[PK_RSP], end_fits[PK_MGT]
      );
    end
  endgenerate

  assign decision = mask_decision[ready_mask];

  // --------------------------------------------------------------------------
  // Plan from the decision
  // --------------------------------------------------------------------------
  wire    [      PK_VCS-1:0] fill_start;
  reg     [PK_VCS*POS_W-1:0] fill_pos;
  wire                       fill_spill;
  wire    [             1:0] fill_spill_idx;
  wire    [       REM_W-1:0] fill_spill_rem;
  reg     [       REM_W-1:0] cont_rem_next;
  // A spilling message ends before quantum 64, so the top bit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       END_W-1:0] spill_end;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                    p;

  assign fill_start     = decision[PK_VCS-1:0];
  assign fill_spill     = decision[PK_VCS];
  assign fill_spill_idx = decision[PK_VCS+1+:2];
  assign spill_end      = end_pos[fill_start];
  assign fill_spill_rem = spill_end[REM_W-1:0] - BODY_LEN;

  always @(*) begin
    for (p = 0; p < PK_VCS; p = p + 1) begin
      fill_pos[p*POS_W+:POS_W] = fill_start[p] ? end_pos[decision[PK_VCS+3+p*3+:3]][QPOS_W-1:0] :
          {POS_W{1'b0}};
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
  wire rsp_done;
  wire rsp_cont;

  assign has_content = (cont_rem_q != {REM_W{1'b0}}) || (fill_start != {PK_VCS{1'b0}});
  assign flit = enable && (has_content || ret_valid);
  assign claim = enable ? fill_start : {PK_VCS{1'b0}};

  // At most one request completes in a body
  assign req_done = cont_done[PK_REQ] ||
      (fill_start[PK_REQ] && !(fill_spill && (fill_spill_idx == PK_REQ[1:0])));

  // Response completing in the body, and one still in progress after it
  assign rsp_done = cont_done[PK_RSP] ||
      (fill_start[PK_RSP] && !(fill_spill && (fill_spill_idx == PK_RSP[1:0])));
  assign rsp_cont = (fill_spill && (fill_spill_idx == PK_RSP[1:0])) ||
      ((cont_rem_q > BODY_LEN) && (cont_vc_q == VC_RSP));

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // The plan valid, start and slot registers fan out to the rotators. The
  // slot releases and the plan room toward the ports come from copies of
  // their own. A release flag is set for the started slot while the plan
  // holds it and the skid register is empty in the same cycle, so the slot
  // partitions take the release straight from a flop. The room is kept
  // inverted so synthesis cannot merge it with plan_valid_q.
  function automatic [PK_SLOTS-1:0] slot_select;
    input started;
    input slot;
    begin
      slot_select = {started && slot, started && !slot};
    end
  endfunction

  reg [PK_SLOTS-1:0] req_pend_next;
  reg                rsp_pend_next;
  reg [PK_SLOTS-1:0] mgt_pend_next;

  always @(*) begin
    if (flush || (advance && !flit)) begin
      req_pend_next = {PK_SLOTS{1'b0}};
      rsp_pend_next = 1'b0;
      mgt_pend_next = {PK_SLOTS{1'b0}};
    end else if (flit) begin
      req_pend_next = slot_select(fill_start[PK_REQ], head_slot[PK_REQ]);
      rsp_pend_next = fill_start[PK_RSP];
      mgt_pend_next = slot_select(fill_start[PK_MGT], head_slot[PK_MGT]);
    end else begin
      req_pend_next = req_pend_q;
      rsp_pend_next = rsp_pend_q;
      mgt_pend_next = mgt_pend_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pend_q    <= {PK_SLOTS{1'b0}};
      rsp_pend_q    <= 1'b0;
      mgt_pend_q    <= {PK_SLOTS{1'b0}};
      req_release_q <= {PK_SLOTS{1'b0}};
      rsp_release_q <= 1'b0;
      mgt_release_q <= {PK_SLOTS{1'b0}};
    end else begin
      req_pend_q    <= req_pend_next;
      rsp_pend_q    <= rsp_pend_next;
      mgt_pend_q    <= mgt_pend_next;
      req_release_q <= plan_req_release_next;
      rsp_release_q <= rsp_pend_next && skid_free_next;
      mgt_release_q <= mgt_pend_next & {PK_SLOTS{skid_free_next}};
    end
  end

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
      plan_rsp_done_q <= 1'b0;
      plan_rsp_cont_q <= 1'b0;
      consume_q       <= {PK_VCS{1'b0}};
      start_q         <= 1'b0;
      start_write_q   <= 1'b0;
      start_tag_q     <= {TAG_W{1'b0}};
      plan_free_q     <= 1'b1;
    end else begin
      consume_q <= claim;
      start_q   <= claim[PK_REQ];
      if (claim[PK_REQ]) begin
        start_write_q <= req_write;
        start_tag_q   <= req_tag;
      end

      if (flush) begin
        cont_rem_q   <= {REM_W{1'b0}};
        cont_vc_q    <= VC_NONE;
        plan_valid_q <= 1'b0;
        plan_free_q  <= 1'b1;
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
        plan_rsp_done_q <= rsp_done;
        plan_rsp_cont_q <= rsp_cont;
        plan_free_q     <= 1'b0;
      end else if (advance) begin
        plan_valid_q <= 1'b0;
        plan_free_q  <= 1'b1;
      end
    end
  end

  assign consume          = consume_q;
  assign start            = start_q;
  assign start_write      = start_write_q;
  assign start_tag        = start_tag_q;
  assign plan_valid       = plan_valid_q;
  assign plan_free        = plan_free_q;
  assign plan_req_release = req_release_q;
  assign plan_req_release_next = req_pend_next & {PK_SLOTS{skid_free_next}};
  assign plan_rsp_release = rsp_release_q;
  assign plan_mgt_release = mgt_release_q;
  assign plan_start       = plan_start_q;
  assign plan_pos         = plan_pos_q;
  assign plan_slot        = plan_slot_q;
  assign plan_spill       = plan_spill_q;
  assign plan_spill_vc    = plan_spill_vc_q;
  assign plan_cvc         = plan_cvc_q;
  assign plan_ccnt        = plan_ccnt_q;
  assign plan_req_done    = plan_req_done_q;
  assign plan_rsp_done    = plan_rsp_done_q;
  assign plan_rsp_cont    = plan_rsp_cont_q;
  assign cont_active      = (cont_rem_q != {REM_W{1'b0}});

endmodule
