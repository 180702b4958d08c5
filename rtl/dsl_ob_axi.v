// ============================================================================
// dsl_ob_axi.v : AXI5 subordinate, windows and 256-byte pieces
// ============================================================================

module dsl_ob_axi (
    input wire clk,
    input wire rst_n,

    // AXI5 subordinate
    input  wire [   7:0] s_axi_awid,
    input  wire [  47:0] s_axi_awaddr,
    input  wire [   7:0] s_axi_awlen,
    input  wire [   2:0] s_axi_awsize,
    input  wire [   1:0] s_axi_awburst,
    // Exclusive accesses are performed as normal accesses
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire          s_axi_awlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   3:0] s_axi_awcache,
    input  wire [   2:0] s_axi_awprot,
    input  wire [   3:0] s_axi_awqos,
    input  wire [   5:0] s_axi_awatop,
    input  wire          s_axi_awvalid,
    output wire          s_axi_awready,
    input  wire [1023:0] s_axi_wdata,
    input  wire [ 127:0] s_axi_wstrb,
    // Beats are counted from AWLEN, the checker compares WLAST
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire          s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          s_axi_wvalid,
    output wire          s_axi_wready,
    output wire [   7:0] s_axi_bid,
    output wire [   1:0] s_axi_bresp,
    output wire          s_axi_bvalid,
    input  wire          s_axi_bready,
    input  wire [   7:0] s_axi_arid,
    input  wire [  47:0] s_axi_araddr,
    input  wire [   7:0] s_axi_arlen,
    input  wire [   2:0] s_axi_arsize,
    input  wire [   1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire          s_axi_arlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   3:0] s_axi_arcache,
    input  wire [   2:0] s_axi_arprot,
    input  wire [   3:0] s_axi_arqos,
    input  wire          s_axi_arvalid,
    output wire          s_axi_arready,
    output wire [   7:0] s_axi_rid,
    output wire [1023:0] s_axi_rdata,
    output wire [   1:0] s_axi_rresp,
    output wire          s_axi_rlast,
    output wire          s_axi_rvalid,
    input  wire          s_axi_rready,

    // Outbound windows
    input wire [  31:0] cfg_obw_en,
    input wire [1151:0] cfg_obw_base,
    input wire [1151:0] cfg_obw_mask,
    input wire [ 319:0] cfg_obw_dst,
    input wire [1151:0] cfg_obw_rbase,

    // Read pieces to the outbound tracker
    output wire        axi_trk_rd_valid,
    input  wire        axi_trk_rd_ready,
    output wire [ 7:0] axi_trk_rd_id,
    output wire [ 9:0] axi_trk_rd_dst,
    output wire [47:0] axi_trk_rd_addr,
    output wire [ 7:0] axi_trk_rd_nbm1,
    output wire [ 1:0] axi_trk_rd_err,
    output wire        axi_trk_rd_last,
    output wire [ 7:0] axi_trk_rd_beat_addr,
    output wire [ 2:0] axi_trk_rd_size,
    output wire [ 7:0] axi_trk_rd_beats_m1,
    output wire [ 7:0] axi_trk_rd_wrap_mask,
    output wire [ 2:0] axi_trk_rd_prot,
    output wire [ 3:0] axi_trk_rd_cache,
    output wire [ 3:0] axi_trk_rd_qos,

    // Write and atomic pieces to the outbound tracker
    output wire        axi_trk_wr_valid,
    input  wire        axi_trk_wr_ready,
    output wire        axi_trk_wr_atomic,
    output wire [ 7:0] axi_trk_wr_id,
    output wire [ 9:0] axi_trk_wr_dst,
    output wire [47:0] axi_trk_wr_addr,
    output wire [ 7:0] axi_trk_wr_nbm1,
    output wire        axi_trk_wr_full,
    output wire [ 5:0] axi_trk_wr_line,
    output wire [ 1:0] axi_trk_wr_err,
    output wire        axi_trk_wr_last,
    output wire [ 7:0] axi_trk_wr_beat_addr,
    output wire [ 2:0] axi_trk_wr_size,
    output wire [ 7:0] axi_trk_wr_beats_m1,
    output wire [ 7:0] axi_trk_wr_wrap_mask,
    output wire [ 5:0] axi_trk_wr_atop,
    output wire [ 2:0] axi_trk_wr_prot,
    output wire [ 3:0] axi_trk_wr_cache,
    output wire [ 3:0] axi_trk_wr_qos,

    // Line frees
    input wire       trk_axi_line_free,
    input wire [5:0] trk_axi_line_idx,
    input wire       pack_axi_line_free,
    input wire [5:0] pack_axi_line_idx,

    // Outbound write SRAM reads
    input  wire          pack_axi_rd_valid,
    output wire          pack_axi_rd_ready,
    input  wire [   5:0] pack_axi_rd_line,
    output wire          axi_pack_rd_data_valid,
    output wire [2303:0] axi_pack_rd_data,

    // R and B from the tracker
    input  wire          trk_axi_r_valid,
    output wire          trk_axi_r_ready,
    input  wire [   7:0] trk_axi_r_id,
    input  wire [1023:0] trk_axi_r_data,
    input  wire [   1:0] trk_axi_r_resp,
    input  wire          trk_axi_r_last,
    input  wire          trk_axi_b_valid,
    output wire          trk_axi_b_ready,
    input  wire [   7:0] trk_axi_b_id,
    input  wire [   1:0] trk_axi_b_resp,

    // Events
    output wire axi_evt_decerr,
    output wire axi_evt_slverr
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_ob_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW_W = AXI_SID_W + ADDR_W + AXI_LEN_W + 3 + 2 + 4 + 3 + 4 + AXI_ATOP_W;
  localparam integer AR_W = AXI_SID_W + ADDR_W + AXI_LEN_W + 3 + 2 + 4 + 3 + 4;
  localparam integer R_W = AXI_SID_W + AXI_DATA_W + 2 + 1;
  localparam integer B_W = AXI_SID_W + 2;
  localparam integer WIN_IDX_W = 5;
  localparam integer HIT_W = 1 + WIN_IDX_W;
  localparam integer TREE_NODES = 2 * NUM_OB_WIN - 1;
  localparam integer TREE_LEAF0 = NUM_OB_WIN - 1;

  // ==========================================================================
  // Window hit at the handshake
  // ==========================================================================
  // The hit is decided from the port address in the handshake cycle and
  // travels through the input slice with the burst, so a burst that waits in
  // the slice keeps the decision of the configuration it was accepted under.
  wire [HIT_W-1:0] aw_hit_in;
  wire [HIT_W-1:0] ar_hit_in;

  genvar channel;
  genvar window;
  genvar node;

  generate
    for (channel = 0; channel < 2; channel = channel + 1) begin : g_hit
      wire [     WIN_W-1:0] page;
      wire [NUM_OB_WIN-1:0] match;
      wire [     HIT_W-1:0] pick;

      assign page = (channel == 0) ? s_axi_awaddr[ADDR_W-1:PAGE_LSB] :
                                     s_axi_araddr[ADDR_W-1:PAGE_LSB];

      for (window = 0; window < NUM_OB_WIN; window = window + 1) begin : g_match
        assign match[window] = cfg_obw_en[window] &
            ~|((page ^ cfg_obw_base[window*WIN_W+:WIN_W]) &
               cfg_obw_mask[window*WIN_W+:WIN_W]);
      end

      // Lowest hitting window, a tree of 2:1 selects
      for (node = 0; node < TREE_NODES; node = node + 1) begin : g_tree
        wire [WIN_IDX_W-1:0] tree_index;
        wire                 tree_any;

        if (node >= TREE_LEAF0) begin : g_leaf
          localparam integer LEAF = node - TREE_LEAF0;
          localparam [WIN_IDX_W-1:0] LEAF_INDEX = LEAF[WIN_IDX_W-1:0];
          assign tree_any   = match[LEAF];
          assign tree_index = LEAF_INDEX;
        end else begin : g_join
          assign tree_any = g_tree[2*node+1].tree_any | g_tree[2*node+2].tree_any;
          assign tree_index = g_tree[2*node+1].tree_any ? g_tree[2*node+1].tree_index :
                                                          g_tree[2*node+2].tree_index;
        end
      end

      assign pick = {g_tree[0].tree_any, g_tree[0].tree_index};
    end
  endgenerate

  assign aw_hit_in = g_hit[0].pick;
  assign ar_hit_in = g_hit[1].pick;

  // ==========================================================================
  // Input register slices
  // ==========================================================================
  // The AXI inputs are refused during reset and in the cycle after it, so a
  // manager outside this reset never sees a transfer that was not taken.
  reg              live_q;
  wire             aw_in_ready;
  wire             ar_in_ready;
  wire             aw_valid;
  wire             aw_ready;
  wire [ AW_W-1:0] aw_data;
  wire [HIT_W-1:0] aw_hit;
  wire             ar_valid;
  wire             ar_ready;
  wire [ AR_W-1:0] ar_data;
  wire [HIT_W-1:0] ar_hit;
  wire             w_ready;

  dsl_reg_slice #(
      .WIDTH(AW_W + HIT_W)
  ) u_aw_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axi_awvalid & live_q),
      .in_ready(aw_in_ready),
      .in_data({
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awcache,
        s_axi_awprot,
        s_axi_awqos,
        s_axi_awatop,
        aw_hit_in
      }),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data({aw_data, aw_hit})
  );

  dsl_reg_slice #(
      .WIDTH(AR_W + HIT_W)
  ) u_ar_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_axi_arvalid & live_q),
      .in_ready(ar_in_ready),
      .in_data({
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arcache,
        s_axi_arprot,
        s_axi_arqos,
        ar_hit_in
      }),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data({ar_data, ar_hit})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // W has no input slice. Its ready is the registered go flag of the
  // assembly stage, and beats are written straight into the assembly register.
  assign s_axi_awready = aw_in_ready & live_q;
  assign s_axi_wready  = w_ready & live_q;
  assign s_axi_arready = ar_in_ready & live_q;

  // ==========================================================================
  // Decode and split, one per direction
  // ==========================================================================
  wire            aw_piece_valid;
  wire            aw_piece_ready;

  // The write flag, line and full bits are filled in after the queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PC_W-1:0] aw_piece;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            rd_piece_valid;
  wire            rd_piece_ready;
  wire [PC_W-1:0] rd_piece;

  dsl_ob_axi_dec #(
      .WRITE  (1),
      .PIECE_W(PC_W)
  ) u_aw_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_obw_mask (cfg_obw_mask),
      .cfg_obw_dst  (cfg_obw_dst),
      .cfg_obw_rbase(cfg_obw_rbase),
      .in_valid     (aw_valid),
      .in_ready     (aw_ready),
      .in_hit       (aw_hit[WIN_IDX_W]),
      .in_win       (aw_hit[WIN_IDX_W-1:0]),
      .in_id        (aw_data[AW_W-1-:AXI_SID_W]),
      .in_addr      (aw_data[AW_W-AXI_SID_W-1-:ADDR_W]),
      .in_len       (aw_data[AXI_ATOP_W+16+:AXI_LEN_W]),
      .in_size      (aw_data[AXI_ATOP_W+13+:3]),
      .in_burst     (aw_data[AXI_ATOP_W+11+:2]),
      .in_cache     (aw_data[AXI_ATOP_W+7+:4]),
      .in_prot      (aw_data[AXI_ATOP_W+4+:3]),
      .in_qos       (aw_data[AXI_ATOP_W+:4]),
      .in_atop      (aw_data[0+:AXI_ATOP_W]),
      .out_valid    (aw_piece_valid),
      .out_ready    (aw_piece_ready),
      .out_piece    (aw_piece)
  );

  dsl_ob_axi_dec #(
      .WRITE  (0),
      .PIECE_W(PC_W)
  ) u_ar_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_obw_mask (cfg_obw_mask),
      .cfg_obw_dst  (cfg_obw_dst),
      .cfg_obw_rbase(cfg_obw_rbase),
      .in_valid     (ar_valid),
      .in_ready     (ar_ready),
      .in_hit       (ar_hit[WIN_IDX_W]),
      .in_win       (ar_hit[WIN_IDX_W-1:0]),
      .in_id        (ar_data[AR_W-1-:AXI_SID_W]),
      .in_addr      (ar_data[AR_W-AXI_SID_W-1-:ADDR_W]),
      .in_len       (ar_data[16+:AXI_LEN_W]),
      .in_size      (ar_data[13+:3]),
      .in_burst     (ar_data[11+:2]),
      .in_cache     (ar_data[7+:4]),
      .in_prot      (ar_data[4+:3]),
      .in_qos       (ar_data[0+:4]),
      .in_atop      ({AXI_ATOP_W{1'b0}}),
      .out_valid    (rd_piece_valid),
      .out_ready    (rd_piece_ready),
      .out_piece    (rd_piece)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================
  localparam integer DESC_LO_W = PC_FULL - PC_ATOMIC;
  localparam integer DESC_W = PC_W - PC_ERR_LSB + DESC_LO_W;

  wire              desc_valid;
  wire              desc_ready;
  wire [DESC_W-1:0] desc_word;
  wire [  PC_W-1:0] desc_piece;
  wire              wr_piece_valid;
  wire              wr_piece_ready;

  // The channel implies the write flag, and the checker watches the count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PC_W-1:0] wr_piece;
  wire [       2:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsl_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(OBA_DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_piece_valid),
      .push_ready(aw_piece_ready),
      .push_data ({aw_piece[PC_W-1:PC_ERR_LSB], aw_piece[PC_FULL-1:PC_ATOMIC]}),
      .pop_valid (desc_valid),
      .pop_ready (desc_ready),
      .pop_data  (desc_word),
      .count     (desc_count)
  );

  assign desc_piece = {
    desc_word[DESC_W-1:DESC_LO_W], {OWL_IDX_W{1'b0}}, 1'b0, desc_word[DESC_LO_W-1:0], 1'b1
  };

  dsl_ob_axi_wbuf #(
      .PIECE_W(PC_W)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_piece    (desc_piece),
      .w_valid       (s_axi_wvalid & live_q),
      .w_ready       (w_ready),
      .w_data        (s_axi_wdata),
      .w_strb        (s_axi_wstrb),
      .wq_valid      (wr_piece_valid),
      .wq_ready      (wr_piece_ready),
      .wq_piece      (wr_piece),
      .trk_line_free (trk_axi_line_free),
      .trk_line_idx  (trk_axi_line_idx),
      .pack_line_free(pack_axi_line_free),
      .pack_line_idx (pack_axi_line_idx),
      .rd_valid      (pack_axi_rd_valid),
      .rd_ready      (pack_axi_rd_ready),
      .rd_line       (pack_axi_rd_line),
      .rd_data_valid (axi_pack_rd_data_valid),
      .rd_data       (axi_pack_rd_data)
  );

  // ==========================================================================
  // Piece output slices
  // ==========================================================================
  // Read and write pieces leave on separate channels, so a read piece that
  // waits for a read tag never holds a write back.
  localparam integer RP_W = AXI_SID_W + NODE_W + ADDR_W + 8 + 2 + 1 + 8 + 3 + 8 + 8 + 3 + 4 + 4;
  localparam integer WP_W = PC_W - 1;

  wire            rd_in_valid;
  wire            rd_in_ready;
  wire [RP_W-1:0] rd_in_piece;
  wire [RP_W-1:0] rd_out_piece;
  wire            wr_in_valid;
  wire            wr_in_ready;
  wire [WP_W-1:0] wr_out_piece;

  assign rd_in_piece = {
    rd_piece[PC_ID_LSB+:AXI_SID_W],
    rd_piece[PC_DST_LSB+:NODE_W],
    rd_piece[PC_ADDR_LSB+:ADDR_W],
    rd_piece[PC_NBM1_LSB+:8],
    rd_piece[PC_ERR_LSB+:2],
    rd_piece[PC_LAST],
    rd_piece[PC_BADDR_LSB+:8],
    rd_piece[PC_SIZE_LSB+:3],
    rd_piece[PC_BEATS_LSB+:8],
    rd_piece[PC_WMASK_LSB+:8],
    rd_piece[PC_PROT_LSB+:3],
    rd_piece[PC_CACHE_LSB+:4],
    rd_piece[PC_QOS_LSB+:4]
  };

  // Error events
  // The status counters take one event per cycle. When both channels take an
  // error piece in the same cycle, the one that did not go last waits a cycle.
  reg        prefer_write_q;
  reg        evt_decerr_q;
  reg        evt_slverr_q;
  wire [1:0] rd_err;
  wire [1:0] wr_err;
  wire       rd_err_ok;
  wire       wr_err_ok;
  wire       err_clash;
  wire       rd_fire;
  wire       wr_fire;
  wire [1:0] fire_err;

  assign rd_err = rd_piece[PC_ERR_LSB+:2];
  assign wr_err = wr_piece[PC_ERR_LSB+:2];
  assign err_clash      = rd_piece_valid & (rd_err != AXI_RESP_OKAY) & rd_in_ready &
                          wr_piece_valid & (wr_err != AXI_RESP_OKAY) & wr_in_ready;
  assign rd_err_ok = ~err_clash | ~prefer_write_q;
  assign wr_err_ok = ~err_clash | prefer_write_q;
  assign rd_in_valid = rd_piece_valid & rd_err_ok;
  assign wr_in_valid = wr_piece_valid & wr_err_ok;
  assign rd_piece_ready = rd_in_ready & rd_err_ok;
  assign wr_piece_ready = wr_in_ready & wr_err_ok;
  assign rd_fire = rd_in_valid & rd_in_ready;
  assign wr_fire = wr_in_valid & wr_in_ready;
  assign fire_err = (rd_fire ? rd_err : AXI_RESP_OKAY) | (wr_fire ? wr_err : AXI_RESP_OKAY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_q <= 1'b0;
      evt_decerr_q   <= 1'b0;
      evt_slverr_q   <= 1'b0;
    end else begin
      if (err_clash) begin
        prefer_write_q <= ~prefer_write_q;
      end
      evt_decerr_q <= fire_err == AXI_RESP_DECERR;
      evt_slverr_q <= fire_err == AXI_RESP_SLVERR;
    end
  end

  // Output registers. The tracker's ready comes from a register of its own,
  // so it is passed on to the decoder and the write queue without a skid entry.
  reg            rd_out_valid_q;
  reg [RP_W-1:0] rd_out_piece_q;
  reg            wr_out_valid_q;
  reg [WP_W-1:0] wr_out_piece_q;

  assign rd_in_ready = ~rd_out_valid_q | axi_trk_rd_ready;
  assign wr_in_ready = ~wr_out_valid_q | axi_trk_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid_q <= 1'b0;
      wr_out_valid_q <= 1'b0;
    end else begin
      if (rd_in_ready) begin
        rd_out_valid_q <= rd_in_valid;
      end
      if (wr_in_ready) begin
        wr_out_valid_q <= wr_in_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_out_piece_q <= rd_in_piece;
    end
    if (wr_fire) begin
      wr_out_piece_q <= wr_piece[PC_W-1:PC_ATOMIC];
    end
  end

  assign axi_trk_rd_valid = rd_out_valid_q;
  assign axi_trk_wr_valid = wr_out_valid_q;
  assign rd_out_piece = rd_out_piece_q;
  assign wr_out_piece = wr_out_piece_q;

  assign {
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
  } = rd_out_piece;

  assign axi_trk_wr_atomic = wr_out_piece[PC_ATOMIC-1];
  assign axi_trk_wr_id = wr_out_piece[PC_ID_LSB-1+:AXI_SID_W];
  assign axi_trk_wr_dst = wr_out_piece[PC_DST_LSB-1+:NODE_W];
  assign axi_trk_wr_addr = wr_out_piece[PC_ADDR_LSB-1+:ADDR_W];
  assign axi_trk_wr_nbm1 = wr_out_piece[PC_NBM1_LSB-1+:8];
  assign axi_trk_wr_full = wr_out_piece[PC_FULL-1];
  assign axi_trk_wr_line = wr_out_piece[PC_LINE_LSB-1+:OWL_IDX_W];
  assign axi_trk_wr_err = wr_out_piece[PC_ERR_LSB-1+:2];
  assign axi_trk_wr_last = wr_out_piece[PC_LAST-1];
  assign axi_trk_wr_beat_addr = wr_out_piece[PC_BADDR_LSB-1+:8];
  assign axi_trk_wr_size = wr_out_piece[PC_SIZE_LSB-1+:3];
  assign axi_trk_wr_beats_m1 = wr_out_piece[PC_BEATS_LSB-1+:8];
  assign axi_trk_wr_wrap_mask = wr_out_piece[PC_WMASK_LSB-1+:8];
  assign axi_trk_wr_atop = wr_out_piece[PC_ATOP_LSB-1+:AXI_ATOP_W];
  assign axi_trk_wr_prot = wr_out_piece[PC_PROT_LSB-1+:3];
  assign axi_trk_wr_cache = wr_out_piece[PC_CACHE_LSB-1+:4];
  assign axi_trk_wr_qos = wr_out_piece[PC_QOS_LSB-1+:4];

  assign axi_evt_decerr = evt_decerr_q;
  assign axi_evt_slverr = evt_slverr_q;

  // ==========================================================================
  // R and B output slices
  // ==========================================================================
  wire [R_W-1:0] r_out;
  wire [B_W-1:0] b_out;

  dsl_reg_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_axi_r_valid),
      .in_ready (trk_axi_r_ready),
      .in_data  ({trk_axi_r_id, trk_axi_r_data, trk_axi_r_resp, trk_axi_r_last}),
      .out_valid(s_axi_rvalid),
      .out_ready(s_axi_rready),
      .out_data (r_out)
  );

  dsl_reg_slice #(
      .WIDTH(B_W)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_axi_b_valid),
      .in_ready (trk_axi_b_ready),
      .in_data  ({trk_axi_b_id, trk_axi_b_resp}),
      .out_valid(s_axi_bvalid),
      .out_ready(s_axi_bready),
      .out_data (b_out)
  );

  assign s_axi_rid   = r_out[R_W-1-:AXI_SID_W];
  assign s_axi_rdata = r_out[3+:AXI_DATA_W];
  assign s_axi_rresp = r_out[1+:2];
  assign s_axi_rlast = r_out[0];
  assign s_axi_bid   = b_out[B_W-1-:AXI_SID_W];
  assign s_axi_bresp = b_out[0+:2];

endmodule
