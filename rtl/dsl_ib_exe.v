// ============================================================================
// dsl_ib_exe.v : inbound executor, AXI5 manager for peer requests
// ============================================================================

module dsl_ib_exe (
    input wire clk,
    input wire rst_n,

    // Configuration and link
    input  wire [   9:0] cfg_node_id,
    input  wire          cfg_id_set,
    input  wire [  31:0] cfg_ibw_en,
    input  wire [1151:0] cfg_ibw_base,
    input  wire [1151:0] cfg_ibw_mask,
    input  wire          lnk_up,
    input  wire          lnk_loss,
    output wire          exe_lnk_ready,

    // Firewall software access
    input  wire        csr_exe_fw_req,
    input  wire        csr_exe_fw_we,
    input  wire [ 9:0] csr_exe_fw_row,
    input  wire [63:0] csr_exe_fw_wdata,
    output wire        exe_csr_fw_done,
    output wire [63:0] exe_csr_fw_rdata,

    // Requests from rx_unpk
    input  wire          unpk_exe_valid,
    input  wire          unpk_exe_err,
    input  wire [ 127:0] unpk_exe_hdr,
    input  wire [2047:0] unpk_exe_data,
    input  wire [ 255:0] unpk_exe_mask,
    output wire          exe_crd_free,

    // Responses to tx_pack
    output wire          exe_pack_rsp_valid,
    input  wire          exe_pack_rsp_ready,
    output wire [  63:0] exe_pack_rsp_hdr,
    output wire [2047:0] exe_pack_rsp_data,

    // AXI5 manager, write
    output wire [   7:0] m_axi_awid,
    output wire [  47:0] m_axi_awaddr,
    output wire [   7:0] m_axi_awlen,
    output wire [   2:0] m_axi_awsize,
    output wire [   1:0] m_axi_awburst,
    output wire          m_axi_awlock,
    output wire [   3:0] m_axi_awcache,
    output wire [   2:0] m_axi_awprot,
    output wire [   3:0] m_axi_awqos,
    output wire [   5:0] m_axi_awatop,
    output wire          m_axi_awvalid,
    input  wire          m_axi_awready,
    output wire [1023:0] m_axi_wdata,
    output wire [ 127:0] m_axi_wstrb,
    output wire          m_axi_wlast,
    output wire          m_axi_wvalid,
    input  wire          m_axi_wready,
    input  wire [   7:0] m_axi_bid,
    input  wire [   1:0] m_axi_bresp,
    input  wire          m_axi_bvalid,
    output wire          m_axi_bready,

    // AXI5 manager, read
    output wire [   7:0] m_axi_arid,
    output wire [  47:0] m_axi_araddr,
    output wire [   7:0] m_axi_arlen,
    output wire [   2:0] m_axi_arsize,
    output wire [   1:0] m_axi_arburst,
    output wire          m_axi_arlock,
    output wire [   3:0] m_axi_arcache,
    output wire [   2:0] m_axi_arprot,
    output wire [   3:0] m_axi_arqos,
    output wire          m_axi_arvalid,
    input  wire          m_axi_arready,
    input  wire [   7:0] m_axi_rid,
    input  wire [1023:0] m_axi_rdata,
    input  wire [   1:0] m_axi_rresp,
    input  wire          m_axi_rlast,
    input  wire          m_axi_rvalid,
    output wire          m_axi_rready,

    // Events
    output wire exe_evt_denied,
    output wire exe_evt_nowin,
    output wire exe_evt_dstmis,
    output wire exe_evt_stale,
    output wire exe_evt_stray
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Local sizes and field positions
  // ==========================================================================
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = 3'd4;
  // Three address entries keep one issue per cycle, as the room check counts
  // the entry in issue stage 1
  localparam integer AX_DEPTH = 3;
  localparam integer AX_COUNT_W = 2;
  localparam [AX_COUNT_W:0] AX_LIMIT = 3'd3;
  localparam integer RQ_W = 16;
  localparam integer WQ_W = 15;
  localparam integer AR_W = 78;
  localparam integer AW_W = 84;
  localparam [1:0] KIND_RD = 2'd0;
  localparam [1:0] KIND_WR = 2'd1;
  localparam [1:0] KIND_ATM = 2'd2;
  localparam [2:0] ERR_LIMIT = 3'd3;
  // W jobs are queued at issue stage 2, so two entries may be in flight
  localparam integer JOB_DEPTH = 5;
  localparam integer JOB_COUNT_W = 3;
  localparam [JOB_COUNT_W:0] JOB_LIMIT = 4'd5;

  // The link state itself is not needed, the loss pulse marks sessions
  /* verilator lint_off UNUSEDSIGNAL */
  wire                unused_lnk_up = lnk_up;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Arrival: slot, header and data memories
  // ==========================================================================
  // The REQ credits guarantee a free slot, the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                slot_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         6:0] arr_slot;
  wire                slot_free_valid;
  wire [         6:0] slot_free_index;
  reg  [IB_SLOTS-1:0] slot_stale_q;

  dsl_ib_exe_free #(
      .COUNT(IB_SLOTS)
  ) u_slot_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(slot_avail),
      .alloc_ready(unpk_exe_valid),
      .alloc_index(arr_slot),
      .free_valid (slot_free_valid),
      .free_index (slot_free_index)
  );

  // A request taken in the cycle of a loss belongs to the old session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_stale_q <= {IB_SLOTS{1'b0}};
    end else if (lnk_loss) begin
      slot_stale_q <= {IB_SLOTS{1'b1}};
    end else if (unpk_exe_valid) begin
      slot_stale_q[arr_slot] <= 1'b0;
    end
  end

  // Slot headers, written at arrival and read once at issue. The header,
  // line and mask come straight from the rx_unpk output register.
  wire         issue_grant;
  wire [  6:0] issue_slot;
  wire [127:0] hdr_rdata;

  dsl_ram_1p #(
      .WIDTH    (REQ_HDR_W),
      .DEPTH    (IB_SLOTS),
      .COL_WIDTH(64),
      .MACRO    ("fakeram7_128x64")
  ) u_hdr_ram (
      .clk   (clk),
      .en    (unpk_exe_valid | issue_grant),
      .we    (unpk_exe_valid),
      .addr  (unpk_exe_valid ? arr_slot : issue_slot),
      .col_we(2'b11),
      .wdata (unpk_exe_hdr),
      .rdata (hdr_rdata)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  wire       dec_valid;
  wire [6:0] dec_slot;
  wire [1:0] dec_status;
  wire       dec_write;
  wire       dec_atomic;
  wire [6:0] dec_bucket;
  wire       sweep_done;

  dsl_ib_exe_fw u_fw (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_node_id     (cfg_node_id),
      .cfg_id_set      (cfg_id_set),
      .cfg_ibw_en      (cfg_ibw_en),
      .cfg_ibw_base    (cfg_ibw_base),
      .cfg_ibw_mask    (cfg_ibw_mask),
      .csr_exe_fw_req  (csr_exe_fw_req),
      .csr_exe_fw_we   (csr_exe_fw_we),
      .csr_exe_fw_row  (csr_exe_fw_row),
      .csr_exe_fw_wdata(csr_exe_fw_wdata),
      .exe_csr_fw_done (exe_csr_fw_done),
      .exe_csr_fw_rdata(exe_csr_fw_rdata),
      .arr_valid       (unpk_exe_valid),
      .arr_slot        (arr_slot),
      .arr_hdr         (unpk_exe_hdr),
      .arr_err         (unpk_exe_err),
      .dec_valid       (dec_valid),
      .dec_slot        (dec_slot),
      .dec_status      (dec_status),
      .dec_write       (dec_write),
      .dec_atomic      (dec_atomic),
      .dec_bucket      (dec_bucket),
      .evt_denied      (exe_evt_denied),
      .evt_nowin       (exe_evt_nowin),
      .evt_dstmis      (exe_evt_dstmis),
      .sweep_done      (sweep_done)
  );

  // ==========================================================================
  // Issue queues in arrival order
  // ==========================================================================
  // Failed checks join the read queue, which has no ordering hazards. Both
  // queues pop from flops, so the issue decision starts from flops.
  wire            dec_ok = (dec_status == AXI_RESP_OKAY);
  wire            rq_push = dec_valid & (~dec_ok | ~dec_write);
  wire            wq_push = dec_valid & dec_ok & dec_write;
  wire            rq_valid;
  wire [RQ_W-1:0] rq_head;
  wire            rq_pop;
  wire            wq_valid;
  wire [WQ_W-1:0] wq_head;
  wire [WQ_W-1:0] wq_next;
  wire            wq_pop;
  // Both queues hold at most one entry per slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire            rq_ready;
  wire            wq_ready;
  wire [RQ_W-1:0] rq_next;
  wire [     7:0] rq_count;
  wire [     7:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsl_ib_exe_rfq #(
      .WIDTH(RQ_W),
      .DEPTH(IB_SLOTS),
      .MACRO("fakeregfile_128x64")
  ) u_read_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rq_push),
      .push_ready(rq_ready),
      .push_data ({dec_bucket, dec_status, dec_slot}),
      .pop_valid (rq_valid),
      .pop_ready (rq_pop),
      .pop_data  (rq_head),
      .next_data (rq_next),
      .count     (rq_count)
  );

  dsl_ib_exe_rfq #(
      .WIDTH(WQ_W),
      .DEPTH(IB_SLOTS),
      .MACRO("fakeregfile_128x64")
  ) u_write_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wq_push),
      .push_ready(wq_ready),
      .push_data ({dec_atomic, dec_bucket, dec_slot}),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .next_data (wq_next),
      .count     (wq_count)
  );

  // ==========================================================================
  // Issue stage 0: pick a queue head and read its header
  // ==========================================================================
  wire ctx_avail;
  wire [6:0] ctx_index;
  wire ctx_free_valid;
  wire [6:0] ctx_free_index;
  wire ar_head_wait;
  wire aw_head_wait;
  wire [127:0] aw_busy;
  wire [127:0] atm_pending;
  wire [6:0] aw_pop_id;
  wire aw_emptied;
  wire [6:0] atm_clear_bucket;
  wire atm_cleared;
  wire [AX_COUNT_W-1:0] ar_count;
  wire [AX_COUNT_W-1:0] aw_count;
  wire [JOB_COUNT_W-1:0] job_count;
  wire [OUT_COUNT_W-1:0] fq_count;
  wire [1:0] err_count;

  reg i1_valid_q;
  reg i1_write_q;
  reg i1_atomic_q;
  reg [1:0] i1_status_q;
  reg [6:0] i1_slot_q;
  reg [6:0] i1_ctx_q;
  reg [6:0] i1_bucket_q;
  reg prefer_write_q;

  wire [6:0] rq_slot = rq_head[6:0];
  wire [1:0] rq_status = rq_head[8:7];
  wire [6:0] rq_bucket = rq_head[15:9];
  wire rq_error = (rq_status != AXI_RESP_OKAY);
  wire [6:0] wq_slot = wq_head[6:0];
  wire [6:0] wq_bucket = wq_head[13:7];
  wire wq_atomic = wq_head[14];

  reg i2_valid_q;
  reg i2_any_write_q;
  reg i2_atm_write_q;
  reg i2_error_q;

  wire i1_read_ok = i1_valid_q & ~i1_write_q & (i1_status_q == AXI_RESP_OKAY);
  wire i1_slot_done = i1_valid_q & ~i1_write_q;
  wire i1_any_write = i1_valid_q & i1_write_q;
  wire i1_atm_write = i1_valid_q & i1_write_q & i1_atomic_q;

  wire ar_room = ({1'b0, ar_count} + {2'b00, i1_read_ok}) < AX_LIMIT;
  wire aw_room = ({1'b0, aw_count} + {2'b00, i1_any_write}) < AX_LIMIT;
  wire fq_room = ({1'b0, fq_count} + {3'b000, i1_slot_done}) < {1'b0, OUT_LIMIT};

  // An atomic waits for every earlier write of its bucket, and later writes
  // of the bucket wait for the atomic's B. Writes in issue stages 1 and 2 are
  // not in the lists yet, nor a plain write in the append register of u_ctx.
  // The bucket state of the head comes from the lookahead registers.
  reg i3_write_q;
  wire wq_atm;
  wire wq_busy;
  wire i2_any_write = i2_valid_q & i2_any_write_q;
  wire i2_atm_write = i2_valid_q & i2_atm_write_q;
  wire [JOB_COUNT_W:0] job_held = {1'b0, job_count} + {{JOB_COUNT_W{1'b0}}, i1_any_write} +
      {{JOB_COUNT_W{1'b0}}, i2_any_write};
  wire job_room = (job_held < JOB_LIMIT);
  wire write_clear = wq_atomic ?
      (~wq_busy & ~wq_atm & ~i1_any_write & ~i2_any_write & ~i3_write_q) :
      (~wq_atm & ~i1_atm_write & ~i2_atm_write);

  wire i1_error = i1_slot_done & ~i1_read_ok;
  wire [2:0] err_held = {1'b0, err_count} + {2'b00, i1_error} + {2'b00, i2_valid_q & i2_error_q};
  wire err_room = (err_held < ERR_LIMIT);

  // An append waits while a head write of its list waits for the file port
  wire read_eligible = rq_valid & ctx_avail & fq_room &
      (rq_error ? err_room : (ar_room & ~ar_head_wait));
  wire write_eligible = wq_valid & ctx_avail & aw_room & job_room & write_clear &
      (wq_atomic | ~aw_head_wait);
  wire pick_write = write_eligible & (~read_eligible | prefer_write_q);

  // Arrival writes win the header memory
  assign issue_grant = ~unpk_exe_valid & (read_eligible | write_eligible);
  assign issue_slot  = pick_write ? wq_slot : rq_slot;
  assign rq_pop      = issue_grant & ~pick_write;
  assign wq_pop      = issue_grant & pick_write;

  wire tail_rd_valid = issue_grant & (pick_write ? ~wq_atomic : ~rq_error);
  wire [6:0] tail_rd_bucket = pick_write ? wq_bucket : rq_bucket;

  dsl_ib_exe_free #(
      .COUNT(IB_CTXS)
  ) u_ctx_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(ctx_avail),
      .alloc_ready(issue_grant),
      .alloc_index(ctx_index),
      .free_valid (ctx_free_valid),
      .free_index (ctx_free_index)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_valid_q     <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      i1_valid_q <= issue_grant;
      if (issue_grant) begin
        prefer_write_q <= ~pick_write;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_grant) begin
      i1_write_q  <= pick_write;
      i1_atomic_q <= pick_write & wq_atomic;
      i1_status_q <= pick_write ? AXI_RESP_OKAY : rq_status;
      i1_slot_q   <= issue_slot;
      i1_ctx_q    <= ctx_index;
      i1_bucket_q <= tail_rd_bucket;
    end
  end

  // ==========================================================================
  // Issue stage 1: decode the header, fill the context, queue AR or AW
  // ==========================================================================
  wire [     5:0] h_opcode = hdr_rdata[MQ_OPC_LSB+:MQ_OPC_W];
  wire [     9:0] h_src = hdr_rdata[MQ_SRC_LSB+:NODE_W];
  wire [     7:0] h_tag = hdr_rdata[RQ_TAG_LSB+:TAG_W];
  wire [     3:0] h_gen = hdr_rdata[RQ_GEN_LSB+:GEN_W];
  wire [     7:0] h_nbm1 = hdr_rdata[RQ_NBM1_LSB+:8];
  wire [     5:0] h_atop = hdr_rdata[RQ_ATOP_LSB+:AXI_ATOP_W];
  wire [     2:0] h_size = hdr_rdata[RQ_SIZE_LSB+:3];
  wire [     2:0] h_prot = hdr_rdata[RQ_PROT_LSB+:3];
  wire [    47:0] h_addr = hdr_rdata[RQ_ADDR_LSB+:ADDR_W];
  wire [     3:0] h_cache = hdr_rdata[RQ_CACHE_LSB+:4];
  wire [     3:0] h_qos = hdr_rdata[RQ_QOS_LSB+:4];
  // Length, destination and the zero bits [127:120] were used by the checks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     7:0] h_unused_top = hdr_rdata[127:120];
  wire [    15:0] h_unused_route = hdr_rdata[21:6];
  /* verilator lint_on UNUSEDSIGNAL */

  wire            h_is_atm = (h_opcode == OPC_ATM);
  wire            h_atm_data = h_is_atm & (h_atop[5:4] != ATOP_STORE) & (h_atop[5:4] != ATOP_NONE);
  wire [     1:0] h_kind = (h_opcode == OPC_RD) ? KIND_RD : (h_atm_data ? KIND_ATM : KIND_WR);
  wire [     7:0] h_size_mask = (8'd1 << h_size) - 8'd1;
  wire [     7:0] h_offset = h_is_atm ? (h_addr[7:0] & ~h_size_mask) : h_addr[7:0];
  wire [     7:0] h_nbm1_eff = h_is_atm ? h_size_mask : h_nbm1;
  // The low sum bits and the beat count's carry are not needed, the range
  // lies in one 256-byte block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     8:0] h_nq_sum = {6'd0, h_offset[2:0]} + {1'b0, h_nbm1_eff} + 9'd8;
  wire [     8:0] h_span = {1'b0, h_addr[7:0] & h_size_mask} + {1'b0, h_nbm1};
  wire [     8:0] h_beats = h_span >> h_size;
  /* verilator lint_on UNUSEDSIGNAL */
  // Quanta from the offset's quantum through the last byte, plus the header
  wire [     5:0] h_len = h_nq_sum[8:3] + 6'd1;
  // Beats of size 2^size from the start container through the last byte
  wire [     7:0] h_axlen = i1_atomic_q ? 8'd0 : h_beats[7:0];
  // Address of the second R beat, where the lane enables start
  wire [     7:0] h_second = (h_addr[7:0] & ~h_size_mask) + (8'd1 << h_size);
  wire [     7:0] h_awid = i1_atomic_q ? {1'b1, i1_ctx_q} : {1'b0, i1_bucket_q};

  // Output queues toward the manager port
  wire            ar_valid;
  wire [AR_W-1:0] ar_head;
  wire            aw_valid;
  wire [AW_W-1:0] aw_head;
  // Entries are counted at issue, so no queue refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire            ar_ready;
  wire            aw_ready;
  wire            fq_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  dsl_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AX_DEPTH)
  ) u_ar_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_read_ok),
      .push_ready(ar_ready),
      .push_data ({h_qos, h_prot, h_cache, h_size, h_axlen, h_addr, 1'b0, i1_bucket_q}),
      .pop_valid (ar_valid),
      .pop_ready (m_axi_arready),
      .pop_data  (ar_head),
      .count     (ar_count)
  );

  dsl_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AX_DEPTH)
  ) u_aw_q (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(i1_any_write),
      .push_ready(aw_ready),
      .push_data({
        i1_atomic_q ? h_atop : 6'd0, h_qos, h_prot, h_cache, h_size, h_axlen, h_addr, h_awid
      }),
      .pop_valid(aw_valid),
      .pop_ready(m_axi_awready),
      .pop_data(aw_head),
      .count(aw_count)
  );

  assign m_axi_arid    = ar_head[7:0];
  assign m_axi_araddr  = ar_head[55:8];
  assign m_axi_arlen   = ar_head[63:56];
  assign m_axi_arsize  = ar_head[66:64];
  assign m_axi_arcache = ar_head[70:67];
  assign m_axi_arprot  = ar_head[73:71];
  assign m_axi_arqos   = ar_head[77:74];
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arvalid = ar_valid;

  assign m_axi_awid    = aw_head[7:0];
  assign m_axi_awaddr  = aw_head[55:8];
  assign m_axi_awlen   = aw_head[63:56];
  assign m_axi_awsize  = aw_head[66:64];
  assign m_axi_awcache = aw_head[70:67];
  assign m_axi_awprot  = aw_head[73:71];
  assign m_axi_awqos   = aw_head[77:74];
  assign m_axi_awatop  = aw_head[83:78];
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awvalid = aw_valid;

  // ==========================================================================
  // Issue stage 2: context fill
  // ==========================================================================
  // The context record and flags are written a cycle after the AR or AW is
  // queued, and the lists a cycle later from the append register of u_ctx.
  // The fill is then driven from flops, and the list append still lands no
  // later than the earliest R or B of the request.
  reg [6:0] i2_ctx_q;
  reg [9:0] i2_src_q;
  reg [7:0] i2_tag_q;
  reg [3:0] i2_gen_q;
  reg [1:0] i2_kind_q;
  reg [1:0] i2_status_q;
  reg [7:0] i2_offset_q;
  reg [5:0] i2_len_q;
  reg [2:0] i2_size_q;
  reg [7:0] i2_second_q;
  reg       i2_stale_q;
  reg       i2_read_q;
  reg       i2_write_q;
  reg [6:0] i2_bucket_q;
  reg [6:0] i2_slot_q;
  reg [7:0] i2_start_q;
  reg [7:0] i2_beats_m1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i2_valid_q <= 1'b0;
      i3_write_q <= 1'b0;
    end else begin
      i2_valid_q <= i1_valid_q;
      i3_write_q <= i2_valid_q & i2_write_q;
    end
  end

  always @(posedge clk) begin
    if (i1_valid_q) begin
      i2_ctx_q       <= i1_ctx_q;
      i2_src_q       <= h_src;
      i2_tag_q       <= h_tag;
      i2_gen_q       <= h_gen;
      i2_kind_q      <= h_kind;
      i2_status_q    <= i1_status_q;
      i2_offset_q    <= h_offset;
      i2_len_q       <= h_len;
      i2_size_q      <= h_size;
      i2_second_q    <= h_second;
      i2_stale_q     <= slot_stale_q[i1_slot_q] | lnk_loss;
      i2_read_q      <= i1_read_ok;
      i2_write_q     <= i1_any_write & ~i1_atomic_q;
      i2_atm_write_q <= i1_atm_write;
      i2_any_write_q <= i1_any_write;
      i2_error_q     <= i1_error;
      i2_bucket_q    <= i1_bucket_q;
      i2_slot_q      <= i1_slot_q;
      i2_start_q     <= h_addr[7:0];
      i2_beats_m1_q  <= h_axlen;
    end
  end

  // ==========================================================================
  // List tails
  // ==========================================================================
  // Tails of both lists of a bucket share one word, each half written with
  // its own mask. The word is read at issue stage 0 and completed in stage 1
  // with the appends made since the read, the newer first, so the fill of
  // stage 2 takes it from a register.
  wire        tail_we = i2_valid_q & (i2_read_q | i2_write_q);
  wire [13:0] tail_rdata;
  wire [13:0] tail_merged;
  reg  [13:0] tail_word_q;
  reg         tail_last_valid_q;
  reg  [ 6:0] tail_last_bucket_q;
  reg  [13:0] tail_last_word_q;

  assign tail_merged = i2_write_q ? {tail_word_q[13:7], i2_ctx_q} : {i2_ctx_q, tail_word_q[6:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_last_valid_q <= 1'b0;
    end else begin
      tail_last_valid_q <= tail_we;
    end
  end

  always @(posedge clk) begin
    tail_last_bucket_q <= i2_bucket_q;
    tail_last_word_q   <= tail_merged;
    if (tail_we && i2_bucket_q == i1_bucket_q) begin
      tail_word_q <= tail_merged;
    end else if (tail_last_valid_q && tail_last_bucket_q == i1_bucket_q) begin
      tail_word_q <= tail_last_word_q;
    end else begin
      tail_word_q <= tail_rdata;
    end
  end

  dsl_rf_1r1w #(
      .WIDTH(14),
      .DEPTH(IB_CTXS),
      .MACRO("fakeregfile_128x64")
  ) u_tail (
      .clk  (clk),
      .we   (tail_we),
      .waddr(i2_bucket_q),
      .wmask(i2_write_q ? 14'h007f : 14'h3f80),
      .wdata({i2_ctx_q, i2_ctx_q}),
      .re   (tail_rd_valid),
      .raddr(tail_rd_bucket),
      .rdata(tail_rdata)
  );

  // ==========================================================================
  // Write queue head lookahead
  // ==========================================================================
  // The bucket state of the head is looked up a cycle early for both heads
  // the next cycle can have, and the pop picks one at the edge. A clear at
  // that edge is known only after it, so the match with its bucket is
  // registered and the clear flag of u_ctx applies it. A set at the same edge
  // wins over a clear, as in u_ctx.
  reg        wq_atm_q;
  reg        wq_atm_hit_q;
  reg        wq_busy_q;
  reg        wq_busy_hit_q;

  // Candidate heads, without and with a pop
  wire [6:0] next_bucket = wq_next[13:7];
  wire [6:0] hold_bucket = wq_valid ? wq_bucket : next_bucket;

  // Sets at the edge, atomic fill and write list append
  wire       atm_set = i2_valid_q & i2_atm_write_q;
  wire       hold_atm_set = atm_set & (i2_bucket_q == hold_bucket);
  wire       next_atm_set = atm_set & (i2_bucket_q == next_bucket);
  wire       hold_busy_set = i3_write_q & (tail_last_bucket_q == hold_bucket);
  wire       next_busy_set = i3_write_q & (tail_last_bucket_q == next_bucket);

  wire       hold_atm = atm_pending[hold_bucket] | hold_atm_set;
  wire       next_atm = atm_pending[next_bucket] | next_atm_set;
  wire       hold_atm_hit = (atm_clear_bucket == hold_bucket) & ~hold_atm_set;
  wire       next_atm_hit = (atm_clear_bucket == next_bucket) & ~next_atm_set;
  wire       hold_busy = aw_busy[hold_bucket] | hold_busy_set;
  wire       next_busy = aw_busy[next_bucket] | next_busy_set;
  wire       hold_busy_hit = (aw_pop_id == hold_bucket) & ~hold_busy_set;
  wire       next_busy_hit = (aw_pop_id == next_bucket) & ~next_busy_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_atm_q      <= 1'b0;
      wq_atm_hit_q  <= 1'b0;
      wq_busy_q     <= 1'b0;
      wq_busy_hit_q <= 1'b0;
    end else begin
      wq_atm_q      <= wq_pop ? next_atm : hold_atm;
      wq_atm_hit_q  <= wq_pop ? next_atm_hit : hold_atm_hit;
      wq_busy_q     <= wq_pop ? next_busy : hold_busy;
      wq_busy_hit_q <= wq_pop ? next_busy_hit : hold_busy_hit;
    end
  end

  assign wq_atm  = wq_atm_q & ~(atm_cleared & wq_atm_hit_q);
  assign wq_busy = wq_busy_q & ~(aw_emptied & wq_busy_hit_q);

  // Only the bucket of the entry behind the head is looked up
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WQ_W-1:0] unused_wq_next = wq_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // W data
  // ==========================================================================
  // The job leaves for the write data partition from the stage 2 registers
  wire            w_free_valid;
  wire [     6:0] w_free_slot;

  dsl_ib_exe_wr #(
      .JOB_DEPTH  (JOB_DEPTH),
      .JOB_COUNT_W(JOB_COUNT_W)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .arr_valid   (unpk_exe_valid),
      .arr_opcode  (unpk_exe_hdr[MQ_OPC_LSB+:MQ_OPC_W]),
      .arr_slot    (arr_slot),
      .arr_data    (unpk_exe_data),
      .arr_mask    (unpk_exe_mask),
      .job_valid   (i2_valid_q & i2_any_write_q),
      .job_slot    (i2_slot_q),
      .job_start   (i2_start_q),
      .job_size    (i2_size_q),
      .job_beats_m1(i2_beats_m1_q),
      .job_atomic  (i2_atm_write_q),
      .job_count   (job_count),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .free_valid  (w_free_valid),
      .free_slot   (w_free_slot)
  );

  // ==========================================================================
  // Slot release and REQ credit
  // ==========================================================================
  // Reads and errors free their slot at issue stage 1, writes when the line
  // is read for W. The W side goes first, the other waits in a short queue.
  wire       fq_valid;
  wire [6:0] fq_head;
  wire       fq_pop = fq_valid & ~w_free_valid;
  reg        crd_free_q;

  dsl_fifo #(
      .WIDTH(7),
      .DEPTH(OUT_DEPTH)
  ) u_free_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(i1_slot_done),
      .push_ready(fq_ready),
      .push_data (i1_slot_q),
      .pop_valid (fq_valid),
      .pop_ready (fq_pop),
      .pop_data  (fq_head),
      .count     (fq_count)
  );

  assign slot_free_valid = w_free_valid | fq_valid;
  assign slot_free_index = w_free_valid ? w_free_slot : fq_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q <= 1'b0;
    end else begin
      crd_free_q <= slot_free_valid;
    end
  end

  assign exe_crd_free = crd_free_q;

  // ==========================================================================
  // Contexts, B and R, response output
  // ==========================================================================
  dsl_ib_exe_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .lnk_loss          (lnk_loss),
      .ctx_free_valid    (ctx_free_valid),
      .ctx_free_index    (ctx_free_index),
      .ar_head_wait      (ar_head_wait),
      .aw_head_wait      (aw_head_wait),
      .tail_word         (tail_word_q),
      .fill_valid        (i2_valid_q),
      .fill_ctx          (i2_ctx_q),
      .fill_src          (i2_src_q),
      .fill_tag          (i2_tag_q),
      .fill_gen          (i2_gen_q),
      .fill_kind         (i2_kind_q),
      .fill_status       (i2_status_q),
      .fill_offset       (i2_offset_q),
      .fill_len          (i2_len_q),
      .fill_size         (i2_size_q),
      .fill_second       (i2_second_q),
      .fill_stale        (i2_stale_q),
      .fill_read         (i2_read_q),
      .fill_write        (i2_write_q),
      .fill_atomic       (i2_atm_write_q),
      .fill_error        (i2_error_q),
      .fill_bucket       (i2_bucket_q),
      .err_count         (err_count),
      .aw_busy           (aw_busy),
      .atm_pending       (atm_pending),
      .aw_pop_id         (aw_pop_id),
      .aw_emptied        (aw_emptied),
      .atm_clear_bucket  (atm_clear_bucket),
      .atm_cleared       (atm_cleared),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .cfg_node_id       (cfg_node_id),
      .sweep_done        (sweep_done),
      .exe_pack_rsp_valid(exe_pack_rsp_valid),
      .exe_pack_rsp_ready(exe_pack_rsp_ready),
      .exe_pack_rsp_hdr  (exe_pack_rsp_hdr),
      .exe_pack_rsp_data (exe_pack_rsp_data),
      .evt_stale         (exe_evt_stale),
      .lnk_ready         (exe_lnk_ready),
      .evt_stray         (exe_evt_stray)
  );

endmodule
