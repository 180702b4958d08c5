// ============================================================================
// dsl_ob_axi_chk.sv : assertions for dsl_ob_axi
// ============================================================================

module dsl_ob_axi_chk (
    input logic          clk,
    input logic          rst_n,
    // AXI port
    input logic          awvalid,
    input logic          awready,
    input logic [   7:0] awlen,
    input logic          wvalid,
    input logic          wready,
    input logic          wlast,
    input logic          arvalid,
    input logic          arready,
    input logic [  47:0] awaddr,
    input logic [  47:0] araddr,
    // Window hit entering the input slices
    input logic [  31:0] obw_en,
    input logic [1151:0] obw_base,
    input logic [1151:0] obw_mask,
    input logic [   5:0] aw_hit,
    input logic [   5:0] ar_hit,
    input logic          rvalid,
    input logic          rready,
    input logic [1034:0] r_payload,
    input logic          bvalid,
    input logic          bready,
    input logic [   9:0] b_payload,
    // Read pieces
    input logic          rd_pc_valid,
    input logic          rd_pc_ready,
    input logic [ 114:0] rd_pc_payload,
    input logic [  47:0] rd_pc_addr,
    input logic [   7:0] rd_pc_nbm1,
    input logic [   1:0] rd_pc_err,
    input logic          rd_pc_last,
    input logic [   7:0] rd_pc_wrap_mask,
    // Write pieces
    input logic          wr_pc_valid,
    input logic          wr_pc_ready,
    input logic [ 128:0] wr_pc_payload,
    input logic          wr_pc_atomic,
    input logic [  47:0] wr_pc_addr,
    input logic [   7:0] wr_pc_nbm1,
    input logic [   5:0] wr_pc_line,
    input logic [   1:0] wr_pc_err,
    input logic          wr_pc_last,
    input logic [   7:0] wr_pc_wrap_mask,
    // Lines and SRAM port
    input logic          trk_free,
    input logic [   5:0] trk_idx,
    input logic          pack_free,
    input logic [   5:0] pack_idx,
    input logic          rd_valid,
    input logic          rd_ready,
    input logic          rd_data_valid,
    input logic [  63:0] free_map,
    input logic          res_valid,
    input logic [   5:0] res_line,
    input logic          ram_write,
    // Write assembly
    input logic          go,
    input logic          ctx_valid,
    input logic [   2:0] wq_space,
    input logic [   2:0] wq_count,
    input logic          wq_push_valid,
    input logic          wq_push_ready,
    input logic          desc_push_valid,
    input logic          desc_push_ready,
    // Events
    input logic          evt_decerr,
    input logic          evt_slverr
);

  localparam int WQ_DEPTH = 4;

  // State is random until the first reset, so checks start after it. The
  // reset record is a queue because it starts empty, while a flag would start
  // random. Time 0 is skipped, because there each port copy of rst_n starts
  // at its own random value and can show an edge that the design never saw.
  logic reset_seen[$];
  logic armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end
  assign armed = rst_n && (reset_seen.size() != 0);

  default disable iff (!armed);

  // --------------------------------------------------------------------------
  // Output handshakes
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) rd_pc_valid && !rd_pc_ready |=> rd_pc_valid && $stable(
      rd_pc_payload
  ))
  else $error("dsl_ob_axi: read piece dropped or changed while stalled");

  assert property (@(posedge clk) wr_pc_valid && !wr_pc_ready |=> wr_pc_valid && $stable(
      wr_pc_payload
  ))
  else $error("dsl_ob_axi: write piece dropped or changed while stalled");

  assert property (@(posedge clk) rvalid && !rready |=> rvalid && $stable(r_payload))
  else $error("dsl_ob_axi: R dropped or changed while stalled");

  assert property (@(posedge clk) bvalid && !bready |=> bvalid && $stable(b_payload))
  else $error("dsl_ob_axi: B dropped or changed while stalled");

  // --------------------------------------------------------------------------
  // AXI manager behaviour the unit relies on
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) awvalid && !awready |=> awvalid)
  else $error("dsl_ob_axi: AWVALID withdrawn");
  assert property (@(posedge clk) wvalid && !wready |=> wvalid)
  else $error("dsl_ob_axi: WVALID withdrawn");
  assert property (@(posedge clk) arvalid && !arready |=> arvalid)
  else $error("dsl_ob_axi: ARVALID withdrawn");

  // Nothing is accepted while in reset
  assert property (@(posedge clk) disable iff (reset_seen.size() == 0)
                   !rst_n |-> !awready && !wready && !arready)
  else $error("dsl_ob_axi: AXI input ready during reset");

  // WLAST against AWLEN. W may lead AW, so both sides queue up.
  logic [7:0] aw_lens [$];
  logic       w_lasts [$];
  int         w_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lasts.delete();
      w_count = 0;
    end else begin
      if (awvalid && awready) aw_lens.push_back(awlen);
      if (wvalid && wready) w_lasts.push_back(wlast);
      while (aw_lens.size() > 0 && w_lasts.size() > 0) begin
        if (w_count == int'(aw_lens[0])) begin
          assert (!armed || w_lasts[0])
          else $error("dsl_ob_axi: WLAST missing on beat %0d", w_count);
          void'(aw_lens.pop_front());
          w_count = 0;
        end else begin
          assert (!armed || !w_lasts[0])
          else $error("dsl_ob_axi: WLAST early on beat %0d of %0d", w_count, aw_lens[0] + 1);
          w_count++;
        end
        void'(w_lasts.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window hit at the handshake
  // --------------------------------------------------------------------------
  // Lowest matching window, computed by a plain search. The index of a miss
  // is not used.
  function automatic logic [5:0] lowest_hit(input logic [47:0] addr);
    for (int window = 0; window < 32; window++) begin
      if (obw_en[window] &&
          ((addr[47:12] ^ obw_base[window*36+:36]) & obw_mask[window*36+:36]) == 36'd0) begin
        return {1'b1, 5'(window)};
      end
    end
    return 6'd0;
  endfunction

  function automatic logic hit_agrees(input logic [5:0] hit, input logic [47:0] addr);
    logic [5:0] expected = lowest_hit(addr);
    return hit[5] == expected[5] && (!hit[5] || hit[4:0] == expected[4:0]);
  endfunction

  assert property (@(posedge clk) awvalid && awready |-> hit_agrees(aw_hit, awaddr))
  else $error("dsl_ob_axi: AW window hit %0h, expected %0h", aw_hit, lowest_hit(awaddr));

  assert property (@(posedge clk) arvalid && arready |-> hit_agrees(ar_hit, araddr))
  else $error("dsl_ob_axi: AR window hit %0h, expected %0h", ar_hit, lowest_hit(araddr));

  // --------------------------------------------------------------------------
  // Outbound write SRAM port
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) ram_write |-> !rd_ready)
  else $error("dsl_ob_axi: packer read offered during a line write");

  assert property (@(posedge clk) rd_data_valid == $past(rd_valid && rd_ready, 2))
  else $error("dsl_ob_axi: read data not exactly two cycles after the request");

  // --------------------------------------------------------------------------
  // Line map
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) res_valid |-> !free_map[res_line])
  else $error("dsl_ob_axi: reserved line %0d still marked free", res_line);

  assert property (@(posedge clk)
                   trk_free |-> !free_map[trk_idx] && !(res_valid && res_line == trk_idx))
  else $error("dsl_ob_axi: tracker frees line %0d that is not in use", trk_idx);

  assert property (@(posedge clk)
                   pack_free |-> !free_map[pack_idx] && !(res_valid && res_line == pack_idx))
  else $error("dsl_ob_axi: packer frees line %0d that is not in use", pack_idx);

  assert property (@(posedge clk) trk_free && pack_free |-> trk_idx != pack_idx)
  else $error("dsl_ob_axi: line %0d freed twice in one cycle", trk_idx);

  assert property (@(posedge clk) wr_pc_valid && wr_pc_err == 2'd0 |-> !free_map[wr_pc_line])
  else $error("dsl_ob_axi: write piece carries free line %0d", wr_pc_line);

  // --------------------------------------------------------------------------
  // Write assembly and queues
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) go == (ctx_valid && res_valid && wq_space != 3'd0))
  else $error("dsl_ob_axi: W enable out of step with its conditions");

  assert property (@(posedge clk) int'(wq_space) + int'(wq_count) == WQ_DEPTH)
  else $error("dsl_ob_axi: write queue space %0d with count %0d", wq_space, wq_count);

  assert property (@(posedge clk) wq_push_valid |-> wq_push_ready)
  else $error("dsl_ob_axi: write piece pushed into a full queue");

  // --------------------------------------------------------------------------
  // Piece fields
  // --------------------------------------------------------------------------
  assert property (@(posedge clk)
                   rd_pc_valid && rd_pc_err == 2'd0 |->
                   {1'b0, rd_pc_addr[7:0]} + {1'b0, rd_pc_nbm1} <= 9'd255)
  else $error("dsl_ob_axi: read piece %0h + %0d crosses a 256-byte block", rd_pc_addr, rd_pc_nbm1);

  assert property (@(posedge clk)
                   wr_pc_valid && wr_pc_err == 2'd0 && !wr_pc_atomic |->
                   {1'b0, wr_pc_addr[7:0]} + {1'b0, wr_pc_nbm1} <= 9'd255)
  else $error("dsl_ob_axi: write piece %0h + %0d crosses a 256-byte block", wr_pc_addr, wr_pc_nbm1);

  assert property (@(posedge clk)
                   rd_pc_valid |-> ((rd_pc_wrap_mask + 8'd1) & rd_pc_wrap_mask) == 8'd0)
  else $error("dsl_ob_axi: read wrap mask %0h is not a container mask", rd_pc_wrap_mask);

  assert property (@(posedge clk)
                   wr_pc_valid |-> ((wr_pc_wrap_mask + 8'd1) & wr_pc_wrap_mask) == 8'd0)
  else $error("dsl_ob_axi: write wrap mask %0h is not a container mask", wr_pc_wrap_mask);

  assert property (@(posedge clk) rd_pc_valid && rd_pc_err != 2'd0 |-> rd_pc_last)
  else $error("dsl_ob_axi: read error piece is not the last of its burst");

  assert property (@(posedge clk) wr_pc_valid && wr_pc_err != 2'd0 |-> wr_pc_last)
  else $error("dsl_ob_axi: write error piece is not the last of its burst");

  assert property (@(posedge clk) rd_pc_valid |-> rd_pc_err != 2'd1)
  else $error("dsl_ob_axi: read piece with EXOKAY status");

  assert property (@(posedge clk) wr_pc_valid |-> wr_pc_err != 2'd1)
  else $error("dsl_ob_axi: write piece with EXOKAY status");

  assert property (@(posedge clk) !(evt_decerr && evt_slverr))
  else $error("dsl_ob_axi: two error events in one cycle");

  // The descriptor FIFO is pushed only when it has room
  assert property (@(posedge clk) desc_push_valid && !desc_push_ready |=> desc_push_valid)
  else $error("dsl_ob_axi: write piece descriptor withdrawn");

endmodule

bind dsl_ob_axi dsl_ob_axi_chk u_dsl_ob_axi_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .awvalid        (s_axi_awvalid),
    .awready        (s_axi_awready),
    .awlen          (s_axi_awlen),
    .wvalid         (s_axi_wvalid),
    .wready         (s_axi_wready),
    .wlast          (s_axi_wlast),
    .arvalid        (s_axi_arvalid),
    .arready        (s_axi_arready),
    .awaddr         (s_axi_awaddr),
    .araddr         (s_axi_araddr),
    .obw_en         (cfg_obw_en),
    .obw_base       (cfg_obw_base),
    .obw_mask       (cfg_obw_mask),
    .aw_hit         (aw_hit_in),
    .ar_hit         (ar_hit_in),
    .rvalid         (s_axi_rvalid),
    .rready         (s_axi_rready),
    .r_payload      ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
    .bvalid         (s_axi_bvalid),
    .bready         (s_axi_bready),
    .b_payload      ({s_axi_bid, s_axi_bresp}),
    .rd_pc_valid    (axi_trk_rd_valid),
    .rd_pc_ready    (axi_trk_rd_ready),
    .rd_pc_payload  (rd_out_piece),
    .rd_pc_addr     (axi_trk_rd_addr),
    .rd_pc_nbm1     (axi_trk_rd_nbm1),
    .rd_pc_err      (axi_trk_rd_err),
    .rd_pc_last     (axi_trk_rd_last),
    .rd_pc_wrap_mask(axi_trk_rd_wrap_mask),
    .wr_pc_valid    (axi_trk_wr_valid),
    .wr_pc_ready    (axi_trk_wr_ready),
    .wr_pc_payload  (wr_out_piece),
    .wr_pc_atomic   (axi_trk_wr_atomic),
    .wr_pc_addr     (axi_trk_wr_addr),
    .wr_pc_nbm1     (axi_trk_wr_nbm1),
    .wr_pc_line     (axi_trk_wr_line),
    .wr_pc_err      (axi_trk_wr_err),
    .wr_pc_last     (axi_trk_wr_last),
    .wr_pc_wrap_mask(axi_trk_wr_wrap_mask),
    .trk_free       (trk_axi_line_free),
    .trk_idx        (trk_axi_line_idx),
    .pack_free      (pack_axi_line_free),
    .pack_idx       (pack_axi_line_idx),
    .rd_valid       (pack_axi_rd_valid),
    .rd_ready       (pack_axi_rd_ready),
    .rd_data_valid  (axi_pack_rd_data_valid),
    .free_map       (u_wbuf.free_map_q),
    .res_valid      (u_wbuf.res_valid_q),
    .res_line       (u_wbuf.res_line_q),
    .ram_write      (u_wbuf.done_write_q),
    .go             (u_wbuf.go_q),
    .ctx_valid      (u_wbuf.ctx_valid_q),
    .wq_space       (u_wbuf.wq_space_q),
    .wq_count       (u_wbuf.wq_count),
    .wq_push_valid  (u_wbuf.piece_done),
    .wq_push_ready  (u_wbuf.wq_push_ready),
    .desc_push_valid(aw_piece_valid),
    .desc_push_ready(aw_piece_ready),
    .evt_decerr     (axi_evt_decerr),
    .evt_slverr     (axi_evt_slverr)
);
