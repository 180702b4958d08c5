// ============================================================================
// dsl_tx_pack_req.v : request queue, line reads and slot control
// ============================================================================

module dsl_tx_pack_req (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          accept_en,
    input  wire          flush,
    input  wire          drain,
    input  wire          in_valid,
    output wire          in_ready,
    input  wire [ 127:0] in_hdr,
    input  wire [   5:0] in_line,
    output wire          rd_valid,
    input  wire          rd_ready,
    output wire [   5:0] rd_line,
    input  wire          rd_data_valid,
    output wire          line_free,
    output wire [   5:0] line_idx,
    output wire          head_ready,
    output wire [   5:0] head_len,
    output wire          head_slot,
    output wire [   7:0] head_tag,
    output wire          head_write,
    input  wire          claim,
    input  wire [   1:0] release_slots,
    input  wire [   1:0] release_next,
    output wire [ 127:0] slot0_hdr,
    output wire [ 127:0] slot1_hdr,
    output wire [   1:0] slot_has_line,
    output wire          copy_load,
    output wire          copy_partial,
    output wire [   5:0] copy_quanta,
    output wire [   4:0] copy_offset,
    input  wire          drop_grant,
    output wire          drop_valid,
    output wire [   7:0] drop_tag,
    output wire          drop_write,
    output wire          empty
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = REQ_HDR_W + OWL_IDX_W;
  localparam integer FIFO_COUNT_W = $clog2(PK_REQ_FIFO + 1);

  // --------------------------------------------------------------------------
  // Header decode
  // --------------------------------------------------------------------------
  function automatic needs_line;
    input [MQ_OPC_W-1:0] opcode;
    begin
      needs_line = (opcode != OPC_RD);
    end
  endfunction

  // WR, WRP and AtomicStore carry a write tag
  function automatic is_write;
    input [MQ_OPC_W-1:0] opcode;
    input [1:0] atop_class;
    begin
      is_write = (opcode == OPC_WR) || (opcode == OPC_WRP) ||
          ((opcode == OPC_ATM) && (atop_class == ATOP_STORE));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  wire                    fifo_push_valid;
  wire                    fifo_push_ready;
  wire                    fifo_pop_valid;
  wire                    fifo_pop_ready;
  wire [     ENTRY_W-1:0] fifo_pop_data;
  wire                    fifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the queue flags suffice
  wire [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   REQ_HDR_W-1:0] fifo_hdr;
  wire [   OWL_IDX_W-1:0] fifo_line;
  wire                    fifo_needs_line;

  // Slot state
  reg  [PK_SLOT_ST_W-1:0] state_q           [0:PK_SLOTS-1];
  reg  [   REQ_HDR_W-1:0] hdr_q             [0:PK_SLOTS-1];
  reg  [   OWL_IDX_W-1:0] line_q            [0:PK_SLOTS-1];
  reg  [      QLEN_W-1:0] len_q             [0:PK_SLOTS-1];
  reg                     load_ptr_q;
  reg                     head_ptr_q;
  reg                     target_free_q;

  // Line read pipeline, data two cycles after the accepted request
  reg                     read_pipe0_q;
  reg                     read_pipe0_slot_q;
  reg                     read_pipe1_q;
  reg                     read_pipe1_slot_q;
  reg                     line_free_q;
  reg  [   OWL_IDX_W-1:0] line_idx_q;

  // Line waiting in the SRAM output register of dsl_ob_axi
  reg                     held_q;
  reg                     held_slot_q;
  reg                     copy_wait_q;
  reg                     copy_load_q;
  reg                     copy_partial_q;
  reg  [      QLEN_W-1:0] copy_quanta_q;
  reg  [             4:0] copy_offset_q;
  reg  [    PK_SLOTS-1:0] has_line_q;

  wire [    PK_SLOTS-1:0] loadable;
  wire                    target;
  wire                    bypass;
  wire                    pop_direct;
  wire                    read_fire;
  wire                    load_fire;
  wire [   REQ_HDR_W-1:0] load_hdr;
  wire [   OWL_IDX_W-1:0] load_line;
  wire                    load_needs_line;
  wire                    arrive;
  wire                    drop_fire;
  wire                    claim_fire;
  wire [    PK_SLOTS-1:0] holds_data;
  wire [    PK_SLOTS-1:0] leaving;
  wire [    PK_SLOTS-1:0] holds_next;
  wire                    copy_valid_next;
  wire                    copy_slot_next;
  wire                    copy_next;
  wire                    copy_valid;
  wire                    copy_slot;
  wire                    copy_fire;
  wire                    read_room;
  wire                    read_loadable;
  wire [    PK_SLOTS-1:0] free_next;
  wire                    target_free_next;

  assign fifo_hdr = fifo_pop_data[REQ_HDR_W-1:0];

  // --------------------------------------------------------------------------
  // Line index shadow
  // --------------------------------------------------------------------------
  // The head word can come straight from the register file read port, which
  // is too late for the read request ports. The line index and the line flag
  // of every queued word are therefore also kept in flops, in queue order,
  // and the head entry is picked by a one-hot read pointer, so the port
  // leaves the pointer through one AND-OR level per bit.
  localparam integer SHADOW_W = OWL_IDX_W + 1;
  localparam integer SHADOW_DEPTH = PK_REQ_FIFO;
  localparam [2:0] SHADOW_LAST = SHADOW_DEPTH[2:0] - 3'd1;
  localparam [SHADOW_DEPTH-1:0] SHADOW_FIRST = {{(SHADOW_DEPTH - 1) {1'b0}}, 1'b1};

  reg     [    SHADOW_W-1:0] shadow_q        [0:PK_REQ_FIFO-1];
  reg     [             2:0] shadow_wr_ptr_q;
  reg     [SHADOW_DEPTH-1:0] shadow_rd_sel_q;
  reg     [    SHADOW_W-1:0] shadow_head;
  wire                       shadow_push;
  wire                       shadow_pop;
  integer                    h;

  assign shadow_push = fifo_push_valid && fifo_push_ready;
  assign shadow_pop  = fifo_pop_valid && fifo_pop_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_ptr_q <= 3'd0;
      shadow_rd_sel_q <= SHADOW_FIRST;
    end else begin
      if (shadow_push) begin
        shadow_wr_ptr_q <= (shadow_wr_ptr_q == SHADOW_LAST) ? 3'd0 : shadow_wr_ptr_q + 3'd1;
      end
      if (shadow_pop) begin
        shadow_rd_sel_q <= {shadow_rd_sel_q[SHADOW_DEPTH-2:0], shadow_rd_sel_q[SHADOW_DEPTH-1]};
      end
    end
  end

  always @(posedge clk) begin
    if (shadow_push) begin
      shadow_q[shadow_wr_ptr_q] <= {needs_line(in_hdr[MQ_OPC_LSB+:MQ_OPC_W]), in_line};
    end
  end

  always @(*) begin
    shadow_head = {SHADOW_W{1'b0}};
    for (h = 0; h < SHADOW_DEPTH; h = h + 1) begin
      shadow_head = shadow_head | (shadow_q[h] & {SHADOW_W{shadow_rd_sel_q[h]}});
    end
  end

  assign fifo_line       = shadow_head[OWL_IDX_W-1:0];
  assign fifo_needs_line = shadow_head[OWL_IDX_W];

  // A slot takes a new entry when free or when the assembly stage reads its
  // message for the last time in this cycle
  genvar s;
  generate
    for (s = 0; s < PK_SLOTS; s = s + 1) begin : g_loadable
      assign loadable[s] = (state_q[s] == SLOT_FREE) ||
          ((state_q[s] == SLOT_CLAIMED) && release_slots[s]);
    end
  endgenerate

  assign target = load_ptr_q;

  // One line register in dsl_tx_pack_line, with the SRAM output register of
  // dsl_ob_axi as the stage before it. A line is copied when the slot that
  // holds the register leaves, and the next read is issued once the output
  // register is copied or empty. The copy can wait, because the output
  // register only loads on a read issued here.
  generate
    for (s = 0; s < PK_SLOTS; s = s + 1) begin : g_data_owner
      assign holds_data[s] = has_line_q[s] &&
          ((state_q[s] == SLOT_READY) || (state_q[s] == SLOT_CLAIMED));
      assign leaving[s] = ((state_q[s] == SLOT_CLAIMED) && (flush || release_slots[s])) ||
          (drop_fire && (head_ptr_q == s));
      assign holds_next[s] = (holds_data[s] && !leaving[s]) || (copy_fire && (copy_slot == s));
    end
  endgenerate

  // The copy is decided one cycle ahead and registered, so the line
  // partition loads from a flop. The release of the next cycle is known now
  // from the fill stage, and only a release frees the register for the
  // decision ahead. A holder freed by the loss flush or a drop gives up the
  // register one cycle later.
  assign copy_valid = read_pipe1_q || held_q;
  assign copy_slot = read_pipe1_q ? read_pipe1_slot_q : held_slot_q;
  assign copy_valid_next = read_pipe0_q || (copy_valid && !copy_fire);
  assign copy_slot_next = read_pipe0_q ? read_pipe0_slot_q : copy_slot;
  assign copy_next = copy_valid_next && ((~holds_next | release_next) == {PK_SLOTS{1'b1}});
  assign copy_fire = copy_load_q;

  // The read waits for the copy of the line before it, which is registered
  // here, so the release and the flush stay off the read request port
  assign read_loadable = target_free_q || release_slots[target];
  assign read_room = !read_pipe0_q && (!copy_wait_q || copy_load_q);

  // Reads bypass the empty queue
  assign bypass = in_valid && in_ready && fifo_empty && !needs_line(
      in_hdr[MQ_OPC_LSB+:MQ_OPC_W]
  ) && loadable[target];

  assign fifo_push_valid = in_valid && accept_en && !bypass;
  assign in_ready = accept_en && fifo_push_ready;

  // Queue head to a slot
  assign rd_valid = fifo_pop_valid && fifo_needs_line && read_loadable && read_room;
  assign rd_line = fifo_line;
  assign read_fire = rd_valid && rd_ready;
  assign pop_direct = fifo_pop_valid && !fifo_needs_line && loadable[target];
  assign fifo_pop_ready = read_fire || pop_direct;

  assign load_fire = read_fire || pop_direct || bypass;
  assign load_hdr = bypass ? in_hdr : fifo_hdr;
  assign load_line = bypass ? in_line : fifo_pop_data[REQ_HDR_W+:OWL_IDX_W];
  assign load_needs_line = !bypass && fifo_needs_line;

  assign arrive = rd_data_valid && read_pipe1_q;
  assign claim_fire = claim && head_ready;
  assign drop_valid = drain && (state_q[head_ptr_q] == SLOT_READY);
  assign drop_fire = drop_valid && drop_grant;

  dsl_tx_pack_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(PK_REQ_FIFO),
      .MACRO("fakeregfile_32x46")
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data ({in_line, in_hdr}),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count),
      .empty     (fifo_empty)
  );

  // --------------------------------------------------------------------------
  // Slot control
  // --------------------------------------------------------------------------
  // The free flag of the load target is registered from the next slot state,
  // so the read request port leaves a flop instead of the state decode of
  // the slot that the load pointer selects. The updates below are applied in
  // the order of the state register, where the later one wins.
  generate
    for (s = 0; s < PK_SLOTS; s = s + 1) begin : g_free_next
      assign free_next[s] = (load_fire && (target == s)) ? 1'b0 :
          ((claim_fire || drop_fire) && (head_ptr_q == s)) ? drop_fire :
          (copy_fire && (copy_slot == s)) ? 1'b0 :
          ((state_q[s] == SLOT_CLAIMED) && (flush || release_slots[s])) ? 1'b1 :
          (state_q[s] == SLOT_FREE);
    end
  endgenerate

  assign target_free_next = load_fire ? free_next[~target] : free_next[target];

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        state_q[k] <= SLOT_FREE;
      end
      load_ptr_q        <= 1'b0;
      head_ptr_q        <= 1'b0;
      target_free_q     <= 1'b1;
      held_q            <= 1'b0;
      held_slot_q       <= 1'b0;
      copy_wait_q       <= 1'b0;
      has_line_q        <= {PK_SLOTS{1'b0}};
      read_pipe0_q      <= 1'b0;
      read_pipe0_slot_q <= 1'b0;
      read_pipe1_q      <= 1'b0;
      read_pipe1_slot_q <= 1'b0;
      line_free_q       <= 1'b0;
      line_idx_q        <= {OWL_IDX_W{1'b0}};
    end else begin
      // Release, then loss flush of claimed slots
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        if ((state_q[k] == SLOT_CLAIMED) && (flush || release_slots[k])) begin
          state_q[k] <= SLOT_FREE;
        end
      end

      // Line copied into the line register
      if (copy_fire) begin
        state_q[copy_slot] <= SLOT_READY;
      end

      // Claim by the fill stage, or drop during clean-up
      if (claim_fire || drop_fire) begin
        state_q[head_ptr_q] <= drop_fire ? SLOT_FREE : SLOT_CLAIMED;
        head_ptr_q          <= ~head_ptr_q;
      end

      // Load
      if (load_fire) begin
        state_q[target]    <= load_needs_line ? SLOT_WAIT : SLOT_READY;
        has_line_q[target] <= load_needs_line;
        load_ptr_q         <= ~load_ptr_q;
      end

      target_free_q <= target_free_next;

      held_q <= copy_valid && !copy_fire;

      // Copy of read_pipe1_q || held_q for the read request port alone,
      // away from the fanout of the read pipeline flag
      copy_wait_q <= read_pipe0_q || (copy_valid && !copy_fire);
      if (copy_valid) begin
        held_slot_q <= copy_slot;
      end

      read_pipe0_q      <= read_fire;
      read_pipe0_slot_q <= target;
      read_pipe1_q      <= read_pipe0_q;
      read_pipe1_slot_q <= read_pipe0_slot_q;

      line_free_q       <= arrive;
      if (arrive) begin
        line_idx_q <= line_q[read_pipe1_slot_q];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot contents
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (load_fire) begin
      hdr_q[target]  <= load_hdr;
      line_q[target] <= load_line;
      len_q[target]  <= load_hdr[MQ_LEN_LSB+:QLEN_W];
    end
  end

  // --------------------------------------------------------------------------
  // Line copy
  // --------------------------------------------------------------------------
  // The layout of the line comes from the header of the slot it is copied
  // for. That header was loaded with the read, at least one cycle earlier.
  wire [MQ_OPC_W-1:0] arrive_opcode;
  wire [  QLEN_W-1:0] arrive_len;
  wire                arrive_partial;
  wire [         4:0] arrive_offset;

  assign arrive_opcode  = hdr_q[copy_slot_next][MQ_OPC_LSB+:MQ_OPC_W];
  assign arrive_len     = len_q[copy_slot_next];
  assign arrive_partial = (arrive_opcode == OPC_WRP);
  // Atomic data starts at the container base, not at the address
  wire [4:0] arrive_addr = hdr_q[copy_slot_next][RQ_ADDR_LSB+3+:5];
  wire [2:0] arrive_size = hdr_q[copy_slot_next][RQ_SIZE_LSB+:3];
  wire [2:0] arrive_shift = (arrive_size > 3'd3) ? (arrive_size - 3'd3) : 3'd0;
  wire [4:0] arrive_keep = (arrive_opcode == OPC_ATM) ? (5'h1f << arrive_shift) : 5'h1f;

  assign arrive_offset = arrive_addr & arrive_keep;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_load_q <= 1'b0;
    end else begin
      copy_load_q <= copy_next;
    end
  end

  // The layout is taken in every cycle, because it is read only with the
  // copy flag, and the decision stays off its enables
  always @(posedge clk) begin
    copy_partial_q <= arrive_partial;
    copy_quanta_q  <= arrive_partial ? arrive_len - 6'd6 : arrive_len - 6'd2;
    copy_offset_q  <= arrive_offset;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // A line copied in this cycle counts as staged, because the placement
  // stage reads the slot one cycle after the claim. No claim is made in a
  // loss cycle, so the flag leaves the flush out and the lnk_loss input
  // stays off the fill decision.
  assign head_ready = (state_q[head_ptr_q] == SLOT_READY) ||
      ((state_q[head_ptr_q] == SLOT_WAIT) && copy_fire && (copy_slot == head_ptr_q));
  assign head_len = len_q[head_ptr_q];
  assign head_slot = head_ptr_q;
  assign head_tag = hdr_q[head_ptr_q][RQ_TAG_LSB+:TAG_W];
  assign head_write = is_write(
      hdr_q[head_ptr_q][MQ_OPC_LSB+:MQ_OPC_W], hdr_q[head_ptr_q][RQ_ATOP_LSB+4+:2]
  );
  assign drop_tag = head_tag;
  assign drop_write = head_write;

  // A slot without a line places zeros after its header, so the placed
  // stream ends with its message
  assign slot0_hdr = hdr_q[0];
  assign slot1_hdr = hdr_q[1];
  assign slot_has_line = has_line_q;
  assign copy_load = copy_load_q;
  assign copy_partial = copy_partial_q;
  assign copy_quanta = copy_quanta_q;
  assign copy_offset = copy_offset_q;

  assign line_free = line_free_q;
  assign line_idx = line_idx_q;

  assign empty = fifo_empty && (state_q[0] == SLOT_FREE) && (state_q[1] == SLOT_FREE) &&
      !read_pipe0_q && !read_pipe1_q && !held_q;

endmodule
