// ============================================================================
// dsl_lnk.v : link state machine, handshakes and loss detection
// ============================================================================

module dsl_lnk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cfg_link_en,
    input  wire [ 11:0] cfg_param_interval,
    input  wire [ 23:0] cfg_retrain_tmo,
    output wire         pcs_enable,
    output wire         pcs_retrain,
    input  wire         pcs_locked,
    output wire [  2:0] lnk_state,
    output wire         lnk_up,
    output wire         lnk_loss,
    output wire         lnk_attach,
    output wire         lnk_detach,
    output wire         lnk_resume,
    output wire [ 63:0] lnk_ctrl_q0,
    output wire [  7:0] lnk_epoch,
    output wire [  7:0] lnk_peer_epoch,
    output wire         lnk_rply_ctrl_valid,
    input  wire         lnk_rply_ctrl_ready,
    output wire [959:0] lnk_rply_ctrl_body,
    input  wire         rply_lnk_retrain_req,
    input  wire         chk_lnk_good,
    input  wire         chk_lnk_ctrl_valid,
    input  wire [959:0] chk_lnk_ctrl_body,
    input  wire         exe_lnk_ready,
    input  wire         pack_lnk_ready,
    output wire         lnk_crd_capture,
    input  wire [  8:0] crd_lnk_adv_req,
    input  wire [  8:0] crd_lnk_adv_rsp,
    input  wire [  8:0] crd_lnk_adv_mgt,
    output wire         lnk_crd_peer_valid,
    output wire [  8:0] lnk_crd_peer_req,
    output wire [  8:0] lnk_crd_peer_rsp,
    output wire [  8:0] lnk_crd_peer_mgt
);

  // Shared table, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUIET_W = 12;
  localparam integer LOSS_W = 11;
  localparam integer IVL_W = 12;
  localparam integer RTT_W = 24;
  localparam integer Q1_W = CP_ADV_MGT_LSB + ADV_W - QUANT_W;

  localparam [QUIET_W-1:0] QUIET_END = RESET_QUIET[QUIET_W-1:0];
  localparam [LOSS_W-1:0] LOSS_LAST = LOSS_LIMIT[LOSS_W-1:0] - 1'b1;
  localparam [EPOCH_W-1:0] EPOCH_NONE = {EPOCH_W{1'b0}};
  localparam [EPOCH_W-1:0] EPOCH_TOP = {EPOCH_W{1'b1}};
  localparam [EPOCH_W-1:0] EPOCH_FIRST = 8'd1;
  localparam [IVL_W-1:0] IVL_ONE = {{(IVL_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Received CTRL flit fields
  // ==========================================================================
  wire [3:0] f_type = chk_lnk_ctrl_body[CQ_TYPE_LSB+:4];
  wire [LST_W-1:0] f_state = chk_lnk_ctrl_body[CQ_STATE_LSB+:LST_W];
  wire [EPOCH_W-1:0] f_epoch = chk_lnk_ctrl_body[CQ_EPOCH_LSB+:EPOCH_W];
  wire [EPOCH_W-1:0] f_pepoch = chk_lnk_ctrl_body[CQ_PEPOCH_LSB+:EPOCH_W];
  wire f_round = chk_lnk_ctrl_body[CR_ROUND];
  wire f_echo = chk_lnk_ctrl_body[CR_ECHO];
  wire [ADV_W-1:0] f_adv_req = chk_lnk_ctrl_body[CP_ADV_REQ_LSB+:ADV_W];
  wire [ADV_W-1:0] f_adv_rsp = chk_lnk_ctrl_body[CP_ADV_RSP_LSB+:ADV_W];
  wire [ADV_W-1:0] f_adv_mgt = chk_lnk_ctrl_body[CP_ADV_MGT_LSB+:ADV_W];
  wire f_magic = (chk_lnk_ctrl_body[CQ_MAGIC_LSB+:16] == CTRL_MAGIC);

  reg [LST_W-1:0] state_q;
  reg [EPOCH_W-1:0] epoch_q;
  reg [EPOCH_W-1:0] peer_epoch_q;

  wire ctrl_ok = chk_lnk_ctrl_valid & f_magic;
  wire is_param = ctrl_ok & (f_type == CTRL_PARAM);
  wire is_idle = ctrl_ok & (f_type == CTRL_IDLE);
  wire is_resume = ctrl_ok & (f_type == CTRL_RESUME);
  wire f_current = (f_epoch == peer_epoch_q) & (f_pepoch == epoch_q) & (peer_epoch_q != EPOCH_NONE);
  wire f_up = (f_state == LST_UP);
  wire f_new_epoch = (f_epoch != peer_epoch_q);
  wire data_good = chk_lnk_good & ~chk_lnk_ctrl_valid;

  // ==========================================================================
  // State
  // ==========================================================================
  reg have_params_q;
  reg echoed_q;
  reg echo_up_q;
  reg peer_up_q;
  reg up_q;
  reg resuming_q;
  reg have_resume_q;
  reg round_q;
  reg pcs_retrain_q;
  reg pcs_enable_q;
  reg [ADV_W-1:0] peer_req_q;
  reg [ADV_W-1:0] peer_rsp_q;
  reg [ADV_W-1:0] peer_mgt_q;

  reg [QUIET_W-1:0] quiet_q;
  reg quiet_done_q;
  reg [LOSS_W-1:0] loss_cnt_q;
  reg [RTT_W-1:0] rtt_q;
  reg rtt_expire_q;

  wire loss_count_on = (state_q == LST_PARAM) | (state_q == LST_UP) |
                       ((state_q == LST_RETRAIN) & pcs_locked);
  wire loss_hit = loss_count_on & ~chk_lnk_good & (loss_cnt_q >= LOSS_LAST);

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  reg [LST_W-1:0] state_n;
  reg enter_param;
  reg enter_up;
  reg enter_retrain;
  reg retrain_own;
  reg resume_up;
  reg follow_round;
  reg lose;
  reg param_lost;
  reg take_params;
  reg echoed_n;
  reg echo_up_n;
  reg peer_up_n;
  reg have_resume_n;
  reg send_now;
  reg send_answer;

  always @(*) begin
    state_n       = state_q;
    enter_param   = 1'b0;
    enter_up      = 1'b0;
    enter_retrain = 1'b0;
    retrain_own   = 1'b0;
    resume_up     = 1'b0;
    follow_round  = 1'b0;
    lose          = 1'b0;
    param_lost    = 1'b0;
    take_params   = 1'b0;
    echoed_n      = echoed_q;
    echo_up_n     = echo_up_q;
    peer_up_n     = peer_up_q;
    have_resume_n = have_resume_q;
    send_now      = 1'b0;
    send_answer   = 1'b0;

    case (state_q)
      LST_DISABLED: begin
        if (cfg_link_en) begin
          state_n = LST_WAIT_PCS;
        end
      end

      LST_WAIT_PCS: begin
        if (!cfg_link_en) begin
          state_n = LST_DISABLED;
        end else if (pcs_locked & quiet_done_q) begin
          state_n     = LST_PARAM;
          enter_param = 1'b1;
        end
      end

      LST_PARAM: begin
        if (!cfg_link_en) begin
          state_n = LST_DISABLED;
        end else if (!pcs_locked) begin
          state_n = LST_WAIT_PCS;
        end else if (loss_hit) begin
          state_n    = LST_WAIT_PCS;
          param_lost = 1'b1;
        end else begin
          // Record every PARAM flit, a newer epoch replaces the older one
          if (is_param) begin
            take_params = 1'b1;
            send_now    = f_new_epoch;
            if (f_pepoch == epoch_q) begin
              echoed_n  = 1'b1;
              echo_up_n = f_up;
            end else if (f_new_epoch) begin
              echoed_n  = 1'b0;
              echo_up_n = 1'b0;
            end
          end else if (is_idle & have_params_q & f_current & f_up) begin
            echoed_n  = 1'b1;
            echo_up_n = 1'b1;
          end

          // Clean-up after a loss must be done before going UP
          if (echoed_n & exe_lnk_ready & pack_lnk_ready) begin
            state_n     = LST_UP;
            enter_up    = 1'b1;
            peer_up_n   = echo_up_n;
            // A peer already UP waits for a CTRL flit marked UP before it
            // sends DATA, so it is told at once instead of at its next PARAM.
            send_answer = echo_up_n;
          end
        end
      end

      LST_UP: begin
        if (!cfg_link_en) begin
          state_n = LST_DISABLED;
          lose    = 1'b1;
        end else if (loss_hit | (is_param & f_new_epoch)) begin
          state_n = LST_WAIT_PCS;
          lose    = 1'b1;
        end else if ((!pcs_locked & (peer_up_q | resuming_q)) | rply_lnk_retrain_req) begin
          // Before DATA is allowed a lock drop has nothing to resume, and a
          // peer still in PARAM would never answer a RESUME flit.
          state_n       = LST_RETRAIN;
          enter_retrain = 1'b1;
          retrain_own   = 1'b1;
        end else if (is_resume & f_current & (f_round != round_q) & (f_state == LST_RETRAIN)) begin
          state_n       = LST_RETRAIN;
          enter_retrain = 1'b1;
          have_resume_n = 1'b1;
        end else begin
          if ((is_param | is_idle) & f_current & f_up) begin
            peer_up_n = 1'b1;
          end
          if (is_resume & f_current & (f_round == round_q) & f_up) begin
            peer_up_n = 1'b1;
          end
          if (data_good) begin
            peer_up_n = 1'b1;
          end

          // A peer that still waits for this side is answered at once
          if (is_param & f_current) begin
            send_answer = peer_up_n;
            send_now    = ~peer_up_n;
          end
          if (is_resume & f_current & (f_round == round_q) & (f_state == LST_RETRAIN)) begin
            send_now = resuming_q & ~peer_up_q;
          end
        end
      end

      LST_RETRAIN: begin
        if (!cfg_link_en) begin
          state_n = LST_DISABLED;
          lose    = 1'b1;
        end else if (rtt_expire_q | loss_hit | (is_param & f_new_epoch)) begin
          state_n = LST_WAIT_PCS;
          lose    = 1'b1;
        end else if (is_resume & f_current & (f_round != round_q) & (f_state == LST_RETRAIN) &
                     have_resume_q) begin
          // The peer went UP on the echo and retrained again, take its round
          follow_round = 1'b1;
          send_now     = 1'b1;
        end else if (is_resume & f_current & (f_round == round_q)) begin
          have_resume_n = 1'b1;
          send_now      = ~have_resume_q;
          if (f_echo | f_up) begin
            state_n       = LST_UP;
            resume_up     = 1'b1;
            peer_up_n     = f_up;
            have_resume_n = 1'b0;
            send_now      = ~f_up;
          end
        end
      end

      default: begin
        state_n = LST_DISABLED;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  reg loss_q;
  reg attach_q;
  reg detach_q;
  reg resume_q;
  reg capture_q;
  reg peer_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= LST_DISABLED;
      epoch_q       <= EPOCH_NONE;
      peer_epoch_q  <= EPOCH_NONE;
      have_params_q <= 1'b0;
      echoed_q      <= 1'b0;
      echo_up_q     <= 1'b0;
      peer_up_q     <= 1'b0;
      up_q          <= 1'b0;
      resuming_q    <= 1'b0;
      have_resume_q <= 1'b0;
      round_q       <= 1'b0;
      pcs_retrain_q <= 1'b0;
      pcs_enable_q  <= 1'b0;
      peer_req_q    <= {ADV_W{1'b0}};
      peer_rsp_q    <= {ADV_W{1'b0}};
      peer_mgt_q    <= {ADV_W{1'b0}};
      loss_q        <= 1'b0;
      attach_q      <= 1'b0;
      detach_q      <= 1'b0;
      resume_q      <= 1'b0;
      capture_q     <= 1'b0;
      peer_valid_q  <= 1'b0;
    end else begin
      state_q       <= state_n;
      pcs_enable_q  <= (state_n != LST_DISABLED);
      echoed_q      <= echoed_n;
      echo_up_q     <= echo_up_n;
      peer_up_q     <= peer_up_n;
      have_resume_q <= have_resume_n;

      loss_q        <= lose | param_lost;
      attach_q      <= enter_up;
      detach_q      <= lose;
      resume_q      <= resume_up;
      capture_q     <= enter_param;
      peer_valid_q  <= enter_up;

      if (take_params) begin
        have_params_q <= 1'b1;
        peer_epoch_q  <= f_epoch;
        peer_req_q    <= f_adv_req;
        peer_rsp_q    <= f_adv_rsp;
        peer_mgt_q    <= f_adv_mgt;
      end

      if (state_n == LST_UP) begin
        up_q <= up_q | peer_up_n;
      end

      if (follow_round) begin
        round_q <= f_round;
      end

      if (enter_retrain) begin
        round_q       <= retrain_own ? ~round_q : f_round;
        resuming_q    <= 1'b1;
        peer_up_q     <= 1'b0;
        pcs_retrain_q <= retrain_own & pcs_locked;
      end else if (!pcs_locked | (state_n != LST_RETRAIN)) begin
        pcs_retrain_q <= 1'b0;
      end

      if (enter_param) begin
        epoch_q       <= (epoch_q == EPOCH_TOP) ? EPOCH_FIRST : epoch_q + 1'b1;
        peer_epoch_q  <= EPOCH_NONE;
        have_params_q <= 1'b0;
        echoed_q      <= 1'b0;
        echo_up_q     <= 1'b0;
        peer_up_q     <= 1'b0;
        resuming_q    <= 1'b0;
        have_resume_q <= 1'b0;
        round_q       <= 1'b0;
      end

      if (lose | (state_n == LST_DISABLED)) begin
        up_q          <= 1'b0;
        peer_up_q     <= 1'b0;
        resuming_q    <= 1'b0;
        have_resume_q <= 1'b0;
        peer_epoch_q  <= EPOCH_NONE;
        have_params_q <= 1'b0;
        echoed_q      <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Quiet period, loss and retrain timers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q      <= {QUIET_W{1'b0}};
      quiet_done_q <= 1'b0;
      loss_cnt_q   <= {LOSS_W{1'b0}};
      rtt_q        <= {RTT_W{1'b0}};
      rtt_expire_q <= 1'b0;
    end else begin
      if (pcs_locked & ~quiet_done_q) begin
        quiet_q <= quiet_q + 1'b1;
      end
      quiet_done_q <= quiet_done_q | (quiet_q == QUIET_END);

      if (~loss_count_on | chk_lnk_good | (state_n != state_q)) begin
        loss_cnt_q <= {LOSS_W{1'b0}};
      end else if (~loss_hit) begin
        loss_cnt_q <= loss_cnt_q + 1'b1;
      end

      // Taking the peer's round keeps the count, so a peer that keeps
      // retraining cannot hold this side in RETRAIN past RETRAIN_TMO.
      if ((state_q != LST_RETRAIN) | (state_n != LST_RETRAIN)) begin
        rtt_q <= {RTT_W{1'b0}};
      end else if (rtt_q != {RTT_W{1'b1}}) begin
        rtt_q <= rtt_q + 1'b1;
      end
      rtt_expire_q <= (state_q == LST_RETRAIN) & (state_n == LST_RETRAIN) &
                      (rtt_q >= cfg_retrain_tmo);
    end
  end

  // ==========================================================================
  // CTRL flit sender
  // ==========================================================================
  reg [IVL_W-1:0] ivl_q;
  reg ivl_due_q;
  reg now_q;
  reg answer_q;
  reg resume_ok_q;
  reg ctrl_valid_q;
  reg [QUANT_W-1:0] ctrl_q0_q;
  reg [Q1_W-1:0] ctrl_q1_q;

  wire want_param = (state_q == LST_PARAM) | ((state_q == LST_UP) & ~peer_up_q & ~resuming_q);
  wire resume_ok = (state_q == LST_RETRAIN) & pcs_locked & ~pcs_retrain_q;
  wire want_resume = resume_ok | ((state_q == LST_UP) & ~peer_up_q & resuming_q);
  wire want_answer = answer_q & (state_q == LST_UP);
  wire want_any = want_param | want_resume;
  wire link_down = (state_q == LST_DISABLED) | (state_q == LST_WAIT_PCS);

  // The advertisement is read one cycle after the capture pulse
  wire load = ~ctrl_valid_q & ~capture_q & ((want_any & (now_q | ivl_due_q)) | want_answer);

  wire [3:0] load_type = want_param ? CTRL_PARAM : want_resume ? CTRL_RESUME : CTRL_IDLE;
  wire [QUANT_W-1:0] q0_common = {CTRL_MAGIC, 24'd0, peer_epoch_q, epoch_q, 1'b0, state_q, 4'd0};

  // Cycles since the last load, saturating
  wire [IVL_W-1:0] ivl_inc = (ivl_q == {IVL_W{1'b1}}) ? ivl_q : ivl_q + 1'b1;

  reg [Q1_W-1:0] load_q1;

  always @(*) begin
    load_q1 = {Q1_W{1'b0}};
    if (want_param) begin
      load_q1 = {crd_lnk_adv_mgt, crd_lnk_adv_rsp, crd_lnk_adv_req, 8'd0, LINK_VERSION};
    end else if (want_resume) begin
      // dsl_tx_rply writes the ack field at insertion, with the header ack
      load_q1[CR_ROUND-QUANT_W] = round_q;
      load_q1[CR_ECHO-QUANT_W]  = have_resume_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ivl_q        <= {IVL_W{1'b0}};
      ivl_due_q    <= 1'b0;
      now_q        <= 1'b0;
      answer_q     <= 1'b0;
      resume_ok_q  <= 1'b0;
      ctrl_valid_q <= 1'b0;
    end else begin
      // The due flag is registered from the next count, so a repeat is
      // due exactly PARAM_INTERVAL cycles after the load before it.
      ivl_q       <= load ? IVL_ONE : ivl_inc;
      ivl_due_q   <= ~load & (ivl_inc >= cfg_param_interval);
      resume_ok_q <= resume_ok;

      // A relock with the interval already due loads its RESUME in that
      // cycle, so the relock does not ask for a second one.
      if (enter_param | enter_up | send_now | (resume_ok & ~resume_ok_q & ~load)) begin
        now_q <= 1'b1;
      end else if (load | ~want_any) begin
        now_q <= 1'b0;
      end

      if (send_answer) begin
        answer_q <= 1'b1;
      end else if (load | (state_q != LST_UP)) begin
        answer_q <= 1'b0;
      end

      // A body still waiting when the link has dropped to WAIT_PCS or
      // DISABLED is withdrawn, so no CTRL flit of the old epochs leaves after
      // a loss. At a loss this is the edge at which dsl_tx_rply flushes.
      if (link_down) begin
        ctrl_valid_q <= 1'b0;
      end else if (load) begin
        ctrl_valid_q <= 1'b1;
      end else if (lnk_rply_ctrl_ready) begin
        ctrl_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      ctrl_q0_q <= q0_common | {{(QUANT_W - 4) {1'b0}}, load_type};
      ctrl_q1_q <= load_q1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pcs_enable          = pcs_enable_q;
  assign pcs_retrain         = pcs_retrain_q;
  assign lnk_state           = state_q;
  assign lnk_up              = up_q;
  assign lnk_loss            = loss_q;
  assign lnk_attach          = attach_q;
  assign lnk_detach          = detach_q;
  assign lnk_resume          = resume_q;
  assign lnk_ctrl_q0         = q0_common;
  assign lnk_epoch           = epoch_q;
  assign lnk_peer_epoch      = peer_epoch_q;
  assign lnk_rply_ctrl_valid = ctrl_valid_q;
  assign lnk_rply_ctrl_body  = {{(BODY_W - QUANT_W - Q1_W) {1'b0}}, ctrl_q1_q, ctrl_q0_q};
  assign lnk_crd_capture     = capture_q;
  assign lnk_crd_peer_valid  = peer_valid_q;
  assign lnk_crd_peer_req    = peer_req_q;
  assign lnk_crd_peer_rsp    = peer_rsp_q;
  assign lnk_crd_peer_mgt    = peer_mgt_q;

  wire unused_ok = &{1'b0, chk_lnk_ctrl_body[BODY_W-1:CP_ADV_MGT_LSB+ADV_W],
                     chk_lnk_ctrl_body[CQ_MAGIC_LSB-1:CQ_PEPOCH_LSB+EPOCH_W],
                     chk_lnk_ctrl_body[CQ_EPOCH_LSB-1:CQ_STATE_LSB+LST_W]};

endmodule
