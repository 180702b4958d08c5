// ============================================================================
// dsl_tx_rply.v : sequence numbers, replay buffer, header and CRC
// ============================================================================

module dsl_tx_rply (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  15:0] cfg_replay_tmo,
    input  wire [   3:0] cfg_retrain_limit,
    input  wire [   7:0] cfg_ack_count,
    input  wire [   7:0] cfg_ack_timer,
    input  wire          lnk_up,
    input  wire          lnk_loss,
    input  wire          lnk_resume,
    input  wire [  63:0] lnk_ctrl_q0,
    input  wire          lnk_rply_ctrl_valid,
    output wire          lnk_rply_ctrl_ready,
    input  wire [ 959:0] lnk_rply_ctrl_body,
    output wire          rply_lnk_retrain_req,
    input  wire          pack_rply_valid,
    output wire          pack_rply_ready,
    input  wire [ 959:0] pack_rply_body,
    input  wire [   1:0] pack_rply_cvc,
    input  wire [   7:0] pack_rply_ccnt,
    input  wire          chk_rply_ack_valid,
    input  wire [   9:0] chk_rply_ack_seq,
    input  wire          chk_rply_nak,
    input  wire [   9:0] chk_rply_rx_ack,
    input  wire          chk_rply_nak_req,
    input  wire          chk_rply_ack_req,
    input  wire          pcs_locked,
    output wire          pcs_tx_valid,
    input  wire          pcs_tx_ready,
    output wire [1023:0] pcs_tx_flit,
    output wire          rply_evt_replay,
    output wire          rply_evt_retrain
);

  // Shared table, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Replay buffer entries, fewer only in the formal proofs
  parameter integer REPLAY_DEPTH = RPLY_DEPTH;
  localparam integer REPLAY_IDX_W = $clog2(REPLAY_DEPTH);

  // Output FIFO depth. The select stage, two CRC stages and one FIFO entry
  // in flight at full rate take four credits, so a fifth keeps the rate.
  localparam integer OUT_DEPTH = 5;
  localparam integer OCC_W = 3;
  localparam [OCC_W-1:0] OCC_LIMIT = OUT_DEPTH[OCC_W-1:0];
  localparam integer OUT_IDX_W = 3;
  localparam [OUT_IDX_W-1:0] OUT_LAST = OUT_DEPTH[OUT_IDX_W-1:0] - 1'b1;

  localparam integer TMR_W = 16;
  localparam integer KEEP_W = 8;
  localparam integer AGE_W = 8;
  localparam integer FAIL_W = 4;

  // Replay SRAM word: body, credit field and the sequence number
  localparam integer RW_CVC_LSB = BODY_W;
  localparam integer RW_CCNT_LSB = RW_CVC_LSB + VC_W;
  localparam integer RW_SEQ_LSB = RW_CCNT_LSB + CCNT_W;
  localparam integer RW_USED = RW_SEQ_LSB + SEQ_W;
  localparam integer RW_COLS = FLIT_W / 256;

  localparam [SEQ_W-1:0] SEQ_LAST = SEQ_MOD[SEQ_W-1:0] - 1'b1;
  localparam [SEQ_W-1:0] WINDOW_SEQ = REPLAY_DEPTH[SEQ_W-1:0];
  // The keepalive is presented 3 edges after its select edge. It is selected
  // once 252 cycles have passed without a taken flit, so the PCS can take it
  // right after KEEPALIVE_IDLE such cycles.
  localparam integer KEEP_LEAD = 4;
  localparam integer KEEP_SELECT = KEEPALIVE_IDLE - KEEP_LEAD;
  localparam [KEEP_W-1:0] KEEP_LIMIT = KEEP_SELECT[KEEP_W-1:0];

  // ==========================================================================
  // Registered inputs
  // ==========================================================================
  reg locked_q;
  reg state_up_q;
  reg ctrl_seen_q;
  reg tx_hold_q;
  reg [TMR_W-1:0] replay_tmo_q;

  // ==========================================================================
  // Pointers and replay control
  // ==========================================================================
  reg [SEQ_W-1:0] next_seq_q;
  reg [SEQ_W-1:0] ack_seq_q;
  reg [SEQ_W-1:0] read_seq_q;
  reg rply_active_q;
  reg [FAIL_W-1:0] rply_fails_q;
  reg retrain_req_q;

  reg ack_valid_q;
  reg [SEQ_W-1:0] ack_value_q;
  reg ack_nak_q;

  reg [TMR_W-1:0] tmr_q;
  reg tmr_expire_q;

  // Ack and keepalive scheduling
  reg nak_pend_q;
  reg ack_req_q;
  reg [SEQ_W-1:0] ack_last_q;
  reg [AGE_W-1:0] ack_age_q;
  reg ack_force_q;
  reg [KEEP_W-1:0] keep_q;
  reg [OCC_W-1:0] occ_q;

  reg evt_replay_q;
  reg evt_retrain_q;

  // ==========================================================================
  // Select stage
  // ==========================================================================
  // Both readies are registered. They are computed from the next state of
  // this stage, so a source that sees ready high is taken in that cycle.
  reg pack_ready_q;
  reg ctrl_ready_q;

  wire [SEQ_W-1:0] outstanding = next_seq_q - ack_seq_q;
  wire window_full = (outstanding >= WINDOW_SEQ);
  wire window_last = (outstanding == WINDOW_SEQ - 1'b1);
  wire credit_ok = (occ_q < OCC_LIMIT);
  wire own_ok = lnk_up & locked_q;
  wire data_ok = own_ok & state_up_q & ~retrain_req_q;

  wire nak_first = nak_pend_q & own_ok;
  wire urgent = nak_first | ctrl_seen_q;
  wire rply_go = rply_active_q & data_ok;

  // The replay read is granted one cycle ahead, like the readies, so the
  // SRAM enable and address leave flops. The grant is refused in the cycle
  // of a new DATA select, because the SRAM is written in the next cycle.
  reg rply_grant_q;
  reg ram_write_q;

  reg s0_valid_q;
  wire ack_dirty = (chk_rply_rx_ack != ack_last_q) | ack_req_q;
  wire ack_forced = ack_force_q & own_ok & ~s0_valid_q;
  wire keep_due = (keep_q == KEEP_LIMIT) & (occ_q == {OCC_W{1'b0}}) & own_ok;

  // A granted ready wins the slot. The ready is low in the cycle of a forced
  // ack, so new DATA never takes its slot. The ready is registered and the
  // packer offers from a flop, so a body offered in the loss cycle is refused
  // here with lnk_up, and the packer counts it as taken only under the same
  // term.
  // The replay grant holds every replay term of the next state but lnk_up,
  // which is checked again here, and is never given in a write cycle.
  wire sel_new = pack_ready_q & pack_rply_valid & lnk_up;
  wire sel_ctrl = ctrl_ready_q & lnk_rply_ctrl_valid;
  wire sel_nak = credit_ok & nak_first & ~ctrl_ready_q;
  wire sel_rply = rply_grant_q & lnk_up;
  wire sel_ackf = credit_ok & ~urgent & ~rply_go & ack_forced;
  wire sel_idle = credit_ok & ~urgent & ~rply_go & ~ack_forced & ~sel_new & own_ok &
                  ((~s0_valid_q & ack_dirty) | keep_due);
  wire sel_own = sel_nak | sel_ackf | sel_idle;
  wire sel_any = sel_own | sel_ctrl | sel_rply | sel_new;

  assign lnk_rply_ctrl_ready = ctrl_ready_q;
  assign pack_rply_ready     = pack_ready_q;

  // --------------------------------------------------------------------------
  // Select register
  // --------------------------------------------------------------------------
  reg s0_kind_q;
  reg s0_rply_q;
  reg s0_nak_q;
  reg s0_resume_q;
  reg [SEQ_W-1:0] s0_seq_q;
  reg [VC_W-1:0] s0_cvc_q;
  reg [CCNT_W-1:0] s0_ccnt_q;
  reg [BODY_W-1:0] s0_body_q;

  wire ctrl_resume = (lnk_rply_ctrl_body[CQ_TYPE_LSB+:4] == CTRL_RESUME);

  // --------------------------------------------------------------------------
  // Replay SRAM
  // --------------------------------------------------------------------------
  // A new DATA flit is written from the select register in the cycle after
  // its select, so no partition input reaches the macro pins. The write is
  // not cancelled by a loss or retrain, because an entry beyond next_seq_q
  // is never read and a resume must find the flit.
  wire [FLIT_W-1:0] ram_wdata;
  wire [FLIT_W-1:0] ram_rdata;

  assign ram_wdata = {{(FLIT_W - RW_USED) {1'b0}}, s0_seq_q, s0_ccnt_q, s0_cvc_q, s0_body_q};

  dsl_ram_1p #(
      .WIDTH    (FLIT_W),
      .DEPTH    (REPLAY_DEPTH),
      .COL_WIDTH(256),
      .MACRO    ("fakeram7_256x256")
  ) u_ram (
      .clk   (clk),
      .en    (ram_write_q | rply_grant_q),
      .we    (ram_write_q),
      .addr  (ram_write_q ? s0_seq_q[REPLAY_IDX_W-1:0] : read_seq_q[REPLAY_IDX_W-1:0]),
      .col_we({RW_COLS{1'b1}}),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  wire [QUANT_W-1:0] idle_q0 = {lnk_ctrl_q0[QUANT_W-1:CQ_TYPE_LSB+4], CTRL_IDLE};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= sel_any & ~lnk_loss;
    end
  end

  always @(posedge clk) begin
    if (sel_any) begin
      s0_kind_q   <= ~(sel_new | sel_rply);
      s0_rply_q   <= sel_rply;
      s0_nak_q    <= sel_nak;
      s0_resume_q <= sel_ctrl & ctrl_resume;
      s0_seq_q    <= sel_rply ? read_seq_q : sel_new ? next_seq_q : {SEQ_W{1'b0}};
      s0_cvc_q    <= sel_new ? pack_rply_cvc : {VC_W{1'b0}};
      s0_ccnt_q   <= sel_new ? pack_rply_ccnt : {CCNT_W{1'b0}};
    end
    if (sel_new) begin
      s0_body_q <= pack_rply_body;
    end else if (sel_ctrl) begin
      s0_body_q <= lnk_rply_ctrl_body;
    end else if (sel_own) begin
      s0_body_q <= {{(BODY_W - QUANT_W) {1'b0}}, idle_q0};
    end
  end

  // ==========================================================================
  // Header insertion and CRC
  // ==========================================================================
  // The ack goes into the header here, one stage after the select, so a
  // replayed flit and every CTRL flit carry the ack of this cycle. A RESUME
  // flit gets the same ack in quantum 1.
  wire [BODY_W-1:0] source_body = s0_rply_q ? ram_rdata[BODY_W-1:0] : s0_body_q;
  wire [SEQ_W-1:0] ins_q1_ack = s0_resume_q ? chk_rply_rx_ack : source_body[CR_ACK_LSB+:SEQ_W];
  wire [BODY_W-1:0] ins_body = {
    source_body[BODY_W-1:CR_ACK_LSB+SEQ_W], ins_q1_ack, source_body[CR_ACK_LSB-1:0]
  };
  wire [VC_W-1:0] ins_cvc = s0_rply_q ? ram_rdata[RW_CVC_LSB+:VC_W] : s0_cvc_q;
  wire [CCNT_W-1:0] ins_ccnt = s0_rply_q ? ram_rdata[RW_CCNT_LSB+:CCNT_W] : s0_ccnt_q;
  wire [HDR_W-1:0] ins_hdr = {ins_ccnt, ins_cvc, s0_nak_q, chk_rply_rx_ack, s0_seq_q, s0_kind_q};

  wire crc_valid;
  wire [CRC_W-1:0] crc_value;
  wire crc_side;

  dsl_crc32 #(
      .DATA_WIDTH(CRC_DATA_W),
      .SIDE_WIDTH(1)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s0_valid_q),
      .in_data  ({ins_body, ins_hdr}),
      .in_side  (1'b0),
      .out_valid(crc_valid),
      .out_crc  (crc_value),
      .out_side (crc_side)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  // The flit is written at insertion and its CRC two cycles later into an
  // array of its own, so the flit is not carried through the CRC stages. The
  // credit count keeps the insertion slot clear of every unsent entry.
  reg [CRC_DATA_W-1:0] out_flit_q[0:OUT_DEPTH-1];
  reg [CRC_W-1:0] out_crc_q[0:OUT_DEPTH-1];
  reg [OUT_IDX_W-1:0] out_flit_ptr_q;
  reg [OUT_IDX_W-1:0] out_crc_ptr_q;
  reg [OUT_IDX_W-1:0] out_read_ptr_q;
  reg [OCC_W-1:0] out_count_q;
  reg out_valid_q;
  reg crc_live_s1_q;
  reg crc_live_s2_q;
  wire tx_take;

  // A flit already presented stays presented when the lock drops, but no
  // new one is started without lock.
  assign pcs_tx_valid = out_valid_q & (locked_q | tx_hold_q);
  assign pcs_tx_flit  = {out_crc_q[out_read_ptr_q], out_flit_q[out_read_ptr_q]};
  assign tx_take      = pcs_tx_valid & pcs_tx_ready;

  // Loss flush. Only the flit waiting at pcs_tx is kept, because valid must
  // hold until ready. Every other entry, the select register and both CRC
  // stages are dropped, and the CRC stages are cancelled here because
  // dsl_crc32 has no flush and a stale CRC would land on the next flit.
  wire out_keep = pcs_tx_valid & ~pcs_tx_ready;
  wire [OUT_IDX_W-1:0] out_read_inc = (out_read_ptr_q == OUT_LAST) ? {OUT_IDX_W{1'b0}} :
                                      out_read_ptr_q + 1'b1;
  wire [OCC_W-1:0] out_count_next = lnk_loss ? {{(OCC_W - 1) {1'b0}}, out_keep} :
                                    out_count_q + {{(OCC_W - 1) {1'b0}}, crc_live_s2_q} -
                                    {{(OCC_W - 1) {1'b0}}, tx_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_flit_ptr_q <= {OUT_IDX_W{1'b0}};
      out_crc_ptr_q  <= {OUT_IDX_W{1'b0}};
      out_read_ptr_q <= {OUT_IDX_W{1'b0}};
      out_count_q    <= {OCC_W{1'b0}};
      out_valid_q    <= 1'b0;
      crc_live_s1_q  <= 1'b0;
      crc_live_s2_q  <= 1'b0;
    end else begin
      crc_live_s1_q <= s0_valid_q & ~lnk_loss;
      crc_live_s2_q <= crc_live_s1_q & ~lnk_loss;
      if (lnk_loss) begin
        out_flit_ptr_q <= out_read_inc;
        out_crc_ptr_q  <= out_read_inc;
        out_read_ptr_q <= out_keep ? out_read_ptr_q : out_read_inc;
      end else begin
        if (s0_valid_q) begin
          out_flit_ptr_q <= (out_flit_ptr_q == OUT_LAST) ? {OUT_IDX_W{1'b0}} :
                            out_flit_ptr_q + 1'b1;
        end
        if (crc_live_s2_q) begin
          out_crc_ptr_q <= (out_crc_ptr_q == OUT_LAST) ? {OUT_IDX_W{1'b0}} : out_crc_ptr_q + 1'b1;
        end
        if (tx_take) begin
          out_read_ptr_q <= out_read_inc;
        end
      end
      out_count_q <= out_count_next;
      out_valid_q <= (out_count_next != {OCC_W{1'b0}});
    end
  end

  // Storage
  always @(posedge clk) begin
    if (s0_valid_q) begin
      out_flit_q[out_flit_ptr_q] <= {ins_body, ins_hdr};
    end
    if (crc_live_s2_q) begin
      out_crc_q[out_crc_ptr_q] <= crc_value;
    end
  end

  // ==========================================================================
  // Apply stage
  // ==========================================================================
  // All distances are taken from ack_seq_q, so every compare works on
  // registered values in parallel.
  wire [SEQ_W-1:0] ack_next = ack_value_q + 1'b1;
  wire [SEQ_W-1:0] dist_ack = ack_next - ack_seq_q;
  wire [SEQ_W-1:0] dist_read = read_seq_q - ack_seq_q;
  wire ack_ok = ack_valid_q & (dist_ack <= outstanding);
  wire [SEQ_W-1:0] ack_new = ack_ok ? ack_next : ack_seq_q;
  wire [SEQ_W-1:0] dist_new = ack_ok ? dist_ack : {SEQ_W{1'b0}};
  wire progress = ack_ok & (dist_ack != {SEQ_W{1'b0}});
  wire remain = (dist_new != outstanding);

  // Read pointer after this cycle's select, then the catch-up
  wire rply_last = (read_seq_q + 1'b1 == next_seq_q);
  wire act_after_sel = rply_active_q & ~(sel_rply & rply_last);
  wire read_behind = sel_rply ? (dist_read + 1'b1 < dist_new) : (dist_read < dist_new);
  wire catch_up = act_after_sel & read_behind;

  // Triggers, ignored outside UP because the resume replays anyway
  wire resent = rply_active_q & (dist_read > dist_new);
  wire nak_start = ack_ok & ack_nak_q & remain & (~rply_active_q | resent);
  wire tmr_start = tmr_expire_q & remain;
  wire start = (nak_start | tmr_start) & state_up_q & ~retrain_req_q;

  wire [FAIL_W-1:0] fails_base = progress ? {FAIL_W{1'b0}} : rply_fails_q;
  wire fails_full = (fails_base == {FAIL_W{1'b1}});
  wire [FAIL_W-1:0] fails_inc = fails_full ? fails_base : fails_base + 1'b1;
  wire to_retrain = start & (cfg_retrain_limit != {FAIL_W{1'b0}}) &
                    (fails_base + 1'b1 == cfg_retrain_limit);

  wire tmr_run = (outstanding != {SEQ_W{1'b0}}) & state_up_q & ~retrain_req_q;
  wire tmr_restart = progress | start | lnk_resume | ~tmr_run;

  // Resume: replay from the oldest unacknowledged flit in the cycle the
  // request clears, so no new DATA overtakes it
  wire rply_active_d = lnk_loss ? 1'b0 : lnk_resume ? remain : start ? ~to_retrain :
                       act_after_sel & ~(catch_up & ~remain);
  wire retrain_req_d = ~lnk_loss & ~lnk_resume & (retrain_req_q | (start & to_retrain));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rply_active_q <= 1'b0;
      retrain_req_q <= 1'b0;
    end else begin
      rply_active_q <= rply_active_d;
      retrain_req_q <= retrain_req_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q    <= {SEQ_W{1'b0}};
      ack_seq_q     <= {SEQ_W{1'b0}};
      read_seq_q    <= {SEQ_W{1'b0}};
      rply_fails_q  <= {FAIL_W{1'b0}};
      ack_valid_q   <= 1'b0;
      ack_value_q   <= SEQ_LAST;
      ack_nak_q     <= 1'b0;
      tmr_q         <= {TMR_W{1'b0}};
      tmr_expire_q  <= 1'b0;
      evt_replay_q  <= 1'b0;
      evt_retrain_q <= 1'b0;
    end else if (lnk_loss) begin
      next_seq_q    <= {SEQ_W{1'b0}};
      ack_seq_q     <= {SEQ_W{1'b0}};
      read_seq_q    <= {SEQ_W{1'b0}};
      rply_fails_q  <= {FAIL_W{1'b0}};
      ack_valid_q   <= 1'b0;
      ack_nak_q     <= 1'b0;
      tmr_q         <= {TMR_W{1'b0}};
      tmr_expire_q  <= 1'b0;
      evt_replay_q  <= 1'b0;
      evt_retrain_q <= 1'b0;
    end else begin
      // Ack register, applied next cycle
      ack_valid_q <= chk_rply_ack_valid;
      if (chk_rply_ack_valid) begin
        ack_value_q <= chk_rply_ack_seq;
        ack_nak_q   <= chk_rply_nak;
      end

      if (sel_new) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
      ack_seq_q <= ack_new;

      // Replay start, resume and retrain request
      evt_replay_q <= 1'b0;
      evt_retrain_q <= 1'b0;
      if (lnk_resume) begin
        rply_fails_q <= {FAIL_W{1'b0}};
        read_seq_q   <= ack_new;
      end else if (start & to_retrain) begin
        rply_fails_q  <= fails_base;
        evt_retrain_q <= 1'b1;
      end else if (start) begin
        rply_fails_q <= fails_inc;
        read_seq_q   <= ack_new;
        evt_replay_q <= 1'b1;
      end else begin
        rply_fails_q <= fails_base;
        if (catch_up) begin
          read_seq_q <= ack_new;
        end else if (sel_rply) begin
          read_seq_q <= read_seq_q + 1'b1;
        end
      end

      // Replay timer
      if (tmr_restart) begin
        tmr_q <= {TMR_W{1'b0}};
      end else if (tmr_q != {TMR_W{1'b1}}) begin
        tmr_q <= tmr_q + 1'b1;
      end
      tmr_expire_q <= ~tmr_restart & (tmr_q >= replay_tmo_q);
    end
  end

  assign rply_lnk_retrain_req = evt_retrain_q;
  assign rply_evt_retrain     = evt_retrain_q;
  assign rply_evt_replay      = evt_replay_q;

  // ==========================================================================
  // Ack, NAK and keepalive scheduling
  // ==========================================================================
  wire [SEQ_W-1:0] ack_unsent = chk_rply_rx_ack - ack_last_q;
  wire ack_count_hit = ({{(SEQ_W - 8) {1'b0}}, cfg_ack_count} <= ack_unsent);
  wire ack_timer_hit = (cfg_ack_timer <= ack_age_q);

  // Forced ack of the next cycle. It also clears the DATA ready, so the
  // ack-only flit goes ahead of a body offered in that cycle.
  wire ack_force_d = ~lnk_loss & ~s0_valid_q & ~sel_any & ack_dirty &
                     (ack_count_hit | ack_timer_hit);

  // Next state of the select inputs
  wire state_up_d = (lnk_ctrl_q0[CQ_STATE_LSB+:LST_W] == LST_UP);
  wire ctrl_seen_d = lnk_rply_ctrl_valid & ~sel_ctrl;
  wire nak_pend_d = ~lnk_loss & (chk_rply_nak_req | (nak_pend_q & ~sel_nak));
  wire [OCC_W-1:0] occ_d = lnk_loss ? {{(OCC_W - 1) {1'b0}}, out_keep} :
                           occ_q + {{(OCC_W - 1) {1'b0}}, sel_any} -
                           {{(OCC_W - 1) {1'b0}}, tx_take};

  // Readies and replay grant for the next cycle. lnk_up is taken as it is
  // now, which only errs at a loss, where sel_new refuses the body.
  // The credit is the compare of occ_d written out, so the select decision
  // enters it late.
  wire own_ok_d = lnk_up & pcs_locked;
  wire data_ok_d = own_ok_d & state_up_d & ~retrain_req_d & ~lnk_loss;
  wire credit_ok_d = lnk_loss | (occ_q < OCC_LIMIT - 1'b1) |
                     ((occ_q == OCC_LIMIT - 1'b1) & (tx_take | ~sel_any)) |
                     ((occ_q == OCC_LIMIT) & tx_take & ~sel_any);
  wire nak_first_d = nak_pend_d & own_ok_d;
  wire window_ok_d = ~window_full & ~(window_last & sel_new);
  wire pack_ready_d = credit_ok_d & ~nak_first_d & ~ctrl_seen_d & ~rply_active_d & data_ok_d &
                      window_ok_d & ~ack_force_d;
  wire ctrl_ready_d = credit_ok_d & ~nak_first_d & ctrl_seen_d;
  wire rply_grant_d = credit_ok_d & ~nak_first_d & ~ctrl_seen_d & rply_active_d & data_ok_d &
                      ~sel_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q     <= 1'b0;
      state_up_q   <= 1'b0;
      ctrl_seen_q  <= 1'b0;
      tx_hold_q    <= 1'b0;
      nak_pend_q   <= 1'b0;
      ack_req_q    <= 1'b0;
      ack_last_q   <= SEQ_LAST;
      ack_age_q    <= {AGE_W{1'b0}};
      ack_force_q  <= 1'b0;
      keep_q       <= {KEEP_W{1'b0}};
      occ_q        <= {OCC_W{1'b0}};
      pack_ready_q <= 1'b0;
      ctrl_ready_q <= 1'b0;
      rply_grant_q <= 1'b0;
      ram_write_q  <= 1'b0;
      replay_tmo_q <= {TMR_W{1'b0}};
    end else begin
      locked_q     <= pcs_locked;
      replay_tmo_q <= cfg_replay_tmo;
      state_up_q   <= state_up_d;
      ctrl_seen_q  <= ctrl_seen_d;
      tx_hold_q    <= pcs_tx_valid & ~pcs_tx_ready;
      occ_q        <= occ_d;
      nak_pend_q   <= nak_pend_d;
      pack_ready_q <= pack_ready_d;
      ctrl_ready_q <= ctrl_ready_d;
      rply_grant_q <= rply_grant_d;
      ram_write_q  <= sel_new;

      if (tx_take) begin
        keep_q <= {KEEP_W{1'b0}};
      end else if (keep_q != KEEP_LIMIT) begin
        keep_q <= keep_q + 1'b1;
      end

      if (lnk_loss) begin
        ack_req_q   <= 1'b0;
        ack_last_q  <= SEQ_LAST;
        ack_age_q   <= {AGE_W{1'b0}};
        ack_force_q <= 1'b0;
      end else begin
        // Every flit carries the ack of its insertion cycle
        if (s0_valid_q) begin
          ack_last_q <= chk_rply_rx_ack;
          ack_req_q  <= 1'b0;
        end else if (chk_rply_ack_req) begin
          ack_req_q <= 1'b1;
        end

        if (s0_valid_q | ~ack_dirty) begin
          ack_age_q <= {AGE_W{1'b0}};
        end else if (ack_age_q != {AGE_W{1'b1}}) begin
          ack_age_q <= ack_age_q + 1'b1;
        end
        ack_force_q <= ack_force_d;
      end
    end
  end

  // Only the checker reads these
  wire unused_ok = &{
      1'b0, lnk_ctrl_q0[CQ_TYPE_LSB+:4], crc_valid, crc_side, ram_rdata[FLIT_W-1:RW_SEQ_LSB]
  };

endmodule
