// ============================================================================
// dsl_lnk_chk.sv : assertions for dsl_lnk
// ============================================================================

module dsl_lnk_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 23:0] cfg_retrain_tmo,
    input logic         pcs_enable,
    input logic         pcs_retrain,
    input logic [  2:0] lnk_state,
    input logic         lnk_up,
    input logic         lnk_loss,
    input logic         lnk_attach,
    input logic         lnk_detach,
    input logic         lnk_resume,
    input logic [  7:0] lnk_epoch,
    input logic [  7:0] lnk_peer_epoch,
    input logic         chk_lnk_ctrl_valid,
    input logic [959:0] chk_lnk_ctrl_body,
    input logic         lnk_rply_ctrl_valid,
    input logic         lnk_rply_ctrl_ready,
    input logic [959:0] lnk_rply_ctrl_body,
    input logic         lnk_crd_capture,
    input logic         lnk_crd_peer_valid,
    input logic         quiet_done,
    input logic         round,
    input logic         have_resume,
    input logic         peer_up,
    input logic         resuming,
    input logic         retrain_req
);

  // Checks start one cycle after the first reset. The reset record is a
  // queue because it starts empty, while a flag would start random.
  // Time 0 is skipped, because there each port copy of rst_n starts at its
  // own random value and can show an edge that the design never saw.
  logic reset_seen[$];
  logic active_q;
  logic checking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      if ($time != 0 && reset_seen.size() == 0) begin
        reset_seen.push_back(1'b1);
      end
    end else begin
      active_q <= 1'b1;
    end
  end

  assign checking = active_q && (reset_seen.size() != 0);

  localparam logic [2:0] LST_DISABLED = 3'd0;
  localparam logic [2:0] LST_PARAM = 3'd2;
  localparam logic [2:0] LST_UP = 3'd3;
  localparam logic [2:0] LST_RETRAIN = 3'd4;
  localparam logic [3:0] CTRL_RESUME = 4'd3;
  localparam logic [15:0] CTRL_MAGIC = 16'hD51C;

  // A waiting body is withdrawn only once the link is down
  assert property (@(posedge clk) disable iff (!checking)
                   lnk_rply_ctrl_valid && !lnk_rply_ctrl_ready && lnk_state >= LST_PARAM |=>
                   lnk_rply_ctrl_valid && $stable(
      lnk_rply_ctrl_body
  ))
  else $error("dsl_lnk: CTRL flit withdrawn or changed while waiting for ready");

  assert property (@(posedge clk) disable iff (!checking) lnk_state < LST_PARAM |=> !lnk_rply_ctrl_valid)
  else $error("dsl_lnk: CTRL flit of the old epochs offered after the link went down");

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_rply_ctrl_valid |-> lnk_rply_ctrl_body[15:8] == lnk_epoch)
  else $error("dsl_lnk: CTRL flit offered with another epoch than the own");

  c_ctrl_withdrawn :
  cover property (@(posedge clk) checking && lnk_loss && lnk_rply_ctrl_valid && !lnk_rply_ctrl_ready);

  assert property (@(posedge clk) disable iff (!checking) lnk_state <= LST_RETRAIN)
  else $error("dsl_lnk: unknown state %0d", lnk_state);

  assert property (@(posedge clk) disable iff (!checking) pcs_enable == (lnk_state != LST_DISABLED))
  else $error("dsl_lnk: pcs_enable does not follow the state");

  assert property (@(posedge clk) disable iff (!checking) pcs_retrain |-> lnk_state == LST_RETRAIN)
  else $error("dsl_lnk: pcs_retrain outside RETRAIN");

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_up |-> lnk_state == LST_UP || lnk_state == LST_RETRAIN)
  else $error("dsl_lnk: lnk_up outside UP and RETRAIN");

  assert property (@(posedge clk) disable iff (!checking) $rose(lnk_up) |-> lnk_state == LST_UP)
  else $error("dsl_lnk: session established outside UP");

  assert property (@(posedge clk) disable iff (!checking) lnk_attach |-> lnk_state == LST_UP && $past(
      lnk_state
  ) == LST_PARAM)
  else $error("dsl_lnk: attach without the PARAM to UP transition");

  assert property (@(posedge clk) disable iff (!checking) lnk_resume |-> lnk_state == LST_UP && $past(
      lnk_state
  ) == LST_RETRAIN)
  else $error("dsl_lnk: resume without the RETRAIN to UP transition");

  assert property (@(posedge clk) disable iff (!checking) lnk_detach |-> lnk_loss && ($past(
      lnk_state
  ) == LST_UP || $past(
      lnk_state
  ) == LST_RETRAIN))
  else $error("dsl_lnk: detach without leaving UP or RETRAIN");

  assert property (@(posedge clk) disable iff (!checking) lnk_crd_peer_valid |-> lnk_attach)
  else $error("dsl_lnk: peer advertisement outside the attach");

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_crd_capture |-> lnk_state == LST_PARAM && $past(
      lnk_state
  ) != LST_PARAM)
  else $error("dsl_lnk: capture outside the PARAM entry");

  assert property (@(posedge clk) disable iff (!checking) lnk_state >= LST_PARAM |-> lnk_epoch != 8'd0)
  else $error("dsl_lnk: no epoch in PARAM, UP or RETRAIN");

  assert property (@(posedge clk) disable iff (!checking) lnk_rply_ctrl_valid |-> quiet_done)
  else $error("dsl_lnk: CTRL flit inside the quiet period after reset");

  assert property (@(posedge clk) disable iff (!checking) lnk_loss |=> !lnk_loss)
  else $error("dsl_lnk: lnk_loss longer than one cycle");

  // --------------------------------------------------------------------------
  // Resume rounds
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!checking) lnk_state == LST_UP |-> !have_resume)
  else $error("dsl_lnk: echo bit set in UP");

  // RESUME of the other round, marked RETRAIN, with the session's epochs
  logic resume_other_round;

  assign resume_other_round = chk_lnk_ctrl_valid && chk_lnk_ctrl_body[63:48] == CTRL_MAGIC &&
                              chk_lnk_ctrl_body[3:0] == CTRL_RESUME &&
                              chk_lnk_ctrl_body[6:4] == LST_RETRAIN &&
                              chk_lnk_ctrl_body[15:8] == lnk_peer_epoch &&
                              chk_lnk_ctrl_body[23:16] == lnk_epoch && lnk_peer_epoch != 8'd0 &&
                              chk_lnk_ctrl_body[74] != round;

  // A lock drop enters RETRAIN only with something to resume. A peer that
  // has already entered the next round is followed whatever this side knows.
  assert property (@(posedge clk) disable iff (!checking) lnk_state == LST_RETRAIN && $past(
      lnk_state
  ) == LST_UP |-> $past(
      peer_up || resuming || retrain_req || resume_other_round
  ))
  else $error("dsl_lnk: RETRAIN entered before DATA was allowed");

  c_retrain_on_peer_round :
  cover property (@(posedge clk) checking && lnk_state == LST_RETRAIN && $past(
      lnk_state
  ) == LST_UP && $past(
      !peer_up && !resuming && !retrain_req
  ));

  assert property (@(posedge clk) disable iff (!checking) round != $past(
      round
  ) |-> lnk_state == LST_RETRAIN || lnk_state == LST_PARAM)
  else $error("dsl_lnk: round changed outside an entry to RETRAIN or PARAM");

  assert property (@(posedge clk) disable iff (!checking) lnk_state == LST_RETRAIN && $past(
      lnk_state
  ) == LST_RETRAIN && round != $past(
      round
  ) |-> $past(
      have_resume
  ))
  else $error("dsl_lnk: new round taken in RETRAIN without the echo");

  cover property (@(posedge clk) checking && lnk_state == LST_RETRAIN && $past(
      lnk_state
  ) == LST_RETRAIN && round != $past(
      round
  ));

  // --------------------------------------------------------------------------
  // Retrain bound
  // --------------------------------------------------------------------------
  // Age is 0 in the first RETRAIN cycle after UP. The expiry is registered
  // from the previous cycle's count, so a side may still be in RETRAIN at
  // age RETRAIN_TMO + 1 and never later.
  logic [24:0] retrain_age;
  logic        retrain_followed;
  logic        round_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_age      <= '0;
      retrain_followed <= 1'b0;
      round_d          <= 1'b0;
    end else begin
      round_d <= round;
      if (lnk_state != LST_RETRAIN) begin
        retrain_age      <= '0;
        retrain_followed <= 1'b0;
      end else begin
        retrain_age      <= retrain_age + 1'b1;
        retrain_followed <= retrain_followed || (retrain_age != '0 && round != round_d);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_state == LST_RETRAIN && retrain_age >= 25'd2 |->
                   retrain_age <= {1'b0, $past(
      cfg_retrain_tmo, 2
  )} + 25'd1)
  else $error("dsl_lnk: RETRAIN lasted past RETRAIN_TMO");

  cover property (@(posedge clk) checking && lnk_loss && $past(
      lnk_state
  ) == LST_RETRAIN && $past(
      retrain_followed
  ));
  cover property (@(posedge clk) checking && lnk_resume);
  cover property (@(posedge clk) checking && lnk_detach);

  // RETRAIN entered on the replay run limit, and a loss during RETRAIN
  c_retrain_by_run :
  cover property (@(posedge clk) checking && lnk_state == LST_RETRAIN && $past(
      lnk_state
  ) == LST_UP && $past(
      retrain_req
  ));
  c_loss_during_retrain :
  cover property (@(posedge clk) checking && lnk_loss && $past(lnk_state) == LST_RETRAIN);

