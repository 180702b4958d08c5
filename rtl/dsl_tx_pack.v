// ============================================================================
// dsl_tx_pack.v : transmit packer, VC queues and flit body filling
// ============================================================================

module dsl_tx_pack (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          lnk_up,
    input  wire          lnk_loss,
    output wire          pack_lnk_ready,
    input  wire          trk_pack_req_valid,
    output wire          trk_pack_req_ready,
    input  wire [ 127:0] trk_pack_req_hdr,
    input  wire [   5:0] trk_pack_req_line,
    output wire          pack_trk_start,
    output wire          pack_trk_start_write,
    output wire [   7:0] pack_trk_start_tag,
    output wire          pack_trk_drop,
    output wire          pack_trk_drop_write,
    output wire [   7:0] pack_trk_drop_tag,
    output wire          pack_axi_rd_valid,
    input  wire          pack_axi_rd_ready,
    output wire [   5:0] pack_axi_rd_line,
    input  wire          axi_pack_rd_data_valid,
    input  wire [2303:0] axi_pack_rd_data,
    output wire          pack_axi_line_free,
    output wire [   5:0] pack_axi_line_idx,
    input  wire          exe_pack_rsp_valid,
    output wire          exe_pack_rsp_ready,
    input  wire [  63:0] exe_pack_rsp_hdr,
    input  wire [2047:0] exe_pack_rsp_data,
    input  wire          mgt_pack_valid,
    output wire          mgt_pack_ready,
    input  wire [ 319:0] mgt_pack_msg,
    input  wire [   2:0] crd_pack_avail,
    input  wire [   2:0] crd_pack_more,
    output wire [   2:0] pack_crd_consume,
    input  wire          crd_pack_ret_valid,
    input  wire [   1:0] crd_pack_ret_vc,
    input  wire [   7:0] crd_pack_ret_cnt,
    output wire          pack_crd_ret_ready,
    output wire          pack_rply_valid,
    input  wire          pack_rply_ready,
    output wire [ 959:0] pack_rply_body,
    output wire [   1:0] pack_rply_cvc,
    output wire [   7:0] pack_rply_ccnt,

    // Responses flushed at a link loss
    output wire [1:0] pack_evt_rsp_flush
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Link control
  // --------------------------------------------------------------------------
  reg                     accept_en_q;
  reg                     rsp_accept_q;
  reg                     lnk_ready_q;
  reg                     drain_q;
  reg                     drop_q;
  reg                     drop_write_q;
  reg  [       TAG_W-1:0] drop_tag_q;

  wire                    req_empty;
  wire                    rsp_empty;
  wire                    mgt_empty;
  wire                    req_drop_valid;
  wire                    req_drop_grant;
  wire [       TAG_W-1:0] req_drop_tag;
  wire                    req_drop_write;
  wire                    drain_done;
  wire                    fill_enable;

  // Fill stage
  wire [      PK_VCS-1:0] head_ready;
  wire [      PK_VCS-1:0] head_slot;
  wire [      QLEN_W-1:0] req_len;
  wire [      QLEN_W-1:0] rsp_len;
  wire [       TAG_W-1:0] req_tag;
  wire                    req_write;
  wire [      PK_VCS-1:0] claim;
  wire                    plan_valid;
  wire [      PK_VCS-1:0] plan_start;
  wire [PK_VCS*POS_W-1:0] plan_pos;
  wire [      PK_VCS-1:0] plan_slot;
  wire                    plan_spill;
  wire [        VC_W-1:0] plan_spill_vc;
  wire [        VC_W-1:0] plan_cvc;
  wire [      CCNT_W-1:0] plan_ccnt;
  wire                    plan_req_done;
  wire                    cont_active;
  wire                    out_req_done;
  wire                    sent_valid;
  wire                    sent_pop;
  wire [         TAG_W:0] sent_head;
  // Both are for the bound checker, the queue cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             2:0] sent_count;
  wire                    sent_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    advance;
  wire                    plan_room;
  wire                    plan_free;
  wire                    skid_free;
  wire                    skid_free_next;
  wire [    PK_SLOTS-1:0] req_release;
  wire                    rsp_release;
  wire [    PK_SLOTS-1:0] mgt_release;

  // Streams
  wire [REQ_STREAM_W-1:0] req_slot0;
  wire [REQ_STREAM_W-1:0] req_slot1;
  wire [RSP_STREAM_W-1:0] rsp_slot;
  wire                    rsp_staged;
  wire                    rsp_taken_at_flush;
  wire                    plan_rsp_done;
  wire                    plan_rsp_cont;
  wire [MGT_STREAM_W-1:0] mgt_slot0;
  wire [MGT_STREAM_W-1:0] mgt_slot1;
  wire [REQ_PLACED_W-1:0] req_placed;
  wire [RSP_PLACED_W-1:0] rsp_placed;
  wire [MGT_PLACED_W-1:0] mgt_placed;

  // Loss clean-up: the requests placed but not yet sent whole go first,
  // then every staged and queued request, one drop per cycle
  assign req_drop_grant = !sent_valid;
  assign drain_done = req_empty && !sent_valid;
  assign advance = !plan_free && skid_free;
  assign plan_room = plan_free || skid_free;
  assign fill_enable = lnk_up && !lnk_loss && !drain_q && plan_room;

  // The return ready leaves flops, and dsl_crd applies lnk_up and lnk_loss
  // to it, so a return is taken exactly when the fill stage is enabled
  assign pack_crd_ret_ready = !drain_q && plan_room;
  assign sent_pop = (pack_rply_valid && pack_rply_ready && out_req_done) || (drain_q && sent_valid);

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

  // Requests whose first quantum is placed, until their last quantum leaves.
  // A body completes at most one request and bodies leave in order, so four
  // entries cover the plan, skid and output registers and one in progress.
  // The push comes from the start register one cycle after the claim, which
  // keeps the claim off the entry enables. The body that completes the
  // request leaves two cycles after the claim at the earliest.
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
  // Queues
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
      .rd_data      (axi_pack_rd_data),
      .line_free    (pack_axi_line_free),
      .line_idx     (pack_axi_line_idx),
      .head_ready   (head_ready[PK_REQ]),
      .head_len     (req_len),
      .head_slot    (head_slot[PK_REQ]),
      .head_tag     (req_tag),
      .head_write   (req_write),
      .claim        (claim[PK_REQ]),
      .release_slots(req_release),
      .slot0_stream (req_slot0),
      .slot1_stream (req_slot1),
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
      .in_hdr        (exe_pack_rsp_hdr),
      .in_data       (exe_pack_rsp_data),
      .head_ready    (head_ready[PK_RSP]),
      .head_len      (rsp_len),
      .claim         (claim[PK_RSP]),
      .release_valid (rsp_release),
      .slot_stream   (rsp_slot),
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
      .slot0_stream (mgt_slot0),
      .slot1_stream (mgt_slot1),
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

  // --------------------------------------------------------------------------
  // Rotators
  // --------------------------------------------------------------------------
  dsl_tx_pack_rot #(
      .STREAM_W(REQ_STREAM_W),
      .MAX_POS (PK_SHIFT_Q - 1),
      .SLOTS   (2)
  ) u_req_rot (
      .start (plan_start[PK_REQ]),
      .slot  (plan_slot[PK_REQ]),
      .pos   (plan_pos[PK_REQ*POS_W+:POS_W]),
      .slots ({req_slot1, req_slot0}),
      .placed(req_placed)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(RSP_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (1)
  ) u_rsp_rot (
      .start (plan_start[PK_RSP]),
      .slot  (plan_slot[PK_RSP]),
      .pos   (plan_pos[PK_RSP*POS_W+:POS_W]),
      .slots (rsp_slot),
      .placed(rsp_placed)
  );

  dsl_tx_pack_rot #(
      .STREAM_W(MGT_STREAM_W),
      .MAX_POS (PK_SHIFT_Q),
      .SLOTS   (2)
  ) u_mgt_rot (
      .start (plan_start[PK_MGT]),
      .slot  (plan_slot[PK_MGT]),
      .pos   (plan_pos[PK_MGT*POS_W+:POS_W]),
      .slots ({mgt_slot1, mgt_slot0}),
      .placed(mgt_placed)
  );

  // --------------------------------------------------------------------------
  // Placement and output
  // --------------------------------------------------------------------------
  dsl_tx_pack_place u_place (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (lnk_loss),
      .lnk_up            (lnk_up),
      .plan_valid        (plan_valid),
      .plan_spill        (plan_spill),
      .plan_spill_vc     (plan_spill_vc),
      .plan_cvc          (plan_cvc),
      .plan_ccnt         (plan_ccnt),
      .plan_req_done     (plan_req_done),
      .plan_rsp_done     (plan_rsp_done),
      .plan_rsp_cont     (plan_rsp_cont),
      .req_placed        (req_placed),
      .rsp_placed        (rsp_placed),
      .mgt_placed        (mgt_placed),
      .rsp_staged        (rsp_staged),
      .rsp_taken_at_flush(rsp_taken_at_flush),
      .skid_free         (skid_free),
      .skid_free_next    (skid_free_next),
      .out_valid         (pack_rply_valid),
      .out_ready         (pack_rply_ready),
      .out_body          (pack_rply_body),
      .out_cvc           (pack_rply_cvc),
      .out_ccnt          (pack_rply_ccnt),
      .out_req_done      (out_req_done),
      .rsp_flush         (pack_evt_rsp_flush)
  );

  assign pack_trk_drop = drop_q;
  assign pack_trk_drop_write = drop_write_q;
  assign pack_trk_drop_tag = drop_tag_q;
  assign pack_lnk_ready = lnk_ready_q;

endmodule
