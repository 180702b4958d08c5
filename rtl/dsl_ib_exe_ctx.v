// ============================================================================
// dsl_ib_exe_ctx.v : inbound contexts, per-ID lists, B and R return
// ============================================================================

module dsl_ib_exe_ctx (
    input wire clk,
    input wire rst_n,
    input wire lnk_loss,

    // Context release, one cycle after the response is taken
    output wire       ctx_free_valid,
    output wire [6:0] ctx_free_index,
    output wire       ar_head_wait,
    output wire       aw_head_wait,

    // Tails of the bucket of the fill, completed by the issue stages
    input wire [13:0] tail_word,

    // Context fill at issue stage 1
    input  wire       fill_valid,
    input  wire [6:0] fill_ctx,
    input  wire [9:0] fill_src,
    input  wire [7:0] fill_tag,
    input  wire [3:0] fill_gen,
    input  wire [1:0] fill_kind,
    input  wire [1:0] fill_status,
    input  wire [7:0] fill_offset,
    input  wire [5:0] fill_len,
    input  wire [2:0] fill_size,
    input  wire [7:0] fill_second,
    input  wire       fill_stale,
    input  wire       fill_read,
    input  wire       fill_write,
    input  wire       fill_atomic,
    input  wire       fill_error,
    input  wire [6:0] fill_bucket,
    output wire [1:0] err_count,

    // Write ordering state, by AWID bucket
    output wire [127:0] aw_busy,
    output wire [127:0] atm_pending,

    // Bucket clears, the bucket in this cycle and the flag in the next
    output wire [6:0] aw_pop_id,
    output wire       aw_emptied,
    output wire [6:0] atm_clear_bucket,
    output reg        atm_cleared,

    // B channel
    input  wire [7:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output reg        m_axi_bready,

    // R channel
    input  wire [   7:0] m_axi_rid,
    input  wire [1023:0] m_axi_rdata,
    input  wire [   1:0] m_axi_rresp,
    input  wire          m_axi_rlast,
    input  wire          m_axi_rvalid,
    output reg           m_axi_rready,

    // Responses to tx_pack
    input  wire [   9:0] cfg_node_id,
    input  wire          sweep_done,
    output wire          exe_pack_rsp_valid,
    input  wire          exe_pack_rsp_ready,
    output wire [  63:0] exe_pack_rsp_hdr,
    output wire [2047:0] exe_pack_rsp_data,
    output wire          evt_stale,
    output wire          lnk_ready,

    // Stray B or R burst
    output wire evt_stray
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDS = 128;
  localparam [1:0] KIND_RD = 2'd0;
  localparam [1:0] KIND_WR = 2'd1;
  localparam [1:0] KIND_ATM = 2'd2;
  localparam integer HALF_W = LINE_W / 2;
  localparam integer HALF_BYTES = LINE_BYTES / 2;
  localparam integer QUANTA = LINE_BYTES / 8;
  localparam integer QUANTUM_W = 64;

  // Response record fields
  localparam integer REC_SRC_LSB = 0;
  localparam integer REC_TAG_LSB = 10;
  localparam integer REC_GEN_LSB = 18;
  localparam integer REC_KIND_LSB = 22;
  localparam integer REC_STATUS_LSB = 24;
  localparam integer REC_OFFSET_LSB = 26;
  localparam integer REC_LEN_LSB = 34;
  localparam integer REC_W = 40;

  // AR list entry: context, second-beat address, beat size
  localparam integer AR_SECOND_LSB = 7;
  localparam integer AR_SIZE_LSB = 15;
  localparam integer AR_ENTRY_W = 18;

  localparam integer STRAY_OWED_W = 3;

  // Appends come three cycles after the issue check of pend_busy
  localparam integer LIST_PEND_SLOTS = 4;
  localparam integer ERR_DEPTH = 3;

  function automatic [1:0] worst;
    input [1:0] a;
    input [1:0] b;
    reg [1:0] na;
    reg [1:0] nb;
    begin
      // EXOKAY counts as OKAY
      na    = (a == AXI_RESP_EXOKAY) ? AXI_RESP_OKAY : a;
      nb    = (b == AXI_RESP_EXOKAY) ? AXI_RESP_OKAY : b;
      worst = (na > nb) ? na : nb;
    end
  endfunction

  // ==========================================================================
  // Per-context flops
  // ==========================================================================
  reg  [IB_CTXS-1:0] ctx_stale_q;
  reg  [IB_CTXS-1:0] ctx_await_b_q;
  reg  [IB_CTXS-1:0] ctx_await_r_q;
  reg  [    IDS-1:0] atm_pending_q;
  wire               cand_take;
  wire [        1:0] line_release;

  assign atm_pending = atm_pending_q;

  // ==========================================================================
  // List append register
  // ==========================================================================
  // The append reaches the lists one cycle after the fill. The same-cycle
  // pop bypass of a list then starts from these flops and not from the fill
  // ports. The earliest R of a read comes in the append cycle, which the list
  // covers through its head write forwarding.
  reg       app_read_q;
  reg       app_write_q;
  reg [6:0] app_bucket_q;
  reg [6:0] app_ctx_q;
  reg [7:0] app_second_q;
  reg [2:0] app_size_q;
  reg [6:0] app_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_read_q  <= 1'b0;
      app_write_q <= 1'b0;
    end else begin
      app_read_q  <= fill_valid & fill_read;
      app_write_q <= fill_valid & fill_write;
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      app_bucket_q <= fill_bucket;
      app_ctx_q    <= fill_ctx;
      app_second_q <= fill_second;
      app_size_q   <= fill_size;
      app_tail_q   <= fill_write ? tail_word[6:0] : tail_word[13:7];
    end
  end

  // ==========================================================================
  // Per-ID lists
  // ==========================================================================
  wire                  b_fire;
  wire                  r_fire;
  wire                  r_first;
  wire                  aw_pend_busy;
  wire                  ar_pend_busy;
  wire                  aw_s1_first;
  wire                  aw_s1_known;
  wire [           6:0] aw_s1_entry;
  wire                  ar_s1_first;
  wire                  ar_s1_known;
  wire [AR_ENTRY_W-1:0] ar_s1_entry;
  wire [       IDS-1:0] ar_valid;
  wire [           6:0] ar_pop_id;
  wire                  ar_emptied;

  dsl_ib_exe_list #(
      .ENTRY_W   (7),
      .PEND_SLOTS(LIST_PEND_SLOTS)
  ) u_aw_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .app_valid (app_write_q),
      .app_id    (app_bucket_q),
      .app_entry (app_ctx_q),
      .app_tail  (app_tail_q),
      .pend_busy (aw_pend_busy),
      .list_valid(aw_busy),
      .pop_id    (aw_pop_id),
      .emptied   (aw_emptied),
      .beat_valid(b_fire & ~m_axi_bid[7]),
      .beat_id   (m_axi_bid[6:0]),
      .beat_first(1'b1),
      .beat_last (1'b1),
      .s1_first  (aw_s1_first),
      .s1_known  (aw_s1_known),
      .s1_entry  (aw_s1_entry)
  );

  dsl_ib_exe_list #(
      .ENTRY_W   (AR_ENTRY_W),
      .PEND_SLOTS(LIST_PEND_SLOTS)
  ) u_ar_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .app_valid (app_read_q),
      .app_id    (app_bucket_q),
      .app_entry ({app_size_q, app_second_q, app_ctx_q}),
      .app_tail  (app_tail_q),
      .pend_busy (ar_pend_busy),
      .list_valid(ar_valid),
      .pop_id    (ar_pop_id),
      .emptied   (ar_emptied),
      .beat_valid(r_fire & ~m_axi_rid[7]),
      .beat_id   (m_axi_rid[6:0]),
      .beat_first(r_first),
      .beat_last (m_axi_rlast),
      .s1_first  (ar_s1_first),
      .s1_known  (ar_s1_known),
      .s1_entry  (ar_s1_entry)
  );

  assign ar_head_wait = ar_pend_busy;
  assign aw_head_wait = aw_pend_busy;

  // Read list outputs kept for the list itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDS-1:0] unused_ar_valid = ar_valid;
  wire [    6:0] unused_ar_pop_id = ar_pop_id;
  wire           unused_ar_emptied = ar_emptied;
  wire           unused_aw_first = aw_s1_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bucket of each atomic, read back at its B
  wire [    6:0] atm_bucket_rdata;

  dsl_rf_1r1w #(
      .WIDTH(7),
      .DEPTH(IB_CTXS),
      .MACRO("fakeregfile_128x64")
  ) u_atm_bucket (
      .clk  (clk),
      .we   (fill_valid & fill_atomic),
      .waddr(fill_ctx),
      .wmask(7'h7f),
      .wdata(fill_bucket),
      .re   (b_fire & m_axi_bid[7]),
      .raddr(m_axi_bid[6:0]),
      .rdata(atm_bucket_rdata)
  );

  assign atm_clear_bucket = atm_bucket_rdata;

  // ==========================================================================
  // B return
  // ==========================================================================
  reg       b1_valid_q;
  reg       b1_atomic_q;
  reg [6:0] b1_id_q;
  reg [1:0] b1_resp_q;

  assign b_fire = m_axi_bvalid & m_axi_bready;

  // BREADY drops while an AW head write waits, so the pops that fill the
  // head file port every cycle pause and let the waiting write in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      b1_valid_q   <= 1'b0;
    end else begin
      m_axi_bready <= ~aw_pend_busy;
      b1_valid_q   <= b_fire;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      b1_atomic_q <= m_axi_bid[7];
      b1_id_q     <= m_axi_bid[6:0];
      b1_resp_q   <= m_axi_bresp;
    end
  end

  wire [       6:0] b1_ctx = b1_atomic_q ? b1_id_q : aw_s1_entry;
  wire              b1_known = b1_atomic_q ? ctx_await_b_q[b1_id_q] : aw_s1_known;
  wire              b1_ok = b1_valid_q & b1_known;
  wire              b1_stray = b1_valid_q & ~b1_known;

  // ==========================================================================
  // R return
  // ==========================================================================
  reg               r_in_burst_q;
  reg               r_burst_line_q;
  reg               r_burst_known_q;
  reg  [       6:0] r_burst_ctx_q;
  reg  [       7:0] r_addr_q;
  reg  [       2:0] r_size_q;
  reg  [       1:0] line_alloc_q;
  reg  [       1:0] line_complete_q;
  reg  [       1:0] line_wait_b_q;
  reg  [       1:0] line_status_q                                                 [0:1];
  reg  [       6:0] line_ctx_q                                                    [0:1];
  reg  [HALF_W-1:0] line_half_q                                                   [0:3];

  reg               r1_valid_q;
  reg               r1_first_q;
  reg               r1_last_q;
  reg               r1_atomic_q;
  reg  [       6:0] r1_id_q;
  reg  [       1:0] r1_resp_q;
  reg               r1_line_q;

  wire              r_free_line = line_alloc_q[0];

  assign r_fire  = m_axi_rvalid & m_axi_rready;
  assign r_first = ~r_in_burst_q;

  // Stage 1 of a beat: the first beat of a burst finds its context
  wire r1_look = r1_valid_q & r1_first_q;
  wire [6:0] r1_first_ctx = r1_atomic_q ? r1_id_q : ar_s1_entry[6:0];
  wire r1_first_known = r1_atomic_q ? ctx_await_r_q[r1_id_q] : ar_s1_known;
  wire [6:0] r1_ctx = r1_first_q ? r1_first_ctx : r_burst_ctx_q;
  wire r1_known = r1_first_q ? r1_first_known : r_burst_known_q;
  wire r1_ok = r1_valid_q & r1_known;
  wire r1_stray = r1_look & ~r1_first_known;
  wire r1_atm_wait = r1_atomic_q & ctx_await_b_q[r1_ctx] & ~(b1_ok & (b1_ctx == r1_ctx));

  // The atomic list lookup is not used for atomic IDs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ar_first = ar_s1_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Beat placement into the staging line
  // --------------------------------------------------------------------------
  // The first beat is written with every lane into both halves of the free
  // line, before its context is known. Each byte in range is written again by
  // its own beat, so only later beats need the lane enables.
  wire [7:0] place_addr = r1_look ? ar_s1_entry[AR_SECOND_LSB+:8] : r_addr_q;
  wire [2:0] place_size = r1_look ? ar_s1_entry[AR_SIZE_LSB+:3] : r_size_q;
  wire place_known = r1_look ? r1_first_known : r_burst_known_q;
  wire [7:0] place_mask = (8'd1 << place_size) - 8'd1;
  wire [HALF_BYTES-1:0] lane_en;
  wire place_fire = r_fire & ~r_first & place_known;
  wire [3:0] half_all;
  wire [3:0] half_lanes;

  assign half_all[0]   = r_fire & r_first & ~r_free_line;
  assign half_all[1]   = r_fire & r_first & ~r_free_line;
  assign half_all[2]   = r_fire & r_first & r_free_line;
  assign half_all[3]   = r_fire & r_first & r_free_line;
  assign half_lanes[0] = place_fire & ~r_burst_line_q & ~place_addr[7];
  assign half_lanes[1] = place_fire & ~r_burst_line_q & place_addr[7];
  assign half_lanes[2] = place_fire & r_burst_line_q & ~place_addr[7];
  assign half_lanes[3] = place_fire & r_burst_line_q & place_addr[7];

  genvar lane;
  genvar half;
  generate
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_lane
      localparam [6:0] LANE = lane;
      assign lane_en[lane] = (((LANE ^ place_addr[6:0]) & ~place_mask[6:0]) == 7'd0);
    end

    // Half h of line l is line_half_q[2*l+h]
    for (half = 0; half < 4; half = half + 1) begin : g_half
      for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_byte
        always @(posedge clk) begin
          if (half_all[half] || (half_lanes[half] && lane_en[lane])) begin
            line_half_q[half][lane*8+:8] <= m_axi_rdata[lane*8+:8];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (place_fire) begin
      r_addr_q <= (place_addr & ~place_mask) + (8'd1 << place_size);
      r_size_q <= place_size;
    end else if (r1_look) begin
      r_addr_q <= place_addr;
      r_size_q <= place_size;
    end
  end

  // --------------------------------------------------------------------------
  // Burst state and RREADY
  // --------------------------------------------------------------------------
  wire [1:0] line_reserve = {2{r_fire & r_first}} & {r_free_line, ~r_free_line};
  wire [1:0] line_unknown = {2{r1_stray}} & {r1_line_q, ~r1_line_q};
  wire [1:0] line_alloc_next = (line_alloc_q | line_reserve) & ~line_unknown & ~line_release;
  wire       in_burst_next = r_fire ? ~m_axi_rlast : r_in_burst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready    <= 1'b0;
      r_in_burst_q    <= 1'b0;
      r_burst_known_q <= 1'b0;
      r1_valid_q      <= 1'b0;
      line_alloc_q    <= 2'b00;
    end else begin
      // RREADY falls only while both lines are taken
      m_axi_rready <= in_burst_next | ~&line_alloc_next;
      r_in_burst_q <= in_burst_next;
      if (r1_look) begin
        r_burst_known_q <= r1_first_known;
      end
      r1_valid_q   <= r_fire;
      line_alloc_q <= line_alloc_next;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r1_first_q  <= r_first;
      r1_last_q   <= m_axi_rlast;
      r1_atomic_q <= m_axi_rid[7];
      r1_id_q     <= m_axi_rid[6:0];
      r1_resp_q   <= m_axi_rresp;
      r1_line_q   <= r_first ? r_free_line : r_burst_line_q;
    end
    if (r_fire && r_first) begin
      r_burst_line_q <= r_free_line;
    end
    if (r1_look) begin
      r_burst_ctx_q <= r1_first_ctx;
    end
  end

  // ==========================================================================
  // Header-only completions: errors and write responses
  // ==========================================================================
  // Write responses and errors share one queue. A write response goes first,
  // an error waits in a short queue, which issue fills only with room.
  wire [1:0] b1_line_hit;
  wire       b_done_push;
  wire       err_valid;
  wire [6:0] err_head;
  wire       err_pop;
  wire       hq_valid;
  wire [6:0] hq_head;
  wire       hq_pop;
  // The error queue is counted at issue, and the shared queue holds at most
  // one entry per context, so neither refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire       err_ready;
  wire       hq_ready;
  wire [7:0] hq_count;
  wire [6:0] hq_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b1_line_hit[0] = b1_ok & line_alloc_q[0] & line_complete_q[0] & (line_ctx_q[0] == b1_ctx);
  assign b1_line_hit[1] = b1_ok & line_alloc_q[1] & line_complete_q[1] & (line_ctx_q[1] == b1_ctx);

  // An atomic B completes here only for AtomicStore, the others wait for R
  assign b_done_push = b1_ok & (~b1_atomic_q | (~ctx_await_r_q[b1_ctx] & ~|b1_line_hit));
  assign err_pop = err_valid & ~b_done_push;

  dsl_fifo #(
      .WIDTH(7),
      .DEPTH(ERR_DEPTH)
  ) u_err_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_valid & fill_error),
      .push_ready(err_ready),
      .push_data (fill_ctx),
      .pop_valid (err_valid),
      .pop_ready (err_pop),
      .pop_data  (err_head),
      .count     (err_count)
  );

  dsl_ib_exe_rfq #(
      .WIDTH(7),
      .DEPTH(IB_CTXS),
      .MACRO("fakeregfile_128x64")
  ) u_done_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_done_push | err_valid),
      .push_ready(hq_ready),
      .push_data (b_done_push ? b1_ctx : err_head),
      .pop_valid (hq_valid),
      .pop_ready (hq_pop),
      .pop_data  (hq_head),
      .next_data (hq_next),
      .count     (hq_count)
  );

  // ==========================================================================
  // Completion arbiter and candidate register
  // ==========================================================================
  wire [1:0] line_ready = line_alloc_q & line_complete_q & ~line_wait_b_q;
  wire [2:0] done_req = {hq_valid, line_ready};
  wire [2:0] done_grant;
  reg cand_valid_q;
  reg [6:0] cand_ctx_q;
  reg cand_has_line_q;
  reg cand_line_q;
  wire cand_load = (|done_req) & (~cand_valid_q | cand_take);
  wire [6:0] cand_pick = ({7{done_grant[0]}} & line_ctx_q[0]) |
      ({7{done_grant[1]}} & line_ctx_q[1]) | ({7{done_grant[2]}} & hq_head);

  dsl_rr_arb #(
      .REQUESTERS(3)
  ) u_done_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (done_req),
      .grant (done_grant),
      .accept(cand_load)
  );

  assign hq_pop = cand_load & done_grant[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (cand_load) begin
      cand_valid_q <= 1'b1;
    end else if (cand_take) begin
      cand_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cand_load) begin
      cand_ctx_q      <= cand_pick;
      cand_has_line_q <= done_grant[0] | done_grant[1];
      cand_line_q     <= done_grant[1];
    end
  end

  // The record is read again every cycle the candidate waits, because the
  // file holds its read data for one cycle only
  wire [REC_W-1:0] rec_rdata;
  wire [REC_W-1:0] rec_wdata;

  assign rec_wdata[REC_SRC_LSB+:10]   = fill_src;
  assign rec_wdata[REC_TAG_LSB+:8]    = fill_tag;
  assign rec_wdata[REC_GEN_LSB+:4]    = fill_gen;
  assign rec_wdata[REC_KIND_LSB+:2]   = fill_kind;
  assign rec_wdata[REC_STATUS_LSB+:2] = fill_status;
  assign rec_wdata[REC_OFFSET_LSB+:8] = fill_offset;
  assign rec_wdata[REC_LEN_LSB+:6]    = fill_len;

  dsl_rf_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(IB_CTXS),
      .MACRO("fakeregfile_128x64")
  ) u_record (
      .clk  (clk),
      .we   (fill_valid),
      .waddr(fill_ctx),
      .wmask({REC_W{1'b1}}),
      .wdata(rec_wdata),
      .re   (cand_load | cand_valid_q),
      .raddr(cand_load ? cand_pick : cand_ctx_q),
      .rdata(rec_rdata)
  );

  // BRESP of each write, written at its B and read with the record
  wire [1:0] cand_bresp;

  dsl_rf_1r1w #(
      .WIDTH(2),
      .DEPTH(IB_CTXS),
      .MACRO("fakeregfile_128x64")
  ) u_bresp (
      .clk  (clk),
      .we   (b1_ok),
      .waddr(b1_ctx),
      .wmask(2'b11),
      .wdata(b1_resp_q),
      .re   (cand_load | cand_valid_q),
      .raddr(cand_load ? cand_pick : cand_ctx_q),
      .rdata(cand_bresp)
  );

  wire [1:0] rec_status = rec_rdata[REC_STATUS_LSB+:2];
  wire [1:0] rec_kind = rec_rdata[REC_KIND_LSB+:2];

  // A failed check decides the status, otherwise B and R do
  wire [1:0] cand_line_status = line_status_q[cand_line_q];
  wire [1:0] cand_status = (rec_status != AXI_RESP_OKAY) ? rec_status :
      ((rec_kind != KIND_RD) ? worst(
      AXI_RESP_OKAY, cand_bresp
  ) : AXI_RESP_OKAY);
  wire cand_stale = ctx_stale_q[cand_ctx_q];

  wire stale_staged = (line_alloc_q[0] & line_complete_q[0] & ctx_stale_q[line_ctx_q[0]]) |
      (line_alloc_q[1] & line_complete_q[1] & ctx_stale_q[line_ctx_q[1]]) |
      (cand_valid_q & cand_has_line_q & ctx_stale_q[cand_ctx_q]);

  // ==========================================================================
  // Response output
  // ==========================================================================
  reg out_valid_q;
  reg [63:0] out_hdr_q;
  reg [1:0] out_select_q;
  reg [QUANTA-1:0] out_quanta0_q;
  reg [QUANTA-1:0] out_quanta1_q;
  reg evt_stale_q;
  reg lnk_ready_q;
  reg ctx_free_valid_q;
  reg [6:0] ctx_free_index_q;

  wire out_fire = out_valid_q & exe_pack_rsp_ready;
  wire out_free = ~out_valid_q | exe_pack_rsp_ready;
  // Nothing is taken in the loss cycle, so every later pick sees the new
  // stale marks
  wire take_drop = cand_valid_q & cand_stale & ~lnk_loss;
  wire take_load = cand_valid_q & ~cand_stale & out_free & ~lnk_loss;
  wire loss_drop = lnk_loss & out_valid_q & ~exe_pack_rsp_ready;
  wire out_leave = out_fire | loss_drop;
  wire [1:0] rsp_final = cand_has_line_q ? worst(cand_line_status, cand_status) : cand_status;
  wire rsp_no_data = (rsp_final != AXI_RESP_OKAY) | (rec_kind == KIND_WR);
  wire [5:0] rsp_len = rsp_no_data ? 6'd1 : rec_rdata[REC_LEN_LSB+:6];
  wire [5:0] rsp_opcode = OPC_RD_RSP + {4'b0000, rec_kind};
  wire [63:0] rsp_hdr = {
    10'd0,
    rec_rdata[REC_OFFSET_LSB+:8],
    rsp_final,
    rec_rdata[REC_GEN_LSB+:4],
    rec_rdata[REC_TAG_LSB+:8],
    cfg_node_id,
    rec_rdata[REC_SRC_LSB+:10],
    rsp_len,
    rsp_opcode
  };

  // Quanta of the line carried by the message, from the offset's quantum
  wire [5:0] rsp_first = {1'b0, rec_rdata[REC_OFFSET_LSB+3+:5]};
  wire [5:0] rsp_data_quanta = rsp_len - 6'd1;
  wire [QUANTA-1:0] rsp_quanta;

  genvar quantum;
  generate
    for (quantum = 0; quantum < QUANTA; quantum = quantum + 1) begin : g_quantum
      localparam [5:0] QUANTUM = quantum;
      wire [5:0] distance = QUANTUM - rsp_first;
      assign rsp_quanta[quantum] = cand_has_line_q & (distance < rsp_data_quanta);
    end
  endgenerate

  assign cand_take = take_drop | take_load;

  // A line is released when its response leaves or is dropped
  assign line_release[0] = (take_drop & cand_has_line_q & ~cand_line_q) |
      (out_leave & out_select_q[0]);
  assign line_release[1] = (take_drop & cand_has_line_q & cand_line_q) |
      (out_leave & out_select_q[1]);

  // A line is selected per quantum by flops of its own, which keeps their
  // fanout low on the way to the port. Quanta outside the message read zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_quanta0_q <= {QUANTA{1'b0}};
      out_quanta1_q <= {QUANTA{1'b0}};
    end else if (take_load) begin
      out_quanta0_q <= rsp_quanta & {QUANTA{~cand_line_q}};
      out_quanta1_q <= rsp_quanta & {QUANTA{cand_line_q}};
    end else if (out_leave) begin
      out_quanta0_q <= {QUANTA{1'b0}};
      out_quanta1_q <= {QUANTA{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q      <= 1'b0;
      out_select_q     <= 2'b00;
      evt_stale_q      <= 1'b0;
      lnk_ready_q      <= 1'b0;
      ctx_free_valid_q <= 1'b0;
    end else begin
      if (take_load) begin
        out_valid_q  <= 1'b1;
        out_select_q <= {2{cand_has_line_q}} & {cand_line_q, ~cand_line_q};
      end else if (out_leave) begin
        out_valid_q  <= 1'b0;
        out_select_q <= 2'b00;
      end
      evt_stale_q      <= take_drop | loss_drop;
      lnk_ready_q      <= sweep_done & ~stale_staged & ~lnk_loss;
      ctx_free_valid_q <= cand_take;
    end
  end

  always @(posedge clk) begin
    if (take_load) begin
      out_hdr_q <= rsp_hdr;
    end
    if (cand_take) begin
      ctx_free_index_q <= cand_ctx_q;
    end
  end

  wire [LINE_W-1:0] line0 = {line_half_q[1], line_half_q[0]};
  wire [LINE_W-1:0] line1 = {line_half_q[3], line_half_q[2]};

  generate
    for (quantum = 0; quantum < QUANTA; quantum = quantum + 1) begin : g_out
      localparam integer LSB = quantum * QUANTUM_W;
      assign exe_pack_rsp_data[LSB+:QUANTUM_W] =
          ({QUANTUM_W{out_quanta0_q[quantum]}} & line0[LSB+:QUANTUM_W]) |
          ({QUANTUM_W{out_quanta1_q[quantum]}} & line1[LSB+:QUANTUM_W]);
    end
  endgenerate

  assign exe_pack_rsp_valid = out_valid_q;
  assign exe_pack_rsp_hdr = out_hdr_q;
  assign evt_stale = evt_stale_q;
  assign lnk_ready = lnk_ready_q;

  // A taken context returns to the free ring a cycle later, its line when
  // the response leaves
  assign ctx_free_valid = ctx_free_valid_q;
  assign ctx_free_index = ctx_free_index_q;

  // ==========================================================================
  // Line state
  // ==========================================================================
  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_complete_q <= 2'b00;
      line_wait_b_q   <= 2'b00;
    end else begin
      for (l = 0; l < 2; l = l + 1) begin
        if (b1_line_hit[l]) begin
          line_wait_b_q[l] <= 1'b0;
        end
        if (r1_ok && r1_last_q && r1_line_q == l[0]) begin
          line_complete_q[l] <= 1'b1;
          line_wait_b_q[l]   <= r1_atm_wait;
        end
        // A line leaves the arbiter when taken, and is released later
        if (cand_load && done_grant[l]) begin
          line_complete_q[l] <= 1'b0;
        end
        if (line_release[l]) begin
          line_complete_q[l] <= 1'b0;
          line_wait_b_q[l]   <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (r1_ok) begin
      if (r1_first_q) begin
        line_ctx_q[r1_line_q]    <= r1_ctx;
        line_status_q[r1_line_q] <= worst(AXI_RESP_OKAY, r1_resp_q);
      end else begin
        line_status_q[r1_line_q] <= worst(line_status_q[r1_line_q], r1_resp_q);
      end
    end
  end

  // ==========================================================================
  // Context state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_stale_q   <= {IB_CTXS{1'b0}};
      ctx_await_b_q <= {IB_CTXS{1'b0}};
      ctx_await_r_q <= {IB_CTXS{1'b0}};
      atm_pending_q <= {IDS{1'b0}};
      atm_cleared   <= 1'b0;
    end else begin
      atm_cleared <= b1_ok & b1_atomic_q;
      if (fill_valid) begin
        ctx_stale_q[fill_ctx]   <= fill_stale;
        ctx_await_b_q[fill_ctx] <= fill_write | fill_atomic;
        ctx_await_r_q[fill_ctx] <= fill_read | (fill_atomic & (fill_kind == KIND_ATM));
      end
      if (lnk_loss) begin
        ctx_stale_q <= {IB_CTXS{1'b1}};
      end
      if (b1_ok) begin
        ctx_await_b_q[b1_ctx] <= 1'b0;
        if (b1_atomic_q) begin
          atm_pending_q[atm_bucket_rdata] <= 1'b0;
        end
      end
      if (r1_ok && r1_last_q) begin
        ctx_await_r_q[r1_ctx] <= 1'b0;
      end
      if (fill_valid && fill_atomic) begin
        atm_pending_q[fill_bucket] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stray responses
  // ==========================================================================
  // A stray B and a stray R burst can meet in one cycle, so the pulses owed
  // are counted and sent one per cycle
  reg [STRAY_OWED_W-1:0] stray_owed_q;
  reg evt_stray_q;
  wire [  STRAY_OWED_W:0] stray_total = {1'b0, stray_owed_q} +
      {{STRAY_OWED_W{1'b0}}, b1_stray} + {{STRAY_OWED_W{1'b0}}, r1_stray};
  wire [STRAY_OWED_W:0] stray_left = stray_total - {{STRAY_OWED_W{1'b0}}, |stray_total};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_owed_q <= {STRAY_OWED_W{1'b0}};
      evt_stray_q  <= 1'b0;
    end else begin
      evt_stray_q <= |stray_total;
      stray_owed_q <= stray_left[STRAY_OWED_W] ? {STRAY_OWED_W{1'b1}} :
          stray_left[STRAY_OWED_W-1:0];
    end
  end

  assign evt_stray = evt_stray_q;

endmodule
