// ============================================================================
// dsl_ob_axi_wbuf.v : write data assembly and outbound write SRAM
// ============================================================================

module dsl_ob_axi_wbuf #(
    parameter PIECE_W = 130
) (
    input  wire               clk,
    input  wire               rst_n,
    // Write piece descriptors in AW order
    input  wire               desc_valid,
    output wire               desc_ready,
    input  wire [PIECE_W-1:0] desc_piece,
    // W beats after their register slice
    input  wire               w_valid,
    output wire               w_ready,
    input  wire [     1023:0] w_data,
    input  wire [      127:0] w_strb,
    // Complete write pieces
    output wire               wq_valid,
    input  wire               wq_ready,
    output wire [PIECE_W-1:0] wq_piece,
    // Line frees
    input  wire               trk_line_free,
    input  wire [        5:0] trk_line_idx,
    input  wire               pack_line_free,
    input  wire [        5:0] pack_line_idx,
    // Line reads for the packer
    input  wire               rd_valid,
    output wire               rd_ready,
    input  wire [        5:0] rd_line,
    output wire               rd_data_valid,
    output wire [     2303:0] rd_data
);

  // Shared definitions, most of them used elsewhere
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_ob_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_BYTES = AXI_STRB_W;
  localparam integer LANE_W = 7;
  localparam integer RAM_COLS = LINE_MASK_W / MASK_W;
  localparam integer PICK_NODES = 2 * OWL_LINES - 1;
  localparam integer PICK_LEAF0 = OWL_LINES - 1;
  localparam [OBA_WQ_CNT_W-1:0] WQ_SLOTS = OBA_WQ_DEPTH[OBA_WQ_CNT_W-1:0];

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

  // ==========================================================================
  // Piece context
  // ==========================================================================
  reg                ctx_valid_q;
  reg  [PIECE_W-1:0] ctx_piece_q;
  reg  [        7:0] ctx_beat_q;
  reg  [        7:0] ctx_left_q;
  reg                ctx_first_q;
  reg                go_q;

  wire               fire;
  wire               piece_end;
  wire               piece_done;
  wire               ctx_load;
  wire               ctx_valid_d;
  wire               ctx_err;
  wire               ctx_atomic;
  wire [        2:0] ctx_size;
  wire [        7:0] ctx_wmask;
  wire [        7:0] beat_mask;
  wire [        7:0] beat_next;

  // A beat is taken only in a cycle prepared by go_q, so the W slice and the
  // assembly register see a registered enable.
  assign fire = go_q & w_valid;
  assign w_ready = go_q;
  assign piece_end = (ctx_left_q == 8'd0);
  assign piece_done = fire & piece_end;
  assign desc_ready = ~ctx_valid_q | piece_done;
  assign ctx_load = desc_valid & desc_ready;
  assign ctx_valid_d = ctx_load | (ctx_valid_q & ~piece_done);

  assign ctx_err = |ctx_piece_q[PC_ERR_LSB+:2];
  assign ctx_atomic = ctx_piece_q[PC_ATOMIC];
  assign ctx_size = ctx_piece_q[PC_SIZE_LSB+:3];
  assign ctx_wmask = ctx_piece_q[PC_WMASK_LSB+:8];
  assign beat_mask = size_mask(ctx_size);
  assign beat_next   = (ctx_beat_q & ~ctx_wmask) |
                       (((ctx_beat_q & ~beat_mask) + beat_mask + 8'd1) & ctx_wmask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      ctx_beat_q  <= 8'd0;
      ctx_left_q  <= 8'd0;
      ctx_first_q <= 1'b0;
    end else begin
      ctx_valid_q <= ctx_valid_d;
      if (ctx_load) begin
        ctx_beat_q  <= desc_piece[PC_BADDR_LSB+:8];
        ctx_left_q  <= desc_piece[PC_BEATS_LSB+:8];
        ctx_first_q <= 1'b1;
      end else if (fire) begin
        ctx_beat_q  <= beat_next;
        ctx_left_q  <= ctx_left_q - 8'd1;
        ctx_first_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ctx_load) begin
      ctx_piece_q <= desc_piece;
    end
  end

  // ==========================================================================
  // Beat lanes
  // ==========================================================================
  // Atomic data fills the whole 2^size container, compare value included.
  wire [LANE_W-1:0] lane_lo = ctx_atomic ? (ctx_beat_q[LANE_W-1:0] & ~beat_mask[LANE_W-1:0]) :
                                           ctx_beat_q[LANE_W-1:0];
  wire [LANE_W-1:0] lane_hi = ctx_beat_q[LANE_W-1:0] | beat_mask[LANE_W-1:0];
  reg [HALF_BYTES-1:0] lane_active;
  reg [LANE_W-1:0] lane_index;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin
      lane_index        = lane[LANE_W-1:0];
      lane_active[lane] = (lane_index >= lane_lo) & (lane_index <= lane_hi);
    end
  end

  wire [HALF_BYTES-1:0] beat_strb = w_strb & lane_active;
  wire beat_full = &(w_strb | ~lane_active);
  wire beat_high = ctx_beat_q[LANE_W];

  // ==========================================================================
  // Assembly register, one line of data and mask
  // ==========================================================================
  reg [LINE_W-1:0] asm_data_q;
  reg [MASK_W-1:0] asm_mask_q;
  reg asm_full_q;
  wire merge = fire & ~ctx_err;
  wire [HALF_BYTES-1:0] mask_keep_lo = ctx_first_q ? {HALF_BYTES{1'b0}} : asm_mask_q[0+:HALF_BYTES];
  wire [HALF_BYTES-1:0] mask_keep_hi = ctx_first_q ? {HALF_BYTES{1'b0}} :
                                                     asm_mask_q[HALF_BYTES+:HALF_BYTES];
  integer byte_index;

  always @(posedge clk) begin
    if (merge) begin
      for (byte_index = 0; byte_index < HALF_BYTES; byte_index = byte_index + 1) begin
        if (beat_strb[byte_index] & ~beat_high) begin
          asm_data_q[8*byte_index+:8] <= w_data[8*byte_index+:8];
        end
        if (beat_strb[byte_index] & beat_high) begin
          asm_data_q[8*(HALF_BYTES+byte_index)+:8] <= w_data[8*byte_index+:8];
        end
      end
      asm_mask_q <= {
        mask_keep_hi | (beat_high ? beat_strb : {HALF_BYTES{1'b0}}),
        mask_keep_lo | (beat_high ? {HALF_BYTES{1'b0}} : beat_strb)
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
    end else if (merge) begin
      asm_full_q <= (ctx_first_q | asm_full_q) & beat_full;
    end
  end

  // ==========================================================================
  // Line reservation from the free map
  // ==========================================================================
  reg     [OWL_LINES-1:0] free_map_q;
  reg                     res_valid_q;
  reg     [OWL_IDX_W-1:0] res_line_q;
  reg     [OWL_LINES-1:0] free_set;
  reg     [OWL_LINES-1:0] pick_clear;
  wire                    res_take = piece_done & ~ctx_err;
  wire                    res_load;
  wire                    res_valid_d;
  wire    [OWL_IDX_W-1:0] pick_line;
  integer                 line;

  // Lowest free line through a tree of 2:1 selects
  genvar node;

  generate
    for (node = 0; node < PICK_NODES; node = node + 1) begin : g_pick
      wire [OWL_IDX_W-1:0] pick_idx;
      wire                 pick_any;

      if (node >= PICK_LEAF0) begin : g_leaf
        localparam integer LEAF = node - PICK_LEAF0;
        assign pick_any = free_map_q[LEAF];
        assign pick_idx = LEAF[OWL_IDX_W-1:0];
      end else begin : g_join
        assign pick_any = g_pick[2*node+1].pick_any | g_pick[2*node+2].pick_any;
        assign pick_idx = g_pick[2*node+1].pick_any ? g_pick[2*node+1].pick_idx :
                                                      g_pick[2*node+2].pick_idx;
      end
    end
  endgenerate

  assign pick_line   = g_pick[0].pick_idx;
  assign res_load    = (~res_valid_q | res_take) & g_pick[0].pick_any;
  assign res_valid_d = res_load | (res_valid_q & ~res_take);

  always @(*) begin
    for (line = 0; line < OWL_LINES; line = line + 1) begin
      free_set[line] = (trk_line_free & (trk_line_idx == line[OWL_IDX_W-1:0])) |
                       (pack_line_free & (pack_line_idx == line[OWL_IDX_W-1:0]));
      pick_clear[line] = res_load & (pick_line == line[OWL_IDX_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q  <= {OWL_LINES{1'b1}};
      res_valid_q <= 1'b0;
      res_line_q  <= {OWL_IDX_W{1'b0}};
    end else begin
      free_map_q  <= (free_map_q & ~pick_clear) | free_set;
      res_valid_q <= res_valid_d;
      if (res_load) begin
        res_line_q <= pick_line;
      end
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  reg                     done_write_q;
  reg  [   OWL_IDX_W-1:0] done_line_q;
  reg  [OBA_WQ_CNT_W-1:0] wq_space_q;
  reg  [     PIECE_W-1:0] ctx_record;
  wire                    piece_full;

  // The checker watches these, space is tracked by wq_space_q
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    wq_push_ready;
  wire                    wq_pop;
  wire [OBA_WQ_CNT_W-1:0] wq_space_d;
  wire [OBA_WQ_CNT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The piece is queued at its last beat, a cycle before its line is written.
  // The packer cannot read the line before the tracker has taken the piece.
  assign wq_pop = wq_valid & wq_ready;
  assign piece_full = (ctx_first_q | asm_full_q) & beat_full;
  assign wq_space_d = wq_space_q - {{(OBA_WQ_CNT_W - 1) {1'b0}}, piece_done} +
                      {{(OBA_WQ_CNT_W - 1) {1'b0}}, wq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_write_q <= 1'b0;
      wq_space_q   <= WQ_SLOTS;
      go_q         <= 1'b0;
    end else begin
      done_write_q <= res_take;
      wq_space_q   <= wq_space_d;
      go_q         <= ctx_valid_d & res_valid_d & (wq_space_d != {OBA_WQ_CNT_W{1'b0}});
    end
  end

  // An atomic refused for AWLEN drops all of its W beats but owes one R beat
  always @(*) begin
    ctx_record                         = ctx_piece_q;
    ctx_record[PC_LINE_LSB+:OWL_IDX_W] = ctx_err ? {OWL_IDX_W{1'b0}} : res_line_q;
    ctx_record[PC_FULL]                = ~ctx_err & piece_full;
    if (ctx_atomic) begin
      ctx_record[PC_BEATS_LSB+:8] = 8'd0;
    end
  end

  always @(posedge clk) begin
    if (res_take) begin
      done_line_q <= res_line_q;
    end
  end

  dsl_fifo #(
      .WIDTH(PIECE_W),
      .DEPTH(OBA_WQ_DEPTH)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(piece_done),
      .push_ready(wq_push_ready),
      .push_data (ctx_record),
      .pop_valid (wq_valid),
      .pop_ready (wq_ready),
      .pop_data  (wq_piece),
      .count     (wq_count)
  );

  // ==========================================================================
  // Outbound write SRAM
  // ==========================================================================
  // The line write wins the port, so a packer read waits in that cycle.
  reg                    rd_pend_q;
  reg                    rd_out_valid_q;
  reg  [LINE_MASK_W-1:0] rd_out_data_q;
  wire                   rd_fire = rd_valid & rd_ready;
  wire                   ram_en = done_write_q | rd_fire;
  wire [  OWL_IDX_W-1:0] ram_addr = done_write_q ? done_line_q : rd_line;
  wire [LINE_MASK_W-1:0] ram_rdata;

  assign rd_ready = ~done_write_q;

  dsl_ram_1p #(
      .WIDTH    (LINE_MASK_W),
      .DEPTH    (OWL_LINES),
      .COL_WIDTH(MASK_W),
      .MACRO    ("fakeram7_64x256")
  ) u_ram (
      .clk   (clk),
      .en    (ram_en),
      .we    (done_write_q),
      .addr  (ram_addr),
      .col_we({RAM_COLS{1'b1}}),
      .wdata ({asm_mask_q, asm_data_q}),
      .rdata (ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q      <= 1'b0;
      rd_out_valid_q <= 1'b0;
    end else begin
      rd_pend_q      <= rd_fire;
      rd_out_valid_q <= rd_pend_q;
    end
  end

  always @(posedge clk) begin
    if (rd_pend_q) begin
      rd_out_data_q <= ram_rdata;
    end
  end

  assign rd_data_valid = rd_out_valid_q;
  assign rd_data       = rd_out_data_q;

endmodule
