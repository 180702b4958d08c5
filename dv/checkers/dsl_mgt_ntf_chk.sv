// ============================================================================
// dsl_mgt_ntf_chk.sv : slot and timer checks for dsl_mgt_ntf
// ============================================================================

module dsl_mgt_ntf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lnk_attach,
    input logic         lnk_detach,
    input logic         ntf_valid,
    input logic         ntf_take,
    input logic         ntf_tmo,
    input logic [  7:0] active,
    input logic [  7:0] due,
    input logic [  7:0] sent,
    input logic         round,
    input logic         held,
    input logic [127:0] registrant,
    input logic [  7:0] due_live,
    input logic [  7:0] take_mask,
    // Acknowledgement and deregistration
    input logic         ack_detach,
    input logic         ack_attach,
    input logic [  3:0] mgr_match,
    input logic [  3:0] registered
);

  // Assertions start with the first reset, so random power-up state before
  // it is not checked
  // The reset record is a queue because it starts empty, while a flag would
  // start random. Time 0 is skipped, because there each port copy of rst_n
  // starts at its own random value and can show an edge that the design
  // never saw.
  logic reset_seen[$];
  logic armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end
  assign armed = rst_n && (reset_seen.size() != 0);

  // Lowest live slot, found here from the live slots and not taken from the
  // pick of the design
  logic [2:0] pick;
  always_comb begin
    pick = '0;
    for (int q = 7; q >= 0; q--) begin
      if (due_live[q]) begin
        pick = 3'(q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  a_due_active :
  assert property (@(posedge clk) disable iff (!armed) (due & ~active) == '0)
  else $error("dsl_mgt_ntf_chk: slot due without being active");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!armed) ntf_take |-> ntf_valid)
  else $error("dsl_mgt_ntf_chk: notification taken while none was due");

  // The grant reaches the slots without ntf_valid, so the slot it takes
  // must still be the picked one and only while a slot is live
  a_take_picked :
  assert property (@(posedge clk) disable iff (!armed)
                   take_mask == (ntf_take ? 8'd1 << pick : 8'd0))
  else $error("dsl_mgt_ntf_chk: slot taken is not the picked slot");

  a_round_only :
  assert property (@(posedge clk) disable iff (!armed) !round |-> active == '0)
  else $error("dsl_mgt_ntf_chk: slot active outside a round");

  a_detach_ends_round :
  assert property (@(posedge clk) disable iff (!armed) lnk_detach |=> !round && held && active == '0)
  else $error("dsl_mgt_ntf_chk: round survived a detach");

  a_attach_fresh :
  assert property (@(posedge clk) disable iff (!armed)
                   lnk_attach && !lnk_detach |=> round && !held && sent == '0 && due == active)
  else $error("dsl_mgt_ntf_chk: round did not start clean at an attach");

  a_tmo_in_round :
  assert property (@(posedge clk) disable iff (!armed) ntf_tmo |-> $past(round))
  else $error("dsl_mgt_ntf_chk: timeout outside a round");

  // --------------------------------------------------------------------------
  // Registrant changes
  // --------------------------------------------------------------------------
  logic [127:0] registrant_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      registrant_d <= '0;
    end else begin
      registrant_d <= registrant;
    end
  end

  logic [3:0] changed;
  logic [7:0] changed_slots;

  always_comb begin
    for (int e = 0; e < 4; e++) begin
      changed[e]            = registrant[32*e+:32] != registrant_d[32*e+:32];
      changed_slots[2*e+:2] = {2{changed[e]}};
    end
  end

  a_change_not_loaded :
  assert property (@(posedge clk) disable iff (!armed) ntf_take |-> !changed[pick[2:1]])
  else $error("dsl_mgt_ntf_chk: entry loaded in the cycle its registrant changed");

  a_change_drops_round :
  assert property (@(posedge clk) disable iff (!armed)
                   changed != '0 && !lnk_attach |=>
                   ((active | due) & $past(
      changed_slots
  )) == '0)
  else $error("dsl_mgt_ntf_chk: entry kept its round after a registrant change");

  c_change_in_round :
  cover property (@(posedge clk) armed && (changed_slots & active) != '0 && registrant != '0);

  c_all_slots :
  cover property (@(posedge clk) armed && active == 8'hFF);
  c_resend_merge :
  cover property (@(posedge clk) armed && ntf_take && ((due & sent) != '0));

  // Sends of each slot in the current round
  int takes[8];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes <= '{default: 0};
    end else if (lnk_attach || lnk_detach) begin
      takes <= '{default: 0};
    end else if (ntf_take) begin
      takes[pick] <= takes[pick] + 1;
    end
  end

  logic acked_first;
  logic acked_resent;
  logic deregistered;
  always_comb begin
    acked_first  = 1'b0;
    acked_resent = 1'b0;
    deregistered = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      if (round && active[slot] && mgr_match[slot/2] && registered[slot/2] &&
          ((slot % 2 == 1) ? ack_attach : ack_detach)) begin
        acked_first  |= (takes[slot] == 1);
        acked_resent |= (takes[slot] > 1);
      end
      deregistered |= round && active[slot] && !registered[slot/2];
    end
  end

  // Notification outcomes
  c_ntf_acked_first_send :
  cover property (@(posedge clk) armed && acked_first);
  c_ntf_acked_after_resend :
  cover property (@(posedge clk) armed && acked_resent);
  c_ntf_never_acked :
  cover property (@(posedge clk) armed && ntf_tmo);
  c_ntf_deregistered :
  cover property (@(posedge clk) armed && deregistered);

endmodule

bind dsl_mgt_ntf dsl_mgt_ntf_chk u_dsl_mgt_ntf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lnk_attach(lnk_attach),
    .lnk_detach(lnk_detach),
    .ntf_valid (ntf_valid),
    .ntf_take  (ntf_valid && ntf_grant),
    .ntf_tmo   (ntf_tmo),
    .active    (active_q),
    .due       (due_q),
    .sent      (sent_q),
    .round     (round_q),
    .held      (held_q),
    .registrant(cfg_ntf_registrant),
    .due_live  (due_live),
    .take_mask (take_mask),
    .ack_detach(ack_detach),
    .ack_attach(ack_attach),
    .mgr_match (mgr_match),
    .registered(registered)
);
