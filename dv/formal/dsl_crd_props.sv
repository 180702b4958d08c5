// ============================================================================
// dsl_crd_props.sv : formal harness of the dsl_crd transmit credits
// ============================================================================

module dsl_crd_props (
    input logic       clk,
    input logic       rst_n,
    input logic       lnk_up,
    input logic       lnk_loss,
    input logic       lnk_crd_capture,
    input logic       lnk_crd_peer_valid,
    input logic [8:0] lnk_crd_peer_req,
    input logic [8:0] lnk_crd_peer_rsp,
    input logic [8:0] lnk_crd_peer_mgt,
    input logic [2:0] pack_crd_consume,
    input logic       pack_crd_ret_ready,
    input logic       unpk_crd_ret_valid,
    input logic [1:0] unpk_crd_ret_vc,
    input logic [7:0] unpk_crd_ret_cnt,
    input logic [2:0] unpk_crd_msg,
    input logic       exe_crd_free,
    input logic       trk_crd_free,
    input logic       mgt_crd_free
);

  localparam int VCS = 3;
  localparam logic [9:0] COUNT_MAX = 10'd511;

  logic [8:0] crd_lnk_adv_req;
  logic [8:0] crd_lnk_adv_rsp;
  logic [8:0] crd_lnk_adv_mgt;
  logic [2:0] crd_pack_avail;
  logic [2:0] crd_pack_more;
  logic       crd_pack_ret_valid;
  logic [1:0] crd_pack_ret_vc;
  logic [7:0] crd_pack_ret_cnt;

  dsl_crd u_crd (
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
      .exe_crd_free      (exe_crd_free),
      .trk_crd_free      (trk_crd_free),
      .mgt_crd_free      (mgt_crd_free)
  );

  // --------------------------------------------------------------------------
  // Reference credits
  // --------------------------------------------------------------------------
  // Credits held per VC as the link rules state them: the peer's
  // advertisement at UP, less every start, plus every return, cleared at a
  // loss. Replay and retrain change none of the inputs, so any gap with the
  // link up or down and no loss stands for them.
  logic       started;
  logic [9:0] held_q    [VCS];
  logic [9:0] returned  [VCS];
  logic [8:0] advertised[VCS];

  assign advertised[0] = lnk_crd_peer_req;
  assign advertised[1] = lnk_crd_peer_rsp;
  assign advertised[2] = lnk_crd_peer_mgt;

  for (genvar v = 0; v < VCS; v++) begin : g_ref
    assign returned[v] = (unpk_crd_ret_valid && unpk_crd_ret_vc == 2'(v + 1)) ?
        {2'b00, unpk_crd_ret_cnt} : 10'd0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[v] <= 10'd0;
      end else if (lnk_loss) begin
        held_q[v] <= 10'd0;
      end else if (lnk_crd_peer_valid) begin
        held_q[v] <= {1'b0, advertised[v]};
      end else begin
        held_q[v] <= held_q[v] + returned[v] - {9'd0, pack_crd_consume[v]};
      end
    end
  end

  // The first cycle is in reset
  initial started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reference receive slots
  // --------------------------------------------------------------------------
  // The peer's credits of the current epoch: this side's capture, less every
  // message received, plus every return taken into a DATA flit.
  localparam logic [9:0] CAPACITY[VCS] = '{10'd128, 10'd256, 10'd4};

  logic       captured_q;
  logic [2:0] free;
  logic [9:0] occupied_q [VCS];
  logic [9:0] occupied_next[VCS];
  logic [9:0] peer_q     [VCS];
  logic [9:0] taken      [VCS];
  logic [8:0] adv        [VCS];
  logic [8:0] pending    [VCS];
  logic       ret_taken;

  // A return offered is taken with the ready while the link is up without a
  // loss. The ready is free, also with nothing offered and in a loss cycle.
  assign ret_taken = crd_pack_ret_valid && pack_crd_ret_ready && lnk_up && !lnk_loss;

  assign free   = {mgt_crd_free, trk_crd_free, exe_crd_free};
  assign adv[0] = crd_lnk_adv_req;
  assign adv[1] = crd_lnk_adv_rsp;
  assign adv[2] = crd_lnk_adv_mgt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
    end else if (lnk_crd_capture) begin
      captured_q <= 1'b1;
    end
  end

  for (genvar v = 0; v < VCS; v++) begin : g_rx
    assign pending[v] = u_crd.pending_q[v];
    assign occupied_next[v] = occupied_q[v] + {9'd0, unpk_crd_msg[v]} - {9'd0, free[v]};
    assign taken[v] = (ret_taken && crd_pack_ret_vc == 2'(v + 1)) ?
        {2'b00, crd_pack_ret_cnt} : 10'd0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupied_q[v] <= 10'd0;
        peer_q[v]     <= 10'd0;
      end else begin
        occupied_q[v] <= occupied_next[v];
        if (lnk_crd_capture) begin
          peer_q[v] <= CAPACITY[v] - occupied_next[v];
        end else begin
          peer_q[v] <= peer_q[v] - {9'd0, unpk_crd_msg[v]} + taken[v];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The packer starts a VC only while its flag is set. The peer never returns more than a 9-bit counter holds
  // and sends a message only against a credit of the current epoch. A slot
  // is freed only while occupied.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    for (int v = 0; v < VCS; v++) begin
      assume (!pack_crd_consume[v] || crd_pack_avail[v]);
      assume (held_q[v] + returned[v] <= COUNT_MAX);
      assume (!unpk_crd_msg[v] || (captured_q && peer_q[v] != 10'd0));
      assume (!free[v] || occupied_q[v] != 10'd0 || unpk_crd_msg[v]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic [9:0] design_held[VCS];

  for (genvar v = 0; v < VCS; v++) begin : g_prop
    assign design_held[v] = {1'b0, u_crd.tx_count_q[v]};

    always_comb begin
      if (started && rst_n) begin
        // No start without a credit, also at one credit left as one returns
        assert (!pack_crd_consume[v] || held_q[v] != 10'd0);
        // The flag is set exactly while a credit is held
        assert (crd_pack_avail[v] == (held_q[v] != 10'd0));
        // The counter equals the reference credits
        assert (design_held[v] == held_q[v]);
        assert (crd_pack_more[v] == (held_q[v] > 10'd1));
        assert (u_crd.some_q[v] == (u_crd.tx_count_q[v] != 9'd0));
        assert (u_crd.more_q[v] == (u_crd.tx_count_q[v] > 9'd1));

        // Free slots equal the peer's credits plus the pending returns
        assert ({1'b0, u_crd.occupied_q[v]} == occupied_q[v]);
        assert (!captured_q || CAPACITY[v] - occupied_q[v] == peer_q[v] + {1'b0, pending[v]});
        assert (!captured_q || {1'b0, adv[v]} <= CAPACITY[v]);
        assert (occupied_q[v] <= CAPACITY[v] && peer_q[v] <= CAPACITY[v]);
        assert ({1'b0, pending[v]} <= CAPACITY[v]);
        assert (captured_q || (occupied_q[v] == 10'd0 && pending[v] == 9'd0 && adv[v] == 9'd0));
      end
    end
  end

  // A return offered is never empty and never beyond the pending count
  logic [8:0] offered_pending;
  assign offered_pending = (crd_pack_ret_vc == 2'd1) ? pending[0] :
      (crd_pack_ret_vc == 2'd2) ? pending[1] : pending[2];

  always_comb begin
    if (started && rst_n && crd_pack_ret_valid) begin
      assert (crd_pack_ret_vc != 2'd0 && crd_pack_ret_cnt != 8'd0);
      assert ({1'b0, crd_pack_ret_cnt} <= offered_pending);
    end
  end

endmodule
