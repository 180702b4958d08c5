// ============================================================================
// dsl_ib_exe_list.v : per-ID FIFOs of contexts in register files
// ============================================================================

module dsl_ib_exe_list #(
    // Context number in bits [6:0], payload above
    parameter ENTRY_W = 7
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

  // Heads of empty-list appends that lost the port to a pop
  reg [1:0] pend_valid_q;
  reg [CTX_W-1:0] pend_id_q[0:1];
  reg [ENTRY_W-1:0] pend_entry_q[0:1];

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
  wire pend0_hit = pend_valid_q[0] & (pend_id_q[0] == s1_id_q);
  wire pend1_hit = pend_valid_q[1] & (pend_id_q[1] == s1_id_q);
  reg [ENTRY_W-1:0] look_entry;
  reg look_known;

  always @(*) begin
    look_known = valid_q[s1_id_q];
    if (s2_valid_q && s2_id_q == s1_id_q) begin
      look_entry = pop_succ;
      look_known = ~pop_empties;
    end else if (hw_valid_q && hw_id_q == s1_id_q) begin
      look_entry = hw_entry_q;
    end else if (pend0_hit) begin
      look_entry = pend_entry_q[0];
    end else if (pend1_hit) begin
      look_entry = pend_entry_q[1];
    end else begin
      look_entry = head_rdata;
    end
  end

  wire [  CTX_W-1:0] cur_ctx = s1_look ? look_entry[CTX_W-1:0] : cur_ctx_q;
  wire               cur_known = s1_look ? look_known : cur_known_q;
  wire               next_re = s1_look & look_known;

  // ==========================================================================
  // Head file port: pop, then a pending head, then a new head
  // ==========================================================================
  wire [        1:0] pend_cancel;
  wire [        1:0] pend_left;
  wire               drain;
  wire               direct;
  reg                hd_we;
  reg  [  CTX_W-1:0] hd_waddr;
  reg  [ENTRY_W-1:0] hd_wdata;

  assign pend_cancel[0] = pend_valid_q[0] & s2_valid_q & (pend_id_q[0] == s2_id_q);
  assign pend_cancel[1] = pend_valid_q[1] & s2_valid_q & (pend_id_q[1] == s2_id_q);
  assign pend_left = pend_valid_q & ~pend_cancel;
  assign drain = ~pop_write & (|pend_left);
  assign direct = ~pop_write & ~(|pend_left) & app_head;

  always @(*) begin
    hd_we    = 1'b0;
    hd_waddr = s2_id_q;
    hd_wdata = pop_succ;
    if (pop_write) begin
      hd_we = 1'b1;
    end else if (pend_left[0]) begin
      hd_we    = 1'b1;
      hd_waddr = pend_id_q[0];
      hd_wdata = pend_entry_q[0];
    end else if (pend_left[1]) begin
      hd_we    = 1'b1;
      hd_waddr = pend_id_q[1];
      hd_wdata = pend_entry_q[1];
    end else if (direct) begin
      hd_we    = 1'b1;
      hd_waddr = app_id;
      hd_wdata = app_entry;
    end
  end

  // Pending slots after the drain, oldest in slot 0, then the new head
  wire               keep1_only = pend_left[1] & ~(drain & ~pend_left[0]);
  wire               keep0 = pend_left[0] & ~drain;
  wire               park = app_head & ~direct;
  reg  [        1:0] pend_valid_next;
  reg  [  CTX_W-1:0] pend_id_next                                         [0:1];
  reg  [ENTRY_W-1:0] pend_entry_next                                      [0:1];

  always @(*) begin
    pend_valid_next    = 2'b00;
    pend_id_next[0]    = pend_id_q[0];
    pend_entry_next[0] = pend_entry_q[0];
    pend_id_next[1]    = pend_id_q[1];
    pend_entry_next[1] = pend_entry_q[1];
    if (keep0) begin
      pend_valid_next[0] = 1'b1;
      if (pend_left[1]) begin
        pend_valid_next[1] = 1'b1;
      end
    end else if (keep1_only) begin
      pend_valid_next[0] = 1'b1;
      pend_id_next[0]    = pend_id_q[1];
      pend_entry_next[0] = pend_entry_q[1];
    end
    if (park) begin
      if (!pend_valid_next[0]) begin
        pend_valid_next[0] = 1'b1;
        pend_id_next[0]    = app_id;
        pend_entry_next[0] = app_entry;
      end else begin
        pend_valid_next[1] = 1'b1;
        pend_id_next[1]    = app_id;
        pend_entry_next[1] = app_entry;
      end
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
      pend_valid_q <= 2'b00;
      nw_valid_q   <= 1'b0;
      s1_valid_q   <= 1'b0;
      cur_known_q  <= 1'b0;
      nx_rd_q      <= 1'b0;
      s2_valid_q   <= 1'b0;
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
    end
  end

  always @(posedge clk) begin
    hw_id_q         <= hd_waddr;
    hw_entry_q      <= hd_wdata;
    pend_id_q[0]    <= pend_id_next[0];
    pend_entry_q[0] <= pend_entry_next[0];
    pend_id_q[1]    <= pend_id_next[1];
    pend_entry_q[1] <= pend_entry_next[1];
    nw_addr_q       <= app_tail;
    nw_entry_q      <= app_entry;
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
  assign s1_first   = s1_look;
  assign s1_known   = look_known;
  assign s1_entry   = look_entry;

endmodule
