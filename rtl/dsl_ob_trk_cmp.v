// ============================================================================
// dsl_ob_trk_cmp.v : response match and completion arbitration
// ============================================================================

module dsl_ob_trk_cmp (
    input wire clk,
    input wire rst_n,

    // Atomic pairing, written at read tag allocation
    input wire       pair_wr_valid,
    input wire [7:0] pair_wr_rtag,
    input wire       pair_wr_atomic,
    input wire [7:0] pair_wr_wtag,

    // Responses. Length, destination and offset were used by rx_unpk.
    input wire        rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] rsp_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Drops from the packer
    input wire       drop_valid,
    input wire       drop_write,
    input wire [7:0] drop_tag,

    // Local completions from the intake
    input  wire       local_valid,
    output wire       local_ready,
    input  wire       local_rvalid,
    input  wire [7:0] local_rtag,
    input  wire       local_wvalid,
    input  wire [7:0] local_wtag,
    input  wire [1:0] local_status,

    // Timeouts
    input  wire       rtmo_valid,
    input  wire [7:0] rtmo_tag,
    output wire       rtmo_grant,
    input  wire       wtmo_valid,
    input  wire [7:0] wtmo_tag,
    output wire       wtmo_grant,

    // Tag lookups
    output wire [7:0] rlook_tag,
    input  wire       rlook_outstanding,
    input  wire [3:0] rlook_gen,
    input  wire [9:0] rlook_src,
    output wire [7:0] wlook_tag,
    input  wire       wlook_outstanding,
    input  wire [3:0] wlook_gen,
    input  wire [9:0] wlook_src,

    // Completions
    output wire       rcmp_valid,
    output wire [7:0] rcmp_tag,
    output wire       wcmp_valid,
    output wire [7:0] wcmp_tag,
    output wire [1:0] cmp_status,

    // Reorder line write
    output wire       line_wr_valid,
    output wire [7:0] line_wr_tag,
    output wire       line_wr_hold,

    // Events
    output wire crd_free,
    output wire evt_stale,
    output wire evt_timeout
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_TAGS = NUM_RTAGS;
  localparam integer DROP_W = 1 + TAG_W;
  localparam integer DROP_DEPTH = 16;
  localparam integer LOCAL_W = 2 * (1 + TAG_W) + 2;
  localparam integer LOCAL_DEPTH = 2;

  // --------------------------------------------------------------------------
  // Atomic pairing per read tag
  // --------------------------------------------------------------------------
  reg [NUM_TAGS-1:0] atomic_q;
  reg [   TAG_W-1:0] pair_q   [0:NUM_TAGS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_q <= {NUM_TAGS{1'b0}};
    end else if (pair_wr_valid) begin
      atomic_q[pair_wr_rtag] <= pair_wr_atomic;
    end
  end

  always @(posedge clk) begin
    if (pair_wr_valid) begin
      pair_q[pair_wr_rtag] <= pair_wr_wtag;
    end
  end

  // --------------------------------------------------------------------------
  // Drop and local queues
  // --------------------------------------------------------------------------
  // The packer holds at most eight queued requests and one in flight, so the
  // drop queue cannot overflow. The checker asserts it.
  wire                             drop_head_valid;
  wire                             drop_head_write;
  wire [                TAG_W-1:0] drop_head_tag;
  wire                             drop_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             drop_push_ready;
  wire [ $clog2(DROP_DEPTH+1)-1:0] drop_count;
  wire [$clog2(LOCAL_DEPTH+1)-1:0] local_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                             local_head_valid;
  wire [              LOCAL_W-1:0] local_head;
  wire                             local_pop;
  wire                             lh_rvalid;
  wire [                TAG_W-1:0] lh_rtag;
  wire                             lh_wvalid;
  wire [                TAG_W-1:0] lh_wtag;
  wire [                      1:0] lh_status;

  dsl_fifo #(
      .WIDTH(DROP_W),
      .DEPTH(DROP_DEPTH)
  ) u_drop_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drop_valid),
      .push_ready(drop_push_ready),
      .push_data ({drop_write, drop_tag}),
      .pop_valid (drop_head_valid),
      .pop_ready (drop_pop),
      .pop_data  ({drop_head_write, drop_head_tag}),
      .count     (drop_count)
  );

  dsl_fifo #(
      .WIDTH(LOCAL_W),
      .DEPTH(LOCAL_DEPTH)
  ) u_local_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(local_valid),
      .push_ready(local_ready),
      .push_data ({local_rvalid, local_rtag, local_wvalid, local_wtag, local_status}),
      .pop_valid (local_head_valid),
      .pop_ready (local_pop),
      .pop_data  (local_head),
      .count     (local_count)
  );

  assign {lh_rvalid, lh_rtag, lh_wvalid, lh_wtag, lh_status} = local_head;

  // --------------------------------------------------------------------------
  // Source priority
  // --------------------------------------------------------------------------
  // The receive side cannot stall and always wins, so a timeout never meets a
  // commit of the same tag in one cycle: the commit goes first and the sweep
  // finds the tag no longer outstanding.
  wire sel_rsp = rsp_valid;
  wire sel_drop = ~rsp_valid & drop_head_valid;
  wire sel_local = ~rsp_valid & ~drop_head_valid & local_head_valid;
  wire sel_rtmo = ~rsp_valid & ~drop_head_valid & ~local_head_valid & rtmo_valid;
  wire sel_wtmo = ~rsp_valid & ~drop_head_valid & ~local_head_valid & ~rtmo_valid & wtmo_valid;

  assign drop_pop   = sel_drop;
  assign local_pop  = sel_local;
  assign rtmo_grant = sel_rtmo;
  assign wtmo_grant = sel_wtmo;

  // --------------------------------------------------------------------------
  // Response match
  // --------------------------------------------------------------------------
  wire [MQ_OPC_W-1:0] rsp_opc = rsp_hdr[MQ_OPC_LSB+:MQ_OPC_W];
  wire [  NODE_W-1:0] rsp_src = rsp_hdr[MQ_SRC_LSB+:NODE_W];
  wire [   TAG_W-1:0] rsp_tag = rsp_hdr[RS_TAG_LSB+:TAG_W];
  wire [   GEN_W-1:0] rsp_gen = rsp_hdr[RS_GEN_LSB+:GEN_W];
  wire [         1:0] rsp_status = rsp_hdr[RS_STAT_LSB+:2];
  wire                rsp_is_rd = (rsp_opc == OPC_RD_RSP);
  wire                rsp_is_atm = (rsp_opc == OPC_ATM_RSP);
  wire                rsp_is_wr = (rsp_opc == OPC_WR_RSP);

  assign rlook_tag = sel_rsp ? rsp_tag : (sel_drop ? drop_head_tag : rtmo_tag);
  assign wlook_tag = sel_rsp ? rsp_tag : drop_head_tag;

  wire             look_atomic = atomic_q[rlook_tag];
  wire [TAG_W-1:0] look_pair = pair_q[rlook_tag];

  wire             rsp_rmatch = rlook_outstanding & (rlook_gen == rsp_gen) & (rlook_src == rsp_src);
  wire             rsp_wmatch = wlook_outstanding & (wlook_gen == rsp_gen) & (wlook_src == rsp_src);
  wire             rsp_rok = rsp_rmatch & ((rsp_is_rd & ~look_atomic) | (rsp_is_atm & look_atomic));
  wire             rsp_wok = rsp_wmatch & rsp_is_wr;

  // --------------------------------------------------------------------------
  // Completion event
  // --------------------------------------------------------------------------
  // A read-tag completion of a data atomic also completes its write tag
  assign rcmp_valid = sel_rsp ? rsp_rok :
      sel_drop  ? (~drop_head_write & rlook_outstanding) :
      sel_local ? lh_rvalid : sel_rtmo;
  assign rcmp_tag = sel_local ? lh_rtag : rlook_tag;

  assign wcmp_valid = sel_rsp ? (rsp_wok | (rsp_rok & rsp_is_atm)) :
      sel_drop  ? (drop_head_write ? wlook_outstanding : (rlook_outstanding & look_atomic)) :
      sel_local ? lh_wvalid :
      sel_rtmo  ? look_atomic : sel_wtmo;
  assign wcmp_tag = sel_rsp ? (rsp_is_atm ? look_pair : rsp_tag) :
      sel_drop  ? (drop_head_write ? drop_head_tag : look_pair) :
      sel_local ? lh_wtag :
      sel_rtmo  ? look_pair : wtmo_tag;

  assign cmp_status = sel_rsp ? rsp_status : (sel_local ? lh_status : AXI_RESP_SLVERR);

  // The port hold uses the opcode only, to keep the match out of the read
  // issue path of the R generator.
  assign line_wr_valid = sel_rsp & rsp_rok & (rsp_status == AXI_RESP_OKAY);
  assign line_wr_tag = rsp_tag;
  assign line_wr_hold = rsp_valid & (rsp_is_rd | rsp_is_atm);

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  reg crd_free_q;
  reg stale_q;
  reg timeout_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q <= 1'b0;
      stale_q    <= 1'b0;
      timeout_q  <= 1'b0;
    end else begin
      crd_free_q <= rsp_valid;
      stale_q    <= rsp_valid & ~(rsp_rok | rsp_wok);
      timeout_q  <= sel_rtmo | sel_wtmo;
    end
  end

  assign crd_free    = crd_free_q;
  assign evt_stale   = stale_q;
  assign evt_timeout = timeout_q;

endmodule
