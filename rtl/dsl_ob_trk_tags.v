// ============================================================================
// dsl_ob_trk_tags.v : tag states, per-ID issue order and tag rings
// ============================================================================

module dsl_ob_trk_tags #(
    parameter EXTRA_W    = 9,
    parameter WRITE_TAGS = 0
) (
    input wire clk,
    input wire rst_n,

    // Allocation
    output wire               alloc_valid,
    output wire [        7:0] alloc_tag,
    output wire [        3:0] alloc_gen,
    input  wire               alloc_wait,
    input  wire               alloc_want,
    input  wire               alloc_peer_need,
    input  wire               alloc_peer_valid,
    input  wire [        7:0] alloc_id,
    input  wire [        9:0] alloc_src,
    input  wire [EXTRA_W-1:0] alloc_extra,

    // Tail read for the piece in front of the allocation stage, chosen from
    // the two slice outputs by the core's rule
    input wire       pre_land,
    input wire       pre_rd_ok,
    input wire [7:0] pre_rd_id,
    input wire       pre_wr_ok,
    input wire [7:0] pre_wr_id,
    input wire       pre_prefer_write,

    // Record lookup for a response, a drop or this class's sweep request.
    // Record and generation follow one cycle after the tag.
    input  wire               rsp_valid,
    input  wire [        7:0] rsp_tag,
    input  wire               drop_valid,
    input  wire [        7:0] drop_tag,
    output wire [        3:0] look_gen,
    output wire [        9:0] look_src,
    output wire [EXTRA_W-1:0] look_extra,

    // Completion
    input wire       cmp_valid,
    input wire [7:0] cmp_tag,
    input wire [1:0] cmp_status,
    input wire       cmp_quar,

    // Delivery
    output wire       dlv_valid,
    output wire [7:0] dlv_tag,
    output wire [1:0] dlv_status,
    input  wire       dlv_ready,

    // Retire from the order list, return to the free ring
    input  wire       ret_valid,
    input  wire [7:0] ret_tag,
    input  wire [7:0] ret_id,
    input  wire       free_valid,
    input  wire [7:0] free_tag,
    output wire       avail_free,
    output wire       avail_quar,

    // Timeout
    input  wire       start_valid,
    input  wire       start_write,
    input  wire [7:0] start_tag,
    input  wire       tmo_enable,
    input  wire       tmo_tick,
    output wire       tmo_valid,
    output wire [7:0] tmo_tag,
    output wire       tmo_abort,
    input  wire       tmo_peer_valid,

    // Quarantine, and a ready quarantined tag back to the free ring
    input wire quar_enable,
    input wire quar_tick,
    input wire quar_return,

    // Abort epochs
    input  wire       mark_valid,
    input  wire       mark_epoch,
    input  wire [1:0] flush,
    output wire [1:0] marked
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
  localparam integer REC_W = GEN_W + NODE_W + EXTRA_W;
  localparam integer RING_W = GEN_W + TAG_W;
  localparam [TAG_W-1:0] LAST_TAG = {TAG_W{1'b1}};

  // A completed tag keeps its status in the low two bits
  localparam integer TS_W = 3;
  localparam [TS_W-1:0] TS_FREE = 3'd0;
  localparam [TS_W-1:0] TS_NEW = 3'd1;
  localparam [TS_W-1:0] TS_SENT = 3'd2;
  localparam [TS_W-1:0] TS_ABT0 = 3'd3;
  localparam [TS_W-1:0] TS_DONE_OKAY = 3'd4;
  localparam [TS_W-1:0] TS_ABT1 = 3'd5;
  localparam [TS_W-1:0] TS_DONE_SLVERR = 3'd6;
  localparam [TS_W-1:0] TS_DONE_DECERR = 3'd7;

  localparam integer AGE_W = 2;
  localparam [AGE_W-1:0] AGE_MAX = 2'd3;
  localparam [AGE_W-1:0] AGE_QUAR_DONE = 2'd2;

  function automatic is_done;
    input [TS_W-1:0] state;
    begin
      is_done = (state == TS_DONE_OKAY) | (state == TS_DONE_SLVERR) | (state == TS_DONE_DECERR);
    end
  endfunction

  // EXOKAY is never returned, so it is kept as OKAY
  function automatic [1:0] done_code;
    input [1:0] status;
    begin
      done_code = {status[1], status[1] & status[0]};
    end
  endfunction

  function automatic [TS_W-1:0] done_state;
    input [1:0] status;
    begin
      done_state = {1'b1, done_code(status)};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-tag state
  // --------------------------------------------------------------------------
  // Only the bits that several ports see in one cycle are flops. tail_live
  // marks the tail of a list that has not been popped, last the tag that the
  // per-ID tail points at. The generation travels with the tag instead.
  reg     [    TS_W-1:0] state_q          [0:NUM_TAGS-1];
  reg     [   AGE_W-1:0] age_q            [0:NUM_TAGS-1];
  reg     [NUM_TAGS-1:0] is_head_q;
  reg     [NUM_TAGS-1:0] tail_live_q;
  reg     [NUM_TAGS-1:0] last_q;
  reg     [ NUM_IDS-1:0] tail_valid_q;

  // Fresh tags after reset
  reg                    fresh_active_q;
  reg     [   TAG_W-1:0] fresh_tag_q;
  wire                   fresh_step;
  wire                   fresh_active_next;
  wire    [   TAG_W-1:0] fresh_tag_next;

  // Offered tag, inside and at the port
  wire                   offer_valid;
  wire    [   TAG_W-1:0] offer_tag;
  wire    [   GEN_W-1:0] offer_gen;
  reg                    alloc_valid_q;
  reg     [   TAG_W-1:0] alloc_tag_q;
  reg     [   GEN_W-1:0] alloc_gen_q;
  wire                   quar_ready_next;

  // Tail read
  wire                   alloc_fire;
  wire                   pre_pick_write;
  wire    [   TAG_W-1:0] pre_id;
  reg                    pre_fwd_q;
  reg     [   TAG_W-1:0] pre_fwd_tag_q;
  reg     [   TAG_W-1:0] tail_hold_q;
  wire    [   TAG_W-1:0] tail_rdata;
  wire    [   TAG_W-1:0] app_tail;
  wire                   app_live;
  wire                   app_link;
  wire                   app_move;

  // Promotion stage
  reg                    prom_valid_q;
  reg     [   TAG_W-1:0] prom_tag_q;
  reg                    prom_fwd_q;
  wire    [   TAG_W-1:0] next_rdata;
  wire                   prom_has_next;
  wire    [   TAG_W-1:0] prom_next;
  wire                   prom_push;

  // Free stage, one cycle for the generation read
  reg                    rel_valid_q;
  reg     [   TAG_W-1:0] rel_tag_q;
  wire    [   GEN_W-1:0] rel_gen;

  // Rings
  wire                   free_head_valid;
  wire    [   TAG_W-1:0] free_head;
  wire    [   GEN_W-1:0] free_head_gen;
  wire                   free_next_valid;
  wire    [   TAG_W-1:0] free_next;
  wire    [   GEN_W-1:0] free_next_gen;
  wire                   quar_head_valid;
  wire    [   TAG_W-1:0] quar_head;
  wire    [   GEN_W-1:0] quar_head_gen;
  reg                    quar_ready_q;
  reg                    rel_quar_q;
  reg                    avail_quar_q;
  wire                   start_hit;
  wire                   quar_expired;
  wire                   quar_arm;
  wire                   quar_move;
  wire                   offer_held;
  wire                   free_to_quar;
  wire                   take_fresh;
  wire                   take_quar;
  wire                   done_head_valid;
  wire    [   TAG_W-1:0] done_head;
  wire    [         1:0] done_head_status;
  wire                   prom_head_valid;
  wire    [   TAG_W-1:0] prom_head;
  wire    [         1:0] prom_head_status;
  // A quarantined tag is offered only from a valid head
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   quar_next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [   TAG_W-1:0] quar_next;
  wire    [   GEN_W-1:0] quar_next_gen;
  wire                   done_next_valid;
  wire    [   TAG_W-1:0] done_next;
  wire    [         1:0] done_next_status;
  wire                   prom_ring_next_valid;
  wire    [   TAG_W-1:0] prom_ring_next;
  wire    [         1:0] prom_ring_next_status;

  // Completion and delivery
  wire                   cmp_push;
  reg                    dlv_turn_q;
  wire                   dlv_turn_next;
  wire                   pick_prom;
  wire                   pick_prom_next;
  wire                   deliver_valid;
  wire    [   TAG_W-1:0] deliver_tag;
  // Compared with the port register by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         1:0] deliver_status;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   dlv_fire;
  reg                    dlv_valid_q;
  reg     [   TAG_W-1:0] dlv_tag_q;
  reg     [         1:0] dlv_status_q;

  // Timeout sweep
  reg     [   TAG_W-1:0] sweep_q;
  wire                   sweep_abort;
  wire                   sweep_timeout;
  wire                   sweep_free;
  wire                   tmo_grant;
  wire                   look_valid;
  wire    [   TAG_W-1:0] look_tag;
  wire                   sweep_gone;
  wire                   held_gone;
  reg                    tmo_valid_q;
  reg     [   TAG_W-1:0] tmo_tag_q;
  reg                    tmo_abort_q;
  reg     [         1:0] marked_q;
  reg     [         1:0] marked_any;

  wire    [   REC_W-1:0] rec_rdata;

  integer                i;
  integer                k;

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  // A quarantined tag that has served its time goes first. Its credit was
  // given when it became ready, and the next head of the quarantine ring is
  // credited only after it has been taken or moved to the free ring.
  assign take_quar   = quar_ready_q;
  assign take_fresh  = ~quar_ready_q & fresh_active_q;
  assign offer_valid = quar_ready_q | fresh_active_q | free_head_valid;
  assign offer_tag   = take_quar ? quar_head : (take_fresh ? fresh_tag_q : free_head);
  assign offer_gen   = take_quar ? quar_head_gen : (take_fresh ? {GEN_W{1'b0}} : free_head_gen);

  // The allocation stage takes its tags by the same rule from the same
  // signals, so neither side passes a port straight on to another port
  assign alloc_fire  = alloc_want & offer_valid & (~alloc_peer_need | alloc_peer_valid);

  // A tag offered to a waiting piece and refused by the packer must be
  // offered again, so a quarantined tag is not made ready behind it
  assign offer_held  = alloc_wait & offer_valid & ~alloc_fire;

  assign fresh_step = alloc_fire & take_fresh;
  assign fresh_active_next = fresh_step ? (fresh_tag_q != LAST_TAG) : fresh_active_q;
  assign fresh_tag_next = fresh_step ? fresh_tag_q + 1'b1 : fresh_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_active_q <= 1'b1;
      fresh_tag_q    <= {TAG_W{1'b0}};
    end else begin
      fresh_active_q <= fresh_active_next;
      fresh_tag_q    <= fresh_tag_next;
    end
  end

  // The offer of the next cycle is formed from the next state of its sources
  // and registered, so the ports leave flops and the source multiplexer with
  // its fan-out into the tag decoders stays inside
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q <= 1'b1;
      alloc_tag_q   <= {TAG_W{1'b0}};
      alloc_gen_q   <= {GEN_W{1'b0}};
    end else begin
      alloc_valid_q <= quar_ready_next | fresh_active_next | free_next_valid;
      if (quar_ready_next) begin
        alloc_tag_q <= quar_next;
        alloc_gen_q <= quar_next_gen;
      end else if (fresh_active_next) begin
        alloc_tag_q <= fresh_tag_next;
        alloc_gen_q <= {GEN_W{1'b0}};
      end else begin
        alloc_tag_q <= free_next;
        alloc_gen_q <= free_next_gen;
      end
    end
  end

  assign alloc_valid = alloc_valid_q;
  assign alloc_tag   = alloc_tag_q;
  assign alloc_gen   = alloc_gen_q;

  // --------------------------------------------------------------------------
  // Per-ID tail
  // --------------------------------------------------------------------------
  // The tail of the piece in front of the allocation stage is read every
  // cycle. pre_land marks the cycle after that piece entered the stage, when
  // the read data belongs to it. An allocation of the same ID in the read
  // cycle writes the file, so its tag is forwarded.
  assign pre_pick_write = pre_wr_ok & (~pre_rd_ok | pre_prefer_write);
  assign pre_id = pre_pick_write ? pre_wr_id : pre_rd_id;

  always @(posedge clk) begin
    pre_fwd_q     <= alloc_fire & (alloc_id == pre_id);
    pre_fwd_tag_q <= offer_tag;
    if (pre_land) begin
      tail_hold_q <= app_tail;
    end
  end

  assign app_tail = !pre_land ? tail_hold_q : (pre_fwd_q ? pre_fwd_tag_q : tail_rdata);

  dsl_rf_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_IDS),
      .MACRO("fakeregfile_128x64")
  ) u_tail_file (
      .clk  (clk),
      .we   (alloc_fire),
      .waddr(alloc_id),
      .wmask({TAG_W{1'b1}}),
      .wdata(offer_tag),
      .re   (1'b1),
      .raddr(pre_id),
      .rdata(tail_rdata)
  );

  // --------------------------------------------------------------------------
  // Order list append and promotion
  // --------------------------------------------------------------------------
  // The tail links the new tag only while it is live, that is appended and not
  // yet popped for delivery. A tail popped in the cycle before (now in the
  // promotion stage) counts as gone, so the new tag becomes the head itself.
  assign app_move = tail_valid_q[alloc_id];
  // The liveness of each tail candidate is looked up before pre_land, a port
  // late in the cycle, picks one of them
  function automatic tail_open;
    input [NUM_TAGS-1:0] live;
    input prom_valid;
    input [TAG_W-1:0] prom_tag;
    input [TAG_W-1:0] tag;
    begin
      tail_open = live[tag] & ~(prom_valid & (prom_tag == tag));
    end
  endfunction

  assign app_live = !pre_land ? tail_open(
      tail_live_q, prom_valid_q, prom_tag_q,
      tail_hold_q
  ) : (pre_fwd_q ? tail_open(
      tail_live_q, prom_valid_q, prom_tag_q,
      pre_fwd_tag_q
  ) : tail_open(
      tail_live_q, prom_valid_q, prom_tag_q,
      tail_rdata
  ));
  assign app_link = app_move & app_live;

  // The successor is read in the pop cycle. An append to the popped tag in
  // that same cycle is forwarded, since the file returns unknown data then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prom_valid_q <= 1'b0;
    end else begin
      prom_valid_q <= dlv_fire;
    end
  end

  always @(posedge clk) begin
    if (dlv_fire) begin
      prom_tag_q <= deliver_tag;
      prom_fwd_q <= alloc_fire & app_link & (app_tail == deliver_tag);
    end
  end

  // The forwarded successor is the tag allocated in the pop cycle, which the
  // tail forward register holds in the promotion cycle
  assign prom_has_next = prom_valid_q & ~tail_live_q[prom_tag_q];
  assign prom_next = prom_fwd_q ? pre_fwd_tag_q : next_rdata;
  assign prom_push = prom_has_next & is_done(state_q[prom_next]);

  // A completion in this very cycle pushes from the completion side
  assign cmp_push = cmp_valid & (is_head_q[cmp_tag] | (prom_has_next & (prom_next == cmp_tag)));

  dsl_rf_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_128x64")
  ) u_next_file (
      .clk  (clk),
      .we   (alloc_fire & app_link),
      .waddr(app_tail),
      .wmask({TAG_W{1'b1}}),
      .wdata(offer_tag),
      .re   (dlv_fire),
      .raddr(deliver_tag),
      .rdata(next_rdata)
  );

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  // The completion logic picks its source by the same priority from the same
  // signals (response, drop, read sweep, write sweep), so the lookup address
  // is chosen here and no port passes straight on to another port. Only
  // responses look up write records.
  assign look_valid = rsp_valid | ((WRITE_TAGS == 0) & (drop_valid | tmo_valid_q));
  assign look_tag   = rsp_valid ? rsp_tag : (drop_valid ? drop_tag : tmo_tag_q);

  // The generation of a tag changes only at its completion, so the one it was
  // handed out with is the one a response must carry
  dsl_rf_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_128x64")
  ) u_rec_file (
      .clk  (clk),
      .we   (alloc_fire),
      .waddr(offer_tag),
      .wmask({REC_W{1'b1}}),
      .wdata({offer_gen, alloc_extra, alloc_src}),
      .re   (look_valid),
      .raddr(look_tag),
      .rdata(rec_rdata)
  );

  assign look_src   = rec_rdata[NODE_W-1:0];
  assign look_extra = rec_rdata[NODE_W+:EXTRA_W];
  assign look_gen   = rec_rdata[REC_W-1-:GEN_W];

  // Every tag completes once between allocation and free, so the generation
  // it returns to the rings with is the allocated one plus one. A tag is
  // never freed in the cycle it is allocated.
  dsl_rf_1r1w #(
      .WIDTH(GEN_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_128x64")
  ) u_gen_file (
      .clk  (clk),
      .we   (alloc_fire),
      .waddr(offer_tag),
      .wmask({GEN_W{1'b1}}),
      .wdata(offer_gen + 1'b1),
      .re   (free_valid),
      .raddr(free_tag),
      .rdata(rel_gen)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
    end else begin
      rel_valid_q <= free_valid;
    end
  end

  // The ring is chosen by the age in the free cycle, so the free credit
  // leaves a register. A tag whose age reaches 2 at that edge goes to the
  // quarantine ring and is ready at its head at once.
  always @(posedge clk) begin
    rel_tag_q  <= free_tag;
    rel_quar_q <= ~age_q[free_tag][1];
  end

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------
  // A tag completed by a timeout or an abort goes to the quarantine ring
  // until its age has advanced twice more
  assign free_to_quar = rel_valid_q & rel_quar_q;
  assign quar_expired = quar_head_valid & (age_q[quar_head] >= AGE_QUAR_DONE);
  assign quar_arm     = quar_expired & ~quar_ready_q & ~offer_held;

  // The quarantine credit is registered, one cycle after its tag is ready,
  // because the refused offer that holds it back comes from the allocation
  // stage in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_quar_q <= 1'b0;
    end else begin
      avail_quar_q <= quar_arm;
    end
  end

  assign avail_free = rel_valid_q & ~rel_quar_q;
  assign avail_quar = avail_quar_q;

  // quar_return is raised while plain reads are held at the tags kept for
  // data atomics. They cannot take the ready head, and no quarantined tag
  // behind it would be credited, so the head moves to the free ring with the
  // credit it already gave. The move waits for a cycle in which no piece
  // waits for a tag and the release stage does not push into the free ring.
  assign quar_move = quar_return & quar_ready_q & ~alloc_wait & ~avail_free;

  assign quar_ready_next = quar_ready_q ? ~((alloc_fire & take_quar) | quar_move) : quar_arm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quar_ready_q <= 1'b0;
    end else begin
      quar_ready_q <= quar_ready_next;
    end
  end

  dsl_ob_trk_ring #(
      .WIDTH(RING_W)
  ) u_free_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(avail_free | quar_move),
      .push_data (quar_move ? {quar_head_gen, quar_head} : {rel_gen, rel_tag_q}),
      .pop_valid (free_head_valid),
      .pop_ready (alloc_fire & ~take_fresh & ~take_quar),
      .pop_data  ({free_head_gen, free_head}),
      .next_valid(free_next_valid),
      .next_data ({free_next_gen, free_next})
  );

  dsl_ob_trk_ring #(
      .WIDTH(RING_W)
  ) u_quar_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_to_quar),
      .push_data ({rel_gen, rel_tag_q}),
      .pop_valid (quar_head_valid),
      .pop_ready ((alloc_fire & take_quar) | quar_move),
      .pop_data  ({quar_head_gen, quar_head}),
      .next_valid(quar_next_valid),
      .next_data ({quar_next_gen, quar_next})
  );

  // Delivery rings carry the status, so delivery needs no state lookup
  dsl_ob_trk_ring #(
      .WIDTH(TAG_W + 2)
  ) u_done_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmp_push),
      .push_data ({done_code(cmp_status), cmp_tag}),
      .pop_valid (done_head_valid),
      .pop_ready (dlv_fire & ~pick_prom),
      .pop_data  ({done_head_status, done_head}),
      .next_valid(done_next_valid),
      .next_data ({done_next_status, done_next})
  );

  dsl_ob_trk_ring #(
      .WIDTH(TAG_W + 2)
  ) u_prom_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(prom_push),
      .push_data ({state_q[prom_next][1:0], prom_next}),
      .pop_valid (prom_head_valid),
      .pop_ready (dlv_fire & pick_prom),
      .pop_data  ({prom_head_status, prom_head}),
      .next_valid(prom_ring_next_valid),
      .next_data ({prom_ring_next_status, prom_ring_next})
  );

  // --------------------------------------------------------------------------
  // Delivery pick, alternating between the two deliverable rings
  // --------------------------------------------------------------------------
  assign pick_prom = prom_head_valid & (~done_head_valid | dlv_turn_q);
  assign deliver_valid = done_head_valid | prom_head_valid;
  assign deliver_tag = pick_prom ? prom_head : done_head;
  assign deliver_status = pick_prom ? prom_head_status : done_head_status;
  assign dlv_fire = deliver_valid & dlv_ready;
  assign dlv_turn_next = dlv_fire ? ~pick_prom : dlv_turn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_turn_q <= 1'b0;
    end else begin
      dlv_turn_q <= dlv_turn_next;
    end
  end

  // Port copy of the delivery, picked from the ring heads after this edge
  assign pick_prom_next = prom_ring_next_valid & (~done_next_valid | dlv_turn_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_valid_q  <= 1'b0;
      dlv_tag_q    <= {TAG_W{1'b0}};
      dlv_status_q <= 2'b00;
    end else begin
      dlv_valid_q  <= done_next_valid | prom_ring_next_valid;
      dlv_tag_q    <= pick_prom_next ? prom_ring_next : done_next;
      dlv_status_q <= pick_prom_next ? prom_ring_next_status : done_next_status;
    end
  end

  assign dlv_valid  = dlv_valid_q;
  assign dlv_tag    = dlv_tag_q;
  assign dlv_status = dlv_status_q;

  // --------------------------------------------------------------------------
  // Tag state
  // --------------------------------------------------------------------------
  // The packer's start mark names its tag class
  assign start_hit = start_valid & (start_write == (WRITE_TAGS != 0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        state_q[i] <= TS_FREE;
        age_q[i]   <= {AGE_W{1'b0}};
      end
      is_head_q   <= {NUM_TAGS{1'b0}};
      tail_live_q <= {NUM_TAGS{1'b0}};
      last_q      <= {NUM_TAGS{1'b0}};
    end else begin
      // Aging, for the timeout while sent, for the quarantine once completed
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if ((age_q[i] != AGE_MAX) &&
            ((tmo_tick && (state_q[i] == TS_SENT)) ||
             (quar_tick && ((state_q[i] == TS_FREE) || is_done(
                state_q[i]
            ))))) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
      // Decoded per tag, so the start tag goes through no state multiplexer
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (start_hit && (start_tag == i[TAG_W-1:0]) && (state_q[i] == TS_NEW)) begin
          state_q[i] <= TS_SENT;
          age_q[i]   <= {AGE_W{1'b0}};
        end
      end

      // Abort deadline for every sent tag, including one that starts now.
      // Unsent requests are dropped by the packer instead.
      if (mark_valid) begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
          if ((state_q[i] == TS_SENT) ||
              (start_hit && (start_tag == i[TAG_W-1:0]) && (state_q[i] == TS_NEW))) begin
            state_q[i] <= mark_epoch ? TS_ABT1 : TS_ABT0;
          end
        end
      end

      // Completion
      if (cmp_valid) begin
        state_q[cmp_tag] <= done_state(cmp_status);
        age_q[cmp_tag]   <= (cmp_quar && quar_enable) ? {AGE_W{1'b0}} : AGE_MAX;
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
        state_q[offer_tag]     <= TS_NEW;
        age_q[offer_tag]       <= {AGE_W{1'b0}};
        tail_live_q[offer_tag] <= 1'b1;
        last_q[offer_tag]      <= 1'b1;
        is_head_q[offer_tag]   <= ~app_link;
        if (app_link) begin
          tail_live_q[app_tail] <= 1'b0;
        end
        if (app_move) begin
          last_q[app_tail] <= 1'b0;
        end
      end
    end
  end

  // A retired tail empties its list unless an append to the same ID in this
  // cycle makes the list live again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= {NUM_IDS{1'b0}};
    end else begin
      if (ret_valid && last_q[ret_tag]) begin
        tail_valid_q[ret_id] <= 1'b0;
      end
      if (alloc_fire) begin
        tail_valid_q[alloc_id] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Timeout and abort sweep
  // --------------------------------------------------------------------------
  // One tag is inspected per cycle. A sent tag whose age has saturated, or a
  // tag of an epoch past its deadline, asks for a completion, which takes the
  // lowest completion priority.
  assign sweep_timeout = tmo_enable & (state_q[sweep_q] == TS_SENT) & (age_q[sweep_q] == AGE_MAX);
  assign sweep_abort = ((state_q[sweep_q] == TS_ABT0) & flush[0]) |
      ((state_q[sweep_q] == TS_ABT1) & flush[1]);

  // The request leaves the partition from registers, one cycle after its
  // tag was inspected. It is withdrawn when the tag completes or is marked
  // for an abort epoch meanwhile, as a direct inspection would have seen.
  assign tmo_grant = tmo_valid_q & ~rsp_valid & ~drop_valid & ~tmo_peer_valid;
  assign sweep_free = ~tmo_valid_q | tmo_grant;
  assign sweep_gone = (cmp_valid & (cmp_tag == sweep_q)) | (mark_valid & ~sweep_abort);
  assign held_gone = (cmp_valid & (cmp_tag == tmo_tag_q)) | (mark_valid & ~tmo_abort_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= {TAG_W{1'b0}};
      tmo_valid_q <= 1'b0;
    end else if (sweep_free) begin
      sweep_q     <= sweep_q + 1'b1;
      tmo_valid_q <= (sweep_timeout | sweep_abort) & ~sweep_gone;
    end else if (held_gone) begin
      tmo_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sweep_free) begin
      tmo_tag_q   <= sweep_q;
      tmo_abort_q <= sweep_abort;
    end
  end

  assign tmo_valid = tmo_valid_q;
  assign tmo_tag   = tmo_tag_q;
  assign tmo_abort = tmo_abort_q;

  // Epochs that still hold tags
  always @(*) begin
    marked_any = 2'b00;
    for (k = 0; k < NUM_TAGS; k = k + 1) begin
      marked_any[0] = marked_any[0] | (state_q[k] == TS_ABT0);
      marked_any[1] = marked_any[1] | (state_q[k] == TS_ABT1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= 2'b00;
    end else begin
      marked_q <= marked_any;
    end
  end

  assign marked = marked_q;

endmodule
