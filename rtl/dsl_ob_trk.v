// ============================================================================
// dsl_ob_trk.v : outbound tracker, tags, ordering and responses
// ============================================================================

module dsl_ob_trk (
    input wire clk,
    input wire rst_n,

    // Configuration and link
    input wire [ 9:0] cfg_node_id,
    input wire        cfg_id_set,
    input wire [23:0] cfg_tmo_tick,
    input wire [23:0] cfg_abort_bound,
    input wire [15:0] cfg_quarantine,
    input wire        lnk_up,
    input wire        lnk_loss,

    // Read pieces from ob_axi
    input  wire        axi_trk_rd_valid,
    output wire        axi_trk_rd_ready,
    input  wire [ 7:0] axi_trk_rd_id,
    input  wire [ 9:0] axi_trk_rd_dst,
    input  wire [47:0] axi_trk_rd_addr,
    input  wire [ 7:0] axi_trk_rd_nbm1,
    input  wire [ 1:0] axi_trk_rd_err,
    input  wire        axi_trk_rd_last,
    input  wire [ 7:0] axi_trk_rd_beat_addr,
    input  wire [ 2:0] axi_trk_rd_size,
    input  wire [ 7:0] axi_trk_rd_beats_m1,
    input  wire [ 7:0] axi_trk_rd_wrap_mask,
    input  wire [ 2:0] axi_trk_rd_prot,
    input  wire [ 3:0] axi_trk_rd_cache,
    input  wire [ 3:0] axi_trk_rd_qos,

    // Write and atomic pieces from ob_axi
    input  wire        axi_trk_wr_valid,
    output wire        axi_trk_wr_ready,
    input  wire        axi_trk_wr_atomic,
    input  wire [ 7:0] axi_trk_wr_id,
    input  wire [ 9:0] axi_trk_wr_dst,
    input  wire [47:0] axi_trk_wr_addr,
    input  wire [ 7:0] axi_trk_wr_nbm1,
    input  wire        axi_trk_wr_full,
    input  wire [ 5:0] axi_trk_wr_line,
    input  wire [ 1:0] axi_trk_wr_err,
    input  wire        axi_trk_wr_last,
    input  wire [ 7:0] axi_trk_wr_beat_addr,
    input  wire [ 2:0] axi_trk_wr_size,
    input  wire [ 7:0] axi_trk_wr_beats_m1,
    input  wire [ 7:0] axi_trk_wr_wrap_mask,
    input  wire [ 5:0] axi_trk_wr_atop,
    input  wire [ 2:0] axi_trk_wr_prot,
    input  wire [ 3:0] axi_trk_wr_cache,
    input  wire [ 3:0] axi_trk_wr_qos,

    // Write line release
    output wire       trk_axi_line_free,
    output wire [5:0] trk_axi_line_idx,

    // R and B to ob_axi
    output wire          trk_axi_r_valid,
    input  wire          trk_axi_r_ready,
    output wire [   7:0] trk_axi_r_id,
    output wire [1023:0] trk_axi_r_data,
    output wire [   1:0] trk_axi_r_resp,
    output wire          trk_axi_r_last,
    output wire          trk_axi_b_valid,
    input  wire          trk_axi_b_ready,
    output wire [   7:0] trk_axi_b_id,
    output wire [   1:0] trk_axi_b_resp,

    // Requests to tx_pack
    output wire         trk_pack_req_valid,
    input  wire         trk_pack_req_ready,
    output wire [127:0] trk_pack_req_hdr,
    output wire [  5:0] trk_pack_req_line,
    input  wire         pack_trk_start,
    input  wire         pack_trk_start_write,
    input  wire [  7:0] pack_trk_start_tag,
    input  wire         pack_trk_drop,
    input  wire         pack_trk_drop_write,
    input  wire [  7:0] pack_trk_drop_tag,

    // Responses from rx_unpk
    input wire          unpk_trk_valid,
    input wire [  63:0] unpk_trk_hdr,
    input wire [2047:0] unpk_trk_data,

    // Credits and events
    output wire trk_crd_free,
    output wire trk_evt_stale,
    output wire trk_evt_timeout,
    output wire trk_evt_abort
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Piece fields
  // --------------------------------------------------------------------------
  localparam integer PC_QOS_LSB = 0;
  localparam integer PC_CACHE_LSB = PC_QOS_LSB + 4;
  localparam integer PC_PROT_LSB = PC_CACHE_LSB + 4;
  localparam integer PC_ATOP_LSB = PC_PROT_LSB + 3;
  localparam integer PC_WRAP_LSB = PC_ATOP_LSB + AXI_ATOP_W;
  localparam integer PC_BEATS_LSB = PC_WRAP_LSB + 8;
  localparam integer PC_SIZE_LSB = PC_BEATS_LSB + 8;
  localparam integer PC_BADDR_LSB = PC_SIZE_LSB + 3;
  localparam integer PC_LAST = PC_BADDR_LSB + 8;
  localparam integer PC_ERR_LSB = PC_LAST + 1;
  localparam integer PC_LINE_LSB = PC_ERR_LSB + 2;
  localparam integer PC_FULL = PC_LINE_LSB + OWL_IDX_W;
  localparam integer PC_NBM1_LSB = PC_FULL + 1;
  localparam integer PC_ADDR_LSB = PC_NBM1_LSB + 8;
  localparam integer PC_DST_LSB = PC_ADDR_LSB + ADDR_W;
  localparam integer PC_ID_LSB = PC_DST_LSB + NODE_W;
  localparam integer PC_ATOMIC = PC_ID_LSB + AXI_SID_W;
  localparam integer PC_WRITE = PC_ATOMIC + 1;
  localparam integer PC_W = PC_WRITE + 1;

  localparam integer NQ_W = 6;
  localparam integer HDR_KEEP_W = REQ_HDR_W - TAG_W - GEN_W;
  localparam [QLEN_W-1:0] RD_LEN = 6'd2;
  localparam [QLEN_W-1:0] HDR_LEN = REQ_HDR_QUANTA[QLEN_W-1:0];
  localparam [QLEN_W-1:0] WRP_EXTRA = HDR_LEN + REQ_MASK_QUANTA[QLEN_W-1:0];

  localparam integer RD_W = PC_W - 2 - 1 - OWL_IDX_W - AXI_ATOP_W;
  localparam integer RD_LOW_W = PC_ATOP_LSB;
  localparam integer RD_MID_W = PC_LINE_LSB - PC_WRAP_LSB;
  localparam integer WR_W = PC_W - 1;
  localparam integer RD_ID_LSB = RD_W - AXI_SID_W;
  localparam [TAG_W:0] ALL_TAGS = NUM_RTAGS[TAG_W:0];
  localparam [TAG_W:0] ATOMIC_RTAGS = 9'd4;

  // --------------------------------------------------------------------------
  // Stage 1: input slices
  // --------------------------------------------------------------------------
  wire [RD_W-1:0] rd_in;
  wire            rd_valid;
  wire            rd_ready;
  wire [RD_W-1:0] rd;
  wire [WR_W-1:0] wr_in;
  wire            wr_valid;
  wire            wr_ready;
  wire [WR_W-1:0] wr;

  assign rd_in = {
    axi_trk_rd_id,
    axi_trk_rd_dst,
    axi_trk_rd_addr,
    axi_trk_rd_nbm1,
    axi_trk_rd_err,
    axi_trk_rd_last,
    axi_trk_rd_beat_addr,
    axi_trk_rd_size,
    axi_trk_rd_beats_m1,
    axi_trk_rd_wrap_mask,
    axi_trk_rd_prot,
    axi_trk_rd_cache,
    axi_trk_rd_qos
  };

  assign wr_in = {
    axi_trk_wr_atomic,
    axi_trk_wr_id,
    axi_trk_wr_dst,
    axi_trk_wr_addr,
    axi_trk_wr_nbm1,
    axi_trk_wr_full,
    axi_trk_wr_line,
    axi_trk_wr_err,
    axi_trk_wr_last,
    axi_trk_wr_beat_addr,
    axi_trk_wr_size,
    axi_trk_wr_beats_m1,
    axi_trk_wr_wrap_mask,
    axi_trk_wr_atop,
    axi_trk_wr_prot,
    axi_trk_wr_cache,
    axi_trk_wr_qos
  };

  dsl_reg_slice #(
      .WIDTH(RD_W)
  ) u_rd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_trk_rd_valid),
      .in_ready (axi_trk_rd_ready),
      .in_data  (rd_in),
      .out_valid(rd_valid),
      .out_ready(rd_ready),
      .out_data (rd)
  );

  dsl_reg_slice #(
      .WIDTH(WR_W)
  ) u_wr_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_trk_wr_valid),
      .in_ready (axi_trk_wr_ready),
      .in_data  (wr_in),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_data (wr)
  );

  // --------------------------------------------------------------------------
  // Admission by tag credits
  // --------------------------------------------------------------------------
  // A piece enters allocation only when a tag of each kind it needs is free
  // and not promised to a piece ahead of it, so a stalled R or B channel,
  // which holds its own tags, never parks a piece of the other kind in the
  // allocation stage. Plain reads leave the last four read tags to data
  // atomics, so an atomic never waits behind reads either. While reads are
  // held at those four, the read tag table moves a ready quarantined tag to
  // its free ring, so the quarantined tags behind it are still credited.
  reg  [ TAG_W:0] rcredit_q;
  reg  [ TAG_W:0] wcredit_q;
  reg             prefer_write_q;
  reg             boot_done_q;
  wire            r_avail_free;
  wire            r_avail_quar;
  wire            w_avail_free;
  wire            w_avail_quar;

  // Nothing is admitted during the reset quarantine
  wire            rd_open = rd_valid & boot_done_q;
  wire            wr_open = wr_valid & boot_done_q;
  wire            wr_atomic = wr[WR_W-1];
  wire            wr_needs_r = wr_atomic & wr[PC_ATOP_LSB+5];
  reg             rd_credit_q;
  reg             r_any_q;
  reg             w_any_q;
  wire [ TAG_W:0] rcredit_next;
  wire [ TAG_W:0] wcredit_next;
  wire            rd_ok = rd_open & rd_credit_q;
  wire            wr_ok = wr_open & w_any_q & (~wr_needs_r | r_any_q);
  wire            pick_write = wr_ok & (~rd_ok | prefer_write_q);
  wire            s1_valid;
  wire            s1_ready;
  wire [PC_W-1:0] s1;
  wire            s1_take;

  assign s1_valid = rd_ok | wr_ok;
  assign s1_take = s1_valid & s1_ready;
  assign rd_ready = s1_ready & rd_ok & ~pick_write;
  assign wr_ready = s1_ready & pick_write;

  // Reads carry no write-only fields, which are zero in the merged piece
  assign s1 = pick_write ? {1'b1, wr} : {
    2'b00,
    rd[RD_W-1:RD_LOW_W+RD_MID_W],
    1'b0,
    {OWL_IDX_W{1'b0}},
    rd[RD_LOW_W+RD_MID_W-1:RD_LOW_W],
    {AXI_ATOP_W{1'b0}},
    rd[RD_LOW_W-1:0]
  };

  // The credit tests are registered with the counts, so the piece choice and
  // the ID sent to the tag tables' tail read start at flops
  assign rcredit_next = rcredit_q - {{TAG_W{1'b0}}, s1_take & (~pick_write | wr_needs_r)} +
      {{TAG_W{1'b0}}, r_avail_free} + {{TAG_W{1'b0}}, r_avail_quar};
  assign wcredit_next = wcredit_q - {{TAG_W{1'b0}}, s1_take & pick_write} +
      {{TAG_W{1'b0}}, w_avail_free} + {{TAG_W{1'b0}}, w_avail_quar};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcredit_q      <= ALL_TAGS;
      wcredit_q      <= ALL_TAGS;
      rd_credit_q    <= 1'b1;
      r_any_q        <= 1'b1;
      w_any_q        <= 1'b1;
      prefer_write_q <= 1'b0;
    end else begin
      rcredit_q <= rcredit_next;
      wcredit_q <= wcredit_next;
      rd_credit_q <= (rcredit_next > ATOMIC_RTAGS);
      r_any_q <= (rcredit_next != 0);
      w_any_q <= (wcredit_next != 0);
      if (s1_take) begin
        prefer_write_q <= ~pick_write;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset quarantine
  // --------------------------------------------------------------------------
  // A peer may still answer a request of the session before the reset, so
  // every tag stays quarantined until QUARANTINE cycles have passed. The live
  // register is compared, so software can lengthen the wait before it ends.
  reg [15:0] boot_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_cnt_q  <= 16'd0;
      boot_done_q <= 1'b0;
    end else if (!boot_done_q) begin
      boot_cnt_q  <= boot_cnt_q + 16'd1;
      boot_done_q <= (boot_cnt_q >= cfg_quarantine);
    end
  end

  // --------------------------------------------------------------------------
  // Header build
  // --------------------------------------------------------------------------
  wire                  s1_write = s1[PC_WRITE];
  wire                  s1_atomic = s1[PC_ATOMIC];
  wire [AXI_ATOP_W-1:0] s1_atop = s1[PC_ATOP_LSB+:AXI_ATOP_W];
  wire [    ADDR_W-1:0] s1_addr = s1[PC_ADDR_LSB+:ADDR_W];
  wire [           7:0] s1_nbm1 = s1[PC_NBM1_LSB+:8];
  // Atomic data covers its whole container, which AtomicCompare may address
  // at its upper half, so the span starts at the container base
  wire [           2:0] s1_size = s1[PC_SIZE_LSB+:3];
  wire [           2:0] s1_lane_keep = s1_atomic ? ~((3'd1 << s1_size) - 3'd1) : 3'b111;
  wire [           2:0] s1_lane = s1_addr[2:0] & s1_lane_keep;
  // Low bits of the span are the byte offset in the last quantum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           8:0] s1_span = {1'b0, s1_nbm1} + {6'd0, s1_lane} + 9'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      NQ_W-1:0] s1_nq = s1_span[8:3];
  reg  [  MQ_OPC_W-1:0] s1_opc;
  reg  [    QLEN_W-1:0] s1_len;
  wire [HDR_KEEP_W-1:0] s1_hdr;

  // Data-returning atomics (AtomicLoad, AtomicSwap, AtomicCompare) have AWATOP[5] set
  wire                  s1_needs_r = ~s1_write | (s1_atomic & s1_atop[5]);
  wire                  s1_needs_w = s1_write;

  always @(*) begin
    if (!s1_write) begin
      s1_opc = OPC_RD;
      s1_len = RD_LEN;
    end else if (s1_atomic) begin
      s1_opc = OPC_ATM;
      s1_len = HDR_LEN + s1_nq;
    end else if (s1[PC_FULL]) begin
      s1_opc = OPC_WR;
      s1_len = HDR_LEN + s1_nq;
    end else begin
      s1_opc = OPC_WRP;
      s1_len = WRP_EXTRA + s1_nq;
    end
  end

  // Everything but tag and generation, which are inserted at the output
  assign s1_hdr = {
    8'd0,
    s1[PC_QOS_LSB+:4],
    s1[PC_CACHE_LSB+:4],
    s1_addr,
    s1[PC_PROT_LSB+:3],
    s1[PC_SIZE_LSB+:3],
    (s1_atomic ? s1_atop : {AXI_ATOP_W{1'b0}}),
    s1_nbm1,
    cfg_node_id,
    s1[PC_DST_LSB+:NODE_W],
    s1_len,
    s1_opc
  };

  // --------------------------------------------------------------------------
  // Stage 2: tag allocation
  // --------------------------------------------------------------------------
  reg                   s2_valid_q;
  reg                   s2_land_q;
  reg                   s2_held_q;
  reg  [HDR_KEEP_W-1:0] s2_hdr_q;
  reg  [ OWL_IDX_W-1:0] s2_line_q;
  reg                   s2_write_q;
  reg                   s2_needs_r_q;
  reg                   s2_needs_w_q;
  reg  [           1:0] s2_err_q;
  reg  [ AXI_SID_W-1:0] s2_id_q;
  reg  [    NODE_W-1:0] s2_dst_q;
  reg  [           7:0] s2_beat_addr_q;
  reg  [           2:0] s2_size_q;
  reg  [           7:0] s2_beats_m1_q;
  reg  [           7:0] s2_wrap_mask_q;
  reg                   s2_last_q;
  reg  [     TAG_W-1:0] s2_tag_q;
  reg  [     GEN_W-1:0] s2_gen_q;
  reg                   lnk_up_q;
  reg                   id_set_q;

  wire                  r_alloc_valid;
  wire                  r_info_ready;
  wire [     TAG_W-1:0] r_alloc_tag;
  wire [     GEN_W-1:0] r_alloc_gen;
  wire                  w_alloc_valid;
  wire [     TAG_W-1:0] w_alloc_tag;
  wire [     GEN_W-1:0] w_alloc_gen;

  wire                  s2_want;
  wire                  s2_tags_ok;
  wire                  s2_take;
  wire                  s2_local;
  wire                  s2_local_fire;
  wire                  s2_req_move;
  wire                  s2_fire;
  wire                  local_ready;
  wire [           1:0] s2_local_status;

  reg                   req_valid_q;
  reg  [ REQ_HDR_W-1:0] req_hdr_q;
  reg  [ OWL_IDX_W-1:0] req_line_q;
  wire                  req_load;
  wire                  req_stale;
  wire                  req_drop;

  // The tags are taken as soon as the piece may take them, decided from
  // registers of this partition only. The tag tables decide the same take
  // from the same signals. A piece whose request register is still occupied
  // keeps its tags here until the register loads.
  // The link state is taken each cycle until the tags are taken, and the
  // piece fails locally if the link is down then.
  // A local failure waits while a stale request is dropped, which uses the
  // line release port.
  assign s2_local = ~s2_held_q & ((s2_err_q != 2'd0) | ~lnk_up_q | ~id_set_q);
  assign s2_want = s2_valid_q & ~s2_held_q & (~s2_local | (local_ready & ~req_stale)) &
      (~s2_needs_r_q | r_info_ready);
  assign s2_tags_ok = (~s2_needs_r_q | r_alloc_valid) & (~s2_needs_w_q | w_alloc_valid);
  assign s2_take = s2_want & s2_tags_ok;
  assign s2_local_fire = s2_take & s2_local;
  assign req_load = ~req_valid_q | trk_pack_req_ready | req_drop;
  assign s2_req_move = s2_valid_q & ~s2_local & (s2_take | s2_held_q) & req_load;
  assign s2_fire = s2_local_fire | s2_req_move;
  assign s2_local_status = (s2_err_q != 2'd0) ? s2_err_q : AXI_RESP_SLVERR;
  assign s1_ready = ~s2_valid_q | s2_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_land_q  <= 1'b0;
      s2_held_q  <= 1'b0;
      lnk_up_q   <= 1'b0;
      id_set_q   <= 1'b0;
    end else begin
      lnk_up_q <= lnk_up;
      id_set_q <= cfg_id_set;
      if (s1_ready) begin
        s2_valid_q <= s1_valid;
      end
      s2_land_q <= s1_valid & s1_ready;
      s2_held_q <= s2_valid_q & ~s2_fire & (s2_held_q | s2_take);
    end
  end

  always @(posedge clk) begin
    if (s1_ready && s1_valid) begin
      s2_hdr_q       <= s1_hdr;
      s2_line_q      <= s1[PC_LINE_LSB+:OWL_IDX_W];
      s2_write_q     <= s1_write;
      s2_needs_r_q   <= s1_needs_r;
      s2_needs_w_q   <= s1_needs_w;
      s2_err_q       <= s1[PC_ERR_LSB+:2];
      s2_id_q        <= s1[PC_ID_LSB+:AXI_SID_W];
      s2_dst_q       <= s1[PC_DST_LSB+:NODE_W];
      s2_beat_addr_q <= s1[PC_BADDR_LSB+:8];
      s2_size_q      <= s1[PC_SIZE_LSB+:3];
      s2_beats_m1_q  <= s1[PC_BEATS_LSB+:8];
      s2_wrap_mask_q <= s1[PC_WRAP_LSB+:8];
      s2_last_q      <= s1[PC_LAST];
    end
  end

  // Request tag. Data atomics carry the read tag, AtomicStore the write tag.
  wire [TAG_W-1:0] take_tag = s2_needs_r_q ? r_alloc_tag : w_alloc_tag;
  wire [GEN_W-1:0] take_gen = s2_needs_r_q ? r_alloc_gen : w_alloc_gen;
  wire [TAG_W-1:0] req_tag = s2_held_q ? s2_tag_q : take_tag;
  wire [GEN_W-1:0] req_gen = s2_held_q ? s2_gen_q : take_gen;

  always @(posedge clk) begin
    if (s2_take) begin
      s2_tag_q <= take_tag;
      s2_gen_q <= take_gen;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: request register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= s2_req_move;
    end
  end

  always @(posedge clk) begin
    if (s2_req_move) begin
      req_hdr_q  <= {s2_hdr_q[HDR_KEEP_W-1:RQ_TAG_LSB], req_gen, req_tag, s2_hdr_q[RQ_TAG_LSB-1:0]};
      req_line_q <= s2_line_q;
    end
  end

  assign trk_pack_req_valid = req_valid_q;
  assign trk_pack_req_hdr   = req_hdr_q;
  assign trk_pack_req_line  = req_line_q;

  // --------------------------------------------------------------------------
  // Stale request drop
  // --------------------------------------------------------------------------
  // A request still here after a loss, or a held piece that reaches the
  // register after it, belongs to the lost session. The packer takes nothing
  // while the link is down and its flush never sees this register, so the
  // request is dropped here, in a cycle without a packer drop. Its tag then
  // completes with SLVERR through the drop queue like the packer's drops,
  // and a data atomic's write tag with it.
  wire [ MQ_OPC_W-1:0] req_opc = req_hdr_q[MQ_OPC_LSB+:MQ_OPC_W];
  wire                 req_read_tag = (req_opc == OPC_RD) |
      ((req_opc == OPC_ATM) & req_hdr_q[RQ_ATOP_LSB+5]);
  wire                 drop_valid;
  wire                 drop_write;
  wire [    TAG_W-1:0] drop_tag;

  assign req_stale  = req_valid_q & ~lnk_up_q;
  assign req_drop   = req_stale & ~trk_pack_req_ready & ~pack_trk_drop;
  assign drop_valid = pack_trk_drop | req_drop;
  assign drop_write = req_drop ? ~req_read_tag : pack_trk_drop_write;
  assign drop_tag   = req_drop ? req_hdr_q[RQ_TAG_LSB+:TAG_W] : pack_trk_drop_tag;

  // Line release of a write that fails locally with the link down, or of a
  // dropped stale request that carries a line
  reg                 line_free_q;
  reg [OWL_IDX_W-1:0] line_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_free_q <= 1'b0;
      line_idx_q  <= {OWL_IDX_W{1'b0}};
    end else begin
      line_free_q <= (s2_local_fire & s2_write_q & (s2_err_q == 2'd0)) |
          (req_drop & (req_opc != OPC_RD));
      if (s2_local_fire) begin
        line_idx_q <= s2_line_q;
      end else if (req_drop) begin
        line_idx_q <= req_line_q;
      end
    end
  end

  assign trk_axi_line_free = line_free_q;
  assign trk_axi_line_idx  = line_idx_q;

  // --------------------------------------------------------------------------
  // Timeout tick
  // --------------------------------------------------------------------------
  reg [23:0] tick_limit_q;
  reg [23:0] tick_cnt_q;
  reg        tick_q;
  reg        tmo_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_limit_q <= 24'd0;
      tick_cnt_q   <= 24'd0;
      tick_q       <= 1'b0;
      tmo_enable_q <= 1'b0;
    end else begin
      tick_limit_q <= cfg_tmo_tick - 24'd1;
      tmo_enable_q <= (cfg_tmo_tick != 24'd0);
      if (!tmo_enable_q || (tick_cnt_q >= tick_limit_q)) begin
        tick_cnt_q <= 24'd0;
      end else begin
        tick_cnt_q <= tick_cnt_q + 24'd1;
      end
      tick_q <= tmo_enable_q & (tick_cnt_q >= tick_limit_q);
    end
  end

  // --------------------------------------------------------------------------
  // Quarantine tick
  // --------------------------------------------------------------------------
  reg [15:0] quar_limit_q;
  reg [15:0] quar_cnt_q;
  reg        quar_tick_q;
  reg        quar_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quar_limit_q  <= 16'd0;
      quar_cnt_q    <= 16'd0;
      quar_tick_q   <= 1'b0;
      quar_enable_q <= 1'b0;
    end else begin
      quar_limit_q  <= cfg_quarantine - 16'd1;
      quar_enable_q <= (cfg_quarantine != 16'd0);
      if (!quar_enable_q || (quar_cnt_q >= quar_limit_q)) begin
        quar_cnt_q <= 16'd0;
      end else begin
        quar_cnt_q <= quar_cnt_q + 16'd1;
      end
      quar_tick_q <= quar_enable_q & (quar_cnt_q >= quar_limit_q);
    end
  end

  // --------------------------------------------------------------------------
  // Abort epochs
  // --------------------------------------------------------------------------
  wire       abort_mark_valid;
  wire       abort_mark_epoch;
  wire [1:0] abort_flush;
  wire [1:0] rtags_marked;
  wire [1:0] wtags_marked;

  dsl_ob_trk_abort u_abort (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_abort_bound(cfg_abort_bound),
      .lnk_loss       (lnk_loss),
      .rtags_marked   (rtags_marked),
      .wtags_marked   (wtags_marked),
      .mark_valid     (abort_mark_valid),
      .mark_epoch     (abort_mark_epoch),
      .flush          (abort_flush)
  );

  // --------------------------------------------------------------------------
  // Tag tables
  // --------------------------------------------------------------------------
  wire                 r_alloc_fire = s2_take & s2_needs_r_q;
  wire                 w_alloc_fire = s2_take & s2_needs_w_q;

  wire [    GEN_W-1:0] rlook_gen;
  wire [   NODE_W-1:0] rlook_src;
  wire                 rlook_atomic;
  wire [    TAG_W-1:0] rlook_pair;
  wire [    GEN_W-1:0] wlook_gen;
  wire [   NODE_W-1:0] wlook_src;
  // Only read tags hold lines, and the write class keeps no pairing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          8:0] wlook_extra;
  /* verilator lint_on UNUSEDSIGNAL */
  // The tag tables pick the ID for their tail read from the slice outputs
  // by the rule of the piece choice, so no ID runs through the fan-out of
  // the slice multiplexer to a tag partition
  wire [AXI_SID_W-1:0] pre_rd_id = rd[RD_ID_LSB+:AXI_SID_W];
  wire [AXI_SID_W-1:0] pre_wr_id = wr[PC_ID_LSB+:AXI_SID_W];
  wire                 rcmp_valid;
  wire [    TAG_W-1:0] rcmp_tag;
  wire                 wcmp_valid;
  wire [    TAG_W-1:0] wcmp_tag;
  wire [          1:0] cmp_status;
  wire                 cmp_quar;
  wire                 rtmo_abort;
  wire                 wtmo_abort;

  wire                 rdlv_valid;
  wire [    TAG_W-1:0] rdlv_tag;
  wire                 rdlv_ready;
  wire [          1:0] rdlv_status;
  wire                 rret_valid;
  wire [    TAG_W-1:0] rret_tag;
  wire [AXI_SID_W-1:0] rret_id;
  wire                 rfree_valid;
  wire [    TAG_W-1:0] rfree_tag;
  wire                 rtmo_valid;
  wire [    TAG_W-1:0] rtmo_tag;

  wire                 wdlv_valid;
  wire [    TAG_W-1:0] wdlv_tag;
  wire                 wdlv_ready;
  wire [          1:0] wdlv_status;
  wire                 wret_valid;
  wire [    TAG_W-1:0] wret_tag;
  wire [AXI_SID_W-1:0] wret_id;
  wire                 wfree_valid;
  wire [    TAG_W-1:0] wfree_tag;
  wire                 wtmo_valid;
  wire [    TAG_W-1:0] wtmo_tag;

  wire                 drop_head_valid;
  wire [    TAG_W-1:0] drop_head_tag;
  wire                 line_wr_valid;
  wire [    TAG_W-1:0] line_wr_tag;

  dsl_ob_trk_tags u_rtags (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (r_alloc_valid),
      .alloc_tag       (r_alloc_tag),
      .alloc_gen       (r_alloc_gen),
      .alloc_wait      (s2_valid_q & ~s2_held_q & s2_needs_r_q),
      .alloc_want      (s2_want & s2_needs_r_q),
      .alloc_peer_need (s2_needs_w_q),
      .alloc_peer_valid(w_alloc_valid),
      .alloc_id        (s2_id_q),
      .alloc_src       (s2_dst_q),
      .alloc_extra     ({s2_needs_w_q, w_alloc_tag}),
      .pre_land        (s2_land_q),
      .pre_rd_ok       (rd_ok),
      .pre_rd_id       (pre_rd_id),
      .pre_wr_ok       (wr_ok),
      .pre_wr_id       (pre_wr_id),
      .pre_prefer_write(prefer_write_q),
      .rsp_valid       (unpk_trk_valid),
      .rsp_tag         (unpk_trk_hdr[RS_TAG_LSB+:TAG_W]),
      .drop_valid      (drop_head_valid),
      .drop_tag        (drop_head_tag),
      .look_gen        (rlook_gen),
      .look_src        (rlook_src),
      .look_extra      ({rlook_atomic, rlook_pair}),
      .cmp_valid       (rcmp_valid),
      .cmp_tag         (rcmp_tag),
      .cmp_status      (cmp_status),
      .cmp_quar        (cmp_quar),
      .dlv_valid       (rdlv_valid),
      .dlv_tag         (rdlv_tag),
      .dlv_status      (rdlv_status),
      .dlv_ready       (rdlv_ready),
      .ret_valid       (rret_valid),
      .ret_tag         (rret_tag),
      .ret_id          (rret_id),
      .free_valid      (rfree_valid),
      .free_tag        (rfree_tag),
      .avail_free      (r_avail_free),
      .avail_quar      (r_avail_quar),
      .start_valid     (pack_trk_start),
      .start_write     (pack_trk_start_write),
      .start_tag       (pack_trk_start_tag),
      .tmo_enable      (tmo_enable_q),
      .tmo_tick        (tick_q),
      .tmo_valid       (rtmo_valid),
      .tmo_tag         (rtmo_tag),
      .tmo_abort       (rtmo_abort),
      .tmo_peer_valid  (1'b0),
      .quar_enable     (quar_enable_q),
      .quar_tick       (quar_tick_q),
      .quar_return     (~rd_credit_q),
      .mark_valid      (abort_mark_valid),
      .mark_epoch      (abort_mark_epoch),
      .flush           (abort_flush),
      .marked          (rtags_marked)
  );

  dsl_ob_trk_tags #(
      .WRITE_TAGS(1)
  ) u_wtags (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (w_alloc_valid),
      .alloc_tag       (w_alloc_tag),
      .alloc_gen       (w_alloc_gen),
      .alloc_wait      (s2_valid_q & ~s2_held_q & s2_needs_w_q),
      .alloc_want      (s2_want & s2_needs_w_q),
      .alloc_peer_need (s2_needs_r_q),
      .alloc_peer_valid(r_alloc_valid),
      .alloc_id        (s2_id_q),
      .alloc_src       (s2_dst_q),
      .alloc_extra     (9'd0),
      .pre_land        (s2_land_q),
      .pre_rd_ok       (rd_ok),
      .pre_rd_id       (pre_rd_id),
      .pre_wr_ok       (wr_ok),
      .pre_wr_id       (pre_wr_id),
      .pre_prefer_write(prefer_write_q),
      .rsp_valid       (unpk_trk_valid),
      .rsp_tag         (unpk_trk_hdr[RS_TAG_LSB+:TAG_W]),
      .drop_valid      (drop_head_valid),
      .drop_tag        (drop_head_tag),
      .look_gen        (wlook_gen),
      .look_src        (wlook_src),
      .look_extra      (wlook_extra),
      .cmp_valid       (wcmp_valid),
      .cmp_tag         (wcmp_tag),
      .cmp_status      (cmp_status),
      .cmp_quar        (cmp_quar),
      .dlv_valid       (wdlv_valid),
      .dlv_tag         (wdlv_tag),
      .dlv_status      (wdlv_status),
      .dlv_ready       (wdlv_ready),
      .ret_valid       (wret_valid),
      .ret_tag         (wret_tag),
      .ret_id          (wret_id),
      .free_valid      (wfree_valid),
      .free_tag        (wfree_tag),
      .avail_free      (w_avail_free),
      .avail_quar      (w_avail_quar),
      .start_valid     (pack_trk_start),
      .start_write     (pack_trk_start_write),
      .start_tag       (pack_trk_start_tag),
      .tmo_enable      (tmo_enable_q),
      .tmo_tick        (tick_q),
      .tmo_valid       (wtmo_valid),
      .tmo_tag         (wtmo_tag),
      .tmo_abort       (wtmo_abort),
      .tmo_peer_valid  (rtmo_valid),
      .quar_enable     (quar_enable_q),
      .quar_tick       (quar_tick_q),
      .quar_return     (1'b0),
      .mark_valid      (abort_mark_valid),
      .mark_epoch      (abort_mark_epoch),
      .flush           (abort_flush),
      .marked          (wtags_marked)
  );

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  dsl_ob_trk_cmp u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_valid      (unpk_trk_valid),
      .rsp_hdr        (unpk_trk_hdr),
      .drop_valid     (drop_valid),
      .drop_write     (drop_write),
      .drop_tag       (drop_tag),
      .local_valid    (s2_local_fire),
      .local_ready    (local_ready),
      .local_rvalid   (s2_needs_r_q),
      .local_rtag     (r_alloc_tag),
      .local_wvalid   (s2_needs_w_q),
      .local_wtag     (w_alloc_tag),
      .local_status   (s2_local_status),
      .rtmo_valid     (rtmo_valid),
      .rtmo_tag       (rtmo_tag),
      .rtmo_abort     (rtmo_abort),
      .wtmo_valid     (wtmo_valid),
      .wtmo_tag       (wtmo_tag),
      .wtmo_abort     (wtmo_abort),
      .ralloc_valid   (r_alloc_fire),
      .ralloc_tag     (r_alloc_tag),
      .walloc_valid   (w_alloc_fire),
      .walloc_tag     (w_alloc_tag),
      .drop_head_valid(drop_head_valid),
      .drop_head_tag  (drop_head_tag),
      .rlook_gen      (rlook_gen),
      .rlook_src      (rlook_src),
      .rlook_atomic   (rlook_atomic),
      .rlook_pair     (rlook_pair),
      .wlook_gen      (wlook_gen),
      .wlook_src      (wlook_src),
      .rcmp_valid     (rcmp_valid),
      .rcmp_tag       (rcmp_tag),
      .wcmp_valid     (wcmp_valid),
      .wcmp_tag       (wcmp_tag),
      .cmp_status     (cmp_status),
      .cmp_quar       (cmp_quar),
      .line_wr_valid  (line_wr_valid),
      .line_wr_tag    (line_wr_tag),
      .crd_free       (trk_crd_free),
      .evt_stale      (trk_evt_stale),
      .evt_timeout    (trk_evt_timeout),
      .evt_abort      (trk_evt_abort)
  );

  // --------------------------------------------------------------------------
  // R and B generators
  // --------------------------------------------------------------------------
  dsl_ob_trk_rgen u_rgen (
      .clk              (clk),
      .rst_n            (rst_n),
      .info_wr_valid    (r_alloc_fire),
      .info_wr_tag      (r_alloc_tag),
      .info_wr_id       (s2_id_q),
      .info_wr_beat_addr(s2_beat_addr_q),
      .info_wr_size     (s2_size_q),
      .info_wr_beats_m1 (s2_beats_m1_q),
      .info_wr_wrap_mask(s2_wrap_mask_q),
      .info_wr_last     (s2_last_q),
      .info_wr_ready    (r_info_ready),
      .line_wr_valid    (line_wr_valid),
      .line_wr_tag      (line_wr_tag),
      .line_wr_data     (unpk_trk_data),
      .dlv_valid        (rdlv_valid),
      .dlv_tag          (rdlv_tag),
      .dlv_status       (rdlv_status),
      .dlv_ready        (rdlv_ready),
      .ret_valid        (rret_valid),
      .ret_tag          (rret_tag),
      .ret_id           (rret_id),
      .free_valid       (rfree_valid),
      .free_tag         (rfree_tag),
      .r_valid          (trk_axi_r_valid),
      .r_ready          (trk_axi_r_ready),
      .r_id             (trk_axi_r_id),
      .r_data           (trk_axi_r_data),
      .r_resp           (trk_axi_r_resp),
      .r_last           (trk_axi_r_last)
  );

  dsl_ob_trk_bgen u_bgen (
      .clk          (clk),
      .rst_n        (rst_n),
      .info_wr_valid(w_alloc_fire),
      .info_wr_tag  (w_alloc_tag),
      .info_wr_id   (s2_id_q),
      .info_wr_last (s2_last_q),
      .dlv_valid    (wdlv_valid),
      .dlv_tag      (wdlv_tag),
      .dlv_status   (wdlv_status),
      .dlv_ready    (wdlv_ready),
      .ret_valid    (wret_valid),
      .ret_tag      (wret_tag),
      .ret_id       (wret_id),
      .free_valid   (wfree_valid),
      .free_tag     (wfree_tag),
      .b_valid      (trk_axi_b_valid),
      .b_ready      (trk_axi_b_ready),
      .b_id         (trk_axi_b_id),
      .b_resp       (trk_axi_b_resp)
  );

endmodule
