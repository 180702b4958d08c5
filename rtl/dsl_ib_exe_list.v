// ============================================================================
// dsl_ib_exe_list.v : per-ID FIFOs of contexts in register files
// ============================================================================

module dsl_ib_exe_list #(
    // Context number in bits [6:0], payload above
    parameter ENTRY_W    = 7,
    // Appends in flight behind the pend_busy check, plus one
    parameter PEND_SLOTS = 2
) (
    input wire clk,
    input wire rst_n,

    // Append, with the tail file word read one cycle ahead
    input  wire               app_valid,
    input  wire [        6:0] app_id,
    input  wire [ENTRY_W-1:0] app_entry,
    input  wire [        6:0] app_tail,
    output wire               pend_busy,
    output wire [      127:0] list_valid,

    // Pop in stage 2, and a list emptied by the pop of the last cycle
    output wire [6:0] pop_id,
    output wire       emptied,

    // Response beats of list IDs
    input  wire               beat_valid,
    input  wire [        6:0] beat_id,
    input  wire               beat_first,
    input  wire               beat_last,
    output wire               s1_first,
    output wire               s1_known,
    output wire [ENTRY_W-1:0] s1_entry
);

  localparam integer IDS = 128;
  localparam integer CTX_W = 7;

  // ==========================================================================
  // Flop state
  // ==========================================================================
  reg [IDS-1:0] valid_q;
  reg [IDS-1:0] is_tail_q;

  // Head file writes of the last cycle, a read in that cycle saw unknown
  reg hw_valid_q;
  reg [CTX_W-1:0] hw_id_q;
  reg [ENTRY_W-1:0] hw_entry_q;

  // Heads of empty-list appends that lost the port to a pop, oldest first
  reg [PEND_SLOTS-1:0] pend_valid_q;
  reg [CTX_W-1:0] pend_id_q[0:PEND_SLOTS-1];
  reg [ENTRY_W-1:0] pend_entry_q[0:PEND_SLOTS-1];

  // Last next-file write
  reg nw_valid_q;
  reg [CTX_W-1:0] nw_addr_q;
  reg [ENTRY_W-1:0] nw_entry_q;

  // Lookup stages
  reg s1_valid_q;
  reg s1_first_q;
  reg s1_last_q;
  reg [CTX_W-1:0] s1_id_q;
  reg [CTX_W-1:0] cur_ctx_q;
  reg cur_known_q;
  reg nx_rd_q;
  reg [CTX_W-1:0] nx_addr_q;
  reg [ENTRY_W-1:0] succ_q;
  reg s2_valid_q;
  reg emptied_q;
  reg [CTX_W-1:0] s2_id_q;
  reg [CTX_W-1:0] s2_ctx_q;

  wire [ENTRY_W-1:0] head_rdata;
  wire [ENTRY_W-1:0] next_rdata;

  // ==========================================================================
  // Append
  // ==========================================================================
  wire [CTX_W-1:0] app_ctx = app_entry[CTX_W-1:0];
  wire app_linked = app_valid & valid_q[app_id];
  wire app_head = app_valid & ~valid_q[app_id];

  // ==========================================================================
  // Successor of the burst in progress
  // ==========================================================================
  wire [ENTRY_W-1:0] next_fwd = (nw_valid_q && nw_addr_q == nx_addr_q) ? nw_entry_q : next_rdata;
  wire [ENTRY_W-1:0] succ_now = nx_rd_q ? next_fwd : succ_q;
  wire app_after_cur = app_linked & (app_tail == cur_ctx_q);

  // ==========================================================================
  // Pop in stage 2
  // ==========================================================================
  wire app_after_pop = app_linked & (app_id == s2_id_q) & (app_tail == s2_ctx_q);
  wire [ENTRY_W-1:0] pop_succ = app_after_pop ? app_entry : succ_now;
  wire pop_empties = s2_valid_q & is_tail_q[s2_ctx_q] & ~app_after_pop;
  wire pop_write = s2_valid_q & ~pop_empties;

  // ==========================================================================
  // Head resolution in stage 1
  // ==========================================================================
  wire s1_look = s1_valid_q & s1_first_q;
  reg [ENTRY_W-1:0] look_entry;
  reg look_known;
  reg pend_hit;
  reg [ENTRY_W-1:0] pend_hit_entry;
  integer hit_slot;

  // At most one pending head per ID
  always @(*) begin
    pend_hit       = 1'b0;
    pend_hit_entry = pend_entry_q[0];
    for (hit_slot = PEND_SLOTS - 1; hit_slot >= 0; hit_slot = hit_slot - 1) begin
      if (pend_valid_q[hit_slot] && pend_id_q[hit_slot] == s1_id_q) begin
        pend_hit       = 1'b1;
        pend_hit_entry = pend_entry_q[hit_slot];
      end
    end
  end

  always @(*) begin
    look_known = valid_q[s1_id_q];
    if (s2_valid_q && s2_id_q == s1_id_q) begin
      look_entry = pop_succ;
      look_known = ~pop_empties;
    end else if (hw_valid_q && hw_id_q == s1_id_q) begin
      look_entry = hw_entry_q;
    end else if (pend_hit) begin
      look_entry = pend_hit_entry;
    end else begin
      look_entry = head_rdata;
    end
  end

  wire [     CTX_W-1:0] cur_ctx = s1_look ? look_entry[CTX_W-1:0] : cur_ctx_q;
  wire                  cur_known = s1_look ? look_known : cur_known_q;
  wire                  next_re = s1_look & look_known;

  // ==========================================================================
  // Head file port: pop, then the oldest pending head, then a new head
  // ==========================================================================
  wire [PEND_SLOTS-1:0] pend_left;
  wire                  drain;
  wire                  direct;
  wire                  park;
  reg  [PEND_SLOTS-1:0] pend_drain;
  reg                   hd_we;
  reg  [     CTX_W-1:0] hd_waddr;
  reg  [   ENTRY_W-1:0] hd_wdata;

  genvar pend;
  generate
    for (pend = 0; pend < PEND_SLOTS; pend = pend + 1) begin : g_pend_left
      assign pend_left[pend] = pend_valid_q[pend] & ~(s2_valid_q & (pend_id_q[pend] == s2_id_q));
    end
  endgenerate

  assign drain  = ~pop_write & (|pend_left);
  assign direct = ~pop_write & ~(|pend_left) & app_head;
  assign park   = app_head & ~direct;

  integer drain_slot;

  always @(*) begin
    pend_drain = {PEND_SLOTS{1'b0}};
    hd_we      = pop_write;
    hd_waddr   = s2_id_q;
    hd_wdata   = pop_succ;
    for (drain_slot = PEND_SLOTS - 1; drain_slot >= 0; drain_slot = drain_slot - 1) begin
      if (drain && pend_left[drain_slot]) begin
        pend_drain = {PEND_SLOTS{1'b0}};
        pend_drain[drain_slot] = 1'b1;
        hd_we = 1'b1;
        hd_waddr = pend_id_q[drain_slot];
        hd_wdata = pend_entry_q[drain_slot];
      end
    end
    if (direct) begin
      hd_we    = 1'b1;
      hd_waddr = app_id;
      hd_wdata = app_entry;
    end
  end

  // Pending slots after the drain, kept in order, then the new head
  reg     [PEND_SLOTS-1:0] pend_valid_next;
  reg     [     CTX_W-1:0] pend_id_next    [0:PEND_SLOTS-1];
  reg     [   ENTRY_W-1:0] pend_entry_next [0:PEND_SLOTS-1];
  integer                  next_slot;
  integer                  kept;

  always @(*) begin
    kept = 0;
    for (next_slot = 0; next_slot < PEND_SLOTS; next_slot = next_slot + 1) begin
      pend_valid_next[next_slot] = 1'b0;
      pend_id_next[next_slot]    = pend_id_q[next_slot];
      pend_entry_next[next_slot] = pend_entry_q[next_slot];
    end
    for (next_slot = 0; next_slot < PEND_SLOTS; next_slot = next_slot + 1) begin
      if (pend_left[next_slot] && !pend_drain[next_slot]) begin
        pend_valid_next[kept] = 1'b1;
        pend_id_next[kept]    = pend_id_q[next_slot];
        pend_entry_next[kept] = pend_entry_q[next_slot];
        kept                  = kept + 1;
      end
    end
    if (park) begin
      pend_valid_next[kept] = 1'b1;
      pend_id_next[kept]    = app_id;
      pend_entry_next[kept] = app_entry;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= {IDS{1'b0}};
      is_tail_q    <= {IDS{1'b0}};
      hw_valid_q   <= 1'b0;
      pend_valid_q <= {PEND_SLOTS{1'b0}};
      nw_valid_q   <= 1'b0;
      s1_valid_q   <= 1'b0;
      cur_known_q  <= 1'b0;
      nx_rd_q      <= 1'b0;
      s2_valid_q   <= 1'b0;
      emptied_q    <= 1'b0;
    end else begin
      if (pop_empties) begin
        valid_q[s2_id_q] <= 1'b0;
      end
      if (app_valid) begin
        valid_q[app_id]    <= 1'b1;
        is_tail_q[app_ctx] <= 1'b1;
      end
      if (app_linked) begin
        is_tail_q[app_tail] <= 1'b0;
      end
      hw_valid_q   <= hd_we;
      pend_valid_q <= pend_valid_next;
      nw_valid_q   <= app_linked;
      s1_valid_q   <= beat_valid;
      cur_known_q  <= cur_known;
      nx_rd_q      <= next_re;
      s2_valid_q   <= s1_valid_q & s1_last_q & cur_known;
      emptied_q    <= pop_empties;
    end
  end

  integer keep_slot;

  always @(posedge clk) begin
    hw_id_q    <= hd_waddr;
    hw_entry_q <= hd_wdata;
    for (keep_slot = 0; keep_slot < PEND_SLOTS; keep_slot = keep_slot + 1) begin
      pend_id_q[keep_slot]    <= pend_id_next[keep_slot];
      pend_entry_q[keep_slot] <= pend_entry_next[keep_slot];
    end
    nw_addr_q  <= app_tail;
    nw_entry_q <= app_entry;
    if (beat_valid) begin
      s1_first_q <= beat_first;
      s1_last_q  <= beat_last;
      s1_id_q    <= beat_id;
    end
    cur_ctx_q <= cur_ctx;
    if (next_re) begin
      nx_addr_q <= cur_ctx;
    end
    succ_q <= app_after_cur ? app_entry : succ_now;
    if (s1_valid_q) begin
      s2_id_q  <= s1_id_q;
      s2_ctx_q <= cur_ctx;
    end
  end

  // ==========================================================================
  // Files
  // ==========================================================================
  dsl_rf_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(IDS),
      .MACRO("fakeregfile_128x64")
  ) u_head (
      .clk  (clk),
      .we   (hd_we),
      .waddr(hd_waddr),
      .wmask({ENTRY_W{1'b1}}),
      .wdata(hd_wdata),
      .re   (beat_valid & beat_first),
      .raddr(beat_id),
      .rdata(head_rdata)
  );

  dsl_rf_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(IDS),
      .MACRO("fakeregfile_128x64")
  ) u_next (
      .clk  (clk),
      .we   (app_linked),
      .waddr(app_tail),
      .wmask({ENTRY_W{1'b1}}),
      .wdata(app_entry),
      .re   (next_re),
      .raddr(cur_ctx),
      .rdata(next_rdata)
  );

  assign pend_busy  = |pend_valid_q;
  assign list_valid = valid_q;
  assign pop_id     = s2_id_q;
  assign emptied    = emptied_q;
  assign s1_first   = s1_look;
  assign s1_known   = look_known;
  assign s1_entry   = look_entry;

endmodule
