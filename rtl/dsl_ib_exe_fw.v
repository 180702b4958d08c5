// ============================================================================
// dsl_ib_exe_fw.v : inbound checks, windows and firewall memory
// ============================================================================

module dsl_ib_exe_fw (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [   9:0] cfg_node_id,
    input wire          cfg_id_set,
    input wire [  31:0] cfg_ibw_en,
    input wire [1151:0] cfg_ibw_base,
    input wire [1151:0] cfg_ibw_mask,

    // Software access
    input  wire        csr_exe_fw_req,
    input  wire        csr_exe_fw_we,
    input  wire [ 9:0] csr_exe_fw_row,
    input  wire [63:0] csr_exe_fw_wdata,
    output wire        exe_csr_fw_done,
    output wire [63:0] exe_csr_fw_rdata,

    // Arriving requests
    input wire         arr_valid,
    input wire [  6:0] arr_slot,
    // Only the routing fields, opcode and address page are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [127:0] arr_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         arr_err,

    // Check result, one per cycle
    output wire       dec_valid,
    output wire [6:0] dec_slot,
    output wire [1:0] dec_status,
    output wire       dec_write,
    output wire       dec_atomic,
    output wire [6:0] dec_bucket,

    // Events and state
    output reg  evt_denied,
    output reg  evt_nowin,
    output reg  evt_dstmis,
    output wire sweep_done
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Lookup queue entry
  // --------------------------------------------------------------------------
  localparam integer LK_DEPTH = 64;
  localparam integer LK_COUNT_W = 7;
  localparam integer LK_SLOT_LSB = 0;
  localparam integer LK_SRC_LSB = 7;
  localparam integer LK_ERR = 17;
  localparam integer LK_DST_OK = 18;
  localparam integer LK_WIN_LSB = 19;
  localparam integer LK_ANY = 24;
  localparam integer LK_NEED_RD = 25;
  localparam integer LK_NEED_WR = 26;
  localparam integer LK_WRITE = 27;
  localparam integer LK_ATOMIC = 28;
  localparam integer LK_W = 29;
  localparam [9:0] LAST_ROW = 10'd1023;
  localparam integer WIN_INDEX_W = 5;

  // --------------------------------------------------------------------------
  // Window match at arrival
  // --------------------------------------------------------------------------
  wire [           5:0] arr_opcode = arr_hdr[MQ_OPC_LSB+:MQ_OPC_W];
  wire [    NODE_W-1:0] arr_dst = arr_hdr[MQ_DST_LSB+:NODE_W];
  wire [    NODE_W-1:0] arr_src = arr_hdr[MQ_SRC_LSB+:NODE_W];
  wire [     WIN_W-1:0] arr_page = arr_hdr[RQ_ADDR_LSB+PAGE_LSB+:WIN_W];
  wire                  arr_is_rd = (arr_opcode == OPC_RD);
  wire                  arr_is_atm = (arr_opcode == OPC_ATM);
  wire [NUM_IB_WIN-1:0] arr_hit;

  genvar w;
  generate
    for (w = 0; w < NUM_IB_WIN; w = w + 1) begin : g_win
      assign arr_hit[w] = cfg_ibw_en[w] &
          (((arr_page ^ cfg_ibw_base[w*WIN_W+:WIN_W]) & cfg_ibw_mask[w*WIN_W+:WIN_W]) == {WIN_W{1'b0}});
    end
  endgenerate

  // Lowest hitting window as an index, a tree of pairs. Node n of a level
  // takes nodes 2n and 2n+1 of the level below, in place.
  reg [NUM_IB_WIN-1:0] pair_hit;
  reg [WIN_INDEX_W*NUM_IB_WIN-1:0] pair_index;
  reg [WIN_INDEX_W-1:0] level_bit;
  integer level;
  integer node;
  always @(*) begin
    pair_hit   = arr_hit;
    pair_index = {WIN_INDEX_W * NUM_IB_WIN{1'b0}};
    level_bit  = {{(WIN_INDEX_W - 1) {1'b0}}, 1'b1};
    for (level = 0; level < WIN_INDEX_W; level = level + 1) begin
      for (node = 0; node < (NUM_IB_WIN >> (level + 1)); node = node + 1) begin
        if (pair_hit[2*node]) begin
          pair_index[node*WIN_INDEX_W+:WIN_INDEX_W] = pair_index[2*node*WIN_INDEX_W+:WIN_INDEX_W];
        end else begin
          pair_index[node*WIN_INDEX_W+:WIN_INDEX_W] =
              pair_index[(2*node+1)*WIN_INDEX_W+:WIN_INDEX_W] | level_bit;
        end
        pair_hit[node] = pair_hit[2*node] | pair_hit[2*node+1];
      end
      level_bit = level_bit << 1;
    end
  end

  // --------------------------------------------------------------------------
  // Lookup queue
  // --------------------------------------------------------------------------
  wire [      LK_W-1:0] lk_push_data;
  wire                  lk_push;
  wire                  lk_valid;
  wire                  lk_pop;
  wire [      LK_W-1:0] lk_head;
  wire [LK_COUNT_W-1:0] lk_count;
  // The bound checker asserts that no arrival finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  lk_push_ready;
  wire [      LK_W-1:0] lk_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lk_push_data[LK_SLOT_LSB+:IB_SLOT_W]  = arr_slot;
  assign lk_push_data[LK_SRC_LSB+:NODE_W]      = arr_src;
  assign lk_push_data[LK_ERR]                  = arr_err;
  assign lk_push_data[LK_DST_OK]               = cfg_id_set & (arr_dst == cfg_node_id);
  assign lk_push_data[LK_WIN_LSB+:WIN_INDEX_W] = pair_index[WIN_INDEX_W-1:0];
  assign lk_push_data[LK_ANY]                  = pair_hit[0];
  assign lk_push_data[LK_NEED_RD]              = ~(arr_opcode == OPC_WR || arr_opcode == OPC_WRP);
  assign lk_push_data[LK_NEED_WR]              = ~arr_is_rd;
  assign lk_push_data[LK_WRITE]                = ~arr_is_rd;
  assign lk_push_data[LK_ATOMIC]               = arr_is_atm;

  dsl_ib_exe_rfq #(
      .WIDTH(LK_W),
      .DEPTH(LK_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_lookup_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lk_push),
      .push_ready(lk_push_ready),
      .push_data (lk_push_data),
      .pop_valid (lk_valid),
      .pop_ready (lk_pop),
      .pop_data  (lk_head),
      .next_data (lk_next),
      .count     (lk_count)
  );

  // --------------------------------------------------------------------------
  // Firewall port: sweep, then software, then queued lookup, then arrival
  // --------------------------------------------------------------------------
  // The choice is registered and drives the memory in the next cycle, so
  // the memory inputs leave flops. Software is served in the first cycle it
  // asks, and three cycles pass behind each access before the next. The gap
  // bounds how fast lookups can back up.
  reg         sweep_active_q;
  reg  [ 9:0] sweep_row_q;
  reg         sw_busy_q;
  reg         sw_read_q;
  reg         sw_done_q;
  reg  [63:0] sw_rdata_q;
  wire        sw_grant;
  wire        lk_idle;
  wire        arr_direct;
  wire        lk_take;
  reg         fw_en;
  reg         fw_we;
  reg  [ 9:0] fw_addr;
  reg         fw_en_q;
  reg         fw_we_q;
  reg         fw_clear_q;
  reg  [ 9:0] fw_addr_q;
  wire [63:0] fw_rdata;

  assign sw_grant   = csr_exe_fw_req & ~sweep_active_q & ~sw_busy_q & ~sw_read_q & ~sw_done_q;
  assign lk_idle    = (lk_count == {LK_COUNT_W{1'b0}});
  assign lk_pop     = lk_valid & ~sweep_active_q & ~sw_grant;
  assign arr_direct = arr_valid & lk_idle & ~sweep_active_q & ~sw_grant;
  assign lk_push    = arr_valid & ~arr_direct;
  assign lk_take    = lk_pop | arr_direct;

  always @(*) begin
    fw_en   = 1'b0;
    fw_we   = 1'b0;
    fw_addr = lk_head[LK_SRC_LSB+:NODE_W];
    if (sweep_active_q) begin
      fw_en   = 1'b1;
      fw_we   = 1'b1;
      fw_addr = sweep_row_q;
    end else if (sw_grant) begin
      fw_en   = 1'b1;
      fw_we   = csr_exe_fw_we;
      fw_addr = csr_exe_fw_row;
    end else if (lk_pop) begin
      fw_en = 1'b1;
    end else if (arr_direct) begin
      fw_en   = 1'b1;
      fw_addr = arr_src;
    end
  end

  // Clear sweep after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_row_q    <= 10'd0;
      sw_busy_q      <= 1'b0;
      sw_read_q      <= 1'b0;
      sw_done_q      <= 1'b0;
      fw_en_q        <= 1'b0;
      fw_we_q        <= 1'b0;
      fw_clear_q     <= 1'b0;
    end else begin
      if (sweep_active_q) begin
        sweep_row_q    <= sweep_row_q + 10'd1;
        sweep_active_q <= (sweep_row_q != LAST_ROW);
      end
      sw_busy_q  <= sw_grant;
      sw_read_q  <= sw_busy_q;
      sw_done_q  <= sw_read_q;
      fw_en_q    <= fw_en;
      fw_we_q    <= fw_we;
      fw_clear_q <= sweep_active_q;
    end
  end

  always @(posedge clk) begin
    fw_addr_q <= fw_addr;
  end

  // The software row and data hold until done, so the write data come
  // straight from the CSR registers
  dsl_ram_1p #(
      .WIDTH    (FW_ROW_W),
      .DEPTH    (FW_ROWS),
      .COL_WIDTH(FW_ROW_W),
      .MACRO    ("fakeram_256x64")
  ) u_fw_ram (
      .clk   (clk),
      .en    (fw_en_q),
      .we    (fw_we_q),
      .addr  (fw_addr_q),
      .col_we(1'b1),
      .wdata ({FW_ROW_W{~fw_clear_q}} & csr_exe_fw_wdata),
      .rdata (fw_rdata)
  );

  // Software read data leave a flop, one cycle after the memory output
  always @(posedge clk) begin
    if (sw_read_q) begin
      sw_rdata_q <= fw_rdata;
    end
  end

  assign exe_csr_fw_done  = sw_done_q;
  assign exe_csr_fw_rdata = sw_rdata_q;
  assign sweep_done       = ~sweep_active_q;

  // --------------------------------------------------------------------------
  // Decision, two cycles after the choice
  // --------------------------------------------------------------------------
  reg               s0_valid_q;
  reg  [  LK_W-1:0] s0_q;
  reg               s1_valid_q;
  reg  [  LK_W-1:0] s1_q;
  wire [       1:0] perm;
  wire              granted;
  reg  [       1:0] status;
  wire [NODE_W-1:0] s1_src = s1_q[LK_SRC_LSB+:NODE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= lk_take;
      s1_valid_q <= s0_valid_q;
    end
  end

  always @(posedge clk) begin
    if (lk_pop) begin
      s0_q <= lk_head;
    end else if (arr_direct) begin
      s0_q <= lk_push_data;
    end
    if (s0_valid_q) begin
      s1_q <= s0_q;
    end
  end

  // Read and write bits of the lowest hitting window
  assign perm    = fw_rdata[{s1_q[LK_WIN_LSB+:WIN_INDEX_W], 1'b0}+:2];
  assign granted = (perm[0] | ~s1_q[LK_NEED_RD]) & (perm[1] | ~s1_q[LK_NEED_WR]);

  // Destination, then message, then window, then permission
  always @(*) begin
    if (!s1_q[LK_DST_OK]) begin
      status = AXI_RESP_DECERR;
    end else if (s1_q[LK_ERR]) begin
      status = AXI_RESP_SLVERR;
    end else if (!s1_q[LK_ANY]) begin
      status = AXI_RESP_DECERR;
    end else if (!granted) begin
      status = AXI_RESP_SLVERR;
    end else begin
      status = AXI_RESP_OKAY;
    end
  end

  assign dec_valid  = s1_valid_q;
  assign dec_slot   = s1_q[LK_SLOT_LSB+:IB_SLOT_W];
  assign dec_status = status;
  assign dec_write  = s1_q[LK_WRITE];
  assign dec_atomic = s1_q[LK_ATOMIC];
  assign dec_bucket = s1_src[6:0] ^ {4'b0000, s1_src[9:7]};

  // Events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_denied <= 1'b0;
      evt_nowin  <= 1'b0;
      evt_dstmis <= 1'b0;
    end else begin
      evt_dstmis <= s1_valid_q & ~s1_q[LK_DST_OK];
      evt_nowin  <= s1_valid_q & s1_q[LK_DST_OK] & ~s1_q[LK_ERR] & ~s1_q[LK_ANY];
      evt_denied <= s1_valid_q & s1_q[LK_DST_OK] & ~s1_q[LK_ERR] & s1_q[LK_ANY] & ~granted;
    end
  end

endmodule
