// ============================================================================
// dsl_tx_pack_chk.sv : assertions for dsl_tx_pack
// ============================================================================

module dsl_tx_pack_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lnk_up,
    input logic         lnk_loss,
    input logic         pack_lnk_ready,
    input logic         trk_pack_req_valid,
    input logic         trk_pack_req_ready,
    input logic [127:0] trk_pack_req_hdr,
    input logic         pack_axi_rd_valid,
    input logic         pack_axi_rd_ready,
    input logic [  5:0] pack_axi_rd_line,
    input logic         axi_pack_rd_data_valid,
    input logic         exe_pack_rsp_valid,
    input logic         exe_pack_rsp_ready,
    input logic [ 63:0] exe_pack_rsp_hdr,
    input logic [  2:0] crd_pack_avail,
    input logic [  2:0] pack_crd_consume,
    input logic         crd_pack_ret_valid,
    input logic [  1:0] crd_pack_ret_vc,
    input logic [  7:0] crd_pack_ret_cnt,
    input logic         pack_crd_ret_ready,
    input logic         pack_trk_start,
    input logic         pack_trk_drop,
    input logic         pack_rply_valid,
    input logic         pack_rply_ready,
    input logic [959:0] pack_rply_body,
    input logic [  1:0] pack_rply_cvc,
    input logic [  7:0] pack_rply_ccnt,
    input logic [  1:0] pack_evt_rsp_flush,
    // Internal state
    input logic [  5:0] cont_rem,
    input logic         plan_valid,
    input logic [  2:0] plan_start,
    input logic [ 11:0] plan_pos,
    input logic [  2:0] plan_slot,
    input logic [  1:0] plan_cvc,
    input logic [  7:0] plan_ccnt,
    input logic         plan_load,
    input logic         plan_free,
    input logic [  1:0] req_release,
    input logic         rsp_release,
    input logic [  1:0] mgt_release,
    input logic         skid_valid,
    input logic         skid_free,
    input logic         ctl_out_valid,
    input logic         ctl_skid_free,
    input logic         line_load,
    input logic [  1:0] req_claimed,
    input logic [  1:0] req_free,
    input logic         req_load_ptr,
    input logic         req_target_free,
    input logic [  5:0] req_shadow_sel,
    input logic         req_copy_wait,
    input logic         read_pipe1,
    input logic         req_empty,
    input logic         mgt_empty,
    input logic         drain,
    input logic         sent_push,
    input logic         sent_push_ready,
    input logic [  1:0] req_holds_data,
    input logic         req_held,
    input logic         req_head_valid,
    input logic [  5:0] req_head_line,
    input logic         req_head_needs_line,
    input logic [133:0] req_head_word,
    input logic         rsp_seen_valid,
    input logic [  5:0] rsp_seen_len
);

  localparam logic [5:0] OPC_RD = 6'h10;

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
  localparam logic [5:0] OPC_WRP = 6'h12;
  localparam logic [5:0] OPC_ATM = 6'h13;
  localparam logic [5:0] OPC_WR_RSP = 6'h21;

  // --------------------------------------------------------------------------
  // Handshakes driven here
  // --------------------------------------------------------------------------
  // A body is taken only with lnk_up high, the term dsl_tx_rply applies, so
  // one offered in a pause stays offered
  logic rply_take;
  assign rply_take = pack_rply_valid && pack_rply_ready && lnk_up;

  assert property (@(posedge clk) disable iff (!armed)
                   pack_rply_valid && !rply_take && !lnk_loss |=>
                   lnk_loss ||
                   (pack_rply_valid && $stable(
      pack_rply_body
  ) && $stable(
      pack_rply_cvc
  ) && $stable(
      pack_rply_ccnt
  )))
  else $error("dsl_tx_pack: body withdrawn or changed while waiting for ready");

  assert property (@(posedge clk) disable iff (!armed)
                   pack_axi_rd_valid && !pack_axi_rd_ready |=>
                   pack_axi_rd_valid && $stable(
      pack_axi_rd_line
  ))
  else $error("dsl_tx_pack: line read withdrawn or changed while waiting for ready");

  assert property (@(posedge clk) disable iff (!armed) lnk_loss |=> !pack_rply_valid)
  else $error("dsl_tx_pack: body still offered after a loss");

  // The output pair state of the slot control follows the registers of the
  // body partition
  assert property (@(posedge clk) disable iff (!armed)
                   ctl_out_valid == pack_rply_valid && ctl_skid_free == !skid_valid)
  else $error("dsl_tx_pack: output pair copy of the slot control differs from the body");

  // The registered free flag of the load target follows the slot state
  assert property (@(posedge clk) disable iff (!armed) req_target_free == req_free[req_load_ptr])
  else $error("dsl_tx_pack: free flag of the load target differs from the slot state");

  // The copy into the line register is decided a cycle ahead, and the line
  // is in the SRAM output register when it is taken
  assert property (@(posedge clk) disable iff (!armed) line_load |-> read_pipe1 || req_held)
  else $error("dsl_tx_pack: line register loaded without a line in the SRAM output register");

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!armed) (pack_crd_consume & ~crd_pack_avail) == 3'b000)
  else $error("dsl_tx_pack: credit consumed on a VC without credit");

  // dsl_crd takes the return with the ready while the link is up without a
  // loss, and the fill stage puts exactly that return into the plan
  logic ret_handshake;
  assign ret_handshake = crd_pack_ret_valid && pack_crd_ret_ready && lnk_up && !lnk_loss;

  assert property (@(posedge clk) disable iff (!armed)
                   ret_handshake |=> plan_valid && plan_cvc == $past(
      crd_pack_ret_vc
  ) && plan_ccnt == $past(
      crd_pack_ret_cnt
  ))
  else $error("dsl_tx_pack: credit return taken by dsl_crd but not placed");

  assert property (@(posedge clk) disable iff (!armed)
                   plan_load && !ret_handshake |=> plan_cvc == 2'd0)
  else $error("dsl_tx_pack: credit return placed that dsl_crd did not hand over");

  assert property (@(posedge clk) disable iff (!armed) !lnk_up || lnk_loss |-> !plan_load)
  else $error("dsl_tx_pack: fill decision while the link is not up");

  // The release copies follow the plan and skid registers they stand for
  assert property (@(posedge clk) disable iff (!armed)
                   plan_free == !plan_valid && skid_free == !skid_valid)
  else $error("dsl_tx_pack: plan or skid copy differs from its register");

  // A slot is released exactly when the plan holds its start and advances
  logic plan_advance;
  assign plan_advance = plan_valid && !skid_valid;

  assert property (@(posedge clk) disable iff (!armed)
                   req_release == (plan_advance && plan_start[0] ? 2'(1 << plan_slot[0]) : 2'b00) &&
                   rsp_release == (plan_advance && plan_start[1]) &&
                   mgt_release == (plan_advance && plan_start[2] ? 2'(1 << plan_slot[2]) : 2'b00))
  else $error("dsl_tx_pack: slot release flag differs from the plan advance");

  assert property (@(posedge clk) disable iff (!armed) (req_release & ~req_claimed) == 2'b00)
  else $error("dsl_tx_pack: release pending for a request slot not claimed");

  assert property (@(posedge clk) disable iff (!armed) req_copy_wait == (read_pipe1 || req_held))
  else $error("dsl_tx_pack: line copy flag of the read port differs from the read pipeline");

  assert property (@(posedge clk) disable iff (!armed) $onehot(req_shadow_sel))
  else $error("dsl_tx_pack: shadow read pointer not one-hot");

  // The consume leaves one cycle after its decision
  assert property (@(posedge clk) disable iff (!armed)
                   !lnk_up || lnk_loss |=> pack_crd_consume == 3'b000)
  else $error("dsl_tx_pack: credit consumed for a decision while the link is not up");

  assert property (@(posedge clk) disable iff (!armed)
                   pack_rply_valid && pack_rply_cvc == 2'd0 |-> pack_rply_ccnt == 8'd0)
  else $error("dsl_tx_pack: credit count without a credit VC");

  // --------------------------------------------------------------------------
  // Fill invariants
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!armed) cont_rem <= 6'd36)
  else $error("dsl_tx_pack: message in progress longer than any message");

  // Header fit: request by quantum 13, response 14, management 11
  assert property (@(posedge clk) disable iff (!armed)
                   plan_valid && plan_start[0] |-> plan_pos[3:0] <= 4'd13)
  else $error("dsl_tx_pack: request header does not fit its body");
  assert property (@(posedge clk) disable iff (!armed)
                   plan_valid && plan_start[1] |-> plan_pos[7:4] <= 4'd14)
  else $error("dsl_tx_pack: response header does not fit its body");
  assert property (@(posedge clk) disable iff (!armed)
                   plan_valid && plan_start[2] |-> plan_pos[11:8] <= 4'd11)
  else $error("dsl_tx_pack: management header does not fit its body");

  // Segments of one body never overlap, and follow the priority order when
  // all three start
  assert property (@(posedge clk) disable iff (!armed)
                   plan_valid && plan_start[0] && plan_start[1] |->
                   plan_pos[3:0] != plan_pos[7:4])
  else $error("dsl_tx_pack: request and response placed at one position");
  assert property (@(posedge clk) disable iff (!armed)
                   plan_valid && plan_start[2] && plan_start[1] |->
                   plan_pos[11:8] != plan_pos[7:4])
  else $error("dsl_tx_pack: management and response placed at one position");

  // --------------------------------------------------------------------------
  // Line reads and clean-up
  // --------------------------------------------------------------------------
  // A response claimed from the port in its second cycle is still presented
  // there, with the length registered in the first
  assert property (@(posedge clk) disable iff (!armed)
                   rsp_seen_valid && lnk_up && !lnk_loss |->
                   exe_pack_rsp_valid && exe_pack_rsp_hdr[11:6] == rsp_seen_len)
  else $error("dsl_tx_pack: presented response changed before it was taken");

  // The line index shadow agrees with the head word of the queue
  assert property (@(posedge clk) disable iff (!armed)
                   req_head_valid |-> req_head_line == req_head_word[133:128] &&
                   req_head_needs_line == (req_head_word[5:0] != OPC_RD))
  else $error("dsl_tx_pack: line index shadow differs from the queue head");

  assert property (@(posedge clk) disable iff (!armed) axi_pack_rd_data_valid |-> read_pipe1)
  else $error("dsl_tx_pack: line data arrived without a read two cycles before");

  // The head slot counts as staged on the read latency alone
  assert property (@(posedge clk) disable iff (!armed) read_pipe1 |-> axi_pack_rd_data_valid)
  else $error("dsl_tx_pack: line data missing two cycles after the read");

  // The flag is registered. Nothing enters from the second cycle with the
  // link down, where dsl_lnk reads it.
  assert property (@(posedge clk) disable iff (!armed)
                   !lnk_up [* 2] ##1 pack_lnk_ready && !lnk_up |->
                   req_empty && mgt_empty && cont_rem == 6'd0 && !drain)
  else $error("dsl_tx_pack: link ready with queued requests or a message in progress");

  assert property (@(posedge clk) disable iff (!armed) sent_push |-> sent_push_ready)
  else $error("dsl_tx_pack: more requests placed and unsent than the sent queue holds");

  assert property (@(posedge clk) disable iff (!armed) pack_trk_drop |-> drain || $past(drain))
  else $error("dsl_tx_pack: request dropped outside a loss clean-up");

  // --------------------------------------------------------------------------
  // Loss accounting and the request line register
  // --------------------------------------------------------------------------
  // The ready is registered, so it can be high in the loss cycle, and the
  // response taken then is counted as flushed
  assert property (@(posedge clk) disable iff (!armed) lnk_loss || drain |=> !exe_pack_rsp_ready)
  else $error("dsl_tx_pack: response taken after a loss before the link is up");

  assert property (@(posedge clk) disable iff (!armed) pack_evt_rsp_flush != 2'd0 |-> $past(
      lnk_loss
  ) || $past(
      lnk_loss, 2
  ))
  else $error("dsl_tx_pack: flushed responses reported outside a loss");

  assert property (@(posedge clk) disable iff (!armed) req_holds_data != 2'b11)
  else $error("dsl_tx_pack: two request slots own the one line register");

  assert property (@(posedge clk) disable iff (!armed) req_held |-> !read_pipe1)
  else $error("dsl_tx_pack: line read landing on a line not yet copied");

  // --------------------------------------------------------------------------
  // Well-formed messages from the neighbours
  // --------------------------------------------------------------------------
  logic [5:0] req_len, req_nq, rsp_len;
  logic [5:0] req_first, rsp_first;
  logic [7:0] req_addr, req_size_mask, req_start;

  // Atomic data starts at the container base, and the addr of an
  // AtomicCompare can point to the upper half of its container
  assign req_addr      = trk_pack_req_hdr[71:64];
  assign req_size_mask = (8'd1 << trk_pack_req_hdr[60:58]) - 8'd1;
  assign req_start     = (trk_pack_req_hdr[5:0] == OPC_ATM) ? req_addr & ~req_size_mask : req_addr;

  always_comb begin
    req_len   = trk_pack_req_hdr[11:6];
    req_first = {1'b0, req_start[7:3]};
    req_nq    = req_len - ((trk_pack_req_hdr[5:0] == OPC_WRP) ? 6'd6 : 6'd2);
    rsp_len   = exe_pack_rsp_hdr[11:6];
    rsp_first = {1'b0, exe_pack_rsp_hdr[53:49]};
  end

  assert property (@(posedge clk) disable iff (!armed)
                   trk_pack_req_valid && trk_pack_req_hdr[5:0] == OPC_RD |-> req_len == 6'd2)
  else $error("dsl_tx_pack: read request with a data length");
  assert property (@(posedge clk) disable iff (!armed)
                   trk_pack_req_valid && trk_pack_req_hdr[5:0] != OPC_RD |->
                   trk_pack_req_hdr[5:2] == 4'b0100 && req_nq != 6'd0 &&
                   {1'b0, req_first} + {1'b0, req_nq} <= 7'd32)
  else $error("dsl_tx_pack: request data outside its 256-byte block");
  assert property (@(posedge clk) disable iff (!armed)
                   exe_pack_rsp_valid |-> exe_pack_rsp_hdr[5:4] == 2'b10 && rsp_len != 6'd0 &&
                   {1'b0, rsp_first} + {1'b0, rsp_len} <= 7'd33)
  else $error("dsl_tx_pack: response data outside its 256-byte block");
  assert property (@(posedge clk) disable iff (!armed)
                   exe_pack_rsp_valid && exe_pack_rsp_hdr[5:0] == OPC_WR_RSP |-> rsp_len == 6'd1)
  else $error("dsl_tx_pack: write response with data");

  // Input handshakes held until taken, outside a loss
  assert property (@(posedge clk) disable iff (!armed)
                   trk_pack_req_valid && !trk_pack_req_ready && lnk_up |=>
                   trk_pack_req_valid && $stable(
      trk_pack_req_hdr
  ))
  else $error("dsl_tx_pack: request withdrawn by its source");
  assert property (@(posedge clk) disable iff (!armed)
                   exe_pack_rsp_valid && !exe_pack_rsp_ready && lnk_up |=>
                   exe_pack_rsp_valid && $stable(
      exe_pack_rsp_hdr
  ))
  else $error("dsl_tx_pack: response withdrawn by its source");

  // Coverage of the packing corners
  cover property (@(posedge clk) armed && plan_valid && plan_start == 3'b111);
  cover property (@(posedge clk) armed && plan_valid && plan_start[0] && plan_pos[3:0] == 4'd13);
  cover property (@(posedge clk) armed && plan_valid && plan_start[1] && plan_pos[7:4] == 4'd14);
  cover property (@(posedge clk) armed && plan_valid && plan_start[2] && plan_pos[11:8] == 4'd11);
  cover property (@(posedge clk) armed && pack_trk_drop);
  cover property (@(posedge clk) armed && rply_take && pack_rply_body == '0);
  cover property (@(posedge clk) armed && pack_rply_valid && pack_rply_ready && lnk_loss);

endmodule

bind dsl_tx_pack dsl_tx_pack_chk u_dsl_tx_pack_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lnk_up                (lnk_up),
    .lnk_loss              (lnk_loss),
    .pack_lnk_ready        (pack_lnk_ready),
    .trk_pack_req_valid    (trk_pack_req_valid),
    .trk_pack_req_ready    (trk_pack_req_ready),
    .trk_pack_req_hdr      (trk_pack_req_hdr),
    .pack_axi_rd_valid     (pack_axi_rd_valid),
    .pack_axi_rd_ready     (pack_axi_rd_ready),
    .pack_axi_rd_line      (pack_axi_rd_line),
    .axi_pack_rd_data_valid(axi_pack_rd_data_valid),
    .exe_pack_rsp_valid    (exe_pack_rsp_valid),
    .exe_pack_rsp_ready    (exe_pack_rsp_ready),
    .exe_pack_rsp_hdr      (exe_pack_rsp_hdr),
    .crd_pack_avail        (crd_pack_avail),
    .pack_crd_consume      (pack_crd_consume),
    .crd_pack_ret_valid    (crd_pack_ret_valid),
    .crd_pack_ret_vc       (crd_pack_ret_vc),
    .crd_pack_ret_cnt      (crd_pack_ret_cnt),
    .pack_crd_ret_ready    (pack_crd_ret_ready),
    .pack_trk_start        (pack_trk_start),
    .pack_trk_drop         (pack_trk_drop),
    .pack_rply_valid       (pack_rply_valid),
    .pack_rply_ready       (pack_rply_ready),
    .pack_rply_body        (pack_rply_body),
    .pack_rply_cvc         (pack_rply_cvc),
    .pack_rply_ccnt        (pack_rply_ccnt),
    .pack_evt_rsp_flush    (pack_evt_rsp_flush),
    .cont_rem              (u_ctl.u_fill.cont_rem_q),
    .plan_valid            (u_ctl.u_fill.plan_valid_q),
    .plan_start            (u_ctl.u_fill.plan_start_q),
    .plan_pos              (u_ctl.u_fill.plan_pos_q),
    .plan_slot             (u_ctl.u_fill.plan_slot_q),
    .plan_cvc              (u_ctl.u_fill.plan_cvc_q),
    .plan_ccnt             (u_ctl.u_fill.plan_ccnt_q),
    .plan_load             (u_ctl.u_fill.flit),
    .plan_free             (u_ctl.u_fill.plan_free_q),
    .req_release           (u_ctl.u_fill.req_release_q),
    .rsp_release           (u_ctl.u_fill.rsp_release_q),
    .mgt_release           (u_ctl.u_fill.mgt_release_q),
    .skid_valid            (u_body.skid_valid_q),
    .skid_free             (u_ctl.skid_free_q),
    .ctl_out_valid         (u_ctl.out_valid_q),
    .ctl_skid_free         (u_ctl.skid_free_q),
    .line_load             (u_ctl.line_load),
    .req_claimed           ({u_ctl.u_req.state_q[1] == 2'd3, u_ctl.u_req.state_q[0] == 2'd3}),
    .req_free              ({u_ctl.u_req.state_q[1] == 2'd0, u_ctl.u_req.state_q[0] == 2'd0}),
    .req_load_ptr          (u_ctl.u_req.load_ptr_q),
    .req_target_free       (u_ctl.u_req.target_free_q),
    .req_shadow_sel        (u_ctl.u_req.shadow_rd_sel_q),
    .req_copy_wait         (u_ctl.u_req.copy_wait_q),
    .read_pipe1            (u_ctl.u_req.read_pipe1_q),
    .req_empty             (u_ctl.req_empty),
    .mgt_empty             (u_ctl.mgt_empty),
    .drain                 (u_ctl.drain_q),
    .sent_push             (u_ctl.claim[0]),
    .sent_push_ready       (u_ctl.sent_push_ready),
    .req_holds_data        (u_ctl.u_req.holds_data),
    .req_held              (u_ctl.u_req.held_q),
    .req_head_valid        (u_ctl.u_req.fifo_pop_valid),
    .req_head_line         (u_ctl.u_req.fifo_line),
    .req_head_needs_line   (u_ctl.u_req.fifo_needs_line),
    .req_head_word         (u_ctl.u_req.fifo_pop_data),
    .rsp_seen_valid        (u_ctl.u_rsp.seen_valid_q),
    .rsp_seen_len          (u_ctl.u_rsp.seen_len_q)
);
