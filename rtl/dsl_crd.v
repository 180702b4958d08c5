// ============================================================================
// dsl_crd.v : link credit counters per virtual channel
// ============================================================================

module dsl_crd (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       lnk_up,
    input  wire       lnk_loss,
    input  wire       lnk_crd_capture,
    output wire [8:0] crd_lnk_adv_req,
    output wire [8:0] crd_lnk_adv_rsp,
    output wire [8:0] crd_lnk_adv_mgt,
    input  wire       lnk_crd_peer_valid,
    input  wire [8:0] lnk_crd_peer_req,
    input  wire [8:0] lnk_crd_peer_rsp,
    input  wire [8:0] lnk_crd_peer_mgt,
    output wire [2:0] crd_pack_avail,
    output wire [2:0] crd_pack_more,
    input  wire [2:0] pack_crd_consume,
    output wire       crd_pack_ret_valid,
    output wire [1:0] crd_pack_ret_vc,
    output wire [7:0] crd_pack_ret_cnt,
    input  wire       pack_crd_ret_ready,
    input  wire       unpk_crd_ret_valid,
    input  wire [1:0] unpk_crd_ret_vc,
    input  wire [7:0] unpk_crd_ret_cnt,
    input  wire [2:0] unpk_crd_msg,
    input  wire       exe_crd_free,
    input  wire       trk_crd_free,
    input  wire       mgt_crd_free
);

  // Shared table, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VCS = 3;
  localparam integer SUM_W = ADV_W + 1;
  localparam [CCNT_W-1:0] CCNT_MAX = {CCNT_W{1'b1}};

  // Receive capacities, index = VC - 1
  function automatic [ADV_W-1:0] capacity;
    input integer index;
    begin
      case (index)
        0:       capacity = REQ_SLOTS[ADV_W-1:0];
        1:       capacity = RSP_SLOTS[ADV_W-1:0];
        default: capacity = MGT_SLOTS[ADV_W-1:0];
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Transmit counters
  // --------------------------------------------------------------------------
  // The packer registers its start decision and hands it over one cycle
  // later, with the start still in flight taken off in its own credit check.
  // The flags some_q (count above zero) and more_q (count above one) are
  // registered with the counter for that check.
  reg  [ADV_W-1:0] tx_count_q[0:VCS-1];
  reg  [  VCS-1:0] some_q;
  reg  [  VCS-1:0] more_q;
  wire [ADV_W-1:0] peer_adv  [0:VCS-1];

  assign peer_adv[0] = lnk_crd_peer_req;
  assign peer_adv[1] = lnk_crd_peer_rsp;
  assign peer_adv[2] = lnk_crd_peer_mgt;

  // Returns and the consume are applied together
  reg [SUM_W-1:0] tx_base[0:VCS-1];
  reg [SUM_W-1:0] tx_next[0:VCS-1];
  integer v, t;

  always @(*) begin
    for (t = 0; t < VCS; t = t + 1) begin
      tx_base[t] = {1'b0, tx_count_q[t]};
      if (unpk_crd_ret_valid && (unpk_crd_ret_vc == t[VC_W-1:0] + 2'd1)) begin
        tx_base[t] = tx_base[t] + {{(SUM_W - CCNT_W) {1'b0}}, unpk_crd_ret_cnt};
      end
      tx_next[t] = pack_crd_consume[t] ? tx_base[t] - 1'b1 : tx_base[t];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VCS; v = v + 1) begin
        tx_count_q[v] <= {ADV_W{1'b0}};
      end
      some_q <= {VCS{1'b0}};
      more_q <= {VCS{1'b0}};
    end else begin
      for (v = 0; v < VCS; v = v + 1) begin
        if (lnk_loss) begin
          tx_count_q[v] <= {ADV_W{1'b0}};
          some_q[v]     <= 1'b0;
          more_q[v]     <= 1'b0;
        end else if (lnk_crd_peer_valid) begin
          tx_count_q[v] <= peer_adv[v];
          some_q[v]     <= (peer_adv[v] > {{(ADV_W - 1) {1'b0}}, 1'b0});
          more_q[v]     <= (peer_adv[v] > {{(ADV_W - 1) {1'b0}}, 1'b1});
        end else begin
          tx_count_q[v] <= tx_next[v][ADV_W-1:0];
          some_q[v]     <= (tx_next[v] > {{(SUM_W - 1) {1'b0}}, 1'b0});
          more_q[v]     <= (tx_next[v] > {{(SUM_W - 1) {1'b0}}, 1'b1});
        end
      end
    end
  end

  assign crd_pack_avail = some_q;
  assign crd_pack_more  = more_q;

  // --------------------------------------------------------------------------
  // Receive slots and pending returns
  // --------------------------------------------------------------------------

  // Round robin pick of a VC with pending returns, starting at turn, and
  // its count saturated to the flit field
  function automatic [CCNT_W+2:0] offer_of;
    input [1:0] turn;
    input [VCS-1:0] has;
    input [VCS*ADV_W-1:0] pending;
    reg [2:0] candidate;
    reg [1:0] pick;
    reg pick_valid;
    reg [ADV_W-1:0] count;
    integer n;
    begin
      pick_valid = 1'b0;
      pick       = 2'd0;
      for (n = 2; n >= 0; n = n - 1) begin
        candidate = {1'b0, turn} + n[2:0];
        if (candidate >= 3'd3) begin
          candidate = candidate - 3'd3;
        end
        if (has[candidate[1:0]]) begin
          pick_valid = 1'b1;
          pick       = candidate[1:0];
        end
      end
      count = pending[pick*ADV_W+:ADV_W];
      if (count > {{(ADV_W - CCNT_W) {1'b0}}, CCNT_MAX}) begin
        offer_of = {pick_valid, pick, CCNT_MAX};
      end else begin
        offer_of = {pick_valid, pick, count[CCNT_W-1:0]};
      end
    end
  endfunction

  reg  [ ADV_W-1:0] occupied_q   [0:VCS-1];
  reg  [ ADV_W-1:0] adv_q        [0:VCS-1];
  reg  [ ADV_W-1:0] pending_q    [0:VCS-1];
  reg               ret_valid_q;
  reg  [  VC_W-1:0] ret_vc_q;
  reg  [CCNT_W-1:0] ret_cnt_q;
  reg  [       1:0] turn_q;
  wire [   VCS-1:0] free;
  wire              ret_taken;

  reg  [ ADV_W-1:0] occupied_next[0:VCS-1];
  reg  [ ADV_W-1:0] pending_keep [0:VCS-1];
  reg  [ ADV_W-1:0] pending_take [0:VCS-1];
  reg  [ ADV_W-1:0] pending_next [0:VCS-1];
  reg  [   VCS-1:0] has_keep;
  reg  [   VCS-1:0] has_take;
  reg  [       1:0] turn_take;
  wire [       1:0] offer_keep;
  wire [       1:0] offer_take;
  wire              offer_keep_valid;
  wire              offer_take_valid;
  wire [CCNT_W-1:0] count_keep;
  wire [CCNT_W-1:0] count_take;
  integer i, u;

  assign free = {mgt_crd_free, trk_crd_free, exe_crd_free};

  // The packer's ready leaves its flops, and the link state of this cycle is
  // applied here, so a return is taken exactly when the fill stage takes it.
  // The next offer is formed for both outcomes, which the taken flag then
  // only selects at the registers.
  assign ret_taken = ret_valid_q && pack_crd_ret_ready && lnk_up && !lnk_loss;

  always @(*) begin
    for (i = 0; i < VCS; i = i + 1) begin
      occupied_next[i] = occupied_q[i];
      if (unpk_crd_msg[i] && !free[i]) begin
        occupied_next[i] = occupied_q[i] + 1'b1;
      end else if (!unpk_crd_msg[i] && free[i]) begin
        occupied_next[i] = occupied_q[i] - 1'b1;
      end

      // Frees in the capture cycle are part of the advertisement
      pending_keep[i] = pending_q[i];
      pending_take[i] = pending_q[i];
      if (lnk_crd_capture) begin
        pending_keep[i] = {ADV_W{1'b0}};
        pending_take[i] = {ADV_W{1'b0}};
      end else begin
        if (ret_vc_q == i[VC_W-1:0] + 2'd1) begin
          pending_take[i] = pending_take[i] - {{(ADV_W - CCNT_W) {1'b0}}, ret_cnt_q};
        end
        if (free[i]) begin
          pending_keep[i] = pending_keep[i] + 1'b1;
          pending_take[i] = pending_take[i] + 1'b1;
        end
      end
      pending_next[i] = ret_taken ? pending_take[i] : pending_keep[i];
      has_keep[i]     = (pending_keep[i] != {ADV_W{1'b0}});
      has_take[i]     = (pending_take[i] != {ADV_W{1'b0}});
    end

    // Round robin from the VC after the last one returned
    turn_take = (ret_vc_q == VC_MGT) ? 2'd0 : ret_vc_q;
  end

  assign {offer_keep_valid, offer_keep, count_keep} = offer_of(
      turn_q, has_keep, {pending_keep[2], pending_keep[1], pending_keep[0]}
  );
  assign {offer_take_valid, offer_take, count_take} = offer_of(
      turn_take, has_take, {pending_take[2], pending_take[1], pending_take[0]}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (u = 0; u < VCS; u = u + 1) begin
        occupied_q[u] <= {ADV_W{1'b0}};
        adv_q[u]      <= {ADV_W{1'b0}};
        pending_q[u]  <= {ADV_W{1'b0}};
      end
      ret_valid_q <= 1'b0;
      ret_vc_q    <= VC_NONE;
      ret_cnt_q   <= {CCNT_W{1'b0}};
      turn_q      <= 2'd0;
    end else begin
      for (u = 0; u < VCS; u = u + 1) begin
        occupied_q[u] <= occupied_next[u];
        pending_q[u]  <= pending_next[u];
        if (lnk_crd_capture) begin
          adv_q[u] <= capacity(u) - occupied_next[u];
        end
      end

      if (ret_taken) begin
        ret_valid_q <= lnk_up && offer_take_valid;
        ret_vc_q    <= offer_take + 2'd1;
        ret_cnt_q   <= count_take;
        turn_q      <= turn_take;
      end else begin
        ret_valid_q <= lnk_up && offer_keep_valid;
        ret_vc_q    <= offer_keep + 2'd1;
        ret_cnt_q   <= count_keep;
      end
    end
  end

  assign crd_lnk_adv_req    = adv_q[0];
  assign crd_lnk_adv_rsp    = adv_q[1];
  assign crd_lnk_adv_mgt    = adv_q[2];
  assign crd_pack_ret_valid = ret_valid_q;
  assign crd_pack_ret_vc    = ret_vc_q;
  assign crd_pack_ret_cnt   = ret_cnt_q;

endmodule
