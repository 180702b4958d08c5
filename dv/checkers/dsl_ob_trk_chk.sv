// ============================================================================
// dsl_ob_trk_chk.sv : assertions for the outbound tracker
// ============================================================================

// ----------------------------------------------------------------------------
// Unit ports
// ----------------------------------------------------------------------------
module dsl_ob_trk_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          axi_trk_rd_valid,
    input logic          axi_trk_rd_ready,
    input logic [   7:0] axi_trk_rd_wrap_mask,
    input logic          axi_trk_wr_valid,
    input logic          axi_trk_wr_ready,
    input logic [   7:0] axi_trk_wr_wrap_mask,
    input logic [   8:0] rcredit,
    input logic [   8:0] wcredit,
    input logic          rd_credit,
    input logic          r_any,
    input logic          w_any,
    input logic          r_alloc_wait,
    input logic          r_alloc_valid,
    input logic          r_alloc_fire,
    input logic [  11:0] r_alloc,
    input logic          s2_write,
    input logic          r_free_valid,
    input logic [   7:0] r_free_tag,
    input logic          w_alloc_wait,
    input logic          w_alloc_valid,
    input logic          w_alloc_fire,
    input logic [  11:0] w_alloc,
    input logic          s1_take,
    input logic          s1_valid,
    input logic [   7:0] s1_id,
    input logic [   7:0] r_pre_id,
    input logic [   7:0] w_pre_id,
    input logic          pick_write,
    input logic          trk_pack_req_valid,
    input logic          trk_pack_req_ready,
    input logic [ 127:0] trk_pack_req_hdr,
    input logic [   5:0] trk_pack_req_line,
    input logic          trk_axi_r_valid,
    input logic          trk_axi_r_ready,
    input logic [   7:0] trk_axi_r_id,
    input logic [1023:0] trk_axi_r_data,
    input logic [   1:0] trk_axi_r_resp,
    input logic          trk_axi_r_last,
    input logic          trk_axi_b_valid,
    input logic          trk_axi_b_ready,
    input logic [   7:0] trk_axi_b_id,
    input logic [   1:0] trk_axi_b_resp,
    input logic          drop_push_valid,
    input logic          drop_push_ready,
    input logic          lnk_up,
    input logic          lnk_up_q,
    input logic          lnk_loss,
    input logic          s2_req_move,
    input logic          local_push_valid,
    input logic          local_push_ready,
    input logic          s2_fire,
    input logic          s2_local,
    input logic          s2_held,
    input logic          s2_take,
    input logic          r_tags_fire,
    input logic          w_tags_fire,
    input logic [   1:0] tags_grant,
    input logic [   1:0] cmp_grant,
    input logic          r_tags_look,
    input logic [   7:0] r_tags_look_tag,
    input logic          w_tags_look,
    input logic [   7:0] w_tags_look_tag,
    input logic          cmp_rlook,
    input logic [   7:0] cmp_rlook_tag,
    input logic          cmp_wlook,
    input logic [   7:0] cmp_wlook_tag,
    input logic          boot_done,
    input logic          line_wr_q,
    input logic [   2:0] line_wr_state,
    input logic [ 255:0] rout_map,
    input logic [ 255:0] wout_map,
    input logic [   2:0] rstate          [256],
    input logic [   2:0] wstate          [256]
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  // The outstanding maps of the completion logic follow the tag tables
  function automatic logic [255:0] out_vector(input logic [2:0] state[256]);
    for (int k = 0; k < 256; k++) begin
      out_vector[k] = state[k] inside {3'd1, 3'd2, 3'd3, 3'd5};
    end
  endfunction

  assert property (@(posedge clk) disable iff (!armed)
                   rout_map == out_vector(rstate) && wout_map == out_vector(wstate))
  else $error("ob_trk: outstanding map differs from the tag table");

  // Outputs held until taken. A request may be withdrawn while the link is
  // down, as the packer allows.
  assert property (@(posedge clk) disable iff (!armed)
                   trk_pack_req_valid && !trk_pack_req_ready && lnk_up |=>
                   trk_pack_req_valid && $stable(
      trk_pack_req_hdr
  ) && $stable(
      trk_pack_req_line
  ))
  else $error("ob_trk: request dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!armed)
                   trk_axi_r_valid && !trk_axi_r_ready |=>
                   trk_axi_r_valid && $stable(
      trk_axi_r_id
  ) && $stable(
      trk_axi_r_data
  ) && $stable(
      trk_axi_r_resp
  ) && $stable(
      trk_axi_r_last
  ))
  else $error("ob_trk: R beat dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!armed)
                   trk_axi_b_valid && !trk_axi_b_ready |=>
                   trk_axi_b_valid && $stable(
      trk_axi_b_id
  ) && $stable(
      trk_axi_b_resp
  ))
  else $error("ob_trk: B dropped or changed while stalled");

  // Never EXOKAY, exclusive accesses are answered OKAY
  assert property (@(posedge clk) disable iff (!armed) trk_axi_r_valid |-> trk_axi_r_resp != 2'd1)
  else $error("ob_trk: R with EXOKAY");
  assert property (@(posedge clk) disable iff (!armed) trk_axi_b_valid |-> trk_axi_b_resp != 2'd1)
  else $error("ob_trk: B with EXOKAY");

  // Drops always sink
  assert property (@(posedge clk) disable iff (!armed) drop_push_valid |-> drop_push_ready)
  else $error("ob_trk: drop queue overflow");

  // Requests of a lost session. Each piece that takes its tags for a
  // request keeps the loss count of that cycle, and the packer may take it
  // only while no loss has come since.
  logic [3:0] losses;
  logic [3:0] s2_losses;
  logic [3:0] req_losses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) losses <= 4'd0;
    else losses <= losses + 4'(lnk_loss);
  end

  always_ff @(posedge clk) begin
    if (s2_take && !s2_local) s2_losses <= losses;
    if (s2_req_move) req_losses <= s2_held ? s2_losses : losses;
  end

  assert property (@(posedge clk) disable iff (!armed)
                   trk_pack_req_valid && trk_pack_req_ready |-> req_losses == losses)
  else $error("ob_trk: request of a lost session taken by the packer");

  // Requests held at a loss are dropped before the link is up again
  assert property (@(posedge clk) disable iff (!armed)
                   lnk_up && !lnk_up_q |-> !trk_pack_req_valid && !s2_held)
  else $error("ob_trk: request of a lost session still held when the link came up");

  // A local completion is queued exactly when its piece leaves stage 2
  assert property (@(posedge clk) disable iff (!armed)
                   (local_push_valid && local_push_ready) == (s2_fire && s2_local))
  else $error("ob_trk: local completion and allocation disagree");

  // Wrap masks are 2^k - 1
  assert property (@(posedge clk) disable iff (!armed)
                   axi_trk_rd_valid && axi_trk_rd_ready |->
                   ((axi_trk_rd_wrap_mask + 8'd1) & axi_trk_rd_wrap_mask) == 8'd0)
  else $error("ob_trk: read piece wrap mask is not one less than a power of two");
  assert property (@(posedge clk) disable iff (!armed)
                   axi_trk_wr_valid && axi_trk_wr_ready |->
                   ((axi_trk_wr_wrap_mask + 8'd1) & axi_trk_wr_wrap_mask) == 8'd0)
  else $error("ob_trk: write piece wrap mask is not one less than a power of two");

  // The registered credit tests follow the counts
  assert property (@(posedge clk) disable iff (!armed)
                   rd_credit == (rcredit > 9'd4) &&
                   r_any == (rcredit != 9'd0) && w_any == (wcredit != 9'd0))
  else $error("ob_trk: registered credit test differs from the credit count");

  // Tag credits stay within the tag count, and a piece is admitted only
  // against a credit of each kind it needs
  assert property (@(posedge clk) disable iff (!armed) rcredit <= 9'd256 && wcredit <= 9'd256)
  else $error("ob_trk: tag credit above the tag count");
  assert property (@(posedge clk) disable iff (!armed) s1_take && pick_write |-> wcredit != 9'd0)
  else $error("ob_trk: write piece admitted without a write tag credit");
  assert property (@(posedge clk) disable iff (!armed) s1_take && !pick_write |-> rcredit > 9'd4)
  else $error("ob_trk: read piece admitted into the tags kept for atomics");

  // Plain reads hold at most 252 read tags, each from its admission until
  // its tag is freed
  localparam int PLAIN_READ_TAGS = 252;

  logic [255:0] plain_tag_q;
  int           plain_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_tag_q <= '0;
      plain_held  <= 0;
    end else begin
      if (r_free_valid) plain_tag_q[r_free_tag] <= 1'b0;
      if (r_alloc_fire) plain_tag_q[r_alloc[7:0]] <= !s2_write;
      plain_held <= plain_held + int'(s1_take && !pick_write) -
          int'(r_free_valid && plain_tag_q[r_free_tag]);
    end
  end

  assert property (@(posedge clk) disable iff (!armed) plain_held <= PLAIN_READ_TAGS)
  else $error("ob_trk: plain reads hold %0d read tags", plain_held);

  // A tag offered to the waiting piece stays offered until it is taken
  assert property (@(posedge clk) disable iff (!armed)
                   r_alloc_wait && r_alloc_valid && !r_alloc_fire |=>
                   r_alloc_valid && $stable(
      r_alloc
  ))
  else $error("ob_trk: offered read tag changed before it was taken");
  assert property (@(posedge clk) disable iff (!armed)
                   w_alloc_wait && w_alloc_valid && !w_alloc_fire |=>
                   w_alloc_valid && $stable(
      w_alloc
  ))
  else $error("ob_trk: offered write tag changed before it was taken");

  // Both tag tables read the tail of the piece that the core offers
  assert property (@(posedge clk) disable iff (!armed)
                   s1_valid |-> r_pre_id == s1_id && w_pre_id == s1_id)
  else $error("ob_trk: tail read ID of the tag tables differs from the chosen piece");

  // The tag tables take a tag exactly when the allocation stage does
  assert property (@(posedge clk) disable iff (!armed)
                   r_tags_fire == r_alloc_fire && w_tags_fire == w_alloc_fire)
  else $error("ob_trk: tag tables and allocation stage disagree on a take");

  // Sweep grants and record lookups are chosen alike on both sides
  assert property (@(posedge clk) disable iff (!armed) tags_grant == cmp_grant)
  else $error("ob_trk: tag tables and completion logic disagree on a sweep grant");
  assert property (@(posedge clk) disable iff (!armed)
                   r_tags_look == cmp_rlook && w_tags_look == cmp_wlook &&
                   (!cmp_rlook || r_tags_look_tag == cmp_rlook_tag) &&
                   (!cmp_wlook || w_tags_look_tag == cmp_wlook_tag))
  else $error("ob_trk: tag tables look up another record than the completion logic");

  // A piece takes its tags once, and a held piece leaves only as a request
  assert property (@(posedge clk) disable iff (!armed) s2_held |-> !s2_take && !s2_local)
  else $error("ob_trk: piece holding its tags takes tags again or fails locally");
  assert property (@(posedge clk) disable iff (!armed)
                   s2_held && !s2_fire |=> s2_held && $stable(
      trk_pack_req_hdr
  ) || !trk_pack_req_valid)
  else $error("ob_trk: held tags lost before the request register loaded");

  // Every tag is quarantined until the reset quarantine ends
  assert property (@(posedge clk) disable iff (!armed) !boot_done |-> !s1_take && !s2_fire)
  else $error("ob_trk: tag handed out during the reset quarantine");
  assert property (@(posedge clk) disable iff (!armed) boot_done |=> boot_done)
  else $error("ob_trk: reset quarantine started again");

  // The registered line write still finds its tag outstanding
  assert property (@(posedge clk) disable iff (!armed)
                   line_wr_q |-> line_wr_state inside {3'd1, 3'd2, 3'd3, 3'd5})
  else $error("ob_trk: registered line write for a tag that is not outstanding");

endmodule

bind dsl_ob_trk dsl_ob_trk_chk u_dsl_ob_trk_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .axi_trk_rd_valid    (axi_trk_rd_valid),
    .axi_trk_rd_ready    (axi_trk_rd_ready),
    .axi_trk_rd_wrap_mask(axi_trk_rd_wrap_mask),
    .axi_trk_wr_valid    (axi_trk_wr_valid),
    .axi_trk_wr_ready    (axi_trk_wr_ready),
    .axi_trk_wr_wrap_mask(axi_trk_wr_wrap_mask),
    .rcredit             (rcredit_q),
    .wcredit             (wcredit_q),
    .rd_credit           (rd_credit_q),
    .r_any               (r_any_q),
    .w_any               (w_any_q),
    .r_alloc_wait        (u_rtags.alloc_wait),
    .r_alloc_valid       (r_alloc_valid),
    .r_alloc_fire        (r_alloc_fire),
    .r_alloc             ({r_alloc_gen, r_alloc_tag}),
    .s2_write            (s2_write_q),
    .r_free_valid        (rfree_valid),
    .r_free_tag          (rfree_tag),
    .w_alloc_wait        (u_wtags.alloc_wait),
    .w_alloc_valid       (w_alloc_valid),
    .w_alloc_fire        (w_alloc_fire),
    .w_alloc             ({w_alloc_gen, w_alloc_tag}),
    .s1_take             (s1_take),
    .s1_valid            (s1_valid),
    .s1_id               (s1[PC_ID_LSB+:8]),
    .r_pre_id            (u_rtags.pre_id),
    .w_pre_id            (u_wtags.pre_id),
    .pick_write          (pick_write),
    .trk_pack_req_valid  (trk_pack_req_valid),
    .trk_pack_req_ready  (trk_pack_req_ready),
    .trk_pack_req_hdr    (trk_pack_req_hdr),
    .trk_pack_req_line   (trk_pack_req_line),
    .trk_axi_r_valid     (trk_axi_r_valid),
    .trk_axi_r_ready     (trk_axi_r_ready),
    .trk_axi_r_id        (trk_axi_r_id),
    .trk_axi_r_data      (trk_axi_r_data),
    .trk_axi_r_resp      (trk_axi_r_resp),
    .trk_axi_r_last      (trk_axi_r_last),
    .trk_axi_b_valid     (trk_axi_b_valid),
    .trk_axi_b_ready     (trk_axi_b_ready),
    .trk_axi_b_id        (trk_axi_b_id),
    .trk_axi_b_resp      (trk_axi_b_resp),
    .drop_push_valid     (drop_valid),
    .drop_push_ready     (u_cmp.drop_push_ready),
    .lnk_up              (lnk_up),
    .lnk_up_q            (lnk_up_q),
    .lnk_loss            (lnk_loss),
    .s2_req_move         (s2_req_move),
    .local_push_valid    (u_cmp.local_valid),
    .local_push_ready    (u_cmp.local_ready),
    .s2_fire             (s2_fire),
    .s2_local            (s2_local),
    .s2_held             (s2_held_q),
    .s2_take             (s2_take),
    .r_tags_fire         (u_rtags.alloc_fire),
    .w_tags_fire         (u_wtags.alloc_fire),
    .tags_grant          ({u_wtags.tmo_grant, u_rtags.tmo_grant}),
    .cmp_grant           ({u_cmp.sel_wtmo, u_cmp.sel_rtmo}),
    .r_tags_look         (u_rtags.look_valid),
    .r_tags_look_tag     (u_rtags.look_tag),
    .w_tags_look         (u_wtags.look_valid),
    .w_tags_look_tag     (u_wtags.look_tag),
    .cmp_rlook           (u_cmp.sel_rsp | u_cmp.sel_drop | u_cmp.sel_rtmo),
    .cmp_rlook_tag       (u_cmp.rlook_tag),
    .cmp_wlook           (u_cmp.sel_rsp),
    .cmp_wlook_tag       (u_cmp.wlook_tag),
    .boot_done           (boot_done_q),
    .line_wr_q           (u_rgen.lw_valid_q),
    .line_wr_state       (u_rtags.state_q[u_rgen.lw_tag_q]),
    .rout_map            (u_cmp.rout_map_q),
    .wout_map            (u_cmp.wout_map_q),
    .rstate              (u_rtags.state_q),
    .wstate              (u_wtags.state_q)
);

// ----------------------------------------------------------------------------
// Response match and completion pipeline
// ----------------------------------------------------------------------------
module dsl_ob_trk_cmp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] match_sources,
    input logic       match_rvalid,
    input logic [7:0] match_rtag,
    input logic       match_wvalid,
    input logic [7:0] match_wtag,
    input logic       write_rvalid,
    input logic [7:0] write_rtag,
    input logic       write_wvalid,
    input logic [7:0] write_wtag,
    input logic       line_wr_valid,
    input logic [7:0] line_wr_tag,
    input logic       line_tag_out,
    input logic       evt_abort,
    input logic       evt_timeout
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  assert property (@(posedge clk) disable iff (!armed) !(evt_abort && evt_timeout))
  else $error("ob_trk cmp: one completion counted as timeout and abort");

  assert property (@(posedge clk) disable iff (!armed) $onehot0(match_sources))
  else $error("ob_trk cmp: more than one completion source in the match stage");

  // Forwarding keeps two neighbouring completions off one tag
  assert property (@(posedge clk) disable iff (!armed)
                   match_rvalid && write_rvalid |-> match_rtag != write_rtag)
  else $error("ob_trk cmp: read tag completed in two neighbouring cycles");
  assert property (@(posedge clk) disable iff (!armed)
                   match_wvalid && write_wvalid |-> match_wtag != write_wtag)
  else $error("ob_trk cmp: write tag completed in two neighbouring cycles");

  // A line is written only for an outstanding read tag that is not
  // completing in stage 2 or in the write stage
  assert property (@(posedge clk) disable iff (!armed)
                   line_wr_valid |-> line_tag_out &&
                   !(match_rvalid && match_rtag == line_wr_tag) &&
                   !(write_rvalid && write_rtag == line_wr_tag))
  else $error("ob_trk cmp: reorder line written for a tag that is not outstanding");

endmodule

bind dsl_ob_trk_cmp dsl_ob_trk_cmp_chk u_dsl_ob_trk_cmp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .match_sources({m_rsp_q, m_drop_q, m_local_q, m_rtmo_q, m_wtmo_q}),
    .match_rvalid (cmp_rvalid_s2),
    .match_rtag   (m_rtag_q),
    .match_wvalid (cmp_wvalid_s2),
    .match_wtag   (m_wtag),
    .write_rvalid (cw_rvalid_q),
    .write_rtag   (cw_rtag_q),
    .write_wvalid (cw_wvalid_q),
    .write_wtag   (cw_wtag_q),
    .line_wr_valid(line_wr_valid),
    .line_wr_tag  (line_wr_tag),
    .line_tag_out (rlook_outstanding),
    .evt_abort    (evt_abort),
    .evt_timeout  (evt_timeout)
);

// ----------------------------------------------------------------------------
// Tag states and rings
// ----------------------------------------------------------------------------
module dsl_ob_trk_tags_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_fire,
    input logic       alloc_valid,
    input logic [2:0] alloc_state,
    input logic       cmp_valid,
    input logic [2:0] cmp_state,
    input logic       free_valid,
    input logic [2:0] free_state,
    input logic       dlv_valid,
    input logic       dlv_ready,
    input logic [2:0] dlv_state,
    input logic [1:0] dlv_status,
    input logic       start_valid,
    input logic [2:0] start_state,
    input logic       prom_push,
    input logic       cmp_push,
    input logic [7:0] prom_next,
    input logic [7:0] cmp_tag,
    input logic       prom_has_next,
    input logic [2:0] prom_next_state,
    // Entries in the quarantine ring
    input logic [9:0] quar_count,
    input logic [7:0] alloc_tag,
    input logic [7:0] alloc_id,
    input logic [7:0] dlv_tag,
    // Registered port copies and the values they stand for
    input logic [3:0] alloc_gen,
    input logic       offer_valid,
    input logic [7:0] offer_tag,
    input logic [3:0] offer_gen,
    input logic       quar_move,
    input logic       deliver_valid,
    input logic [7:0] deliver_tag,
    input logic [1:0] deliver_status
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  localparam logic [2:0] TS_FREE = 3'd0;
  localparam logic [2:0] TS_NEW = 3'd1;
  localparam logic [2:0] TS_SENT = 3'd2;
  localparam logic [2:0] TS_ABT0 = 3'd3;
  localparam logic [2:0] TS_ABT1 = 3'd5;

  function automatic logic is_out(logic [2:0] state);
    return state inside {TS_NEW, TS_SENT, TS_ABT0, TS_ABT1};
  endfunction

  function automatic logic is_done(logic [2:0] state);
    return state inside {3'd4, 3'd6, 3'd7};
  endfunction

  // The offer and delivery ports leave registers loaded with the next value
  // of their source multiplexers, and match them in every cycle
  assert property (@(posedge clk) disable iff (!armed)
                   alloc_valid == offer_valid &&
                   (!offer_valid || (alloc_tag == offer_tag && alloc_gen == offer_gen)))
  else $error("ob_trk tags: offered tag register differs from its sources");
  assert property (@(posedge clk) disable iff (!armed)
                   dlv_valid == deliver_valid &&
                   (!deliver_valid || (dlv_tag == deliver_tag && dlv_status == deliver_status)))
  else $error("ob_trk tags: delivery register differs from the ring heads");

  // Tag life cycle FREE -> outstanding -> DONE -> FREE. Completion only of an
  // outstanding tag is what makes every generation complete at most once.
  assert property (@(posedge clk) disable iff (!armed)
                   alloc_fire |-> alloc_valid && alloc_state == TS_FREE)
  else $error("ob_trk tags: allocation of a tag that is not free");

  assert property (@(posedge clk) disable iff (!armed) cmp_valid |-> is_out(cmp_state))
  else $error("ob_trk tags: completion of a tag that is not outstanding");

  assert property (@(posedge clk) disable iff (!armed) free_valid |-> is_done(free_state))
  else $error("ob_trk tags: free of a tag that has not completed");

  assert property (@(posedge clk) disable iff (!armed) dlv_valid && dlv_ready |-> is_done(
      dlv_state
  ))
  else $error("ob_trk tags: delivery of a tag that has not completed");

  assert property (@(posedge clk) disable iff (!armed) dlv_valid |-> dlv_status == dlv_state[1:0])
  else $error("ob_trk tags: delivered status differs from the tag state");

  // A successor still in its list is outstanding or done, never free
  assert property (@(posedge clk) disable iff (!armed) prom_has_next |-> is_out(
      prom_next_state
  ) || is_done(
      prom_next_state
  ))
  else $error("ob_trk tags: promoted successor is free");

  // One tag enters the deliverable rings at most once per cycle
  assert property (@(posedge clk) disable iff (!armed)
                   prom_push && cmp_push |-> prom_next != cmp_tag)
  else $error("ob_trk tags: tag pushed to both deliverable rings");

  // A ready quarantined tag moves to the free ring only when the allocation
  // takes nothing
  assert property (@(posedge clk) disable iff (!armed) quar_move |-> !alloc_fire)
  else $error("ob_trk tags: quarantined tag moved to the free ring during an allocation");

  // Every tag of one kind in quarantine at once
  c_quar_ring_full :
  cover property (@(posedge clk) armed && quar_count == 10'd256);

  // Tags of one ID are delivered in allocation order: each tag takes the
  // next number of its ID at allocation, and deliveries of the ID count up
  logic [7:0] tag_id   [256];
  int         tag_rank [256];
  int         id_issued[256];
  int         id_served[256];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) begin
        id_issued[i] <= 0;
        id_served[i] <= 0;
      end
    end else begin
      if (alloc_fire) begin
        tag_id[alloc_tag]   <= alloc_id;
        tag_rank[alloc_tag] <= id_issued[alloc_id];
        id_issued[alloc_id] <= id_issued[alloc_id] + 1;
      end
      if (dlv_valid && dlv_ready) begin
        id_served[tag_id[dlv_tag]] <= id_served[tag_id[dlv_tag]] + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!armed)
                   dlv_valid && dlv_ready |-> tag_rank[dlv_tag] == id_served[tag_id[dlv_tag]])
  else $error("ob_trk tags: tag %0d delivered out of its ID's allocation order", dlv_tag);

endmodule

bind dsl_ob_trk_tags dsl_ob_trk_tags_chk u_dsl_ob_trk_tags_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_fire     (alloc_fire),
    .alloc_valid    (alloc_valid),
    .alloc_state    (state_q[alloc_tag]),
    .cmp_valid      (cmp_valid),
    .cmp_state      (state_q[cmp_tag]),
    .free_valid     (free_valid),
    .free_state     (state_q[free_tag]),
    .dlv_valid      (dlv_valid),
    .dlv_ready      (dlv_ready),
    .dlv_state      (state_q[dlv_tag]),
    .dlv_status     (dlv_status),
    .start_valid    (start_hit),
    .start_state    (state_q[start_tag]),
    .prom_push      (prom_push),
    .cmp_push       (cmp_push),
    .prom_next      (prom_next),
    .cmp_tag        (cmp_tag),
    .prom_has_next  (prom_has_next),
    .prom_next_state(state_q[prom_next]),
    .quar_count     ({1'b0, u_quar_ring.file_count_q} + {9'd0, u_quar_ring.land_q} +
                     {8'd0, u_quar_ring.buf_count_q}),
    .alloc_tag      (alloc_tag),
    .alloc_id       (alloc_id),
    .dlv_tag        (dlv_tag),
    .alloc_gen      (alloc_gen),
    .offer_valid    (offer_valid),
    .offer_tag      (offer_tag),
    .offer_gen      (offer_gen),
    .quar_move      (quar_move),
    .deliver_valid  (deliver_valid),
    .deliver_tag    (deliver_tag),
    .deliver_status (deliver_status)
);

// ----------------------------------------------------------------------------
// Tag life cycle
// ----------------------------------------------------------------------------
// Shadow sets follow every push and pop of the free and quarantine rings, the
// fresh counter and the release stage, so each tag can be placed in exactly
// one of free, outstanding, completed and quarantined.
module dsl_ob_trk_tags_life_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state        [256],
    input logic       alloc_fire,
    input logic [7:0] alloc_tag,
    input logic [3:0] alloc_gen,
    input logic       free_push,
    input logic [7:0] free_push_tag,
    input logic       free_pop,
    input logic [7:0] free_pop_tag,
    input logic       quar_push,
    input logic [7:0] quar_push_tag,
    input logic       quar_pop,
    input logic [7:0] quar_pop_tag,
    input logic       fresh_active,
    input logic [7:0] fresh_tag,
    input logic       cmp_valid,
    input logic [7:0] cmp_tag,
    input logic       free_valid,
    input logic [7:0] free_tag,
    input logic       rel_valid,
    input logic [7:0] rel_tag
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  localparam logic [2:0] TS_FREE = 3'd0;

  logic [255:0] in_free_q;
  logic [255:0] in_quar_q;
  logic [255:0] held_q;
  logic [255:0] done_once_q;
  logic [  3:0] gen_q       [256];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_free_q   <= '0;
      in_quar_q   <= '0;
      held_q      <= '0;
      done_once_q <= '0;
      for (int t = 0; t < 256; t++) begin
        gen_q[t] <= '0;
      end
    end else begin
      if (free_pop) begin
        in_free_q[free_pop_tag] <= 1'b0;
      end
      if (quar_pop) begin
        in_quar_q[quar_pop_tag] <= 1'b0;
      end
      if (free_push) begin
        in_free_q[free_push_tag] <= 1'b1;
      end
      if (quar_push) begin
        in_quar_q[quar_push_tag] <= 1'b1;
      end
      if (cmp_valid) begin
        done_once_q[cmp_tag] <= 1'b1;
        gen_q[cmp_tag]       <= gen_q[cmp_tag] + 4'd1;
      end
      if (free_valid) begin
        held_q[free_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        held_q[alloc_tag]      <= 1'b1;
        done_once_q[alloc_tag] <= 1'b0;
      end
    end
  end

  // Every state encoding is FREE, outstanding or completed. A FREE tag is in
  // exactly one place, free (free ring, untouched by the fresh counter, or
  // in the release stage) or quarantined (quarantine ring), and an
  // outstanding or completed tag is in none.
  logic [255:0] misplaced;
  int           first_misplaced;
  int           places;

  always_comb begin
    first_misplaced = -1;
    for (int t = 255; t >= 0; t--) begin
      places = int'(in_free_q[t]) + int'(in_quar_q[t]);
      places += int'(fresh_active && t >= int'(fresh_tag)) + int'(rel_valid && rel_tag == t[7:0]);
      misplaced[t] = places != int'(state[t] == TS_FREE);
      if (misplaced[t]) begin
        first_misplaced = t;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!armed) misplaced == '0)
  else
    $error(
        "ob_trk tags: tag %0d not in exactly one of free, outstanding, completed, quarantined",
        first_misplaced
    );

  // Never handed out twice
  assert property (@(posedge clk) disable iff (!armed) alloc_fire |-> !held_q[alloc_tag])
  else $error("ob_trk tags: tag %0d handed out while held", alloc_tag);
  assert property (@(posedge clk) disable iff (!armed) free_valid |-> held_q[free_tag])
  else $error("ob_trk tags: tag %0d freed while not held", free_tag);

  // Each generation completes at most once, and the next one is handed out
  assert property (@(posedge clk) disable iff (!armed) cmp_valid |-> !done_once_q[cmp_tag])
  else $error("ob_trk tags: tag %0d completed twice in one generation", cmp_tag);
  assert property (@(posedge clk) disable iff (!armed) cmp_valid |-> held_q[cmp_tag])
  else $error("ob_trk tags: tag %0d completed while not held", cmp_tag);
  assert property (@(posedge clk) disable iff (!armed) alloc_fire |-> alloc_gen == gen_q[alloc_tag])
  else
    $error(
        "ob_trk tags: tag %0d handed out with generation %0d, expected %0d",
        alloc_tag,
        alloc_gen,
        gen_q[alloc_tag]
    );

endmodule

bind dsl_ob_trk_tags dsl_ob_trk_tags_life_chk u_dsl_ob_trk_tags_life_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_q),
    .alloc_fire   (alloc_fire),
    .alloc_tag    (alloc_tag),
    .alloc_gen    (alloc_gen),
    .free_push    (u_free_ring.push_valid),
    .free_push_tag(u_free_ring.push_data[7:0]),
    .free_pop     (u_free_ring.pop_valid && u_free_ring.pop_ready),
    .free_pop_tag (u_free_ring.pop_data[7:0]),
    .quar_push    (u_quar_ring.push_valid),
    .quar_push_tag(u_quar_ring.push_data[7:0]),
    .quar_pop     (u_quar_ring.pop_valid && u_quar_ring.pop_ready),
    .quar_pop_tag (u_quar_ring.pop_data[7:0]),
    .fresh_active (fresh_active_q),
    .fresh_tag    (fresh_tag_q),
    .cmp_valid    (cmp_valid),
    .cmp_tag      (cmp_tag),
    .free_valid   (free_valid),
    .free_tag     (free_tag),
    .rel_valid    (rel_valid_q),
    .rel_tag      (rel_tag_q)
);

// ----------------------------------------------------------------------------
// R generator
// ----------------------------------------------------------------------------
module dsl_ob_trk_rgen_chk (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic info_issue,
    input logic line_wr_q,
    input logic info_wr_q,
    input logic land_q,
    input logic capture
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  // Writes own the ports
  assert property (@(posedge clk) disable iff (!armed) issue |-> !line_wr_q)
  else $error("ob_trk rgen: line read issued against a receive-side write");
  assert property (@(posedge clk) disable iff (!armed) info_issue |-> !info_wr_q)
  else $error("ob_trk rgen: information read issued against an allocation write");

  // A line is read once, or twice when a speculative read found the output
  // register still busy
  int reads_of_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_of_tag <= 0;
    end else if (land_q && capture) begin
      reads_of_tag <= 0;
    end else if (issue) begin
      reads_of_tag <= reads_of_tag + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!armed) issue |-> reads_of_tag < 2)
  else $error("ob_trk rgen: a line was read more than twice");

  assert property (@(posedge clk) disable iff (!armed) land_q |-> !issue)
  else $error("ob_trk rgen: read issued while one lands");

endmodule

bind dsl_ob_trk_rgen dsl_ob_trk_rgen_chk u_dsl_ob_trk_rgen_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .issue     (issue),
    .info_issue(info_issue),
    .line_wr_q (lw_valid_q),
    .info_wr_q (wb_write),
    .land_q    (land_q),
    .capture   (capture)
);

