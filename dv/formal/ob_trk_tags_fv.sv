// ============================================================================
// ob_trk_tags_fv.sv : tag state and per-ID order proof
// ============================================================================

module ob_trk_tags_fv (
    input logic       clk,
    input logic       alloc_want,
    input logic       alloc_peer_need,
    input logic       alloc_peer_valid,
    input logic       pre_valid,
    input logic       pre_rd_ok,
    input logic [7:0] pre_rd_id,
    input logic       pre_wr_ok,
    input logic [7:0] pre_wr_id,
    input logic       pre_prefer_write,
    input logic       rsp_valid,
    input logic [7:0] rsp_tag,
    input logic       drop_valid,
    input logic [7:0] drop_tag,
    input logic       cmp_valid,
    input logic [7:0] cmp_tag,
    input logic [1:0] cmp_status,
    input logic       cmp_quar,
    input logic       dlv_ready,
    input logic       ret_go,
    input logic       free_go,
    input logic       start_valid,
    input logic [7:0] start_tag,
    input logic       tmo_enable,
    input logic       tmo_tick,
    input logic       tmo_peer_valid,
    input logic       quar_enable,
    input logic       quar_tick,
    input logic       quar_return,
    input logic       mark_valid,
    input logic       mark_epoch,
    input logic [1:0] flush
);

  localparam int TAGS = 256;
  localparam int QUEUE = 4;
  localparam int ORDER = 6;
  localparam int ID_W = 2;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic       alloc_valid;
  logic [7:0] alloc_tag;
  logic       dlv_valid;
  logic [7:0] dlv_tag;
  logic       ret_valid;
  logic [7:0] ret_tag;
  logic [7:0] ret_id;
  logic       free_valid;
  logic [7:0] free_tag;
  logic       alloc_fire;
  logic       piece_q;
  logic [7:0] piece_id_q;
  logic       pre_land_q;
  logic [7:0] pre_id;

  // The piece in front of the stage is a write when a write may go and no
  // read may, or both may and writes have the turn
  assign pre_id = (pre_wr_ok && (!pre_rd_ok || pre_prefer_write)) ? pre_wr_id : pre_rd_id;

  // The allocation stage's own take, decided by the same rule
  assign alloc_fire = dut.alloc_fire;

  dsl_ob_trk_tags #(
      .EXTRA_W(9)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_tag       (alloc_tag),
      .alloc_gen       (),
      .alloc_wait      (piece_q),
      .alloc_want      (alloc_want),
      .alloc_peer_need (alloc_peer_need),
      .alloc_peer_valid(alloc_peer_valid),
      .alloc_id        (piece_id_q),
      .alloc_src       (10'd0),
      .alloc_extra     (9'd0),
      .pre_land        (pre_land_q),
      .pre_rd_ok       (pre_rd_ok),
      .pre_rd_id       (pre_rd_id),
      .pre_wr_ok       (pre_wr_ok),
      .pre_wr_id       (pre_wr_id),
      .pre_prefer_write(pre_prefer_write),
      .rsp_valid       (rsp_valid),
      .rsp_tag         (rsp_tag),
      .drop_valid      (drop_valid),
      .drop_tag        (drop_tag),
      .look_gen        (),
      .look_src        (),
      .look_extra      (),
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
      .start_write     (1'b0),
      .start_tag       (start_tag),
      .tmo_enable      (tmo_enable),
      .tmo_tick        (tmo_tick),
      .tmo_valid       (),
      .tmo_tag         (),
      .tmo_abort       (),
      .tmo_peer_valid  (tmo_peer_valid),
      .quar_enable     (quar_enable),
      .quar_tick       (quar_tick),
      .quar_return     (quar_return),
      .mark_valid      (mark_valid),
      .mark_epoch      (mark_epoch),
      .flush           (flush),
      .marked          ()
  );

  // ==========================================================================
  // Tag bookkeeping from the ports
  // ==========================================================================
  logic [TAGS-1:0] held_q;
  logic [TAGS-1:0] done_q;
  logic [TAGS-1:0] sent_q;
  logic [ID_W-1:0] id_q    [TAGS];

  wire dlv_fire = dlv_valid && dlv_ready;

  // Delivered tags wait for their retire, retired ones for their free, in
  // delivery order as the R and B generators handle them
  logic [7:0] dlv_queue_q [QUEUE];
  logic [2:0] dlv_count_q;
  logic [7:0] ret_queue_q [QUEUE];
  logic [2:0] ret_count_q;

  assign ret_valid  = ret_go && (dlv_count_q != 3'd0);
  assign ret_tag    = dlv_queue_q[0];
  assign ret_id     = {{(8 - ID_W) {1'b0}}, id_q[dlv_queue_q[0]]};
  assign free_valid = free_go && (ret_count_q != 3'd0);
  assign free_tag   = ret_queue_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      done_q      <= '0;
      sent_q      <= '0;
      dlv_count_q <= '0;
      ret_count_q <= '0;
    end else begin
      if (free_valid) begin
        held_q[free_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        held_q[alloc_tag] <= 1'b1;
        done_q[alloc_tag] <= 1'b0;
        sent_q[alloc_tag] <= 1'b0;
        id_q[alloc_tag]   <= piece_id_q[ID_W-1:0];
      end
      if (start_valid) begin
        sent_q[start_tag] <= 1'b1;
      end
      if (cmp_valid) begin
        done_q[cmp_tag] <= 1'b1;
      end

      for (int i = 0; i < QUEUE; i++) begin
        if (ret_valid) begin
          dlv_queue_q[i] <= (i < QUEUE - 1) ? dlv_queue_q[i+1] : 8'd0;
        end
        if (free_valid) begin
          ret_queue_q[i] <= (i < QUEUE - 1) ? ret_queue_q[i+1] : 8'd0;
        end
      end
      if (dlv_fire) begin
        dlv_queue_q[dlv_count_q-3'(ret_valid)] <= dlv_tag;
      end
      if (ret_valid) begin
        ret_queue_q[ret_count_q-3'(free_valid)] <= ret_tag;
      end
      dlv_count_q <= dlv_count_q + 3'(dlv_fire) - 3'(ret_valid);
      ret_count_q <= ret_count_q + 3'(ret_valid) - 3'(free_valid);
    end
  end

  // ==========================================================================
  // Environment of dsl_ob_trk
  // ==========================================================================
  // The tail is read in the cycle a piece enters the allocation stage, and
  // pre_land marks the cycle after. The piece takes its tags at least one
  // cycle after entering. Four AXI IDs are used. Completions and starts name
  // tags the unit holds. Delivery stalls while the queues after it are full.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_q    <= 1'b0;
      pre_land_q <= 1'b0;
    end else begin
      pre_land_q <= pre_valid;
      if (pre_valid) begin
        piece_q    <= 1'b1;
        piece_id_q <= pre_id;
      end else if (alloc_fire) begin
        piece_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!alloc_want || piece_q);
      assume (!pre_valid || !piece_q || alloc_fire);
      assume (pre_id < 8'(1 << ID_W));
      assume (!cmp_valid || (held_q[cmp_tag] && !done_q[cmp_tag]));
      assume (!start_valid || (held_q[start_tag] && !done_q[start_tag] && !sent_q[start_tag]));
      assume (!dlv_ready || dlv_count_q < 3'(QUEUE - 1));
      assume (!ret_go || ret_count_q < 3'(QUEUE - 1));
      assume (!(alloc_fire && cmp_valid && alloc_tag == cmp_tag));
    end
  end

  // ==========================================================================
  // One tracked tag and one tracked ID
  // ==========================================================================
  logic [7:0] tag_x;
  logic [ID_W-1:0] id_y;

  always_ff @(posedge clk) begin
    tag_x <= tag_x;
    id_y  <= id_y;
  end

  // Tags of the tracked ID in allocation order
  logic [7:0] order_q     [ORDER];
  logic [3:0] order_count_q;

  wire order_push = alloc_fire && (piece_id_q[ID_W-1:0] == id_y);
  wire order_pop  = dlv_fire && (id_q[dlv_tag] == id_y);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else begin
      for (int i = 0; i < ORDER; i++) begin
        if (order_pop) begin
          order_q[i] <= (i < ORDER - 1) ? order_q[i+1] : 8'd0;
        end
      end
      if (order_push) begin
        order_q[order_count_q-4'(order_pop)] <= alloc_tag;
      end
      order_count_q <= order_count_q + 4'(order_push) - 4'(order_pop);
    end
  end

  // Quarantine ticks seen since the tracked tag completed
  logic [1:0] quar_ticks_q;
  logic       quar_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quar_q       <= 1'b0;
      quar_ticks_q <= '0;
    end else if (cmp_valid && cmp_tag == tag_x) begin
      quar_q       <= cmp_quar && quar_enable;
      quar_ticks_q <= '0;
    end else if (quar_tick && quar_ticks_q != 2'd3) begin
      quar_ticks_q <= quar_ticks_q + 2'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [2:0] state_x = dut.state_q[tag_x];
  wire       free_x = (state_x == 3'd0);
  wire       out_x = (state_x == 3'd1) || (state_x == 3'd2) || (state_x == 3'd3) || (state_x == 3'd5);
  wire       done_x = (state_x == 3'd4) || (state_x == 3'd6) || (state_x == 3'd7);

  always_comb begin
    if (rst_n) begin
      // The registered offer and delivery ports follow their sources
      assert (alloc_valid == dut.offer_valid && alloc_tag == dut.offer_tag);
      assert (dlv_valid == dut.deliver_valid && (!dlv_valid || dlv_tag == dut.deliver_tag));

      // A tag is handed out only while no request holds it
      if (alloc_fire) begin
        assert (!held_q[alloc_tag]);
      end

      // The tracked tag is in exactly the class its history gives it
      assert (free_x == !held_q[tag_x] || (free_valid && free_tag == tag_x));
      if (held_q[tag_x]) begin
        assert (out_x == !done_q[tag_x]);
        assert (done_x == done_q[tag_x]);
      end

      // A quarantined tag waits two quarantine ticks before reuse
      if (alloc_fire && alloc_tag == tag_x && quar_q) begin
        assert (quar_ticks_q >= 2'd2);
      end

      // Tags of one ID are delivered in allocation order
      if (order_pop) begin
        assert (order_count_q != 4'd0);
        assert (dlv_tag == order_q[0]);
      end
      if (dlv_fire) begin
        assert (held_q[dlv_tag] && done_q[dlv_tag]);
      end
    end
  end

endmodule
