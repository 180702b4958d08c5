// ============================================================================
// dsl_tx_pack_ctl.v : transmit packer slot control and fill decision
// ============================================================================

module dsl_tx_pack_ctl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lnk_up,
    input  wire         lnk_loss,
    output wire         pack_lnk_ready,
    input  wire         trk_pack_req_valid,
    output wire         trk_pack_req_ready,
    input  wire [127:0] trk_pack_req_hdr,
    input  wire [  5:0] trk_pack_req_line,
    output wire         pack_trk_start,
    output wire         pack_trk_start_write,
    output wire [  7:0] pack_trk_start_tag,
    output wire         pack_trk_drop,
    output wire         pack_trk_drop_write,
    output wire [  7:0] pack_trk_drop_tag,
    output wire         pack_axi_rd_valid,
    input  wire         pack_axi_rd_ready,
    output wire [  5:0] pack_axi_rd_line,
    input  wire         axi_pack_rd_data_valid,
    output wire         pack_axi_line_free,
    output wire [  5:0] pack_axi_line_idx,
    input  wire         exe_pack_rsp_valid,
    output wire         exe_pack_rsp_ready,
    input  wire [  5:0] exe_pack_rsp_len,
    input  wire         mgt_pack_valid,
    output wire         mgt_pack_ready,
    input  wire [319:0] mgt_pack_msg,
    input  wire [  2:0] crd_pack_avail,
    input  wire [  2:0] crd_pack_more,
    output wire [  2:0] pack_crd_consume,
    input  wire         crd_pack_ret_valid,
    input  wire [  1:0] crd_pack_ret_vc,
    input  wire [  7:0] crd_pack_ret_cnt,
    output wire         pack_crd_ret_ready,
    input  wire         pack_rply_ready,
    output wire [  1:0] pack_evt_rsp_flush,

    // Slot contents and copy of the request line
    output wire [127:0] req_hdr0,
    output wire [127:0] req_hdr1,
    output wire [  1:0] req_has_line,
    output wire         line_load,
    output wire         line_partial,
    output wire [  5:0] line_quanta,
    output wire [  4:0] line_offset,
    output wire [319:0] mgt_msg0,
    output wire [319:0] mgt_msg1,

    // Plan register
    output wire         plan_valid,
    output wire         skid_free,
    output wire [  2:0] plan_start,
    output wire [ 11:0] plan_pos,
    output wire [  2:0] plan_slot,
    output wire         plan_spill,
    output wire [  1:0] plan_spill_vc,
    output wire [  1:0] plan_cvc,
    output wire [  7:0] plan_ccnt
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Link control
  // --------------------------------------------------------------------------
  reg                 accept_en_q;
  reg                 rsp_accept_q;
  reg                 lnk_ready_q;
  reg                 drain_q;
  reg                 drop_q;
  reg                 drop_write_q;
  reg  [   TAG_W-1:0] drop_tag_q;

  wire                req_empty;
  wire                rsp_empty;
  wire                mgt_empty;
  wire                req_drop_valid;
  wire                req_drop_grant;
  wire [   TAG_W-1:0] req_drop_tag;
  wire                req_drop_write;
  wire                drain_done;
  wire                fill_enable;

  // Fill stage
  wire [  PK_VCS-1:0] head_ready;
  wire [  PK_VCS-1:0] head_slot;
  wire [  QLEN_W-1:0] req_len;
  wire [  QLEN_W-1:0] rsp_len;
  wire [   TAG_W-1:0] req_tag;
  wire                req_write;
  wire [  PK_VCS-1:0] claim;
  wire                plan_req_done;
  wire                plan_rsp_done;
  wire                plan_rsp_cont;
  wire                cont_active;
  wire                sent_valid;
  wire                sent_pop;
  wire [     TAG_W:0] sent_head;
  // Both are for the bound checker, the queue cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         2:0] sent_count;
  wire                sent_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                advance;
  wire                plan_room;
  wire                plan_free;
  wire                skid_free_next;
  wire [PK_SLOTS-1:0] req_release;
  wire [PK_SLOTS-1:0] req_release_next;
  wire                rsp_release;
  wire [PK_SLOTS-1:0] mgt_release;
  wire                rsp_staged;
  wire                rsp_taken_at_flush;
  reg                 skid_free_q;

  // Loss clean-up: the requests placed but not yet sent whole go first,
  // then every staged and queued request, one drop per cycle
  assign req_drop_grant = !sent_valid;
  assign drain_done = req_empty && !sent_valid;
  assign advance = !plan_free && skid_free_q;
  assign plan_room = plan_free || skid_free_q;
  assign fill_enable = lnk_up && !lnk_loss && !drain_q && plan_room;

  // The return ready leaves flops, and dsl_crd applies lnk_up and lnk_loss
  // to it, so a return is taken exactly when the fill stage is enabled
  assign pack_crd_ret_ready = !drain_q && plan_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_en_q  <= 1'b0;
      rsp_accept_q <= 1'b0;
      lnk_ready_q  <= 1'b0;
      drain_q      <= 1'b0;
      drop_q       <= 1'b0;
      drop_write_q <= 1'b0;
      drop_tag_q   <= {TAG_W{1'b0}};
    end else begin
      accept_en_q <= lnk_up && !lnk_loss && !drain_q;

      // Responses are also taken while lnk_up is low without a loss, so one
      // presented during a pause is in the slot in the first cycle of UP
      rsp_accept_q <= (lnk_up || rsp_accept_q) && !lnk_loss && !drain_q;

      // Registered for the port budget. Nothing enters while the link is
      // down after a loss, so the flag cannot be high for a filled packer.
      lnk_ready_q <= !drain_q && !lnk_loss && req_empty && rsp_empty && mgt_empty &&
          !cont_active && !sent_valid;

      if (lnk_loss) begin
        drain_q <= 1'b1;
      end else if (drain_done) begin
        drain_q <= 1'b0;
      end

      drop_q <= drain_q && (sent_valid || req_drop_valid);
      if (sent_valid) begin
        drop_write_q <= sent_head[TAG_W];
        drop_tag_q   <= sent_head[TAG_W-1:0];
      end else if (req_drop_valid) begin
        drop_write_q <= req_drop_write;
        drop_tag_q   <= req_drop_tag;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output pair state
  // --------------------------------------------------------------------------
  // The valid flags of the skid and output registers of dsl_tx_pack_body,
  // kept again here with the completion flags of their bodies, so the
  // advance, the slot releases, the sent queue and the loss count are formed
  // without a path through the placement partitions. A body is handed on
  // only with lnk_up high, the same term dsl_tx_rply applies. The skid flag
  // is kept inverted as the free flag the fill stage reads.
  reg  out_valid_q;
  reg  out_req_q;
  reg  out_rsp_q;
  reg  skid_req_q;
  reg  skid_rsp_q;
  wire out_take;
  wire out_load;

  assign out_take = out_valid_q && pack_rply_ready && lnk_up;
  assign out_load = !out_valid_q || (pack_rply_ready && lnk_up);
  assign skid_free_next = lnk_loss || out_load || (skid_free_q && !advance);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      skid_free_q <= 1'b1;
    end else begin
      skid_free_q <= skid_free_next;
      if (lnk_loss) begin
        out_valid_q <= 1'b0;
      end else if (out_load) begin
        out_valid_q <= !skid_free_q || advance;
      end
    end
  end

  always @(posedge clk) begin
    if (skid_free_q) begin
      skid_req_q <= plan_req_done;
      skid_rsp_q <= plan_rsp_done;
    end
    if (out_load) begin
      out_req_q <= skid_free_q ? plan_req_done : skid_req_q;
      out_rsp_q <= skid_free_q ? plan_rsp_done : skid_rsp_q;
    end
  end

  // Requests whose first quantum is placed, until their last quantum leaves.
  // A body completes at most one request and bodies leave in order, so four
  // entries cover the plan, skid and output registers and one in progress.
  // The push comes from the start register one cycle after the claim, which
  // keeps the claim off the entry enables. The body that completes the
  // request leaves two cycles after the claim at the earliest.
  assign sent_pop = (out_take && out_req_q) || (drain_q && sent_valid);

  dsl_fifo #(
      .WIDTH(TAG_W + 1),
      .DEPTH(4)
  ) u_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pack_trk_start),
      .push_ready(sent_push_ready),
      .push_data ({pack_trk_start_write, pack_trk_start_tag}),
      .pop_valid (sent_valid),
      .pop_ready (sent_pop),
      .pop_data  (sent_head),
      .count     (sent_count)
  );

  // --------------------------------------------------------------------------
  // Responses lost at a loss
  // --------------------------------------------------------------------------
  // A response taken from dsl_ib_exe is lost until its last quantum has been
  // handed on: in the slot, the continuation, the skid or the output body.
  // Each response is counted at one place, the slot until its first segment
  // is placed and then where its last quantum is. No body is handed on in
  // the loss cycle, because lnk_up is low then.
  // Up to five can be lost at once, and the event port takes three per cycle,
  // so the count is handed on over two cycles when needed.
  reg        cont_rsp_q;
  reg  [2:0] flush_left_q;
  wire       out_rsp_lost;
  wire       skid_rsp_lost;
  wire [2:0] flush_found;
  wire [1:0] flush_emit;

  assign out_rsp_lost = out_valid_q && out_rsp_q && !out_take;
  assign skid_rsp_lost = !skid_free_q && skid_rsp_q;
  assign flush_found = {2'd0, rsp_staged} + {2'd0, rsp_taken_at_flush} + {2'd0, cont_rsp_q} +
      {2'd0, out_rsp_lost} + {2'd0, skid_rsp_lost};
  assign flush_emit = (flush_left_q > 3'd3) ? 2'd3 : flush_left_q[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_rsp_q   <= 1'b0;
      flush_left_q <= 3'd0;
    end else begin
      if (lnk_loss) begin
        cont_rsp_q <= 1'b0;
      end else if (advance) begin
        cont_rsp_q <= plan_rsp_cont;
      end
      flush_left_q <= flush_left_q - {1'b0, flush_emit} + (lnk_loss ? flush_found : 3'd0);
    end
  end

  assign pack_evt_rsp_flush = flush_emit;

  // --------------------------------------------------------------------------
  // Slot control
  // --------------------------------------------------------------------------
  dsl_tx_pack_req u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en_q),
      .flush        (lnk_loss),
      .drain        (drain_q),
      .in_valid     (trk_pack_req_valid),
      .in_ready     (trk_pack_req_ready),
      .in_hdr       (trk_pack_req_hdr),
      .in_line      (trk_pack_req_line),
      .rd_valid     (pack_axi_rd_valid),
      .rd_ready     (pack_axi_rd_ready),
      .rd_line      (pack_axi_rd_line),
      .rd_data_valid(axi_pack_rd_data_valid),
      .line_free    (pack_axi_line_free),
      .line_idx     (pack_axi_line_idx),
      .head_ready   (head_ready[PK_REQ]),
      .head_len     (req_len),
      .head_slot    (head_slot[PK_REQ]),
      .head_tag     (req_tag),
      .head_write   (req_write),
      .claim        (claim[PK_REQ]),
      .release_slots(req_release),
      .release_next (req_release_next),
      .slot0_hdr    (req_hdr0),
      .slot1_hdr    (req_hdr1),
      .slot_has_line(req_has_line),
      .copy_load    (line_load),
      .copy_partial (line_partial),
      .copy_quanta  (line_quanta),
      .copy_offset  (line_offset),
      .drop_grant   (req_drop_grant),
      .drop_valid   (req_drop_valid),
      .drop_tag     (req_drop_tag),
      .drop_write   (req_drop_write),
      .empty        (req_empty)
  );

  dsl_tx_pack_rsp u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_up        (lnk_up),
      .accept_en     (rsp_accept_q),
      .flush         (lnk_loss),
      .in_valid      (exe_pack_rsp_valid),
      .in_ready      (exe_pack_rsp_ready),
      .in_len        (exe_pack_rsp_len),
      .head_ready    (head_ready[PK_RSP]),
      .head_len      (rsp_len),
      .claim         (claim[PK_RSP]),
      .release_valid (rsp_release),
      .staged        (rsp_staged),
      .taken_at_flush(rsp_taken_at_flush),
      .empty         (rsp_empty)
  );

  assign head_slot[PK_RSP] = 1'b0;

  dsl_tx_pack_mgt u_mgt (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_en    (accept_en_q),
      .flush        (lnk_loss),
      .in_valid     (mgt_pack_valid),
      .in_ready     (mgt_pack_ready),
      .in_msg       (mgt_pack_msg),
      .head_ready   (head_ready[PK_MGT]),
      .head_slot    (head_slot[PK_MGT]),
      .claim        (claim[PK_MGT]),
      .release_slots(mgt_release),
      .slot0_stream (mgt_msg0),
      .slot1_stream (mgt_msg1),
      .empty        (mgt_empty)
  );

  // --------------------------------------------------------------------------
  // Fill plan
  // --------------------------------------------------------------------------
  dsl_tx_pack_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (lnk_loss),
      .enable          (fill_enable),
      .advance         (advance),
      .skid_free_next  (skid_free_next),
      .head_ready      (head_ready),
      .avail           (crd_pack_avail),
      .avail_more      (crd_pack_more),
      .req_len         (req_len),
      .rsp_len         (rsp_len),
      .head_slot       (head_slot),
      .req_tag         (req_tag),
      .req_write       (req_write),
      .ret_valid       (crd_pack_ret_valid),
      .ret_vc          (crd_pack_ret_vc),
      .ret_cnt         (crd_pack_ret_cnt),
      .claim           (claim),
      .consume         (pack_crd_consume),
      .start           (pack_trk_start),
      .start_write     (pack_trk_start_write),
      .start_tag       (pack_trk_start_tag),
      .plan_valid      (plan_valid),
      .plan_free       (plan_free),
      .plan_req_release(req_release),
      .plan_req_release_next(req_release_next),
      .plan_rsp_release(rsp_release),
      .plan_mgt_release(mgt_release),
      .plan_start      (plan_start),
      .plan_pos        (plan_pos),
      .plan_slot       (plan_slot),
      .plan_spill      (plan_spill),
      .plan_spill_vc   (plan_spill_vc),
      .plan_cvc        (plan_cvc),
      .plan_ccnt       (plan_ccnt),
      .plan_req_done   (plan_req_done),
      .plan_rsp_done   (plan_rsp_done),
      .plan_rsp_cont   (plan_rsp_cont),
      .cont_active     (cont_active)
  );

  assign skid_free = skid_free_q;
  assign pack_trk_drop = drop_q;
  assign pack_trk_drop_write = drop_write_q;
  assign pack_trk_drop_tag = drop_tag_q;
  assign pack_lnk_ready = lnk_ready_q;

endmodule
