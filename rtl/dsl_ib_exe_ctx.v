// ============================================================================
// dsl_ib_exe_ctx.v : inbound contexts, per-ID lists, B and R return
// ============================================================================

module dsl_ib_exe_ctx (
    input wire clk,
    input wire rst_n,
    input wire lnk_loss,

    // Context allocation at issue
    output wire       ctx_avail,
    input  wire       ctx_alloc,
    output wire [6:0] ctx_alloc_index,

    // Context fill, one stage after allocation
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

    // Completed context picked for a response
    output wire       cand_valid,
    output wire       cand_has_line,
    output wire       cand_line,
    output wire [1:0] cand_line_status,
    input  wire       cand_take,
    output wire [9:0] rsp_src,
    output wire [7:0] rsp_tag,
    output wire [3:0] rsp_gen,
    output wire [1:0] rsp_kind,
    output wire [1:0] rsp_status,
    output wire [7:0] rsp_offset,
    output wire [5:0] rsp_len,
    output wire       rsp_stale,

    // Staging line release and contents
    input  wire [   1:0] line_release,
    output wire [2047:0] line0_data,
    output wire [2047:0] line1_data,
    output wire          stale_staged
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDS = 128;
  localparam [1:0] KIND_WR = 2'd1;
  localparam [1:0] KIND_ATM = 2'd2;
  localparam integer HALF_W = LINE_W / 2;
  localparam integer HALF_BYTES = LINE_BYTES / 2;
  localparam integer HQ_DEPTH = 128;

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

  function automatic [6:0] bucket_of;
    input [9:0] src;
    begin
      bucket_of = src[6:0] ^ {4'b0000, src[9:7]};
    end
  endfunction

  // ==========================================================================
  // Context table
  // ==========================================================================
  // Split by field, each array under 4 Kbit
  reg  [        9:0] ctx_src_q      [0:IB_CTXS-1];
  reg  [        7:0] ctx_tag_q      [0:IB_CTXS-1];
  reg  [        3:0] ctx_gen_q      [0:IB_CTXS-1];
  reg  [        1:0] ctx_kind_q     [0:IB_CTXS-1];
  reg  [        1:0] ctx_status_q   [0:IB_CTXS-1];
  reg  [        7:0] ctx_offset_q   [0:IB_CTXS-1];
  reg  [        5:0] ctx_len_q      [0:IB_CTXS-1];
  reg  [        2:0] ctx_size_q     [0:IB_CTXS-1];
  reg  [        6:0] ctx_next_q     [0:IB_CTXS-1];
  reg  [IB_CTXS-1:0] ctx_stale_q;
  reg  [IB_CTXS-1:0] ctx_await_b_q;
  reg  [IB_CTXS-1:0] ctx_await_r_q;

  // Per-ID lists, head and tail per ID, next pointer per context
  reg  [        6:0] aw_head_q      [    0:IDS-1];
  reg  [        6:0] aw_tail_q      [    0:IDS-1];
  reg  [    IDS-1:0] aw_valid_q;
  reg  [        6:0] ar_head_q      [    0:IDS-1];
  reg  [        6:0] ar_tail_q      [    0:IDS-1];
  reg  [    IDS-1:0] ar_valid_q;
  reg  [    IDS-1:0] atm_pending_q;

  // Context free list
  wire               ctx_free_valid;
  wire [        6:0] ctx_free_index;

  dsl_free_list #(
      .COUNT(IB_CTXS)
  ) u_ctx_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(ctx_avail),
      .alloc_ready(ctx_alloc),
      .alloc_index(ctx_alloc_index),
      .free_valid (ctx_free_valid),
      .free_index (ctx_free_index)
  );

  assign aw_busy     = aw_valid_q;
  assign atm_pending = atm_pending_q;

  // ==========================================================================
  // B return
  // ==========================================================================
  // The B beat is registered first, so the list lookup starts from flops
  reg       b0_valid_q;
  reg [7:0] b0_id_q;
  reg [1:0] b0_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b0_valid_q <= 1'b0;
    end else begin
      b0_valid_q <= m_axi_bvalid & m_axi_bready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b0_id_q   <= m_axi_bid;
      b0_resp_q <= m_axi_bresp;
    end
  end

  wire       b_fire = b0_valid_q;
  wire       b_atomic_id = b0_id_q[7];
  wire [6:0] b_id = b0_id_q[6:0];
  wire [6:0] b_list_ctx = aw_head_q[b_id];
  wire [6:0] b_ctx = b_atomic_id ? b_id : b_list_ctx;
  wire       b_known = b_atomic_id ? ctx_await_b_q[b_id] : aw_valid_q[b_id];
  wire       b_pop = b_fire & b_known & ~b_atomic_id;
  reg        b1_valid_q;
  reg        b1_atomic_q;
  reg  [6:0] b1_ctx_q;
  reg  [1:0] b1_resp_q;
  wire [1:0] b1_kind = ctx_kind_q[b1_ctx_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      b1_valid_q   <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      b1_valid_q   <= b_fire & b_known;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      b1_atomic_q <= b_atomic_id;
      b1_ctx_q    <= b_ctx;
      b1_resp_q   <= b0_resp_q;
    end
  end

  // ==========================================================================
  // R return
  // ==========================================================================
  reg               r_in_burst_q;
  reg               r_burst_known_q;
  reg  [       6:0] r_burst_ctx_q;
  reg               r_burst_line_q;
  reg  [       1:0] line_alloc_q;
  reg  [       1:0] line_complete_q;
  reg  [       1:0] line_wait_b_q;
  reg  [       1:0] line_status_q                                                    [0:1];
  reg  [       6:0] line_ctx_q                                                       [0:1];
  reg  [HALF_W-1:0] line_half_q                                                      [0:3];

  wire              r_fire = m_axi_rvalid & m_axi_rready;
  wire              r_atomic_id = m_axi_rid[7];
  wire [       6:0] r_id = m_axi_rid[6:0];
  // The list pop of a finished burst is applied one cycle later, in the r0
  // stage, and a burst of the same ID starting then sees it through a bypass
  reg               r0_pop_q;
  reg  [       6:0] r0_id_q;
  reg  [       6:0] r0_ctx_q;
  wire [       6:0] r0_next = ctx_next_q[r0_ctx_q];
  wire              r0_pop_empties = r0_pop_q & (r0_ctx_q == ar_tail_q[r0_id_q]);
  wire              r_bypass = r0_pop_q & (r0_id_q == r_id);
  wire [       6:0] r_list_ctx = r_bypass ? r0_next : ar_head_q[r_id];
  wire              r_list_valid = r_bypass ? ~r0_pop_empties : ar_valid_q[r_id];
  wire              r_first = ~r_in_burst_q;
  wire [       6:0] r_first_ctx = r_atomic_id ? r_id : r_list_ctx;
  wire              r_first_known = r_atomic_id ? ctx_await_r_q[r_id] : r_list_valid;
  wire [       6:0] r_ctx = r_first ? r_first_ctx : r_burst_ctx_q;
  wire              r_known = r_first ? r_first_known : r_burst_known_q;
  wire              r_free_line = line_alloc_q[0];
  wire              r_line = r_first ? r_free_line : r_burst_line_q;
  wire              r_alloc = r_fire & r_first & r_first_known;
  wire              r_pop = r_fire & m_axi_rlast & r_known & ~r_atomic_id;

  reg               r0_valid_q;
  reg               r0_line_q;
  reg               r0_first_q;
  reg               r0_last_q;
  reg  [       1:0] r0_resp_q;
  reg  [HALF_W-1:0] r0_data_q;

  wire [       1:0] line_alloc_next;
  wire              in_burst_next;

  assign line_alloc_next = (line_alloc_q |
      ({2{r_alloc}} & {r_free_line, ~r_free_line})) & ~line_release;
  assign in_burst_next = r_fire ? ~m_axi_rlast : r_in_burst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready    <= 1'b0;
      r_in_burst_q    <= 1'b0;
      r_burst_known_q <= 1'b0;
      r0_valid_q      <= 1'b0;
      r0_pop_q        <= 1'b0;
      line_alloc_q    <= 2'b00;
    end else begin
      // RREADY falls only while both lines are taken
      m_axi_rready <= in_burst_next | ~&line_alloc_next;
      r_in_burst_q <= in_burst_next;
      if (r_fire && r_first) begin
        r_burst_known_q <= r_first_known;
      end
      r0_valid_q   <= r_fire & r_known;
      r0_pop_q     <= r_pop;
      line_alloc_q <= line_alloc_next;
    end
  end

  always @(posedge clk) begin
    if (r_fire && r_first) begin
      r_burst_ctx_q  <= r_first_ctx;
      r_burst_line_q <= r_free_line;
    end
    if (r_fire) begin
      r0_ctx_q   <= r_ctx;
      r0_id_q    <= r_id;
      r0_line_q  <= r_line;
      r0_first_q <= r_first;
      r0_last_q  <= m_axi_rlast;
      r0_resp_q  <= m_axi_rresp;
      r0_data_q  <= m_axi_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Beat placement into the staging line
  // --------------------------------------------------------------------------
  reg  [           7:0] r_addr_q;
  reg  [           2:0] r_size_q;
  wire [           7:0] beat_addr = r0_first_q ? ctx_offset_q[r0_ctx_q] : r_addr_q;
  wire [           2:0] beat_size = r0_first_q ? ctx_size_q[r0_ctx_q] : r_size_q;
  wire [           7:0] size_mask = (8'd1 << beat_size) - 8'd1;
  wire [HALF_BYTES-1:0] lane_en;

  genvar lane;
  genvar half;
  generate
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_lane
      localparam [6:0] LANE = lane;
      assign lane_en[lane] = (((LANE ^ beat_addr[6:0]) & ~size_mask[6:0]) == 7'd0);
    end

    // Half h of line l is line_half_q[2*l+h]
    for (half = 0; half < 4; half = half + 1) begin : g_half
      localparam LINE_SEL = (half >= 2);
      localparam HALF_SEL = (half % 2 == 1);
      for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_byte
        always @(posedge clk) begin
          if (r0_valid_q && (r0_line_q == LINE_SEL) && (beat_addr[7] == HALF_SEL) && lane_en[lane]) begin
            line_half_q[half][lane*8+:8] <= r0_data_q[lane*8+:8];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (r0_valid_q) begin
      r_addr_q <= (beat_addr & ~size_mask) + (8'd1 << beat_size);
      r_size_q <= beat_size;
    end
  end

  assign line0_data = {line_half_q[1], line_half_q[0]};
  assign line1_data = {line_half_q[3], line_half_q[2]};

  // ==========================================================================
  // Header-only completions: errors and write responses
  // ==========================================================================
  // Write responses and errors share one queue. A write response goes first,
  // an error waits in a two-entry queue, which issue fills only with room.
  wire       b_done_push = b1_valid_q & (b1_kind == KIND_WR);
  wire       err_valid;
  wire [6:0] err_head;
  wire       err_pop = err_valid & ~b_done_push;
  wire       hq_valid;
  wire [6:0] hq_head;
  wire       hq_pop;
  // The error queue is counted at issue, and the shared queue holds at most
  // one entry per context, so neither refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire       err_ready;
  wire       hq_ready;
  wire [7:0] hq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsl_fifo #(
      .WIDTH(7),
      .DEPTH(2)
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

  dsl_fifo #(
      .WIDTH(7),
      .DEPTH(HQ_DEPTH)
  ) u_done_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_done_push | err_valid),
      .push_ready(hq_ready),
      .push_data (b_done_push ? b1_ctx_q : err_head),
      .pop_valid (hq_valid),
      .pop_ready (hq_pop),
      .pop_data  (hq_head),
      .count     (hq_count)
  );

  // ==========================================================================
  // Completion arbiter and candidate register
  // ==========================================================================
  // The pick is registered, so the context lookups of the response start
  // from a flop rather than behind the queue and arbiter muxes.
  wire [1:0] line_ready = line_alloc_q & line_complete_q & ~line_wait_b_q;
  wire [2:0] done_req = {hq_valid, line_ready};
  wire [2:0] done_grant;
  reg        cand_valid_q;
  reg  [6:0] cand_ctx_q;
  reg        cand_has_line_q;
  reg        cand_line_q;
  wire       cand_load = (|done_req) & (~cand_valid_q | cand_take);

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
      cand_ctx_q <= ({7{done_grant[0]}} & line_ctx_q[0]) | ({7{done_grant[1]}} & line_ctx_q[1]) |
          ({7{done_grant[2]}} & hq_head);
      cand_has_line_q <= done_grant[0] | done_grant[1];
      cand_line_q <= done_grant[1];
    end
  end

  assign cand_valid = cand_valid_q;
  assign cand_has_line = cand_has_line_q;
  assign cand_line = cand_line_q;
  assign cand_line_status = line_status_q[cand_line_q];

  // A taken context returns to the free list at once, its line later
  assign ctx_free_valid = cand_take;
  assign ctx_free_index = cand_ctx_q;

  assign rsp_src = ctx_src_q[cand_ctx_q];
  assign rsp_tag = ctx_tag_q[cand_ctx_q];
  assign rsp_gen = ctx_gen_q[cand_ctx_q];
  assign rsp_kind = ctx_kind_q[cand_ctx_q];
  assign rsp_status = ctx_status_q[cand_ctx_q];
  assign rsp_offset = ctx_offset_q[cand_ctx_q];
  assign rsp_len = ctx_len_q[cand_ctx_q];
  assign rsp_stale = ctx_stale_q[cand_ctx_q];

  assign stale_staged = (line_alloc_q[0] & line_complete_q[0] & ctx_stale_q[line_ctx_q[0]]) |
      (line_alloc_q[1] & line_complete_q[1] & ctx_stale_q[line_ctx_q[1]]) |
      (cand_valid_q & cand_has_line_q & ctx_stale_q[cand_ctx_q]);

  // ==========================================================================
  // Line state
  // ==========================================================================
  wire       r0_atm_wait = (ctx_kind_q[r0_ctx_q] == KIND_ATM) & ctx_await_b_q[r0_ctx_q] &
      ~(b1_valid_q & (b1_ctx_q == r0_ctx_q));
  wire [1:0] b1_line_hit;

  assign b1_line_hit[0] = b1_valid_q & line_alloc_q[0] & line_complete_q[0] &
      (line_ctx_q[0] == b1_ctx_q);
  assign b1_line_hit[1] = b1_valid_q & line_alloc_q[1] & line_complete_q[1] &
      (line_ctx_q[1] == b1_ctx_q);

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
        if (r0_valid_q && r0_last_q && r0_line_q == l[0]) begin
          line_complete_q[l] <= 1'b1;
          line_wait_b_q[l]   <= r0_atm_wait;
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
    if (r0_valid_q) begin
      if (r0_first_q) begin
        line_ctx_q[r0_line_q]    <= r0_ctx_q;
        line_status_q[r0_line_q] <= worst(AXI_RESP_OKAY, r0_resp_q);
      end else begin
        line_status_q[r0_line_q] <= worst(line_status_q[r0_line_q], r0_resp_q);
      end
    end
  end

  // ==========================================================================
  // Context updates
  // ==========================================================================
  always @(posedge clk) begin
    if (fill_valid) begin
      ctx_src_q[fill_ctx]    <= fill_src;
      ctx_tag_q[fill_ctx]    <= fill_tag;
      ctx_gen_q[fill_ctx]    <= fill_gen;
      ctx_kind_q[fill_ctx]   <= fill_kind;
      ctx_offset_q[fill_ctx] <= fill_offset;
      ctx_len_q[fill_ctx]    <= fill_len;
      ctx_size_q[fill_ctx]   <= fill_size;
    end
    // A fill and a B never meet on one context
    if (b1_valid_q) begin
      ctx_status_q[b1_ctx_q] <= worst(ctx_status_q[b1_ctx_q], b1_resp_q);
    end
    if (fill_valid) begin
      ctx_status_q[fill_ctx] <= fill_status;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_stale_q   <= {IB_CTXS{1'b0}};
      ctx_await_b_q <= {IB_CTXS{1'b0}};
      ctx_await_r_q <= {IB_CTXS{1'b0}};
      atm_pending_q <= {IDS{1'b0}};
    end else begin
      if (fill_valid) begin
        ctx_stale_q[fill_ctx]   <= fill_stale;
        ctx_await_b_q[fill_ctx] <= fill_write | fill_atomic;
        ctx_await_r_q[fill_ctx] <= fill_read | (fill_atomic & (fill_kind == KIND_ATM));
      end
      if (lnk_loss) begin
        ctx_stale_q <= {IB_CTXS{1'b1}};
      end
      if (b1_valid_q) begin
        ctx_await_b_q[b1_ctx_q] <= 1'b0;
        if (b1_atomic_q) begin
          atm_pending_q[bucket_of(ctx_src_q[b1_ctx_q])] <= 1'b0;
        end
      end
      if (r0_valid_q && r0_last_q) begin
        ctx_await_r_q[r0_ctx_q] <= 1'b0;
      end
      if (fill_valid && fill_atomic) begin
        atm_pending_q[fill_bucket] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // List maintenance
  // ==========================================================================
  wire aw_append = fill_valid & fill_write;
  wire ar_append = fill_valid & fill_read;
  wire aw_pop_empties = b_pop & (b_list_ctx == aw_tail_q[b_id]);
  wire ar_pop_empties = r0_pop_empties;

  always @(posedge clk) begin
    if (aw_append && aw_valid_q[fill_bucket] && !(aw_pop_empties && b_id == fill_bucket)) begin
      ctx_next_q[aw_tail_q[fill_bucket]] <= fill_ctx;
    end
    if (ar_append && ar_valid_q[fill_bucket] && !(ar_pop_empties && r0_id_q == fill_bucket)) begin
      ctx_next_q[ar_tail_q[fill_bucket]] <= fill_ctx;
    end
  end

  always @(posedge clk) begin
    if (b_pop) begin
      aw_head_q[b_id] <= ctx_next_q[b_list_ctx];
    end
    if (aw_append) begin
      aw_tail_q[fill_bucket] <= fill_ctx;
      if (!aw_valid_q[fill_bucket] || (aw_pop_empties && b_id == fill_bucket)) begin
        aw_head_q[fill_bucket] <= fill_ctx;
      end
    end
    if (r0_pop_q) begin
      ar_head_q[r0_id_q] <= r0_next;
    end
    if (ar_append) begin
      ar_tail_q[fill_bucket] <= fill_ctx;
      if (!ar_valid_q[fill_bucket] || (ar_pop_empties && r0_id_q == fill_bucket)) begin
        ar_head_q[fill_bucket] <= fill_ctx;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= {IDS{1'b0}};
      ar_valid_q <= {IDS{1'b0}};
    end else begin
      if (aw_pop_empties) begin
        aw_valid_q[b_id] <= 1'b0;
      end
      if (aw_append) begin
        aw_valid_q[fill_bucket] <= 1'b1;
      end
      if (ar_pop_empties) begin
        ar_valid_q[r0_id_q] <= 1'b0;
      end
      if (ar_append) begin
        ar_valid_q[fill_bucket] <= 1'b1;
      end
    end
  end

endmodule
