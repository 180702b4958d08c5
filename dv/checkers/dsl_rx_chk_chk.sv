// ============================================================================
// dsl_rx_chk_chk.sv : assertions for dsl_rx_chk
// ============================================================================

module dsl_rx_chk_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] lnk_state,
    input logic         lnk_loss,
    input logic         chk_rply_ack_valid,
    input logic [  9:0] chk_rply_rx_ack,
    input logic         chk_rply_nak_req,
    input logic         chk_lnk_good,
    input logic         chk_lnk_ctrl_valid,
    input logic         chk_unpk_valid,
    input logic [991:0] chk_unpk_flit,
    input logic         chk_evt_crc,
    input logic         chk_evt_seq,
    input logic         chk_evt_dup,
    // Discard condition
    input logic         discard,
    input logic         data_good,
    input logic         deliver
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

  localparam logic [2:0] LST_UP = 3'd3;
  localparam logic [2:0] LST_RETRAIN = 3'd4;

  // In-order delivery, exactly once: every delivered seq follows the last
  logic [9:0] last_seq;
  logic       naked;
  logic [2:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq <= 10'd1023;
      naked    <= 1'b0;
      state_q  <= 3'd0;
    end else begin
      state_q <= lnk_state;
      if (lnk_loss) begin
        last_seq <= 10'd1023;
        naked    <= 1'b0;
      end else begin
        if (chk_unpk_valid) begin
          last_seq <= chk_unpk_flit[10:1];
        end
        if (chk_rply_nak_req) begin
          naked <= 1'b1;
        end else if (chk_unpk_valid || (state_q == LST_RETRAIN && lnk_state == LST_UP)) begin
          naked <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   chk_unpk_valid |-> chk_unpk_flit[10:1] == last_seq + 10'd1 && !chk_unpk_flit[0])
  else $error("dsl_rx_chk: DATA delivered out of sequence");

  assert property (@(posedge clk) disable iff (!checking)
                   chk_unpk_valid |-> chk_rply_rx_ack == chk_unpk_flit[10:1])
  else $error("dsl_rx_chk: receiver ack differs from the last delivered seq");

  // The receiver ack moves only with a delivery, or back to the start at a loss
  assert property (@(posedge clk) disable iff (!checking)
                   !lnk_loss ##1 !chk_unpk_valid |-> $stable(chk_rply_rx_ack))
  else $error("dsl_rx_chk: receiver ack changed without a delivery");

  assert property (@(posedge clk) disable iff (!checking) chk_rply_nak_req |-> !naked)
  else $error("dsl_rx_chk: second NAK requested in one error episode");

  assert property (@(posedge clk) disable iff (!checking)
                   chk_unpk_valid || chk_lnk_ctrl_valid || chk_rply_ack_valid |-> chk_lnk_good)
  else $error("dsl_rx_chk: a flit without a good CRC was used");

  assert property (@(posedge clk) disable iff (!checking) !(chk_lnk_good && chk_evt_crc))
  else $error("dsl_rx_chk: flit both good and bad");

  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {chk_unpk_valid, chk_evt_seq, chk_evt_dup, chk_lnk_ctrl_valid}
  ))
  else $error("dsl_rx_chk: one flit classified twice");

  cover property (@(posedge clk) checking && chk_unpk_valid && chk_unpk_flit[10:1] == 10'd0 && last_seq == 10'd1023);
  cover property (@(posedge clk) checking && chk_rply_nak_req);
  cover property (@(posedge clk) checking && chk_evt_dup);

  // DATA dropped while discarding, then the replayed flit ends the discard
  c_discard_drop :
  cover property (@(posedge clk) checking && !lnk_loss && discard && data_good && !deliver);
  c_discard_end_replayed :
  cover property (@(posedge clk) checking && !lnk_loss && discard && deliver);

endmodule

bind dsl_rx_chk dsl_rx_chk_chk u_dsl_rx_chk_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_state         (lnk_state),
    .lnk_loss          (lnk_loss),
    .chk_rply_ack_valid(chk_rply_ack_valid),
    .chk_rply_rx_ack   (chk_rply_rx_ack),
    .chk_rply_nak_req  (chk_rply_nak_req),
    .chk_lnk_good      (chk_lnk_good),
    .chk_lnk_ctrl_valid(chk_lnk_ctrl_valid),
    .chk_unpk_valid    (chk_unpk_valid),
    .chk_unpk_flit     (chk_unpk_flit),
    .chk_evt_crc       (chk_evt_crc),
    .chk_evt_seq       (chk_evt_seq),
    .chk_evt_dup       (chk_evt_dup),
    .discard           (discard_q),
    .data_good         (data_good),
    .deliver           (deliver)
);
