// ============================================================================
// dsl_ob_axi_dec.v : window decode and 256-byte burst split
// ============================================================================

module dsl_ob_axi_dec #(
    // 1 for the AW channel, 0 for AR
    parameter WRITE   = 0,
    parameter PIECE_W = 130
) (
    input  wire               clk,
    input  wire               rst_n,
    // Outbound window translation
    input  wire [     1151:0] cfg_obw_mask,
    input  wire [      319:0] cfg_obw_dst,
    input  wire [     1151:0] cfg_obw_rbase,
    // Address channel after its register slice
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [        7:0] in_id,
    input  wire [       47:0] in_addr,
    input  wire [        7:0] in_len,
    input  wire [        2:0] in_size,
    input  wire [        1:0] in_burst,
    input  wire [        3:0] in_cache,
    input  wire [        2:0] in_prot,
    input  wire [        3:0] in_qos,
    input  wire [        5:0] in_atop,
    input  wire               in_hit,
    input  wire [        4:0] in_win,
    // Pieces in burst order
    output wire               out_valid,
    input  wire               out_ready,
    output wire [PIECE_W-1:0] out_piece
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_ob_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = 2 * WIN_W + NODE_W;
  localparam integer BLK_W = 4;
  localparam integer WIN_IDX_W = 5;

  // Byte mask of one beat of 2^size bytes
  function automatic [7:0] size_mask;
    input [2:0] size;
    begin
      case (size)
        3'd0:    size_mask = 8'h00;
        3'd1:    size_mask = 8'h01;
        3'd2:    size_mask = 8'h03;
        3'd3:    size_mask = 8'h07;
        3'd4:    size_mask = 8'h0F;
        3'd5:    size_mask = 8'h1F;
        3'd6:    size_mask = 8'h3F;
        default: size_mask = 8'h7F;
      endcase
    end
  endfunction

  // Next 256-byte block, wrapping inside the container
  function automatic [BLK_W-1:0] next_block;
    input [BLK_W-1:0] block;
    input [BLK_W-1:0] wrap;
    reg [BLK_W-1:0] incremented;
    begin
      incremented = block + 1'b1;
      next_block  = (block & ~wrap) | (incremented & wrap);
    end
  endfunction

  // ==========================================================================
  // Stage 1: burst geometry
  // ==========================================================================
  // Shifted length and sums
  wire [7:0] beat_mask_s1 = size_mask(in_size);
  wire [14:0] len_shift_s1 = {7'd0, in_len} << in_size;
  wire [14:0] end_block_s1 = {7'd0, in_addr[7:0] | beat_mask_s1} + len_shift_s1;
  // Only the carry out of the 4 KB page is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] end_page_s1 = {3'd0, in_addr[11:0] | {4'd0, beat_mask_s1}} + len_shift_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] container_s1 = len_shift_s1[11:0] | {4'd0, beat_mask_s1};

  // Burst classes
  wire atomic_s1 = (WRITE != 0) & (|in_atop);
  wire atop_listed_s1 = (in_atop[5:4] == 2'b01) | (in_atop[5:4] == 2'b10) |
                        (in_atop == 6'b110000) | (in_atop == 6'b110001);
  wire atop_reserved_s1 = atomic_s1 & ~atop_listed_s1;
  wire wrap_s1 = (in_burst == AXI_BURST_WRAP) & ~atomic_s1;
  wire small_wrap_s1 = wrap_s1 & (container_s1[11:8] == 4'd0);
  wire big_wrap_s1 = wrap_s1 & ~small_wrap_s1;
  wire wrap_len_ok_s1 = (in_len == 8'd1) | (in_len == 8'd3) | (in_len == 8'd7) | (in_len == 8'd15);
  wire aligned_s1 = ~|(in_addr[7:0] & beat_mask_s1);
  wire offset_s1 = |in_addr[7:0];
  wire single_s1 = (end_block_s1[14:8] == 7'd0);

  // Protocol errors answered with SLVERR. A FIXED burst of one beat is INCR.
  // A reserved AWATOP leaves as a plain write error, so it gets a B and no R.
  wire fixed_long_s1 = (in_burst == AXI_BURST_FIXED) & (in_len != 8'd0);
  wire reserved_s1 = (in_burst == 2'b11);
  wire bad_wrap_s1 = wrap_s1 & ~(wrap_len_ok_s1 & aligned_s1);
  wire page_cross_s1 = ~wrap_s1 & (|end_page_s1[14:12]);
  wire        slverr_s1 = atomic_s1 ? ((in_len != 8'd0) | atop_reserved_s1) :
                          (fixed_long_s1 | reserved_s1 | bad_wrap_s1 | page_cross_s1);

  // First, last and middle piece shapes
  reg [11:0] first_lo_s1;
  reg [7:0] first_nbm1_s1;
  reg [7:0] first_beats_s1;
  reg [7:0] first_wmask_s1;
  reg [7:0] last_nbm1_s1;
  reg [3:0] count_m1_s1;
  reg [3:0] blk_wrap_s1;
  wire [7:0] head_bytes_m1_s1 = ~in_addr[7:0];
  wire [7:0] tail_bytes_m1_s1 = in_addr[7:0] - 8'd1;

  always @(*) begin
    first_lo_s1    = in_addr[11:0];
    first_nbm1_s1  = head_bytes_m1_s1;
    first_beats_s1 = head_bytes_m1_s1 >> in_size;
    first_wmask_s1 = 8'hFF;
    last_nbm1_s1   = end_block_s1[7:0];
    count_m1_s1    = end_block_s1[11:8];
    blk_wrap_s1    = 4'hF;
    if (atomic_s1) begin
      first_nbm1_s1  = beat_mask_s1;
      first_beats_s1 = 8'd0;
      count_m1_s1    = 4'd0;
    end else if (small_wrap_s1) begin
      first_lo_s1    = in_addr[11:0] & ~container_s1;
      first_nbm1_s1  = container_s1[7:0];
      first_beats_s1 = in_len;
      first_wmask_s1 = container_s1[7:0];
      count_m1_s1    = 4'd0;
    end else if (big_wrap_s1) begin
      last_nbm1_s1 = offset_s1 ? tail_bytes_m1_s1 : 8'hFF;
      count_m1_s1  = container_s1[11:8] + {3'd0, offset_s1};
      blk_wrap_s1  = container_s1[11:8];
    end else if (single_s1) begin
      first_nbm1_s1  = len_shift_s1[7:0] | (beat_mask_s1 & ~in_addr[7:0]);
      first_beats_s1 = in_len;
    end
  end

  // ==========================================================================
  // Stage 2: burst register and piece walk
  // ==========================================================================
  reg                  valid_s2_q;
  reg                  first_s2_q;
  reg  [          3:0] left_s2_q;
  reg  [    BLK_W-1:0] blk_s2_q;
  reg                  hit_s2_q;
  reg  [WIN_IDX_W-1:0] win_s2_q;
  reg                  slverr_s2_q;
  reg  [          7:0] id_s2_q;
  reg  [   ADDR_W-1:0] addr_s2_q;
  reg  [          7:0] len_s2_q;
  reg  [          2:0] size_s2_q;
  reg  [          3:0] cache_s2_q;
  reg  [          2:0] prot_s2_q;
  reg  [          3:0] qos_s2_q;
  reg  [          5:0] atop_s2_q;
  reg  [         11:0] first_lo_s2_q;
  reg  [          7:0] first_nbm1_s2_q;
  reg  [          7:0] first_beats_s2_q;
  reg  [          7:0] first_wmask_s2_q;
  reg  [          7:0] last_nbm1_s2_q;
  reg  [    BLK_W-1:0] blk_wrap_s2_q;

  wire                 emit_s2;
  wire                 done_s2;
  wire                 load_s2;
  wire                 error_s2;
  wire                 last_s2;

  assign emit_s2  = valid_s2_q & out_ready;
  assign done_s2  = emit_s2 & last_s2;
  assign in_ready = ~valid_s2_q | done_s2;
  assign load_s2  = in_valid & in_ready;

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      first_s2_q <= 1'b0;
      left_s2_q  <= 4'd0;
      blk_s2_q   <= {BLK_W{1'b0}};
    end else if (load_s2) begin
      valid_s2_q <= 1'b1;
      first_s2_q <= 1'b1;
      left_s2_q  <= count_m1_s1;
      blk_s2_q   <= next_block(in_addr[11:8], blk_wrap_s1);
    end else if (done_s2) begin
      valid_s2_q <= 1'b0;
    end else if (emit_s2) begin
      first_s2_q <= 1'b0;
      left_s2_q  <= left_s2_q - 4'd1;
      if (!first_s2_q) begin
        blk_s2_q <= next_block(blk_s2_q, blk_wrap_s2_q);
      end
    end
  end

  // Burst fields
  always @(posedge clk) begin
    if (load_s2) begin
      hit_s2_q         <= in_hit;
      win_s2_q         <= in_win;
      slverr_s2_q      <= slverr_s1;
      id_s2_q          <= in_id;
      addr_s2_q        <= in_addr;
      len_s2_q         <= in_len;
      size_s2_q        <= in_size;
      cache_s2_q       <= in_cache;
      prot_s2_q        <= in_prot;
      qos_s2_q         <= in_qos;
      atop_s2_q        <= ((WRITE != 0) & ~atop_reserved_s1) ? in_atop : 6'd0;
      first_lo_s2_q    <= first_lo_s1;
      first_nbm1_s2_q  <= first_nbm1_s1;
      first_beats_s2_q <= first_beats_s1;
      first_wmask_s2_q <= first_wmask_s1;
      last_nbm1_s2_q   <= last_nbm1_s1;
      blk_wrap_s2_q    <= blk_wrap_s1;
    end
  end

  // ==========================================================================
  // Stage 2: translation read of the window hit at the handshake
  // ==========================================================================
  // The window registers are read for each piece, so a burst being split
  // while its window is rewritten can use old and new translations.
  wire [NUM_OB_WIN*ENTRY_W-1:0] entries;
  wire [           ENTRY_W-1:0] entry_s2;

  genvar window;
  genvar level;
  genvar pair;

  generate
    for (window = 0; window < NUM_OB_WIN; window = window + 1) begin : g_entry
      assign entries[window*ENTRY_W+:ENTRY_W] = {
        cfg_obw_dst[window*NODE_W+:NODE_W],
        cfg_obw_mask[window*WIN_W+:WIN_W],
        cfg_obw_rbase[window*WIN_W+:WIN_W]
      };
    end
  endgenerate

  // One level of 2:1 selects per index bit, steered straight from the flops
  generate
    for (level = 0; level < WIN_IDX_W; level = level + 1) begin : g_level
      localparam integer PAIRS = NUM_OB_WIN >> (level + 1);
      wire [2*PAIRS*ENTRY_W-1:0] level_in;
      wire [  PAIRS*ENTRY_W-1:0] level_out;

      if (level == 0) begin : g_first
        assign level_in = entries;
      end else begin : g_next
        assign level_in = g_level[level-1].level_out;
      end

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        assign level_out[pair*ENTRY_W+:ENTRY_W] = win_s2_q[level] ?
            level_in[(2*pair+1)*ENTRY_W+:ENTRY_W] : level_in[2*pair*ENTRY_W+:ENTRY_W];
      end
    end
  endgenerate

  assign entry_s2 = g_level[WIN_IDX_W-1].level_out;

  wire [NODE_W-1:0] win_dst_s2 = entry_s2[2*WIN_W+:NODE_W];
  wire [WIN_W-1:0] win_mask_s2 = entry_s2[WIN_W+:WIN_W];
  wire [WIN_W-1:0] win_rbase_s2 = entry_s2[0+:WIN_W];
  wire [  WIN_W-1:0] remote_s2 = (win_rbase_s2 & win_mask_s2) |
                                 (addr_s2_q[ADDR_W-1:PAGE_LSB] & ~win_mask_s2);

  // ==========================================================================
  // Stage 2: piece fields
  // ==========================================================================
  wire miss_s2 = ~hit_s2_q;
  wire tail_s2 = (left_s2_q == 4'd0);
  reg [1:0] err_s2;
  reg [11:0] lo_s2;
  reg [7:0] nbm1_s2;
  reg [7:0] beats_s2;
  reg [7:0] baddr_s2;
  reg [7:0] wmask_s2;
  reg [ADDR_W-1:0] piece_addr_s2;
  reg [PIECE_W-1:0] piece_s2;

  assign error_s2 = miss_s2 | slverr_s2_q;
  assign last_s2  = error_s2 | tail_s2;

  always @(*) begin
    // Decode errors win over protocol errors
    if (miss_s2) begin
      err_s2 = AXI_RESP_DECERR;
    end else if (slverr_s2_q) begin
      err_s2 = AXI_RESP_SLVERR;
    end else begin
      err_s2 = AXI_RESP_OKAY;
    end

    if (first_s2_q) begin
      lo_s2    = first_lo_s2_q;
      nbm1_s2  = first_nbm1_s2_q;
      beats_s2 = first_beats_s2_q;
      baddr_s2 = addr_s2_q[7:0];
      wmask_s2 = first_wmask_s2_q;
    end else begin
      lo_s2    = {blk_s2_q, 8'h00};
      nbm1_s2  = tail_s2 ? last_nbm1_s2_q : 8'hFF;
      beats_s2 = (tail_s2 ? last_nbm1_s2_q : 8'hFF) >> size_s2_q;
      baddr_s2 = 8'h00;
      wmask_s2 = 8'hFF;
    end

    // An error piece stands for the whole burst
    if (error_s2) begin
      piece_addr_s2 = addr_s2_q;
      beats_s2      = len_s2_q;
      wmask_s2      = 8'hFF;
    end else begin
      piece_addr_s2 = {remote_s2, lo_s2};
    end

    piece_s2                          = {PIECE_W{1'b0}};
    piece_s2[PC_ATOMIC]               = |atop_s2_q;
    piece_s2[PC_ID_LSB+:AXI_SID_W]    = id_s2_q;
    piece_s2[PC_DST_LSB+:NODE_W]      = error_s2 ? {NODE_W{1'b0}} : win_dst_s2;
    piece_s2[PC_ADDR_LSB+:ADDR_W]     = piece_addr_s2;
    piece_s2[PC_NBM1_LSB+:8]          = nbm1_s2;
    piece_s2[PC_ERR_LSB+:2]           = err_s2;
    piece_s2[PC_LAST]                 = last_s2;
    piece_s2[PC_BADDR_LSB+:8]         = baddr_s2;
    piece_s2[PC_SIZE_LSB+:3]          = size_s2_q;
    piece_s2[PC_BEATS_LSB+:8]         = beats_s2;
    piece_s2[PC_WMASK_LSB+:8]         = wmask_s2;
    piece_s2[PC_ATOP_LSB+:AXI_ATOP_W] = atop_s2_q;
    piece_s2[PC_PROT_LSB+:3]          = prot_s2_q;
    piece_s2[PC_CACHE_LSB+:4]         = cache_s2_q;
    piece_s2[PC_QOS_LSB+:4]           = qos_s2_q;
  end

  assign out_valid = valid_s2_q;
  assign out_piece = piece_s2;

endmodule
