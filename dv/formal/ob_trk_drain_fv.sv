// ============================================================================
// ob_trk_drain_fv.sv : completion of aborted tags proof
// ============================================================================

module ob_trk_drain_fv #(
    parameter bit WRITE_CLASS = 1'b1
) (
    input logic         clk,
    input logic         lnk_loss,
    input logic [  1:0] other_marked,
    input logic         pick,

    // Allocation and release
    input logic         alloc_wait,
    input logic         alloc_want,
    input logic         alloc_peer_need,
    input logic         alloc_peer_valid,
    input logic [  7:0] alloc_id,
    input logic [  8:0] alloc_extra,
    input logic         pre_land,
    input logic         pre_rd_ok,
    input logic [  7:0] pre_rd_id,
    input logic         pre_wr_ok,
    input logic [  7:0] pre_wr_id,
    input logic         pre_prefer_write,
    input logic         dlv_ready,
    input logic         ret_valid,
    input logic [  7:0] ret_tag,
    input logic [  7:0] ret_id,
    input logic         free_valid,
    input logic [  7:0] free_tag,
    input logic         start_valid,
    input logic         start_write,
    input logic [  7:0] start_tag,
    input logic         tmo_enable,
    input logic         tmo_tick,
    input logic         quar_enable,
    input logic         quar_tick,
    input logic         quar_return,

    // Completion sources of dsl_ob_trk_cmp
    input logic         rsp_valid,
    input logic [ 63:0] rsp_hdr,
    input logic         drop_valid,
    input logic         drop_write,
    input logic [  7:0] drop_tag,
    input logic         local_valid,
    input logic         local_rvalid,
    input logic [  7:0] local_rtag,
    input logic         local_wvalid,
    input logic [  7:0] local_wtag,
    input logic [  1:0] local_status,

    // The class that is not tracked
    input logic         other_tmo_valid,
    input logic [  7:0] other_tmo_tag,
    input logic         other_tmo_abort,
    input logic         other_alloc_valid,
    input logic [  7:0] other_alloc_tag,
    input logic [  3:0] other_gen,
    input logic [  9:0] other_src,
    input logic [  8:0] other_extra
);

  localparam int TAGS = 256;
  localparam [23:0] SWEEP_ALLOW = 24'd528;
  localparam [31:0] FLUSH_SLACK = 32'd2;
  localparam [31:0] MIN_BOUND = 32'd528;
  // Mark and state write after the loss cycle
  localparam [31:0] MARK_DELAY = 32'd2;
  // Grant, match stage and state write stage
  localparam [31:0] CMP_DELAY = 32'd2;
  // Counters stay far from wrapping
  localparam [31:0] STALL_LIMIT = 32'h0100_0000;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design: abort epochs, one tag class and the completion arbiter
  // ==========================================================================
  logic [23:0] abort_bound;
  logic [ 7:0] tag_x;

  always_ff @(posedge clk) begin
    abort_bound <= abort_bound;
    tag_x       <= tag_x;
  end

  logic       mark_valid;
  logic       mark_epoch;
  logic [1:0] flush;
  logic [1:0] own_marked;

  dsl_ob_trk_abort u_abort (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_abort_bound(abort_bound),
      .lnk_loss       (lnk_loss),
      .rtags_marked   (WRITE_CLASS ? other_marked : own_marked),
      .wtags_marked   (WRITE_CLASS ? own_marked : other_marked),
      .mark_valid     (mark_valid),
      .mark_epoch     (mark_epoch),
      .flush          (flush)
  );

  logic       alloc_valid;
  logic [7:0] alloc_tag;
  logic [3:0] look_gen;
  logic [9:0] look_src;
  logic [8:0] look_extra;
  logic       cmp_valid;
  logic [7:0] cmp_tag;
  logic [1:0] cmp_status;
  logic       cmp_quar;
  logic       dlv_valid;
  logic [7:0] dlv_tag;
  logic       tmo_valid;
  logic [7:0] tmo_tag;
  logic       tmo_abort;
  logic       drop_head_valid;
  logic [7:0] drop_head_tag;

  // The core takes a tag by the same rule as the tag table
  wire        alloc_fire = alloc_want & alloc_valid & (~alloc_peer_need | alloc_peer_valid);

  dsl_ob_trk_tags #(
      .EXTRA_W   (9),
      .WRITE_TAGS(WRITE_CLASS)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_gen       (),
      .alloc_wait      (alloc_wait),
      .alloc_want      (alloc_want),
      .alloc_peer_need (alloc_peer_need),
      .alloc_peer_valid(alloc_peer_valid),
      .alloc_id        (alloc_id),
      .alloc_src       (10'd0),
      .alloc_extra     (alloc_extra),
      .pre_land        (pre_land),
      .pre_rd_ok       (pre_rd_ok),
      .pre_rd_id       (pre_rd_id),
      .pre_wr_ok       (pre_wr_ok),
      .pre_wr_id       (pre_wr_id),
      .pre_prefer_write(pre_prefer_write),
      .rsp_valid       (rsp_valid),
      .rsp_tag         (rsp_hdr[39:32]),
      .drop_valid      (drop_head_valid),
      .drop_tag        (drop_head_tag),
      .look_gen        (look_gen),
      .look_src        (look_src),
      .look_extra      (look_extra),
      .cmp_valid       (cmp_valid),
      .cmp_tag         (cmp_tag),
      .cmp_status      (cmp_status),
      .cmp_quar        (cmp_quar),
      .dlv_valid       (dlv_valid),
      .dlv_tag         (dlv_tag),
      .dlv_status      (),
      .dlv_ready       (dlv_ready),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_id          (ret_id),
      .free_valid      (free_valid),
      .free_tag        (free_tag),
      .avail_free      (),
      .avail_quar      (),
      .start_valid     (start_valid),
      .start_write     (start_write),
      .start_tag       (start_tag),
      .tmo_enable      (tmo_enable),
      .tmo_tick        (tmo_tick),
      .tmo_valid       (tmo_valid),
      .tmo_tag         (tmo_tag),
      .tmo_abort       (tmo_abort),
      .tmo_peer_valid  (WRITE_CLASS ? other_tmo_valid : 1'b0),
      .quar_enable     (quar_enable),
      .quar_tick       (quar_tick),
      .quar_return     (quar_return),
      .mark_valid      (mark_valid),
      .mark_epoch      (mark_epoch),
      .flush           (flush),
      .marked          (own_marked)
  );

  // The tracked class takes the ports of its own side of the arbiter
  logic       rcmp_valid;
  logic [7:0] rcmp_tag;
  logic       wcmp_valid;
  logic [7:0] wcmp_tag;
  logic       local_ready;

  assign cmp_valid = WRITE_CLASS ? wcmp_valid : rcmp_valid;
  assign cmp_tag   = WRITE_CLASS ? wcmp_tag : rcmp_tag;

  dsl_ob_trk_cmp u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_valid      (rsp_valid),
      .rsp_hdr        (rsp_hdr),
      .drop_valid     (drop_valid),
      .drop_write     (drop_write),
      .drop_tag       (drop_tag),
      .local_valid    (local_valid),
      .local_ready    (local_ready),
      .local_rvalid   (local_rvalid),
      .local_rtag     (local_rtag),
      .local_wvalid   (local_wvalid),
      .local_wtag     (local_wtag),
      .local_status   (local_status),
      .rtmo_valid     (WRITE_CLASS ? other_tmo_valid : tmo_valid),
      .rtmo_tag       (WRITE_CLASS ? other_tmo_tag : tmo_tag),
      .rtmo_abort     (WRITE_CLASS ? other_tmo_abort : tmo_abort),
      .wtmo_valid     (WRITE_CLASS ? tmo_valid : other_tmo_valid),
      .wtmo_tag       (WRITE_CLASS ? tmo_tag : other_tmo_tag),
      .wtmo_abort     (WRITE_CLASS ? tmo_abort : other_tmo_abort),
      .ralloc_valid   (WRITE_CLASS ? other_alloc_valid : alloc_fire),
      .ralloc_tag     (WRITE_CLASS ? other_alloc_tag : alloc_tag),
      .walloc_valid   (WRITE_CLASS ? alloc_fire : other_alloc_valid),
      .walloc_tag     (WRITE_CLASS ? alloc_tag : other_alloc_tag),
      .drop_head_valid(drop_head_valid),
      .drop_head_tag  (drop_head_tag),
      .rlook_gen      (WRITE_CLASS ? other_gen : look_gen),
      .rlook_src      (WRITE_CLASS ? other_src : look_src),
      .rlook_atomic   (WRITE_CLASS ? other_extra[8] : look_extra[8]),
      .rlook_pair     (WRITE_CLASS ? other_extra[7:0] : look_extra[7:0]),
      .wlook_gen      (WRITE_CLASS ? look_gen : other_gen),
      .wlook_src      (WRITE_CLASS ? look_src : other_src),
      .rcmp_valid     (rcmp_valid),
      .rcmp_tag       (rcmp_tag),
      .wcmp_valid     (wcmp_valid),
      .wcmp_tag       (wcmp_tag),
      .cmp_status     (cmp_status),
      .cmp_quar       (cmp_quar),
      .line_wr_valid  (),
      .line_wr_tag    (),
      .crd_free       (),
      .evt_stale      (),
      .evt_timeout    (),
      .evt_abort      ()
  );

  // ==========================================================================
  // Environment of dsl_ob_trk
  // ==========================================================================
  // Only a completed tag is freed, and a tag is not handed out again while
  // outstanding (ob_trk_tags proves the latter from reset). The drop queue
  // always has room, as the packer holds at most nine requests.
  function automatic logic is_out(input logic [2:0] state);
    is_out = (state == 3'd1) || (state == 3'd2) || (state == 3'd3) || (state == 3'd5);
  endfunction

  function automatic logic is_done(input logic [2:0] state);
    is_done = (state == 3'd4) || (state == 3'd6) || (state == 3'd7);
  endfunction

  always_comb begin
    if (rst_n) begin
      assume (!free_valid || is_done(u_tags.state_q[free_tag]));
      assume (!alloc_fire || !is_out(u_tags.state_q[alloc_tag]));
      assume (!drop_valid || u_cmp.drop_push_ready);
    end
  end

  // ==========================================================================
  // One tracked tag from the loss that marks it
  // ==========================================================================
  // The tag is followed from the cycle it enters an abort state until it
  // completes. The loss that marked it was seen two cycles before. Stall
  // counts the cycles after the flush in which the class's sweep request was
  // held and the arbiter gave the completion slot to another source.
  wire [2:0] state_x = u_tags.state_q[tag_x];
  wire       abt_x = (state_x == 3'd3) || (state_x == 3'd5);
  wire       epoch_x = (state_x == 3'd5);
  wire       cmp_x = cmp_valid && (cmp_tag == tag_x);

  logic        tracked_q;
  logic        done_q;
  logic        was_abt_q;
  logic        epoch_q;
  logic        flushed_q;
  logic        granted_q;
  logic [31:0] elapsed_q;
  logic [31:0] since_flush_q;
  logic [31:0] stall_q;
  logic [ 1:0] since_grant_q;

  wire [23:0] load = (abort_bound > SWEEP_ALLOW) ? abort_bound - SWEEP_ALLOW : 24'd0;
  wire [31:0] bound = ({8'd0, abort_bound} > MIN_BOUND) ? {8'd0, abort_bound} : MIN_BOUND;
  wire [31:0] flush_deadline = {8'd0, load} + FLUSH_SLACK;
  wire        own_flush = flush[epoch_q];
  wire        tmo_grant = u_tags.tmo_grant;
  wire        sweep_stall = tmo_valid && !tmo_grant;
  wire        grant_x = tmo_valid && tmo_grant && (tmo_tag == tag_x);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      done_q    <= 1'b0;
      was_abt_q <= 1'b0;
    end else begin
      was_abt_q <= abt_x;
      if (!tracked_q) begin
        if (abt_x && !was_abt_q && !cmp_x && pick && !done_q) begin
          tracked_q     <= 1'b1;
          epoch_q       <= epoch_x;
          flushed_q     <= flush[epoch_x];
          granted_q     <= grant_x;
          elapsed_q     <= MARK_DELAY + 32'd1;
          since_flush_q <= flush[epoch_x] ? 32'd1 : 32'd0;
          stall_q       <= (flush[epoch_x] && sweep_stall) ? 32'd1 : 32'd0;
          since_grant_q <= 2'd0;
        end
      end else begin
        elapsed_q <= elapsed_q + 32'd1;
        if (flushed_q || own_flush) begin
          flushed_q     <= 1'b1;
          since_flush_q <= since_flush_q + 32'd1;
          if (sweep_stall) begin
            stall_q <= stall_q + 32'd1;
          end
        end
        if (grant_x) begin
          granted_q <= 1'b1;
        end
        if (granted_q && since_grant_q != 2'd3) begin
          since_grant_q <= since_grant_q + 2'd1;
        end
        if (cmp_x) begin
          tracked_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [ 1:0] state0 = u_abort.epoch_state_q[0];
  wire [ 1:0] state1 = u_abort.epoch_state_q[1];
  wire [23:0] timer0 = u_abort.timer_q[0];
  wire [23:0] timer1 = u_abort.timer_q[1];
  wire [ 1:0] own_state = epoch_q ? state1 : state0;
  wire [23:0] own_timer = epoch_q ? timer1 : timer0;
  wire [ 7:0] distance = tag_x - u_tags.sweep_q;
  wire        held_x = tmo_valid && (tmo_tag == tag_x);
  wire        out_x = WRITE_CLASS ? u_cmp.wout_map_q[tag_x] : u_cmp.rout_map_q[tag_x];
  wire        sel_own = WRITE_CLASS ? u_cmp.sel_wtmo : u_cmp.sel_rtmo;

  always_comb begin
    if (rst_n) begin
      // The tag table grants its sweep exactly when the arbiter selects it
      assert (tmo_grant == sel_own);

      // The registered offer and delivery ports follow their sources
      assert (alloc_valid == u_tags.offer_valid && alloc_tag == u_tags.offer_tag);
      assert (dlv_valid == u_tags.deliver_valid && (!dlv_valid || dlv_tag == u_tags.deliver_tag));

      // The arbiter's outstanding map follows the tag state
      assert (out_x == is_out(state_x));

      // The sweep has moved one past a held request, which is withdrawn when
      // its tag changes
      assert (!tmo_valid || (u_tags.sweep_q == tmo_tag + 8'd1));
      if (held_x) begin
        assert (tmo_abort ? abt_x : (state_x == 3'd2));
      end

      // Abort epochs, as ob_trk_abort proves them
      assert (u_abort.timer_load_q <= load);
      assert (state0 != 2'd1 || timer0 <= load);
      assert (state1 != 2'd1 || timer1 <= load);
      assert (state0 != 2'd3 && state1 != 2'd3);
      assert (!mark_valid || (mark_epoch ? state1 : state0) != 2'd0);

      if (tracked_q) begin
        assume (stall_q < STALL_LIMIT);
        assert (stall_q <= since_flush_q);
        assert (since_flush_q <= elapsed_q);

        // The tag keeps its epoch until it completes
        assert (abt_x || cmp_x);
        assert (!abt_x || epoch_x == epoch_q);
        assert (own_state != 2'd0);
        assert (own_marked[epoch_q]);

        // The flush comes within the deadline of the loss
        if (own_state == 2'd1) begin
          assert (!flushed_q);
          assert (elapsed_q + {8'd0, own_timer} + 32'd1 <= flush_deadline + MARK_DELAY);
        end else begin
          assert (own_state == 2'd2);
          assert (elapsed_q <= flush_deadline + MARK_DELAY + since_flush_q);
        end

        // The sweep reaches the tag within one pass of unstalled cycles, and
        // its request waits only in refused cycles
        if (!flushed_q) begin
          assert (since_flush_q == 32'd0);
          assert (!granted_q);
          assert (!held_x);
        end
        if (!granted_q) begin
          assert (since_grant_q == 2'd0);
          if (held_x) begin
            assert (since_flush_q <= stall_q + 32'd256);
          end else begin
            assert (since_flush_q <= stall_q + 32'd255 - {24'd0, distance});
          end
        end else begin
          assert (!held_x);
          assert (since_grant_q <= CMP_DELAY);
          assert (since_flush_q <= stall_q + 32'd257 + {30'd0, since_grant_q});
        end

        // Completion within the bound, extended by the stalled cycles
        assert (elapsed_q <= bound + stall_q);
      end
    end
  end

endmodule
