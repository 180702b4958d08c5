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

    // Pieces to the outbound tracker
    output wire        axi_trk_pc_valid,
    input  wire        axi_trk_pc_ready,
    output wire        axi_trk_pc_write,
    output wire        axi_trk_pc_atomic,
    output wire [ 7:0] axi_trk_pc_id,
    output wire [ 9:0] axi_trk_pc_dst,
    output wire [47:0] axi_trk_pc_addr,
    output wire [ 7:0] axi_trk_pc_nbm1,
    output wire        axi_trk_pc_full,
    output wire [ 5:0] axi_trk_pc_line,
    output wire [ 1:0] axi_trk_pc_err,
    output wire        axi_trk_pc_last,
    output wire [ 7:0] axi_trk_pc_beat_addr,
    output wire [ 2:0] axi_trk_pc_size,
    output wire [ 7:0] axi_trk_pc_beats_m1,
    output wire [ 7:0] axi_trk_pc_wrap_mask,
    output wire [ 5:0] axi_trk_pc_atop,
    output wire [ 2:0] axi_trk_pc_prot,
    output wire [ 3:0] axi_trk_pc_cache,
    output wire [ 3:0] axi_trk_pc_qos,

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
  localparam integer W_W = AXI_DATA_W + AXI_STRB_W;
  localparam integer R_W = AXI_SID_W + AXI_DATA_W + 2 + 1;
  localparam integer B_W = AXI_SID_W + 2;

  // ==========================================================================
  // Input register slices
  // ==========================================================================
  // The AXI inputs are refused during reset and in the cycle after it, so a
  // manager outside this reset never sees a transfer that was not taken.
  reg             live_q;
  wire            aw_in_ready;
  wire            w_in_ready;
  wire            ar_in_ready;
  wire            aw_valid;
  wire            aw_ready;
  wire [AW_W-1:0] aw_data;
  wire            ar_valid;
  wire            ar_ready;
  wire [AR_W-1:0] ar_data;
  wire            w_valid;
  wire            w_ready;
  wire [ W_W-1:0] w_data;

  dsl_reg_slice #(
      .WIDTH(AW_W)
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
        s_axi_awatop
      }),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data(aw_data)
  );

  dsl_reg_slice #(
      .WIDTH(AR_W)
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
        s_axi_arqos
      }),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data(ar_data)
  );

  dsl_reg_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axi_wvalid & live_q),
      .in_ready (w_in_ready),
      .in_data  ({s_axi_wdata, s_axi_wstrb}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s_axi_awready = aw_in_ready & live_q;
  assign s_axi_wready  = w_in_ready & live_q;
  assign s_axi_arready = ar_in_ready & live_q;

  // ==========================================================================
  // Decode and split, one per direction
  // ==========================================================================
  wire            aw_piece_valid;
  wire            aw_piece_ready;
  wire [PC_W-1:0] aw_piece;
  wire            rd_piece_valid;
  wire            rd_piece_ready;
  wire [PC_W-1:0] rd_piece;

  dsl_ob_axi_dec #(
      .WRITE  (1),
      .PIECE_W(PC_W)
  ) u_aw_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_obw_en   (cfg_obw_en),
      .cfg_obw_base (cfg_obw_base),
      .cfg_obw_mask (cfg_obw_mask),
      .cfg_obw_dst  (cfg_obw_dst),
      .cfg_obw_rbase(cfg_obw_rbase),
      .in_valid     (aw_valid),
      .in_ready     (aw_ready),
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
      .cfg_obw_en   (cfg_obw_en),
      .cfg_obw_base (cfg_obw_base),
      .cfg_obw_mask (cfg_obw_mask),
      .cfg_obw_dst  (cfg_obw_dst),
      .cfg_obw_rbase(cfg_obw_rbase),
      .in_valid     (ar_valid),
      .in_ready     (ar_ready),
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
  wire            desc_valid;
  wire            desc_ready;
  wire [PC_W-1:0] desc_piece;
  wire            wr_piece_valid;
  wire            wr_piece_ready;
  wire [PC_W-1:0] wr_piece;

  // The checker watches the count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     2:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsl_fifo #(
      .WIDTH(PC_W),
      .DEPTH(OBA_DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_piece_valid),
      .push_ready(aw_piece_ready),
      .push_data (aw_piece),
      .pop_valid (desc_valid),
      .pop_ready (desc_ready),
      .pop_data  (desc_piece),
      .count     (desc_count)
  );

  dsl_ob_axi_wbuf #(
      .PIECE_W(PC_W)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_piece    (desc_piece),
      .w_valid       (w_valid),
      .w_ready       (w_ready),
      .w_data        (w_data[AXI_STRB_W+:AXI_DATA_W]),
      .w_strb        (w_data[0+:AXI_STRB_W]),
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
  // Piece arbiter and output slice
  // ==========================================================================
  // Reads and writes alternate when both wait. Reads come straight from the
  // split stage, so an idle read reaches the output in three stages.
  reg             prefer_write_q;
  reg             evt_decerr_q;
  reg             evt_slverr_q;
  wire            pc_in_valid;
  wire            pc_in_ready;
  wire [PC_W-1:0] pc_in_piece;
  wire [PC_W-1:0] pc_out_piece;
  wire            grant_write;
  wire            pc_fire;
  wire [     1:0] pc_fire_err;

  assign grant_write    = wr_piece_valid & (~rd_piece_valid | prefer_write_q);
  assign pc_in_valid    = rd_piece_valid | wr_piece_valid;
  assign pc_in_piece    = grant_write ? wr_piece : rd_piece;
  assign pc_fire        = pc_in_valid & pc_in_ready;
  assign pc_fire_err    = pc_in_piece[PC_ERR_LSB+:2];
  assign rd_piece_ready = pc_in_ready & ~grant_write;
  assign wr_piece_ready = pc_in_ready & grant_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_q <= 1'b0;
      evt_decerr_q   <= 1'b0;
      evt_slverr_q   <= 1'b0;
    end else begin
      if (pc_fire & rd_piece_valid & wr_piece_valid) begin
        prefer_write_q <= ~grant_write;
      end
      evt_decerr_q <= pc_fire & (pc_fire_err == AXI_RESP_DECERR);
      evt_slverr_q <= pc_fire & (pc_fire_err == AXI_RESP_SLVERR);
    end
  end

  dsl_reg_slice #(
      .WIDTH(PC_W)
  ) u_pc_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pc_in_valid),
      .in_ready (pc_in_ready),
      .in_data  (pc_in_piece),
      .out_valid(axi_trk_pc_valid),
      .out_ready(axi_trk_pc_ready),
      .out_data (pc_out_piece)
  );

  assign axi_trk_pc_write     = pc_out_piece[PC_WRITE];
  assign axi_trk_pc_atomic    = pc_out_piece[PC_ATOMIC];
  assign axi_trk_pc_id        = pc_out_piece[PC_ID_LSB+:AXI_SID_W];
  assign axi_trk_pc_dst       = pc_out_piece[PC_DST_LSB+:NODE_W];
  assign axi_trk_pc_addr      = pc_out_piece[PC_ADDR_LSB+:ADDR_W];
  assign axi_trk_pc_nbm1      = pc_out_piece[PC_NBM1_LSB+:8];
  assign axi_trk_pc_full      = pc_out_piece[PC_FULL];
  assign axi_trk_pc_line      = pc_out_piece[PC_LINE_LSB+:OWL_IDX_W];
  assign axi_trk_pc_err       = pc_out_piece[PC_ERR_LSB+:2];
  assign axi_trk_pc_last      = pc_out_piece[PC_LAST];
  assign axi_trk_pc_beat_addr = pc_out_piece[PC_BADDR_LSB+:8];
  assign axi_trk_pc_size      = pc_out_piece[PC_SIZE_LSB+:3];
  assign axi_trk_pc_beats_m1  = pc_out_piece[PC_BEATS_LSB+:8];
  assign axi_trk_pc_wrap_mask = pc_out_piece[PC_WMASK_LSB+:8];
  assign axi_trk_pc_atop      = pc_out_piece[PC_ATOP_LSB+:AXI_ATOP_W];
  assign axi_trk_pc_prot      = pc_out_piece[PC_PROT_LSB+:3];
  assign axi_trk_pc_cache     = pc_out_piece[PC_CACHE_LSB+:4];
  assign axi_trk_pc_qos       = pc_out_piece[PC_QOS_LSB+:4];

  assign axi_evt_decerr       = evt_decerr_q;
  assign axi_evt_slverr       = evt_slverr_q;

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
