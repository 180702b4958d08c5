// ============================================================================
// dsl_ob_trk_tags.v : tag states, per-ID issue order and tag queues
// ============================================================================

module dsl_ob_trk_tags (
    input wire clk,
    input wire rst_n,

    // Allocation from the free queue
    output wire       alloc_valid,
    output wire [7:0] alloc_tag,
    output wire [3:0] alloc_gen,
    input  wire       alloc_fire,
    input  wire [7:0] alloc_id,
    input  wire [9:0] alloc_src,

    // Response match lookup
    input  wire [7:0] look_tag,
    output wire       look_outstanding,
    output wire [3:0] look_gen,
    output wire [9:0] look_src,

    // Completion
    input wire       cmp_valid,
    input wire [7:0] cmp_tag,
    input wire [1:0] cmp_status,

    // Delivery
    output wire       dlv_valid,
    output wire [7:0] dlv_tag,
    input  wire       dlv_ready,
    input  wire [7:0] stat_tag,
    output wire [1:0] stat_status,

    // Retire from the order list, return to the free queue
    input wire       ret_valid,
    input wire [7:0] ret_tag,
    input wire [7:0] ret_id,
    input wire       free_valid,
    input wire [7:0] free_tag,

    // Timeout
    input  wire       start_valid,
    input  wire [7:0] start_tag,
    input  wire       tmo_enable,
    input  wire       tmo_tick,
    output wire       tmo_valid,
    output wire [7:0] tmo_tag,
    input  wire       tmo_grant
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Sizes and encodings
  // --------------------------------------------------------------------------
  localparam integer NUM_TAGS = NUM_RTAGS;
  localparam integer NUM_IDS = 1 << AXI_SID_W;
  localparam integer NUM_QUEUES = 3;
  localparam integer Q_FREE = 0;
  localparam integer Q_DONE = 1;
  localparam integer Q_PROM = 2;
  localparam [TAG_W-1:0] LAST_TAG = {TAG_W{1'b1}};

  localparam integer TS_W = 2;
  localparam [TS_W-1:0] TS_FREE = 2'd0;
  localparam [TS_W-1:0] TS_OUT = 2'd1;
  localparam [TS_W-1:0] TS_DONE = 2'd2;

  localparam integer AGE_W = 2;
  localparam [AGE_W-1:0] AGE_MAX = 2'd3;

  // --------------------------------------------------------------------------
  // Per-tag state
  // --------------------------------------------------------------------------
  // state, generation, status and the timeout age change at any time, so they
  // stay in flops. order_next links a tag to the next tag of its AXI ID in
  // issue order, link_q chains the tag queues (free, completed heads,
  // promoted heads), which a tag is on at most one of.
  reg     [      TS_W-1:0] state_q       [  0:NUM_TAGS-1];
  reg     [     GEN_W-1:0] gen_q         [  0:NUM_TAGS-1];
  reg     [           1:0] status_q      [  0:NUM_TAGS-1];
  reg     [    NODE_W-1:0] src_q         [  0:NUM_TAGS-1];
  reg     [     AGE_W-1:0] age_q         [  0:NUM_TAGS-1];
  reg     [     TAG_W-1:0] order_next_q  [  0:NUM_TAGS-1];
  reg     [     TAG_W-1:0] link_q        [  0:NUM_TAGS-1];
  reg     [  NUM_TAGS-1:0] is_head_q;
  reg     [  NUM_TAGS-1:0] tail_live_q;
  reg     [  NUM_TAGS-1:0] sent_q;

  // Per-ID list tails
  reg     [     TAG_W-1:0] tail_q        [   0:NUM_IDS-1];
  reg     [   NUM_IDS-1:0] tail_valid_q;

  // Tag queues
  reg     [     TAG_W-1:0] q_head_q      [0:NUM_QUEUES-1];
  reg     [     TAG_W-1:0] q_tail_q      [0:NUM_QUEUES-1];
  reg     [NUM_QUEUES-1:0] q_valid_q;
  wire    [NUM_QUEUES-1:0] q_push;
  wire    [     TAG_W-1:0] q_push_tag    [0:NUM_QUEUES-1];
  wire    [NUM_QUEUES-1:0] q_pop;
  wire    [NUM_QUEUES-1:0] q_single;
  wire    [NUM_QUEUES-1:0] q_link_we;

  // Promotion stage
  reg                      prom_valid_q;
  reg     [     TAG_W-1:0] prom_tag_q;
  wire                     prom_has_next;
  wire    [     TAG_W-1:0] prom_next;
  wire                     prom_push;

  // Append
  wire    [     TAG_W-1:0] app_tail;
  wire                     app_link;

  // Completion
  wire                     cmp_push;

  // Delivery pick
  reg                      dlv_turn_q;
  wire                     pick_prom;
  wire                     dlv_fire;

  // Timeout sweep
  reg     [     TAG_W-1:0] sweep_q;

  integer                  i;
  integer                  q;
  integer                  qn;

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------
  assign alloc_valid = q_valid_q[Q_FREE];
  assign alloc_tag = q_head_q[Q_FREE];
  assign alloc_gen = gen_q[q_head_q[Q_FREE]];

  assign look_outstanding = (state_q[look_tag] == TS_OUT);
  assign look_gen = gen_q[look_tag];
  assign look_src = src_q[look_tag];

  assign stat_status = status_q[stat_tag];

  // --------------------------------------------------------------------------
  // Order list append and promotion
  // --------------------------------------------------------------------------
  // The tail links the new tag only while it is live, that is appended and not
  // yet popped for delivery. A tail popped in the cycle before (now in the
  // promotion stage) counts as gone, so the new tag becomes the head itself.
  assign app_tail = tail_q[alloc_id];
  assign app_link = tail_valid_q[alloc_id] & tail_live_q[app_tail] &
      ~(prom_valid_q & (prom_tag_q == app_tail));

  // A popped tag hands the head to its successor. The successor is
  // deliverable at once if it has completed before this cycle, a completion in
  // this very cycle pushes it from the completion side instead.
  assign prom_has_next = prom_valid_q & ~tail_live_q[prom_tag_q];
  assign prom_next = order_next_q[prom_tag_q];
  assign prom_push = prom_has_next & (state_q[prom_next] == TS_DONE);

  assign cmp_push = cmp_valid & (is_head_q[cmp_tag] | (prom_has_next & (prom_next == cmp_tag)));

  // --------------------------------------------------------------------------
  // Delivery pick, alternating between the two deliverable queues
  // --------------------------------------------------------------------------
  assign pick_prom = q_valid_q[Q_PROM] & (~q_valid_q[Q_DONE] | dlv_turn_q);
  assign dlv_valid = q_valid_q[Q_DONE] | q_valid_q[Q_PROM];
  assign dlv_tag = pick_prom ? q_head_q[Q_PROM] : q_head_q[Q_DONE];
  assign dlv_fire = dlv_valid & dlv_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_turn_q   <= 1'b0;
      prom_valid_q <= 1'b0;
      prom_tag_q   <= {TAG_W{1'b0}};
    end else begin
      if (dlv_fire) begin
        dlv_turn_q <= ~pick_prom;
      end
      prom_valid_q <= dlv_fire;
      if (dlv_fire) begin
        prom_tag_q <= dlv_tag;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tag queues
  // --------------------------------------------------------------------------
  assign q_push[Q_FREE]     = free_valid;
  assign q_push_tag[Q_FREE] = free_tag;
  assign q_pop[Q_FREE]      = alloc_fire;

  assign q_push[Q_DONE]     = cmp_push;
  assign q_push_tag[Q_DONE] = cmp_tag;
  assign q_pop[Q_DONE]      = dlv_fire & ~pick_prom;

  assign q_push[Q_PROM]     = prom_push;
  assign q_push_tag[Q_PROM] = prom_next;
  assign q_pop[Q_PROM]      = dlv_fire & pick_prom;

  genvar gq;
  generate
    for (gq = 0; gq < NUM_QUEUES; gq = gq + 1) begin : g_queue
      assign q_single[gq]  = (q_head_q[gq] == q_tail_q[gq]);
      assign q_link_we[gq] = q_push[gq] & q_valid_q[gq] & ~(q_pop[gq] & q_single[gq]);
    end
  endgenerate

  // Heads and tails. The free queue leaves reset holding every tag in order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_QUEUES; q = q + 1) begin
        q_head_q[q] <= {TAG_W{1'b0}};
        q_tail_q[q] <= (q == Q_FREE) ? LAST_TAG : {TAG_W{1'b0}};
      end
      q_valid_q <= {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
    end else begin
      for (q = 0; q < NUM_QUEUES; q = q + 1) begin
        if (q_pop[q] & q_single[q]) begin
          q_valid_q[q] <= q_push[q];
          q_head_q[q]  <= q_push_tag[q];
          q_tail_q[q]  <= q_push_tag[q];
        end else begin
          if (q_pop[q]) begin
            q_head_q[q] <= link_q[q_head_q[q]];
          end
          if (q_push[q]) begin
            q_tail_q[q] <= q_push_tag[q];
            if (!q_valid_q[q]) begin
              q_head_q[q]  <= q_push_tag[q];
              q_valid_q[q] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Links
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        link_q[i] <= i[TAG_W-1:0] + 1'b1;
      end
    end else begin
      for (qn = 0; qn < NUM_QUEUES; qn = qn + 1) begin
        if (q_link_we[qn]) begin
          link_q[q_tail_q[qn]] <= q_push_tag[qn];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tag state
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        state_q[i] <= TS_FREE;
        gen_q[i]   <= {GEN_W{1'b0}};
        age_q[i]   <= {AGE_W{1'b0}};
      end
      is_head_q   <= {NUM_TAGS{1'b0}};
      tail_live_q <= {NUM_TAGS{1'b0}};
      sent_q      <= {NUM_TAGS{1'b0}};
    end else begin
      // Aging
      if (tmo_tick) begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
          if ((state_q[i] == TS_OUT) && sent_q[i] && (age_q[i] != AGE_MAX)) begin
            age_q[i] <= age_q[i] + 1'b1;
          end
        end
      end
      if (start_valid && (state_q[start_tag] == TS_OUT)) begin
        sent_q[start_tag] <= 1'b1;
        age_q[start_tag]  <= {AGE_W{1'b0}};
      end

      // Completion
      if (cmp_valid) begin
        state_q[cmp_tag] <= TS_DONE;
        gen_q[cmp_tag]   <= gen_q[cmp_tag] + 1'b1;
      end

      // Promotion
      if (prom_valid_q) begin
        tail_live_q[prom_tag_q] <= 1'b0;
      end
      if (prom_has_next) begin
        is_head_q[prom_next] <= 1'b1;
      end

      // Free
      if (free_valid) begin
        state_q[free_tag] <= TS_FREE;
      end

      // Append
      if (alloc_fire) begin
        state_q[alloc_tag]     <= TS_OUT;
        sent_q[alloc_tag]      <= 1'b0;
        age_q[alloc_tag]       <= {AGE_W{1'b0}};
        tail_live_q[alloc_tag] <= 1'b1;
        is_head_q[alloc_tag]   <= ~app_link;
        if (app_link) begin
          tail_live_q[app_tail] <= 1'b0;
        end
      end
    end
  end

  // Written before they are read, so no reset
  always @(posedge clk) begin
    if (cmp_valid) begin
      status_q[cmp_tag] <= cmp_status;
    end
    if (alloc_fire) begin
      src_q[alloc_tag] <= alloc_src;
      tail_q[alloc_id] <= alloc_tag;
      if (app_link) begin
        order_next_q[app_tail] <= alloc_tag;
      end
    end
  end

  // A retired tail is forgotten unless an append to the same ID in this cycle
  // makes the list live again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= {NUM_IDS{1'b0}};
    end else begin
      if (ret_valid && (tail_q[ret_id] == ret_tag)) begin
        tail_valid_q[ret_id] <= 1'b0;
      end
      if (alloc_fire) begin
        tail_valid_q[alloc_id] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Timeout sweep
  // --------------------------------------------------------------------------
  // One tag is inspected per cycle. A sent tag whose age has saturated asks
  // for a timeout completion, which takes the lowest completion priority.
  assign tmo_tag = sweep_q;
  assign tmo_valid = tmo_enable & (state_q[sweep_q] == TS_OUT) & sent_q[sweep_q] &
      (age_q[sweep_q] == AGE_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= {TAG_W{1'b0}};
    end else if (!tmo_valid || tmo_grant) begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

endmodule
