// ============================================================================
// dsl_crd_chk.sv : credit bounds and conservation for dsl_crd
// ============================================================================

module dsl_crd_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lnk_up,
    input logic       lnk_loss,
    input logic       lnk_crd_capture,
    input logic [8:0] crd_lnk_adv_req,
    input logic [8:0] crd_lnk_adv_rsp,
    input logic [8:0] crd_lnk_adv_mgt,
    input logic       lnk_crd_peer_valid,
    input logic [8:0] lnk_crd_peer_req,
    input logic [8:0] lnk_crd_peer_rsp,
    input logic [8:0] lnk_crd_peer_mgt,
    input logic [2:0] crd_pack_avail,
    input logic [2:0] crd_pack_more,
    input logic [2:0] pack_crd_consume,
    input logic       crd_pack_ret_valid,
    input logic [1:0] crd_pack_ret_vc,
    input logic [7:0] crd_pack_ret_cnt,
    input logic       pack_crd_ret_ready,
    input logic       unpk_crd_ret_valid,
    input logic [1:0] unpk_crd_ret_vc,
    input logic [7:0] unpk_crd_ret_cnt,
    input logic [2:0] unpk_crd_msg,
    input logic [2:0] free,
    input logic       design_taken,
    input logic [8:0] tx_count          [3],
    input logic [2:0] some_q,
    input logic [2:0] more_q,
    input logic [8:0] occupied          [3],
    input logic [8:0] pending           [3]
);

  localparam int CAPACITY[3] = '{128, 256, 4};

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

  logic [8:0] adv [3];
  logic [8:0] peer[3];
  assign adv[0]  = crd_lnk_adv_req;
  assign adv[1]  = crd_lnk_adv_rsp;
  assign adv[2]  = crd_lnk_adv_mgt;
  assign peer[0] = lnk_crd_peer_req;
  assign peer[1] = lnk_crd_peer_rsp;
  assign peer[2] = lnk_crd_peer_mgt;

  // Session bookkeeping: the peer's advertisement, messages sent against it
  // and credits it returned; likewise for this side's own advertisement
  // Credits held
  int held[3];
  for (genvar h = 0; h < 3; h++) begin : g_held
    assign held[h] = int'(tx_count[h]);
  end

  int session_adv[3];
  int consumed[3];
  int returned[3];
  bit in_session;
  int received[3];
  int taken[3];
  bit captured;
  logic ret_taken;

  assign ret_taken = crd_pack_ret_valid && pack_crd_ret_ready && lnk_up && !lnk_loss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_session <= 1'b0;
      captured   <= 1'b0;
      for (int v = 0; v < 3; v++) begin
        session_adv[v] <= 0;
        consumed[v]    <= 0;
        returned[v]    <= 0;
        received[v]    <= 0;
        taken[v]       <= 0;
      end
    end else begin
      if (lnk_loss) begin
        in_session <= 1'b0;
      end else if (lnk_crd_peer_valid) begin
        in_session <= 1'b1;
      end
      if (lnk_crd_capture) begin
        captured <= 1'b1;
      end
      for (int v = 0; v < 3; v++) begin
        if (lnk_crd_peer_valid) begin
          session_adv[v] <= int'(peer[v]);
          consumed[v]    <= 0;
          returned[v]    <= 0;
        end else begin
          consumed[v] <= consumed[v] + int'(pack_crd_consume[v]);
          if (unpk_crd_ret_valid && unpk_crd_ret_vc == 2'(v + 1)) begin
            returned[v] <= returned[v] + int'(unpk_crd_ret_cnt);
          end
        end
        if (lnk_crd_capture) begin
          received[v] <= int'(unpk_crd_msg[v]);
          taken[v]    <= 0;
        end else begin
          received[v] <= received[v] + int'(unpk_crd_msg[v]);
          if (ret_taken && crd_pack_ret_vc == 2'(v + 1)) begin
            taken[v] <= taken[v] + int'(crd_pack_ret_cnt);
          end
        end
      end
    end
  end

  for (genvar v = 0; v < 3; v++) begin : g_vc
    // Transmit credits
    assert property (@(posedge clk) disable iff (!armed) pack_crd_consume[v] |-> crd_pack_avail[v])
    else $error("dsl_crd: VC %0d consumed a credit it does not have", v + 1);

    assert property (@(posedge clk) disable iff (!armed) pack_crd_consume[v] |-> held[v] >= 1)
    else $error("dsl_crd: VC %0d sent without a credit", v + 1);

    assert property (@(posedge clk) disable iff (!armed) crd_pack_avail[v] == (held[v] > 0))
    else $error("dsl_crd: VC %0d avail flag disagrees with its counter", v + 1);

    assert property (@(posedge clk) disable iff (!armed) crd_pack_more[v] == (held[v] > 1))
    else $error("dsl_crd: VC %0d more flag disagrees with its counter", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     some_q[v] == (tx_count[v] != 9'd0) && more_q[v] == (tx_count[v] > 9'd1))
    else $error("dsl_crd: VC %0d count flags disagree with its counter", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     in_session |-> held[v] <= session_adv[v])
    else $error("dsl_crd: VC %0d holds more credits than the peer advertised", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     in_session |-> held[v] + consumed[v] - returned[v] == session_adv[v])
    else $error("dsl_crd: VC %0d transmit credits not conserved", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     !in_session |-> tx_count[v] == 9'd0)
    else $error("dsl_crd: VC %0d credits outside a session", v + 1);

    // Last credit taken in the cycle a return arrives, and back-to-back starts
    cover property (@(posedge clk) disable iff (!armed)
                    held[v] == 1 && pack_crd_consume[v] && unpk_crd_ret_valid &&
                    unpk_crd_ret_vc == 2'(v + 1));
    cover property (@(posedge clk) disable iff (!armed)
                    held[v] == 2 && pack_crd_consume[v] ##1 pack_crd_consume[v]);

    // Receive slots
    assert property (@(posedge clk) disable iff (!armed) int'(occupied[v]) <= CAPACITY[v])
    else $error("dsl_crd: VC %0d more slots occupied than exist", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     free[v] && !unpk_crd_msg[v] |-> occupied[v] != 9'd0)
    else $error("dsl_crd: VC %0d slot freed while none is occupied", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     captured |-> int'(adv[v]) <= CAPACITY[v] &&
                     int'(pending[v]) + int'(occupied[v]) <= CAPACITY[v])
    else $error("dsl_crd: VC %0d advertises or returns more than its capacity", v + 1);

    assert property (@(posedge clk) disable iff (!armed)
                     !captured |-> occupied[v] == 9'd0 && pending[v] == 9'd0 && adv[v] == 9'd0)
    else $error("dsl_crd: VC %0d slots in use before the first capture", v + 1);

    // Free slots = advertised - received + returned + pending, within an epoch
    assert property (@(posedge clk) disable iff (!armed)
                     captured |->
                     CAPACITY[v] - int'(occupied[v]) ==
                     int'(adv[v]) - received[v] + taken[v] + int'(pending[v]))
    else $error("dsl_crd: VC %0d receive credits not conserved", v + 1);
  end

  assert property (@(posedge clk) disable iff (!armed) !lnk_crd_capture |=> $stable(
      {crd_lnk_adv_mgt, crd_lnk_adv_rsp, crd_lnk_adv_req}
  ))
  else $error("dsl_crd: advertisement changed without a capture");

  // Returns offered
  logic [8:0] pending_offered;
  always_comb begin
    case (crd_pack_ret_vc)
      2'd1:    pending_offered = pending[0];
      2'd2:    pending_offered = pending[1];
      default: pending_offered = pending[2];
    endcase
  end

  assert property (@(posedge clk) disable iff (!armed)
                   crd_pack_ret_valid |-> crd_pack_ret_vc != 2'd0 && crd_pack_ret_cnt != 8'd0 &&
                   {1'b0, crd_pack_ret_cnt} <= pending_offered)
  else $error("dsl_crd: return offered beyond the pending count");

  // The fill stage takes an offered return while its ready is high and the
  // link is up without a loss, and nothing else counts as taken
  assert property (@(posedge clk) disable iff (!armed) design_taken == ret_taken)
  else $error("dsl_crd: return taken other than by the handshake");

  cover property (@(posedge clk) armed && crd_pack_ret_valid && crd_pack_ret_cnt == 8'd255);
  cover property (@(posedge clk) armed && lnk_crd_capture && free != 3'b000);

  // Each transmit credit type used up, then returned while none is left.
  // The last credit goes when one is consumed from a count of one and no
  // return of that VC arrives in the same cycle.
  logic [2:0] last_taken;
  logic [2:0] returned_empty;
  always_comb begin
    for (int v = 0; v < 3; v++) begin
      last_taken[v] = pack_crd_consume[v] && tx_count[v] == 9'd1 && !lnk_loss &&
          !lnk_crd_peer_valid && !(unpk_crd_ret_valid && unpk_crd_ret_vc == 2'(v + 1));
      returned_empty[v] = unpk_crd_ret_valid && unpk_crd_ret_vc == 2'(v + 1) &&
          tx_count[v] == 9'd0 && !lnk_loss && !lnk_crd_peer_valid;
    end
  end

  c_req_credit_exhausted :
  cover property (@(posedge clk) armed && last_taken[0]);
  c_rsp_credit_exhausted :
  cover property (@(posedge clk) armed && last_taken[1]);
  c_mgt_credit_exhausted :
  cover property (@(posedge clk) armed && last_taken[2]);
  c_req_credit_returned :
  cover property (@(posedge clk) armed && returned_empty[0]);
  c_rsp_credit_returned :
  cover property (@(posedge clk) armed && returned_empty[1]);
  c_mgt_credit_returned :
  cover property (@(posedge clk) armed && returned_empty[2]);

endmodule

bind dsl_crd dsl_crd_chk u_dsl_crd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_up            (lnk_up),
    .lnk_loss          (lnk_loss),
    .lnk_crd_capture   (lnk_crd_capture),
    .crd_lnk_adv_req   (crd_lnk_adv_req),
    .crd_lnk_adv_rsp   (crd_lnk_adv_rsp),
    .crd_lnk_adv_mgt   (crd_lnk_adv_mgt),
    .lnk_crd_peer_valid(lnk_crd_peer_valid),
    .lnk_crd_peer_req  (lnk_crd_peer_req),
    .lnk_crd_peer_rsp  (lnk_crd_peer_rsp),
    .lnk_crd_peer_mgt  (lnk_crd_peer_mgt),
    .crd_pack_avail    (crd_pack_avail),
    .crd_pack_more     (crd_pack_more),
    .pack_crd_consume  (pack_crd_consume),
    .crd_pack_ret_valid(crd_pack_ret_valid),
    .crd_pack_ret_vc   (crd_pack_ret_vc),
    .crd_pack_ret_cnt  (crd_pack_ret_cnt),
    .pack_crd_ret_ready(pack_crd_ret_ready),
    .unpk_crd_ret_valid(unpk_crd_ret_valid),
    .unpk_crd_ret_vc   (unpk_crd_ret_vc),
    .unpk_crd_ret_cnt  (unpk_crd_ret_cnt),
    .unpk_crd_msg      (unpk_crd_msg),
    .free              (free),
    .design_taken      (ret_taken),
    .tx_count          (tx_count_q),
    .some_q            (some_q),
    .more_q            (more_q),
    .occupied          (occupied_q),
    .pending           (pending_q)
);
