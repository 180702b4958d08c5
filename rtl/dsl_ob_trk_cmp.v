// ============================================================================
// dsl_ob_trk_cmp.v : response match and completion arbitration
// ============================================================================

module dsl_ob_trk_cmp (
    input wire clk,
    input wire rst_n,

    // Responses. Length, destination and offset were used by rx_unpk.
    input wire        rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] rsp_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Drops from the packer and of stale requests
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
    input wire       rtmo_valid,
    input wire [7:0] rtmo_tag,
    input wire       rtmo_abort,
    input wire       wtmo_valid,
    input wire [7:0] wtmo_tag,
    input wire       wtmo_abort,

    // Allocations, for the outstanding tag maps
    input wire       ralloc_valid,
    input wire [7:0] ralloc_tag,
    input wire       walloc_valid,
    input wire [7:0] walloc_tag,

    // Drop queue head, also seen by the tag tables
    output wire       drop_head_valid,
    output wire [7:0] drop_head_tag,

    // Tag lookups. The tag tables choose the record by the same priority.
    // Generation, source and pairing come one cycle after the tag.
    input wire [3:0] rlook_gen,
    input wire [9:0] rlook_src,
    input wire       rlook_atomic,
    input wire [7:0] rlook_pair,
    input wire [3:0] wlook_gen,
    input wire [9:0] wlook_src,

    // Completions
    output wire       rcmp_valid,
    output wire [7:0] rcmp_tag,
    output wire       wcmp_valid,
    output wire [7:0] wcmp_tag,
    output wire [1:0] cmp_status,
    output wire       cmp_quar,

    // Reorder line write, decided in the cycle of the response
    output wire       line_wr_valid,
    output wire [7:0] line_wr_tag,

    // Events
    output wire crd_free,
    output wire evt_stale,
    output wire evt_timeout,
    output wire evt_abort
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DROP_W = 1 + TAG_W;
  localparam integer DROP_DEPTH = 9;
  localparam integer LOCAL_W = 2 * (1 + TAG_W) + 2;
  localparam integer LOCAL_DEPTH = 2;

  // --------------------------------------------------------------------------
  // Drop and local queues
  // --------------------------------------------------------------------------
  // The packer holds at most eight queued requests and one in flight, and
  // the request register and the held allocation stage of the core add two
  // stale requests, so at most eleven drops wait. The head slice holds two
  // of them once the queue backs up, which leaves at most nine in the queue.
  // The checker asserts that a drop is always taken.
  wire                             drop_head_write;
  wire                             drop_fifo_valid;
  wire                             drop_fifo_ready;
  wire [               DROP_W-1:0] drop_fifo_data;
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
      .pop_valid (drop_fifo_valid),
      .pop_ready (drop_fifo_ready),
      .pop_data  (drop_fifo_data),
      .count     (drop_count)
  );

  // The head leaves a register, because the tag tables look it up too
  dsl_reg_slice #(
      .WIDTH(DROP_W)
  ) u_drop_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_fifo_valid),
      .in_ready (drop_fifo_ready),
      .in_data  (drop_fifo_data),
      .out_valid(drop_head_valid),
      .out_ready(drop_pop),
      .out_data ({drop_head_write, drop_head_tag})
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
  // commit of the same tag in one cycle: the commit goes first and the later
  // timeout finds the tag no longer outstanding. Local errors go last, so that
  // pieces failing while the link is down cannot hold back an abort sweep.
  wire sel_rsp = rsp_valid;
  wire sel_drop = ~rsp_valid & drop_head_valid;
  wire sel_rtmo = ~rsp_valid & ~drop_head_valid & rtmo_valid;
  wire sel_wtmo = ~rsp_valid & ~drop_head_valid & ~rtmo_valid & wtmo_valid;
  wire sel_local = ~rsp_valid & ~drop_head_valid & ~rtmo_valid & ~wtmo_valid & local_head_valid;

  assign drop_pop  = sel_drop;
  assign local_pop = sel_local;

  // --------------------------------------------------------------------------
  // Outstanding tag maps
  // --------------------------------------------------------------------------
  // Copies of the outstanding state of the tag tables, set at allocation and
  // cleared at completion. They are looked up here instead of in the tables,
  // so no lookup runs through a tag partition and back.
  reg [NUM_RTAGS-1:0] rout_map_q;
  reg [NUM_WTAGS-1:0] wout_map_q;
  wire rlook_outstanding;
  wire wlook_outstanding;
  wire rsp_routstanding;

  // --------------------------------------------------------------------------
  // Match stage 1: lookup
  // --------------------------------------------------------------------------
  wire [MQ_OPC_W-1:0] rsp_opc = rsp_hdr[MQ_OPC_LSB+:MQ_OPC_W];
  wire [   TAG_W-1:0] rsp_tag = rsp_hdr[RS_TAG_LSB+:TAG_W];
  wire [   TAG_W-1:0] rlook_tag;
  wire [   TAG_W-1:0] wlook_tag;

  assign rlook_tag = sel_rsp ? rsp_tag : (sel_drop ? drop_head_tag : rtmo_tag);
  assign wlook_tag = sel_rsp ? rsp_tag : (sel_drop ? drop_head_tag : wtmo_tag);

  // Completion tags. Where the write tag's own state matters (write response,
  // write drop, write timeout) the write tag is the looked-up one, otherwise
  // it is the pair of the read tag, known in stage 2.
  wire look_rsp_atm = (rsp_opc == OPC_ATM_RSP);
  wire [TAG_W-1:0] rtag_s1 = sel_local ? lh_rtag : rlook_tag;
  wire [TAG_W-1:0] wtag_s1 = sel_rsp ? rsp_tag : sel_drop ? drop_head_tag :
      sel_local ? lh_wtag : wtmo_tag;
  wire wpair_s1 = (sel_rsp & look_rsp_atm) | (sel_drop & ~drop_head_write) | sel_rtmo;

  // The completion in the write stage lands after this lookup, so it is
  // applied here
  reg cw_rvalid_q;
  reg [TAG_W-1:0] cw_rtag_q;
  reg cw_wvalid_q;
  reg [TAG_W-1:0] cw_wtag_q;
  reg [1:0] cw_status_q;
  reg cw_quar_q;

  wire cmp_rvalid_s2;
  wire cmp_wvalid_s2;

  wire rout_s1 = rlook_outstanding & ~(cw_rvalid_q & (cw_rtag_q == rlook_tag));
  wire wout_s1 = wlook_outstanding & ~(cw_wvalid_q & (cw_wtag_q == wlook_tag));

  reg m_rsp_q;
  reg m_drop_q;
  reg m_local_q;
  reg m_rtmo_q;
  reg m_wtmo_q;
  reg m_abort_q;
  reg m_drop_write_q;
  reg m_local_rvalid_q;
  reg m_local_wvalid_q;
  reg [TAG_W-1:0] m_rtag_q;
  reg [TAG_W-1:0] m_wtag_q;
  reg m_wpair_q;
  reg m_rout_q;
  reg m_wout_q;
  reg [GEN_W-1:0] m_rsp_gen_q;
  reg [NODE_W-1:0] m_rsp_src_q;
  reg m_rsp_rd_q;
  reg m_rsp_atm_q;
  reg m_rsp_wr_q;
  reg [1:0] m_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_rsp_q   <= 1'b0;
      m_drop_q  <= 1'b0;
      m_local_q <= 1'b0;
      m_rtmo_q  <= 1'b0;
      m_wtmo_q  <= 1'b0;
    end else begin
      m_rsp_q   <= sel_rsp;
      m_drop_q  <= sel_drop;
      m_local_q <= sel_local;
      m_rtmo_q  <= sel_rtmo;
      m_wtmo_q  <= sel_wtmo;
    end
  end

  always @(posedge clk) begin
    m_abort_q <= sel_rtmo ? rtmo_abort : wtmo_abort;
    m_drop_write_q <= drop_head_write;
    m_local_rvalid_q <= lh_rvalid;
    m_local_wvalid_q <= lh_wvalid;
    m_rtag_q <= rtag_s1;
    m_wtag_q <= wtag_s1;
    m_wpair_q <= wpair_s1;
    m_rout_q <= rout_s1;
    m_wout_q <= wout_s1;
    m_rsp_gen_q <= rsp_hdr[RS_GEN_LSB+:GEN_W];
    m_rsp_src_q <= rsp_hdr[MQ_SRC_LSB+:NODE_W];
    m_rsp_rd_q <= (rsp_opc == OPC_RD_RSP);
    m_rsp_atm_q <= look_rsp_atm;
    m_rsp_wr_q <= (rsp_opc == OPC_WR_RSP);
    m_status_q <= sel_rsp ? rsp_hdr[RS_STAT_LSB+:2] : (sel_local ? lh_status : AXI_RESP_SLVERR);
  end

  assign rlook_outstanding = rout_map_q[rlook_tag];
  assign wlook_outstanding = wout_map_q[wlook_tag];
  assign rsp_routstanding  = rout_map_q[rsp_tag];

  // --------------------------------------------------------------------------
  // Match stage 2: compare
  // --------------------------------------------------------------------------
  // The completion decided one cycle ahead is not in the lookup yet. A tag it
  // completes counts as no longer outstanding, so a commit and a timeout or
  // drop of one tag in neighbouring cycles complete it once.
  wire m_rout = m_rout_q & ~(cw_rvalid_q & (cw_rtag_q == m_rtag_q));
  wire m_wout = m_wout_q & ~(cw_wvalid_q & (cw_wtag_q == m_wtag_q));

  wire [TAG_W-1:0] m_wtag = m_wpair_q ? rlook_pair : m_wtag_q;

  wire rsp_rmatch = m_rout & (rlook_gen == m_rsp_gen_q) & (rlook_src == m_rsp_src_q);
  wire rsp_wmatch = m_wout & (wlook_gen == m_rsp_gen_q) & (wlook_src == m_rsp_src_q);
  wire rsp_rok = m_rsp_q & rsp_rmatch &
      ((m_rsp_rd_q & ~rlook_atomic) | (m_rsp_atm_q & rlook_atomic));
  wire rsp_wok = m_rsp_q & rsp_wmatch & m_rsp_wr_q;

  // A read-tag completion of a data atomic also completes its write tag
  assign cmp_rvalid_s2 = rsp_rok | (m_drop_q & ~m_drop_write_q & m_rout) |
      (m_local_q & m_local_rvalid_q) | (m_rtmo_q & m_rout);
  assign cmp_wvalid_s2 = rsp_wok | (rsp_rok & m_rsp_atm_q) |
      (m_drop_q & (m_drop_write_q ? m_wout : (m_rout & rlook_atomic))) |
      (m_local_q & m_local_wvalid_q) | (m_rtmo_q & m_rout & rlook_atomic) | (m_wtmo_q & m_wout);

  // --------------------------------------------------------------------------
  // Reorder line write
  // --------------------------------------------------------------------------
  // The write is decided in stage 1 and registered in the R generator, so the
  // line lands in stage 2, before gen and src are compared and before any
  // commit of the tag. Writing any outstanding tag is safe: a
  // mismatching response only lands in a line whose own response has not
  // committed, and that response writes it again. A tag completing in stage 2
  // or in the write stage is no longer outstanding and keeps its line.
  // The tag state is looked up straight from the response header, apart from
  // the source selection, so the response valid only enters at the end
  wire rsp_has_line = (rsp_opc == OPC_RD_RSP) | look_rsp_atm;
  wire rsp_rout = rsp_routstanding & ~(cw_rvalid_q & (cw_rtag_q == rsp_tag));

  assign line_wr_valid = rsp_valid & rsp_has_line & (rsp_hdr[RS_STAT_LSB+:2] == AXI_RESP_OKAY) &
      rsp_rout & ~(cmp_rvalid_s2 & (m_rtag_q == rsp_tag));
  assign line_wr_tag = rsp_tag;

  // --------------------------------------------------------------------------
  // Tag state write stage
  // --------------------------------------------------------------------------
  // Registered ahead of the 256-way write decoders of the tag tables
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_rvalid_q <= 1'b0;
      cw_wvalid_q <= 1'b0;
    end else begin
      cw_rvalid_q <= cmp_rvalid_s2;
      cw_wvalid_q <= cmp_wvalid_s2;
    end
  end

  always @(posedge clk) begin
    cw_rtag_q   <= m_rtag_q;
    cw_wtag_q   <= m_wtag;
    cw_status_q <= m_status_q;
    cw_quar_q   <= m_rtmo_q | m_wtmo_q;
  end

  // A tag is never allocated and completed in one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rout_map_q <= {NUM_RTAGS{1'b0}};
      wout_map_q <= {NUM_WTAGS{1'b0}};
    end else begin
      if (cw_rvalid_q) begin
        rout_map_q[cw_rtag_q] <= 1'b0;
      end
      if (cw_wvalid_q) begin
        wout_map_q[cw_wtag_q] <= 1'b0;
      end
      if (ralloc_valid) begin
        rout_map_q[ralloc_tag] <= 1'b1;
      end
      if (walloc_valid) begin
        wout_map_q[walloc_tag] <= 1'b1;
      end
    end
  end

  assign rcmp_valid = cw_rvalid_q;
  assign rcmp_tag   = cw_rtag_q;
  assign wcmp_valid = cw_wvalid_q;
  assign wcmp_tag   = cw_wtag_q;
  assign cmp_status = cw_status_q;
  assign cmp_quar   = cw_quar_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  reg  crd_free_q;
  reg  stale_q;
  reg  timeout_q;
  reg  abort_q;
  wire sweep_cmp = (m_rtmo_q & m_rout) | (m_wtmo_q & m_wout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q <= 1'b0;
      stale_q    <= 1'b0;
      timeout_q  <= 1'b0;
      abort_q    <= 1'b0;
    end else begin
      crd_free_q <= rsp_valid;
      stale_q    <= m_rsp_q & ~(rsp_rok | rsp_wok);
      timeout_q  <= sweep_cmp & ~m_abort_q;
      abort_q    <= sweep_cmp & m_abort_q;
    end
  end

  assign crd_free    = crd_free_q;
  assign evt_stale   = stale_q;
  assign evt_timeout = timeout_q;
  assign evt_abort   = abort_q;

endmodule
