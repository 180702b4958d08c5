// ============================================================================
// dsl_tx_rply_chk.sv : assertions for dsl_tx_rply
// ============================================================================

module dsl_tx_rply_chk #(
    parameter int REPLAY_DEPTH = 256
) (
    input logic          clk,
    input logic          rst_n,
    input logic          lnk_up,
    input logic          lnk_loss,
    input logic          pcs_tx_valid,
    input logic          pcs_tx_ready,
    input logic [1023:0] pcs_tx_flit,
    input logic          pack_rply_valid,
    input logic          pack_rply_ready,
    input logic          lnk_rply_ctrl_valid,
    input logic          lnk_rply_ctrl_ready,
    input logic [   7:0] cfg_ack_count,
    input logic [   7:0] cfg_ack_timer,
    input logic [   9:0] rx_ack,
    input logic          ack_req,
    // Internal state
    input logic [   9:0] next_seq,
    input logic [   9:0] ack_seq,
    input logic [   9:0] read_seq,
    input logic          rply_active,
    input logic          retrain_req,
    input logic          state_up,
    input logic          locked,
    input logic          sel_new,
    input logic          sel_rply,
    input logic          sel_ctrl,
    input logic          sel_nak,
    input logic          sel_ackf,
    input logic          sel_idle,
    input logic          sel_any,
    input logic          s0_valid,
    input logic          s0_rply,
    input logic [   9:0] s0_seq,
    input logic [   9:0] ram_seq,
    // Replay SRAM port and the select terms behind the replay grant
    input logic          rply_grant,
    input logic          ram_write,
    input logic          ram_en,
    input logic          ram_we,
    input logic [   7:0] ram_addr,
    input logic [ 979:0] ram_wdata,
    input logic [ 969:0] ram_rdata,
    input logic          credit_ok,
    input logic          urgent,
    input logic          rply_go,
    input logic [ 959:0] pack_rply_body,
    input logic [   1:0] pack_rply_cvc,
    input logic [   7:0] pack_rply_ccnt,
    input logic          crc_raw_s1,
    input logic          crc_s1,
    input logic          crc_s2,
    input logic          crc_valid,
    input logic [   2:0] out_flit_ptr,
    input logic [   2:0] out_crc_ptr,
    input logic [   2:0] out_read_ptr,
    input logic [   2:0] out_count,
    input logic          out_valid,
    input logic [   2:0] occ,
    // Replay triggers
    input logic          nak_start,
    input logic          tmr_start,
    input logic          start,
    input logic          to_retrain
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

  localparam logic [9:0] WINDOW = 10'(REPLAY_DEPTH);
  localparam logic [2:0] DEPTH = 3'd5;

  logic [9:0] outstanding;
  logic [9:0] read_dist;

  assign outstanding = next_seq - ack_seq;
  assign read_dist   = read_seq - ack_seq;

  // --------------------------------------------------------------------------
  // PCS transmit handshake
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!checking)
                   pcs_tx_valid && !pcs_tx_ready |=> pcs_tx_valid && $stable(
      pcs_tx_flit
  ))
  else $error("dsl_tx_rply: flit withdrawn or changed while waiting for pcs_tx_ready");

  // A RESUME flit carries the header ack in quantum 1 as well
  assert property (@(posedge clk) disable iff (!checking)
                   pcs_tx_valid && pcs_tx_ready && pcs_tx_flit[0] && pcs_tx_flit[35:32] == 4'd3 |->
                   pcs_tx_flit[105:96] == pcs_tx_flit[20:11])
  else
    $error(
        "dsl_tx_rply: RESUME flit with ack %0d in quantum 1 and %0d in its header",
        pcs_tx_flit[105:96],
        pcs_tx_flit[20:11]
    );

  // --------------------------------------------------------------------------
  // Window and replay pointers
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!checking) outstanding <= WINDOW)
  else $error("dsl_tx_rply: %0d flits unacknowledged, above the window", outstanding);

  assert property (@(posedge clk) disable iff (!checking) sel_new |-> outstanding < WINDOW)
  else $error("dsl_tx_rply: replay entry overwritten while unacknowledged");

  // An ack moves the window forward, never past the last flit sent
  assert property (@(posedge clk) disable iff (!checking)
                   !lnk_loss |=> 10'(ack_seq - $past(ack_seq)) <= $past(outstanding))
  else $error("dsl_tx_rply: ack moved the window back or past the flits sent");

  assert property (@(posedge clk) disable iff (!checking) rply_active |-> read_dist < outstanding)
  else $error("dsl_tx_rply: replay read pointer outside the window");

  assert property (@(posedge clk) disable iff (!checking) sel_rply |-> rply_active && read_dist < outstanding)
  else $error("dsl_tx_rply: acknowledged or freed entry replayed");

  assert property (@(posedge clk) disable iff (!checking) retrain_req |-> !rply_active)
  else $error("dsl_tx_rply: replay active while a retrain is requested");

  assert property (@(posedge clk) disable iff (!checking) s0_valid && s0_rply |-> ram_seq == s0_seq)
  else $error("dsl_tx_rply: replay SRAM returned the entry of seq %0d for %0d", ram_seq, s0_seq);

  // --------------------------------------------------------------------------
  // Replay SRAM port
  // --------------------------------------------------------------------------
  localparam int IDX_W = $clog2(REPLAY_DEPTH);

  assert property (@(posedge clk) disable iff (!checking) !(ram_write && rply_grant))
  else $error("dsl_tx_rply: replay SRAM read and written in one cycle");

  assert property (@(posedge clk) disable iff (!checking) sel_rply |-> !ram_write)
  else $error("dsl_tx_rply: replay selected in the cycle of a DATA write");

  // Select inputs of the previous cycle
  logic         up_before;
  logic         new_before;
  logic [979:0] word_before;

  always_ff @(posedge clk) begin
    up_before   <= lnk_up;
    new_before  <= sel_new;
    word_before <= {next_seq, pack_rply_ccnt, pack_rply_cvc, pack_rply_body};
  end

  // The grant is the replay select of the next cycle taken one cycle early,
  // so it differs only where a write is due or lnk_up has just risen
  assert property (@(posedge clk) disable iff (!checking)
                   sel_rply == (credit_ok && !urgent && rply_go && !ram_write && up_before))
  else $error("dsl_tx_rply: replay grant differs from the replay select terms");

  assert property (@(posedge clk) disable iff (!checking)
                   ram_en == (ram_write || rply_grant) && ram_we == ram_write)
  else $error("dsl_tx_rply: replay SRAM enable or write enable not from the flops");

  assert property (@(posedge clk) disable iff (!checking)
                   rply_grant && !ram_write |-> ram_addr == read_seq[IDX_W-1:0])
  else $error("dsl_tx_rply: replay read address %0d for seq %0d", ram_addr, read_seq);

  // Every new DATA flit is written exactly in the next cycle, with its own
  // sequence number, credit field and body, and nothing else is written
  assert property (@(posedge clk) disable iff (!checking) ram_we == new_before)
  else $error("dsl_tx_rply: replay SRAM write not in the cycle after a new DATA select");

  assert property (@(posedge clk) disable iff (!checking)
                   ram_we |-> ram_addr == word_before[970+:IDX_W] && ram_wdata == word_before)
  else $error("dsl_tx_rply: replay SRAM written with another flit than the one selected");

  // A replayed flit carries the body and credit field last written for its
  // sequence number. The shadow is filled from the select, not from the
  // SRAM port, and is emptied by a loss.
  logic [969:0] written    [REPLAY_DEPTH];
  logic [  9:0] written_seq[REPLAY_DEPTH];
  logic         written_ok [REPLAY_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n || lnk_loss) begin
      for (int i = 0; i < REPLAY_DEPTH; i++) begin
        written_ok[i] <= 1'b0;
      end
    end else if (sel_new) begin
      written[next_seq[IDX_W-1:0]]     <= {pack_rply_ccnt, pack_rply_cvc, pack_rply_body};
      written_seq[next_seq[IDX_W-1:0]] <= next_seq;
      written_ok[next_seq[IDX_W-1:0]]  <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   s0_valid && s0_rply |-> written_ok[s0_seq[IDX_W-1:0]] &&
                   written_seq[s0_seq[IDX_W-1:0]] == s0_seq &&
                   ram_rdata == written[s0_seq[IDX_W-1:0]])
  else $error("dsl_tx_rply: replayed seq %0d differs from the flit written for it", s0_seq);

  // Go-back-N: a replay selection follows the previous DATA selection or
  // starts a round at the oldest unacknowledged flit
  logic [9:0] last_data;
  logic       last_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (lnk_loss) begin
      last_valid <= 1'b0;
    end else if (sel_new) begin
      last_valid <= 1'b1;
      last_data  <= next_seq;
    end else if (sel_rply) begin
      last_valid <= 1'b1;
      last_data  <= read_seq;
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   sel_new && last_valid |-> next_seq == last_data + 10'd1 || !rply_active)
  else $error("dsl_tx_rply: new DATA out of sequence");

  // --------------------------------------------------------------------------
  // DATA only in UP with the peer known UP and no retrain pending
  // --------------------------------------------------------------------------
  // The registered ready can still be high in the cycle of a loss. A body
  // offered then is refused, because lnk_up is already low.
  assert property (@(posedge clk) disable iff (!checking)
                   sel_rply || sel_new |-> lnk_up && state_up && locked && !retrain_req)
  else $error("dsl_tx_rply: DATA selected while the link does not allow it");

  assert property (@(posedge clk) disable iff (!checking)
                   pack_rply_valid && pack_rply_ready && lnk_up |-> state_up)
  else $error("dsl_tx_rply: body accepted while the link does not allow DATA");

  assert property (@(posedge clk) disable iff (!checking) lnk_loss |-> !sel_new)
  else $error("dsl_tx_rply: body accepted in the loss cycle");

  // --------------------------------------------------------------------------
  // Registered readies
  // --------------------------------------------------------------------------
  // A ready seen high is a grant: the body is taken in that cycle, so the
  // select conditions must already hold.
  assert property (@(posedge clk) disable iff (!checking)
                   pack_rply_ready |-> occ < DEPTH && state_up && locked && !retrain_req &&
                   !rply_active && outstanding < WINDOW && !lnk_rply_ctrl_ready)
  else $error("dsl_tx_rply: pack_rply_ready granted while new DATA cannot be selected");

  assert property (@(posedge clk) disable iff (!checking) lnk_rply_ctrl_ready |-> occ < DEPTH)
  else $error("dsl_tx_rply: lnk_rply_ctrl_ready granted without a FIFO credit");

  assert property (@(posedge clk) disable iff (!checking)
                   pack_rply_valid && pack_rply_ready && lnk_up |-> sel_new)
  else $error("dsl_tx_rply: granted DATA body not selected");

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_rply_ctrl_valid && lnk_rply_ctrl_ready |-> sel_ctrl)
  else $error("dsl_tx_rply: granted CTRL body not selected");

  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {sel_new, sel_rply, sel_ctrl, sel_nak, sel_ackf, sel_idle}
  ))
  else $error("dsl_tx_rply: two flits selected in one cycle");

  // --------------------------------------------------------------------------
  // Credit-gated pipeline and output FIFO
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!checking)
                   occ == 3'(s0_valid) + 3'(crc_s1) + 3'(crc_s2) + out_count)
  else $error("dsl_tx_rply: credit count %0d differs from the flits in flight", occ);

  assert property (@(posedge clk) disable iff (!checking) occ <= DEPTH)
  else $error("dsl_tx_rply: more flits in flight than FIFO entries");

  assert property (@(posedge clk) disable iff (!checking) crc_s2 |-> out_count < DEPTH)
  else $error("dsl_tx_rply: output FIFO overflow");

  assert property (@(posedge clk) disable iff (!checking)
                   (!crc_s1 || crc_raw_s1) && (!crc_s2 || crc_valid))
  else $error("dsl_tx_rply: CRC stage marked live without a CRC in it");

  assert property (@(posedge clk) disable iff (!checking) out_valid == (out_count != 3'd0))
  else $error("dsl_tx_rply: output FIFO valid flag differs from its count");

  // Flits written and CRCs written, each counted from the read pointer
  logic [2:0] flit_span;
  logic [2:0] crc_span;

  assign flit_span = (out_flit_ptr >= out_read_ptr) ? out_flit_ptr - out_read_ptr :
                                                      out_flit_ptr + DEPTH - out_read_ptr;
  assign crc_span  = (out_crc_ptr >= out_read_ptr) ? out_crc_ptr - out_read_ptr :
                                                     out_crc_ptr + DEPTH - out_read_ptr;

  assert property (@(posedge clk) disable iff (!checking)
                   out_flit_ptr < DEPTH && out_crc_ptr < DEPTH && out_read_ptr < DEPTH)
  else $error("dsl_tx_rply: output FIFO pointer beyond its depth");

  assert property (@(posedge clk) disable iff (!checking)
                   flit_span == (3'(crc_s1) + 3'(crc_s2) + out_count) % DEPTH)
  else
    $error(
        "dsl_tx_rply: flit written for %0d entries, %0d in the CRC stages and FIFO",
        flit_span,
        3'(crc_s1) + 3'(crc_s2) + out_count
    );

  assert property (@(posedge clk) disable iff (!checking) crc_span == out_count % DEPTH)
  else $error("dsl_tx_rply: CRC written for %0d entries, %0d in the FIFO", crc_span, out_count);

  assert property (@(posedge clk) disable iff (!checking) sel_any |-> occ < DEPTH)
  else $error("dsl_tx_rply: flit selected without a FIFO credit");

  // --------------------------------------------------------------------------
  // Loss flush
  // --------------------------------------------------------------------------
  // Only the flit waiting at pcs_tx survives a loss, and all three pointers
  // and the counts are realigned at that edge.
  logic out_keep;
  assign out_keep = pcs_tx_valid && !pcs_tx_ready;

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_loss |=> !s0_valid && !crc_s1 && !crc_s2)
  else $error("dsl_tx_rply: select or CRC stage still live after a loss");

  assert property (@(posedge clk) disable iff (!checking) lnk_loss |=> out_count == 3'($past(
      out_keep
  )) && occ == out_count)
  else $error("dsl_tx_rply: %0d FIFO entries left after a loss", out_count);

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_loss |=> out_flit_ptr == out_crc_ptr &&
                   flit_span == out_count && crc_span == out_count)
  else
    $error(
        "dsl_tx_rply: pointers not realigned at a loss (flit %0d, CRC %0d, read %0d)",
        out_flit_ptr,
        out_crc_ptr,
        out_read_ptr
    );

  assert property (@(posedge clk) disable iff (!checking)
                   lnk_loss && out_keep |=> out_read_ptr == $past(
      out_read_ptr
  ))
  else $error("dsl_tx_rply: waiting flit moved by a loss");

  // Session tags. Every flit and every CRC is stamped with the session in
  // which it was selected, and the flit kept at a loss is stamped again. A
  // flit or CRC of an earlier session reaching pcs_tx is an error.
  logic [7:0] session;
  logic [7:0] tag_s0;
  logic [7:0] tag_s1;
  logic [7:0] tag_s2;
  logic [7:0] flit_tag[5];
  logic [7:0] crc_tag [5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session <= session + 8'd1;
    end else begin
      if (lnk_loss) begin
        session <= session + 8'd1;
      end
      if (sel_any) begin
        tag_s0 <= session;
      end
      if (s0_valid) begin
        tag_s1 <= tag_s0;
      end
      tag_s2 <= tag_s1;
      if (s0_valid && !lnk_loss) begin
        flit_tag[out_flit_ptr] <= tag_s0;
      end
      if (crc_s2 && !lnk_loss) begin
        crc_tag[out_crc_ptr] <= tag_s2;
      end
      if (lnk_loss && out_keep) begin
        flit_tag[out_read_ptr] <= session + 8'd1;
        crc_tag[out_read_ptr]  <= session + 8'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   pcs_tx_valid |-> flit_tag[out_read_ptr] == session &&
                   crc_tag[out_read_ptr] == session)
  else
    $error(
        "dsl_tx_rply: flit of session %0d with the CRC of session %0d presented in session %0d",
        flit_tag[out_read_ptr],
        crc_tag[out_read_ptr],
        session
    );

  // --------------------------------------------------------------------------
  // Forced ack and keepalive
  // --------------------------------------------------------------------------
  // The ack placed last is the ack of the last insertion cycle. A forced ack
  // is due after a cycle in which no flit was selected and none was placed,
  // with ACK_COAL[7:0] DATA flits accepted since that placement or the
  // unsent ack waiting ACK_COAL[15:8] cycles.
  logic [9:0] placed_ack;
  logic       ack_wanted;
  logic [7:0] unsent_age;
  logic [9:0] unsent;
  logic       unsent_dirty;
  logic       force_due;

  assign unsent = rx_ack - placed_ack;
  assign unsent_dirty = unsent != 10'd0 || ack_wanted;
  assign force_due = !lnk_loss && !sel_any && !s0_valid && unsent_dirty &&
                     (10'(cfg_ack_count) <= unsent || cfg_ack_timer <= unsent_age);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_ack <= 10'h3ff;
      ack_wanted <= 1'b0;
      unsent_age <= 8'd0;
    end else if (lnk_loss) begin
      placed_ack <= 10'h3ff;
      ack_wanted <= 1'b0;
      unsent_age <= 8'd0;
    end else begin
      if (s0_valid) begin
        placed_ack <= rx_ack;
        ack_wanted <= 1'b0;
      end else if (ack_req) begin
        ack_wanted <= 1'b1;
      end
      if (s0_valid || !unsent_dirty) begin
        unsent_age <= 8'd0;
      end else if (unsent_age != 8'hff) begin
        unsent_age <= unsent_age + 8'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   force_due |=> !pack_rply_ready && !sel_new)
  else $error("dsl_tx_rply: new DATA granted in the slot of a forced ack");

  // Only urgent CTRL and replay go ahead of the forced ack
  assert property (@(posedge clk) disable iff (!checking)
                   force_due |=> sel_ackf || sel_ctrl || sel_nak || sel_rply || urgent || rply_go ||
                   !credit_ok || !(lnk_up && locked))
  else $error("dsl_tx_rply: forced ack not placed in a free slot");

  assert property (@(posedge clk) disable iff (!checking) sel_ackf |-> $past(force_due))
  else $error("dsl_tx_rply: forced ack selected without its count or timer");

  // Cycles with pcs_tx_ready high and no flit taken, in UP and RETRAIN
  logic [8:0] idle_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run <= 9'd0;
    end else if (!(lnk_up && locked) || lnk_loss || (pcs_tx_valid && pcs_tx_ready)) begin
      idle_run <= 9'd0;
    end else if (pcs_tx_ready && idle_run != 9'h1ff) begin
      idle_run <= idle_run + 9'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!checking) idle_run <= 9'd256)
  else $error("dsl_tx_rply: %0d ready cycles without a taken flit", idle_run);

  c_forced_ack_with_body :
  cover property (@(posedge clk) checking && sel_ackf && pack_rply_valid);
  c_forced_ack_by_timer :
  cover property (@(posedge clk) checking && sel_ackf && $past(
      10'(cfg_ack_count) > unsent
  ));
  c_forced_ack_behind_replay :
  cover property (@(posedge clk) checking && $past(force_due) && sel_rply);
  c_keepalive_at_limit :
  cover property (@(posedge clk) checking && idle_run == 9'd256 && pcs_tx_valid && pcs_tx_ready);

  cover property (@(posedge clk) checking && lnk_loss && out_keep);
  cover property (@(posedge clk) checking && lnk_loss && out_count > 3'd1);
  cover property (@(posedge clk) checking && sel_rply && sel_any);
  cover property (@(posedge clk) checking && outstanding == WINDOW);
  cover property (@(posedge clk) checking && sel_new && next_seq == 10'd1023);

  // Replay next to a delayed write
  c_replay_waits_for_write :
  cover property (@(posedge clk) checking && ram_write && rply_go && credit_ok && !urgent);
  c_replay_reads_seq_just_written :
  cover property (@(posedge clk) checking && sel_rply && $past(
      ram_write
  ) && $past(
      s0_seq
  ) == read_seq);
  c_loss_on_write :
  cover property (@(posedge clk) checking && ram_write && lnk_loss);

  // Replay causes and a loss in the middle of a replay
  c_replay_by_nak :
  cover property (@(posedge clk) checking && start && !to_retrain && nak_start);
  c_replay_by_timer :
  cover property (@(posedge clk) checking && start && !to_retrain && tmr_start && !nak_start);
  c_retrain_after_run :
  cover property (@(posedge clk) checking && start && to_retrain);
  c_loss_during_replay :
  cover property (@(posedge clk) checking && lnk_loss && rply_active);

endmodule

bind dsl_tx_rply dsl_tx_rply_chk #(
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_dsl_tx_rply_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lnk_up             (lnk_up),
    .lnk_loss           (lnk_loss),
    .pcs_tx_valid       (pcs_tx_valid),
    .pcs_tx_ready       (pcs_tx_ready),
    .pcs_tx_flit        (pcs_tx_flit),
    .pack_rply_valid    (pack_rply_valid),
    .pack_rply_ready    (pack_rply_ready),
    .lnk_rply_ctrl_valid(lnk_rply_ctrl_valid),
    .lnk_rply_ctrl_ready(lnk_rply_ctrl_ready),
    .cfg_ack_count      (cfg_ack_count),
    .cfg_ack_timer      (cfg_ack_timer),
    .rx_ack             (chk_rply_rx_ack),
    .ack_req            (chk_rply_ack_req),
    .next_seq           (next_seq_q),
    .ack_seq            (ack_seq_q),
    .read_seq           (read_seq_q),
    .rply_active        (rply_active_q),
    .retrain_req        (retrain_req_q),
    .state_up           (state_up_q),
    .locked             (locked_q),
    .sel_new            (sel_new),
    .sel_rply           (sel_rply),
    .sel_ctrl           (sel_ctrl),
    .sel_nak            (sel_nak),
    .sel_ackf           (sel_ackf),
    .sel_idle           (sel_idle),
    .sel_any            (sel_any),
    .s0_valid           (s0_valid_q),
    .s0_rply            (s0_rply_q),
    .s0_seq             (s0_seq_q),
    .ram_seq            (ram_rdata[979:970]),
    .rply_grant         (rply_grant_q),
    .ram_write          (ram_write_q),
    .ram_en             (u_ram.en),
    .ram_we             (u_ram.we),
    .ram_addr           (8'(u_ram.addr)),
    .ram_wdata          (u_ram.wdata[979:0]),
    .ram_rdata          (ram_rdata[969:0]),
    .credit_ok          (credit_ok),
    .urgent             (urgent),
    .rply_go            (rply_go),
    .pack_rply_body     (pack_rply_body),
    .pack_rply_cvc      (pack_rply_cvc),
    .pack_rply_ccnt     (pack_rply_ccnt),
    .crc_raw_s1         (u_crc.valid_s1),
    .crc_s1             (crc_live_s1_q),
    .crc_s2             (crc_live_s2_q),
    .crc_valid          (crc_valid),
    .out_flit_ptr       (out_flit_ptr_q),
    .out_crc_ptr        (out_crc_ptr_q),
    .out_read_ptr       (out_read_ptr_q),
    .out_count          (out_count_q),
    .out_valid          (out_valid_q),
    .occ                (occ_q),
    .nak_start          (nak_start),
    .tmr_start          (tmr_start),
    .start              (start),
    .to_retrain         (to_retrain)
);