endmodule

bind dsl_lnk dsl_lnk_chk u_dsl_lnk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_retrain_tmo    (cfg_retrain_tmo),
    .pcs_enable         (pcs_enable),
    .pcs_retrain        (pcs_retrain),
    .lnk_state          (lnk_state),
    .lnk_up             (lnk_up),
    .lnk_loss           (lnk_loss),
    .lnk_attach         (lnk_attach),
    .lnk_detach         (lnk_detach),
    .lnk_resume         (lnk_resume),
    .lnk_epoch          (lnk_epoch),
    .lnk_peer_epoch     (lnk_peer_epoch),
    .chk_lnk_ctrl_valid (chk_lnk_ctrl_valid),
    .chk_lnk_ctrl_body  (chk_lnk_ctrl_body),
    .lnk_rply_ctrl_valid(lnk_rply_ctrl_valid),
    .lnk_rply_ctrl_ready(lnk_rply_ctrl_ready),
    .lnk_rply_ctrl_body (lnk_rply_ctrl_body),
    .lnk_crd_capture    (lnk_crd_capture),
    .lnk_crd_peer_valid (lnk_crd_peer_valid),
    .quiet_done         (quiet_done_q),
    .round              (round_q),
    .have_resume        (have_resume_q),
    .peer_up            (peer_up_q),
    .resuming           (resuming_q),
    .retrain_req        (rply_lnk_retrain_req)
);