// ----------------------------------------------------------------------------
// Completion of tags marked at a loss, one tag class
// ----------------------------------------------------------------------------
module dsl_ob_trk_drain_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [23:0] cfg_abort_bound,
    input logic [ 1:0] flush,
    input logic [ 2:0] state    [256],
    input logic        tmo_valid,
    input logic        tmo_grant,
    input logic        cmp_valid,
    input logic [ 7:0] cmp_tag
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  localparam int TAGS = 256;
  localparam logic [2:0] TS_ABT0 = 3'd3;
  localparam logic [2:0] TS_ABT1 = 3'd5;
  localparam longint MIN_BOUND = 528;
  // The loss is seen two cycles before its tags enter an abort state
  localparam longint MARK_DELAY = 2;

  // A tag marked at a loss completes within max(ABORT_BOUND, 528) cycles of
  // the loss, plus the cycles of its epoch's flush in which the class sweep
  // asked and was refused the completion slot
  longint      now;
  longint      stalls      [2];
  logic        abt_q       [TAGS];
  logic        live_q      [TAGS];
  logic        epoch_q     [TAGS];
  longint      loss_at_q   [TAGS];
  longint      stalls_at_q [TAGS];
  longint      bound_q     [TAGS];
  logic [TAGS-1:0] late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      stalls[0] <= 0;
      stalls[1] <= 0;
      for (int t = 0; t < TAGS; t++) begin
        abt_q[t]  <= 1'b0;
        live_q[t] <= 1'b0;
      end
    end else begin
      now <= now + 1;
      for (int e = 0; e < 2; e++) begin
        if (flush[e] && tmo_valid && !tmo_grant) begin
          stalls[e] <= stalls[e] + 1;
        end
      end

      for (int t = 0; t < TAGS; t++) begin
        automatic logic abt = (state[t] == TS_ABT0) || (state[t] == TS_ABT1);
        automatic logic epoch = (state[t] == TS_ABT1);
        automatic logic done = cmp_valid && (cmp_tag == 8'(t));

        abt_q[t] <= abt;
        if (abt && !abt_q[t] && !done) begin
          live_q[t]      <= 1'b1;
          epoch_q[t]     <= epoch;
          loss_at_q[t]   <= now - MARK_DELAY;
          stalls_at_q[t] <= stalls[epoch];
          bound_q[t]     <= (longint'(cfg_abort_bound) > MIN_BOUND) ? longint'(cfg_abort_bound) :
              MIN_BOUND;
        end else if (done) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      late[t] = live_q[t] &&
          (now - loss_at_q[t] > bound_q[t] + stalls[epoch_q[t]] - stalls_at_q[t]);
    end
  end

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    assert property (@(posedge clk) disable iff (!armed) !late[t])
    else $error("ob_trk: tag %0d marked at a loss not completed within the abort bound", t);
  end

endmodule

bind dsl_ob_trk dsl_ob_trk_drain_chk u_dsl_ob_trk_rdrain_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_abort_bound(cfg_abort_bound),
    .flush          (abort_flush),
    .state          (u_rtags.state_q),
    .tmo_valid      (rtmo_valid),
    .tmo_grant      (u_rtags.tmo_grant),
    .cmp_valid      (rcmp_valid),
    .cmp_tag        (rcmp_tag)
);

bind dsl_ob_trk dsl_ob_trk_drain_chk u_dsl_ob_trk_wdrain_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_abort_bound(cfg_abort_bound),
    .flush          (abort_flush),
    .state          (u_wtags.state_q),
    .tmo_valid      (wtmo_valid),
    .tmo_grant      (u_wtags.tmo_grant),
    .cmp_valid      (wcmp_valid),
    .cmp_tag        (wcmp_tag)
);
