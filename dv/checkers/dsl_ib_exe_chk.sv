// ============================================================================
// dsl_ib_exe_chk.sv : assertions for the inbound executor
// ============================================================================

module dsl_ib_exe_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       lnk_loss,
    input logic [9:0] cfg_node_id,

    // Arrivals and checks
    input logic         unpk_exe_valid,
    input logic [127:0] unpk_exe_hdr,
    input logic         slot_avail,
    input logic [  6:0] arr_slot,
    input logic         sweep_done,
    input logic         lk_push_ready,
    input logic         wq_push,
    input logic [  6:0] dec_slot,
    input logic         rq_push,
    input logic         rq_ready,
    input logic         wq_ready,
    input logic         exe_crd_free,

    // Internal queues
    input logic       ar_push,
    input logic       ar_ready,
    input logic       aw_push,
    input logic       aw_ready,
    input logic       job_push,
    input logic       job_ready,
    input logic       fq_push,
    input logic       fq_ready,
    input logic       done_push,
    input logic       done_ready,
    input logic       err_push,
    input logic       err_ready,
    input logic [6:0] aw_push_slot,
    input logic [1:0] line_alloc,
    input logic       ar_head_wait,
    input logic       aw_head_wait,
    input logic       ar_append_start,
    input logic       aw_append_start,
    input logic       ctx_fill_read,
    input logic       ctx_fill_write,
    input logic       list_append_read,
    input logic       list_append_write,
    input logic       i1_valid,
    input logic [6:0] i1_bucket,
    input logic [9:0] i1_hdr_src,

    // Write queue head and bucket state
    input logic         wq_valid,
    input logic [  6:0] wq_bucket,
    input logic         wq_atm,
    input logic         wq_busy,
    input logic [127:0] atm_pending,
    input logic [127:0] aw_busy,

    // Slot memories and release
    input logic       hdr_en,
    input logic       hdr_we,
    input logic [6:0] hdr_addr,
    input logic [1:0] data_en,
    input logic [1:0] data_we,
    input logic [11:0] data_addr,
    input logic       slot_free_valid,
    input logic [6:0] slot_free_index,

    // Firewall software port
    input logic csr_exe_fw_req,
    input logic exe_csr_fw_done,

    // Manager port
    input logic          m_axi_awvalid,
    input logic          m_axi_awready,
    input logic [   7:0] m_axi_awid,
    input logic [  47:0] m_axi_awaddr,
    input logic [   7:0] m_axi_awlen,
    input logic [   2:0] m_axi_awsize,
    input logic [   5:0] m_axi_awatop,
    input logic          m_axi_wvalid,
    input logic          m_axi_wready,
    input logic [1023:0] m_axi_wdata,
    input logic [ 127:0] m_axi_wstrb,
    input logic          m_axi_wlast,
    input logic          m_axi_arvalid,
    input logic          m_axi_arready,
    input logic [   7:0] m_axi_arid,
    input logic [  47:0] m_axi_araddr,
    input logic [   7:0] m_axi_arlen,
    input logic [   2:0] m_axi_arsize,
    input logic          m_axi_rvalid,
    input logic          m_axi_rready,
    input logic [   7:0] m_axi_rid,
    input logic          m_axi_rlast,
    input logic          m_axi_bvalid,
    input logic          m_axi_bready,

    // Responses
    input logic          exe_pack_rsp_valid,
    input logic          exe_pack_rsp_ready,
    input logic [  63:0] exe_pack_rsp_hdr,
    input logic [2047:0] exe_pack_rsp_data,

    // Inbound checks and manager-port statuses
    input logic       dec_valid,
    input logic [1:0] dec_status,
    input logic       dec_write,
    input logic       dec_atomic,
    input logic       evt_denied,
    input logic       evt_nowin,
    input logic       evt_dstmis,
    input logic [1:0] m_axi_bresp,
    input logic [1:0] m_axi_rresp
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

  // ==========================================================================
  // Handshakes held until taken
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!checking)
                   m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awatop}
  ))
  else $error("ib_exe: AW dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!checking)
                   m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("ib_exe: W dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!checking)
                   m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize}
  ))
  else $error("ib_exe: AR dropped or changed while stalled");

  // A response held at a link loss is dropped, so the loss cycle is exempt
  assert property (@(posedge clk) disable iff (!checking)
                   exe_pack_rsp_valid && !exe_pack_rsp_ready && !lnk_loss |=>
                   exe_pack_rsp_valid && $stable(
      {exe_pack_rsp_hdr, exe_pack_rsp_data}
  ))
  else $error("ib_exe: response dropped or changed while stalled");

  // ==========================================================================
  // Manager-port properties required of the network-on-chip
  // ==========================================================================
  logic       r_in_burst_q;
  logic [7:0] r_burst_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_in_burst_q <= 1'b0;
      r_burst_id_q <= 8'd0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      r_in_burst_q <= !m_axi_rlast;
      r_burst_id_q <= m_axi_rid;
    end
  end

  // Read_Interleaving_Disabled: RID holds within a burst
  assert property (@(posedge clk) disable iff (!checking)
                   m_axi_rvalid && r_in_burst_q |-> m_axi_rid == r_burst_id_q)
  else $error("ib_exe: RID changed inside a burst (read interleaving)");

  // Reads use IDs with bit 7 clear. The AWID range is checked against the
  // request type at the AW handshake, below.
  assert property (@(posedge clk) disable iff (!checking) m_axi_arvalid |-> !m_axi_arid[7])
  else $error("ib_exe: ARID in the atomic range");

  // RREADY falls only while both staging lines are taken
  assert property (@(posedge clk) disable iff (!checking)
                   !m_axi_rready && !r_in_burst_q |-> &line_alloc)
  else $error("ib_exe: RREADY low with a free staging line");

  // BREADY drops only in the cycle after an AW head write waits
  assert property (@(posedge clk) disable iff (!checking) !m_axi_bready |-> $past(aw_head_wait))
  else $error("ib_exe: BREADY low with no head write waiting");

  // An append never starts while a head write of its list waits
  assert property (@(posedge clk) disable iff (!checking) ar_append_start |-> !ar_head_wait)
  else $error("ib_exe: read issued while an AR head write waits");
  assert property (@(posedge clk) disable iff (!checking) aw_append_start |-> !aw_head_wait)
  else $error("ib_exe: write issued while an AW head write waits");

  // The bucket carried from the check stage is the one of the header read
  assert property (@(posedge clk) disable iff (!checking)
                   i1_valid |-> i1_bucket == (i1_hdr_src[6:0] ^ {4'b0000, i1_hdr_src[9:7]}))
  else $error("ib_exe: issue bucket differs from the bucket of the header");

  // The lookahead state of the write queue head is the state of its bucket
  assert property (@(posedge clk) disable iff (!checking)
                   wq_valid |-> wq_atm == atm_pending[wq_bucket])
  else $error("ib_exe: atomic-pending lookahead differs from the bucket state");
  assert property (@(posedge clk) disable iff (!checking)
                   wq_valid |-> wq_busy == aw_busy[wq_bucket])
  else $error("ib_exe: write-list lookahead differs from the bucket state");

  // Bucket state of the head changed at the last edge
  logic [127:0] atm_pending_q;
  logic [127:0] aw_busy_q;

  always_ff @(posedge clk) begin
    atm_pending_q <= atm_pending;
    aw_busy_q     <= aw_busy;
  end

  c_head_atomic_set :
  cover property (@(posedge clk) checking && wq_valid &&
                  !atm_pending_q[wq_bucket] && atm_pending[wq_bucket]);
  c_head_atomic_cleared :
  cover property (@(posedge clk) checking && wq_valid &&
                  atm_pending_q[wq_bucket] && !atm_pending[wq_bucket]);
  c_head_list_set :
  cover property (@(posedge clk) checking && wq_valid &&
                  !aw_busy_q[wq_bucket] && aw_busy[wq_bucket]);
  c_head_list_emptied :
  cover property (@(posedge clk) checking && wq_valid &&
                  aw_busy_q[wq_bucket] && !aw_busy[wq_bucket]);

  // ==========================================================================
  // Context fill ahead of the manager port
  // ==========================================================================
  // A context is filled a cycle after its AR or AW is queued. The fill must
  // land no later than the cycle the address is taken, so that no R or B can
  // find its context missing.
  // The list append follows the fill by one cycle and must land no later
  // than the cycle after the address is taken, the earliest R or B cycle.
  int unsigned read_fills;
  int unsigned ar_taken;
  int unsigned write_fills;
  int unsigned aw_taken;
  int unsigned read_appends;
  int unsigned write_appends;
  int unsigned plain_aw_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fills     = 0;
      ar_taken       = 0;
      write_fills    = 0;
      aw_taken       = 0;
      read_appends   = 0;
      write_appends  = 0;
      plain_aw_taken = 0;
    end else begin
      if (checking) begin
        assert (ar_taken <= read_appends + 32'(list_append_read))
        else $error("ib_exe: read list append later than the cycle after its AR");
        assert (plain_aw_taken <= write_appends + 32'(list_append_write))
        else $error("ib_exe: write list append later than the cycle after its AW");
      end
      if (ctx_fill_read) begin
        read_fills++;
      end
      if (ctx_fill_write) begin
        write_fills++;
      end
      if (list_append_read) begin
        read_appends++;
      end
      if (list_append_write) begin
        write_appends++;
      end
      if (m_axi_awvalid && m_axi_awready && !m_axi_awid[7]) begin
        plain_aw_taken++;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_taken++;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_taken++;
      end
      if (checking) begin
        assert (ar_taken <= read_fills)
        else $error("ib_exe: AR taken before its context was filled");
        assert (aw_taken <= write_fills)
        else $error("ib_exe: AW taken before its context was filled");
      end
    end
  end

  // ==========================================================================
  // Slots, credits and queues
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!checking) unpk_exe_valid |-> slot_avail)
  else $error("ib_exe: request arrived with no free slot (REQ credits exceeded)");

  assert property (@(posedge clk) disable iff (!checking) unpk_exe_valid |-> sweep_done)
  else $error("ib_exe: request arrived during the firewall sweep");

  assert property (@(posedge clk) disable iff (!checking) unpk_exe_valid |-> lk_push_ready)
  else $error("ib_exe: lookup queue overflow");
  assert property (@(posedge clk) disable iff (!checking) rq_push |-> rq_ready)
  else $error("ib_exe: read queue overflow");
  assert property (@(posedge clk) disable iff (!checking) wq_push |-> wq_ready)
  else $error("ib_exe: write queue overflow");
  assert property (@(posedge clk) disable iff (!checking) ar_push |-> ar_ready)
  else $error("ib_exe: AR queue overflow");
  assert property (@(posedge clk) disable iff (!checking) aw_push |-> aw_ready)
  else $error("ib_exe: AW queue overflow");
  assert property (@(posedge clk) disable iff (!checking) job_push |-> job_ready)
  else $error("ib_exe: W job queue overflow");
  assert property (@(posedge clk) disable iff (!checking) fq_push |-> fq_ready)
  else $error("ib_exe: slot release queue overflow");
  assert property (@(posedge clk) disable iff (!checking) done_push |-> done_ready)
  else $error("ib_exe: completion queue overflow");
  assert property (@(posedge clk) disable iff (!checking) err_push |-> err_ready)
  else $error("ib_exe: error queue overflow");

  // Software access answered within four cycles after the sweep
  assert property (@(posedge clk) disable iff (!checking)
                   csr_exe_fw_req && sweep_done && !exe_csr_fw_done |-> ##[1:4] exe_csr_fw_done)
  else $error("ib_exe: software firewall access not served within its bound");

  // ==========================================================================
  // Slot memories read only after the arrival write
  // ==========================================================================
  // Every read of a slot must find the arrival write of its current request.
  // Data slot r*64+a is address a of row r.
  logic [127:0] hdr_written_q;
  logic [127:0] data_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_written_q  <= '0;
      data_written_q <= '0;
    end else begin
      if (slot_free_valid) begin
        hdr_written_q[slot_free_index]  <= 1'b0;
        data_written_q[slot_free_index] <= 1'b0;
      end
      if (hdr_en && hdr_we) begin
        hdr_written_q[hdr_addr] <= 1'b1;
      end
      if (data_en[0] && data_we[0]) begin
        data_written_q[{1'b0, data_addr[5:0]}] <= 1'b1;
      end
      if (data_en[1] && data_we[1]) begin
        data_written_q[{1'b1, data_addr[11:6]}] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
                   hdr_en && !hdr_we |-> hdr_written_q[hdr_addr])
  else $error("ib_exe: slot header read before its arrival write");

  assert property (@(posedge clk) disable iff (!checking)
                   data_en[0] && !data_we[0] |-> data_written_q[{
    1'b0, data_addr[5:0]
  }])
  else $error("ib_exe: slot data read before its arrival write");
  assert property (@(posedge clk) disable iff (!checking)
                   data_en[1] && !data_we[1] |-> data_written_q[{
    1'b1, data_addr[11:6]
  }])
  else $error("ib_exe: slot data read before its arrival write");

  // The two rows share one port budget, one access per cycle
  assert property (@(posedge clk) disable iff (!checking) !(data_en[0] && data_en[1]))
  else $error("ib_exe: both data memory rows accessed in one cycle");

  // ==========================================================================
  // Responses
  // ==========================================================================
  logic [5:0] rsp_opcode;
  logic [5:0] rsp_len;
  logic [1:0] rsp_status;

  assign rsp_opcode = exe_pack_rsp_hdr[5:0];
  assign rsp_len    = exe_pack_rsp_hdr[11:6];
  assign rsp_status = exe_pack_rsp_hdr[45:44];

  assert property (@(posedge clk) disable iff (!checking)
                   exe_pack_rsp_valid |->
                   (rsp_opcode == 6'h20 || rsp_opcode == 6'h21 || rsp_opcode == 6'h22) &&
                   exe_pack_rsp_hdr[31:22] == cfg_node_id && exe_pack_rsp_hdr[63:54] == 10'd0 &&
                   rsp_status != 2'd1 && rsp_len >= 6'd1 && rsp_len <= 6'd34)
  else $error("ib_exe: malformed response header");

  assert property (@(posedge clk) disable iff (!checking)
                   exe_pack_rsp_valid && (rsp_status != 2'd0 || rsp_opcode == 6'h21) |->
                   rsp_len == 6'd1)
  else $error("ib_exe: error or write response carries data");

  // ==========================================================================
  // Slot accounting and write order per source
  // ==========================================================================
  localparam logic [5:0] OPC_ATM = 6'h13;

  int                 slots_held;
  int unsigned        src_of_slot      [0:127];
  logic               atm_of_slot      [0:127];
  int unsigned        seq_of_slot      [0:127];
  int unsigned        next_seq;
  int unsigned        aw_src;
  int unsigned        aw_seq;
  logic               aw_atm;
  logic        [64:0] aw_mirror_q      [    $];
  int unsigned        order_q    [int unsigned][$];
  int unsigned        w_beats;
  int unsigned        aw_beats_q       [    $];
  int unsigned        w_bursts_q       [    $];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_held = 0;
      order_q.delete();
      aw_beats_q.delete();
      w_bursts_q.delete();
      aw_mirror_q.delete();
      next_seq = 0;
      w_beats  = 0;
    end else if (checking) begin
      if (unpk_exe_valid) begin
        slots_held++;
        src_of_slot[arr_slot] <= int'(unpk_exe_hdr[31:22]);
        atm_of_slot[arr_slot] <= unpk_exe_hdr[5:0] == OPC_ATM;
      end
      if (exe_crd_free) begin
        slots_held--;
      end
      assert (slots_held >= 0 && slots_held <= 128)
      else $error("ib_exe: slot count %0d out of range", slots_held);

      // AW order per source equals arrival order. A write's slot can be
      // reused before its AW leaves, so the AW queue is mirrored here.
      if (wq_push) begin
        seq_of_slot[dec_slot] = next_seq;
        order_q[src_of_slot[dec_slot]].push_back(next_seq);
        next_seq++;
      end
      if (aw_push) begin
        aw_mirror_q.push_back(
            {atm_of_slot[aw_push_slot], src_of_slot[aw_push_slot], seq_of_slot[aw_push_slot]});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_mirror_q.size() == 0) begin
          $error("ib_exe: AW without a queued write");
        end else begin
          aw_atm = aw_mirror_q[0][64];
          aw_src = aw_mirror_q[0][63:32];
          aw_seq = aw_mirror_q[0][31:0];
          void'(aw_mirror_q.pop_front());

          // Every ATM takes an ID with bit 7 set, atop 0 included, and WR
          // and WRP take one with bit 7 clear
          assert (m_axi_awid[7] == aw_atm)
          else $error("ib_exe: AWID range does not match the request type");

          if (!order_q.exists(aw_src) || order_q[aw_src].size() == 0) begin
            $error("ib_exe: AW of source %0d was never queued", aw_src);
          end else begin
            assert (order_q[aw_src][0] == aw_seq)
            else
              $error(
                  "ib_exe: AW of source %0d out of arrival order (write %0d, expected %0d)",
                  aw_src,
                  aw_seq,
                  order_q[aw_src][0]
              );
            void'(order_q[aw_src].pop_front());
          end
        end
        aw_beats_q.push_back(int'(m_axi_awlen) + 1);
      end

      // W bursts match their AW lengths, in order
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (m_axi_wlast) begin
          w_bursts_q.push_back(w_beats);
          w_beats = 0;
        end
      end
      if (aw_beats_q.size() > 0 && w_bursts_q.size() > 0) begin
        assert (aw_beats_q[0] == w_bursts_q[0])
        else $error("ib_exe: W burst of %0d beats for an AW of %0d", w_bursts_q[0], aw_beats_q[0]);
        void'(aw_beats_q.pop_front());
        void'(w_bursts_q.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Coverage of the inbound checks
  // --------------------------------------------------------------------------
  // The events are registered, so they pair with the decision one cycle back
  logic dec_read_q;
  logic dec_write_q;
  logic dec_atomic_q;
  logic dec_slverr_q;
  logic mport_b;
  logic mport_r;

  always_ff @(posedge clk) begin
    dec_read_q   <= dec_valid && !dec_write && !dec_atomic;
    dec_write_q  <= dec_valid && dec_write && !dec_atomic;
    dec_atomic_q <= dec_valid && dec_atomic;
    dec_slverr_q <= dec_valid && dec_status == 2'd2;
  end

  assign mport_b = m_axi_bvalid && m_axi_bready;
  assign mport_r = m_axi_rvalid && m_axi_rready;

  c_fw_read_granted :
  cover property (@(posedge clk) checking && dec_valid && !dec_write && !dec_atomic &&
                  dec_status == 2'd0);
  c_fw_write_granted :
  cover property (@(posedge clk) checking && dec_valid && dec_write && !dec_atomic &&
                  dec_status == 2'd0);
  c_fw_atomic_granted :
  cover property (@(posedge clk) checking && dec_valid && dec_atomic && dec_status == 2'd0);
  c_fw_read_denied :
  cover property (@(posedge clk) checking && evt_denied && dec_read_q);
  c_fw_write_denied :
  cover property (@(posedge clk) checking && evt_denied && dec_write_q);
  c_fw_atomic_denied :
  cover property (@(posedge clk) checking && evt_denied && dec_atomic_q);

  c_ib_err_dstmis :
  cover property (@(posedge clk) checking && evt_dstmis);
  c_ib_err_malformed :
  cover property (@(posedge clk) checking && dec_slverr_q && !evt_denied);
  c_ib_err_nowin :
  cover property (@(posedge clk) checking && evt_nowin);
  c_ib_err_bresp_slverr :
  cover property (@(posedge clk) checking && mport_b && m_axi_bresp == 2'd2);
  c_ib_err_bresp_decerr :
  cover property (@(posedge clk) checking && mport_b && m_axi_bresp == 2'd3);
  c_ib_err_rresp_slverr :
  cover property (@(posedge clk) checking && mport_r && m_axi_rresp == 2'd2);
  c_ib_err_rresp_decerr :
  cover property (@(posedge clk) checking && mport_r && m_axi_rresp == 2'd3);

endmodule

bind dsl_ib_exe dsl_ib_exe_chk u_dsl_ib_exe_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_loss          (lnk_loss),
    .cfg_node_id       (cfg_node_id),
    .unpk_exe_valid    (unpk_exe_valid),
    .unpk_exe_hdr      (unpk_exe_hdr),
    .slot_avail        (slot_avail),
    .arr_slot          (arr_slot),
    .sweep_done        (sweep_done),
    .lk_push_ready     (u_fw.lk_push_ready),
    .wq_push           (wq_push),
    .dec_slot          (dec_slot),
    .rq_push           (rq_push),
    .rq_ready          (rq_ready),
    .wq_ready          (wq_ready),
    .exe_crd_free      (exe_crd_free),
    .ar_push           (i1_read_ok),
    .ar_ready          (ar_ready),
    .aw_push           (i1_any_write),
    .aw_ready          (aw_ready),
    .job_push          (u_wr.job_valid),
    .job_ready         (u_wr.job_push_ready),
    .fq_push           (i1_slot_done),
    .fq_ready          (fq_ready),
    .done_push         (u_ctx.b_done_push || u_ctx.err_valid),
    .done_ready        (u_ctx.hq_ready),
    .err_push          (u_ctx.fill_valid && u_ctx.fill_error),
    .err_ready         (u_ctx.err_ready),
    .aw_push_slot      (i1_slot_q),
    .line_alloc        (u_ctx.line_alloc_q),
    .ar_head_wait      (ar_head_wait),
    .aw_head_wait      (aw_head_wait),
    .ar_append_start   (tail_rd_valid && !pick_write),
    .aw_append_start   (tail_rd_valid && pick_write),
    .ctx_fill_read     (u_ctx.fill_valid && u_ctx.fill_read),
    .ctx_fill_write    (u_ctx.fill_valid && (u_ctx.fill_write || u_ctx.fill_atomic)),
    .list_append_read  (u_ctx.app_read_q),
    .list_append_write (u_ctx.app_write_q),
    .i1_valid          (i1_valid_q),
    .i1_bucket         (i1_bucket_q),
    .i1_hdr_src        (h_src),
    .wq_valid          (wq_valid),
    .wq_bucket         (wq_bucket),
    .wq_atm            (wq_atm),
    .wq_busy           (wq_busy),
    .atm_pending       (atm_pending),
    .aw_busy           (aw_busy),
    .hdr_en            (u_hdr_ram.en),
    .hdr_we            (u_hdr_ram.we),
    .hdr_addr          (u_hdr_ram.addr),
    .data_en           ({u_wr.g_data_row[1].u_data_ram.en, u_wr.g_data_row[0].u_data_ram.en}),
    .data_we           ({u_wr.g_data_row[1].u_data_ram.we, u_wr.g_data_row[0].u_data_ram.we}),
    .data_addr         (u_wr.data_addr),
    .slot_free_valid   (slot_free_valid),
    .slot_free_index   (slot_free_index),
    .csr_exe_fw_req    (csr_exe_fw_req),
    .exe_csr_fw_done   (exe_csr_fw_done),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awatop      (m_axi_awatop),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .exe_pack_rsp_valid(exe_pack_rsp_valid),
    .exe_pack_rsp_ready(exe_pack_rsp_ready),
    .exe_pack_rsp_hdr  (exe_pack_rsp_hdr),
    .exe_pack_rsp_data (exe_pack_rsp_data),
    .dec_valid         (dec_valid),
    .dec_status        (dec_status),
    .dec_write         (dec_write),
    .dec_atomic        (dec_atomic),
    .evt_denied        (exe_evt_denied),
    .evt_nowin         (exe_evt_nowin),
    .evt_dstmis        (exe_evt_dstmis),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_rresp       (m_axi_rresp)
);

// ----------------------------------------------------------------------------
// Write order from arrival to the AW port, slot ownership
// ----------------------------------------------------------------------------
module dsl_ib_exe_unit_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         unpk_exe_valid,
    input logic [  9:0] arr_src,
    input logic [  6:0] arr_slot,
    input logic         slot_free_valid,
    input logic [  6:0] slot_free_index,
    input logic         exe_crd_free,
    input logic         fresh_active,
    input logic [  6:0] fresh_index,
    input logic [  7:0] ring_count,
    input logic         aw_push,
    input logic [  6:0] aw_push_slot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready
);

  localparam int SLOTS = 128;
  localparam int SOURCES = 1024;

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

  // ==========================================================================
  // Slots held from arrival to release
  // ==========================================================================
  logic [SLOTS-1:0] held_q;
  int               credits_q;
  int               held_count;
  int               fresh_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      credits_q <= 0;
    end else begin
      if (slot_free_valid) begin
        held_q[slot_free_index] <= 1'b0;
      end
      if (unpk_exe_valid) begin
        held_q[arr_slot] <= 1'b1;
      end
      credits_q <= credits_q + int'(unpk_exe_valid) - int'(exe_crd_free);
    end
  end

  assign held_count  = $countones(held_q);
  assign fresh_count = fresh_active ? SLOTS - int'(fresh_index) : 0;

  assert property (@(posedge clk) disable iff (!checking) unpk_exe_valid |-> !held_q[arr_slot])
  else $error("ib_exe: slot %0d taken while held", arr_slot);

  assert property (@(posedge clk) disable iff (!checking)
                   slot_free_valid |-> held_q[slot_free_index])
  else $error("ib_exe: slot %0d released while not held", slot_free_index);

  assert property (@(posedge clk) disable iff (!checking)
                   fresh_count + int'(ring_count) + held_count == SLOTS)
  else
    $error(
        "ib_exe: %0d fresh, %0d queued and %0d held slots",
        fresh_count,
        ring_count,
        held_count
    );

  assert property (@(posedge clk) disable iff (!checking)
                   credits_q == held_count + int'(exe_crd_free))
  else $error("ib_exe: %0d credits out for %0d held slots", credits_q, held_count);

  // ==========================================================================
  // Writes of one source at the AW port in arrival order
  // ==========================================================================
  // Every arrival takes the next sequence number. An AW must carry a later
  // number than the last AW of its source, so none is reordered or repeated.
  longint unsigned next_seq;
  longint unsigned seq_of_slot   [SLOTS];
  int unsigned     src_of_slot   [SLOTS];
  longint unsigned aw_seq_q      [$];
  int unsigned     aw_src_q      [$];
  longint unsigned last_seq      [SOURCES];
  logic            last_valid    [SOURCES];
  logic            aw_in_order;
  wire             aw_fire = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq <= 0;
      aw_seq_q.delete();
      aw_src_q.delete();
      for (int s = 0; s < SOURCES; s++) begin
        last_valid[s] <= 1'b0;
      end
    end else begin
      if (unpk_exe_valid) begin
        seq_of_slot[arr_slot] <= next_seq;
        src_of_slot[arr_slot] <= int'(arr_src);
        next_seq              <= next_seq + 1;
      end
      if (aw_fire && aw_seq_q.size() != 0) begin
        last_seq[aw_src_q[0]]   <= aw_seq_q[0];
        last_valid[aw_src_q[0]] <= 1'b1;
        void'(aw_seq_q.pop_front());
        void'(aw_src_q.pop_front());
      end
      if (aw_push) begin
        aw_seq_q.push_back(seq_of_slot[aw_push_slot]);
        aw_src_q.push_back(src_of_slot[aw_push_slot]);
      end
    end
  end

  always_comb begin
    aw_in_order = 1'b0;
    if (aw_seq_q.size() != 0) begin
      aw_in_order = !last_valid[aw_src_q[0]] || (aw_seq_q[0] > last_seq[aw_src_q[0]]);
    end
  end

  assert property (@(posedge clk) disable iff (!checking) aw_fire |-> aw_in_order)
  else $error("ib_exe: AW out of arrival order within its source");

endmodule

bind dsl_ib_exe dsl_ib_exe_unit_chk u_dsl_ib_exe_unit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .unpk_exe_valid (unpk_exe_valid),
    .arr_src        (unpk_exe_hdr[31:22]),
    .arr_slot       (arr_slot),
    .slot_free_valid(slot_free_valid),
    .slot_free_index(slot_free_index),
    .exe_crd_free   (exe_crd_free),
    .fresh_active   (u_slot_free.init_active_q),
    .fresh_index    (u_slot_free.init_index_q),
    .ring_count     (u_slot_free.ring_count),
    .aw_push        (i1_any_write),
    .aw_push_slot   (i1_slot_q),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready)
);
