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
  localparam integer LK_HIT_LSB = 19;
  localparam integer LK_ANY = 51;
  localparam integer LK_NEED_RD = 52;
  localparam integer LK_NEED_WR = 53;
  localparam integer LK_WRITE = 54;
  localparam integer LK_ATOMIC = 55;
  localparam integer LK_W = 56;
  localparam [9:0] LAST_ROW = 10'd1023;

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
  wire [NUM_IB_WIN-1:0] arr_first;
  reg  [NUM_IB_WIN-1:0] below                                           [0:5];

  genvar w;
  generate
    for (w = 0; w < NUM_IB_WIN; w = w + 1) begin : g_win
      assign arr_hit[w] = cfg_ibw_en[w] &
          (((arr_page ^ cfg_ibw_base[w*WIN_W+:WIN_W]) & cfg_ibw_mask[w*WIN_W+:WIN_W]) == {WIN_W{1'b0}});
    end
  endgenerate

  // Lowest hitting window, log-depth prefix OR
  integer level;
  integer bit_index;
  always @(*) begin
    below[0] = arr_hit;
    for (level = 0; level < 5; level = level + 1) begin
      for (bit_index = 0; bit_index < NUM_IB_WIN; bit_index = bit_index + 1) begin
        if (bit_index >= (1 << level)) begin
          below[level+1][bit_index] = below[level][bit_index] | below[level][bit_index-(1<<level)];
        end else begin
          below[level+1][bit_index] = below[level][bit_index];
        end
      end
    end
  end

  assign arr_first = arr_hit & ~{below[5][NUM_IB_WIN-2:0], 1'b0};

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
  /* verilator lint_on UNUSEDSIGNAL */

  assign lk_push_data[LK_SLOT_LSB+:IB_SLOT_W] = arr_slot;
  assign lk_push_data[LK_SRC_LSB+:NODE_W]     = arr_src;
  assign lk_push_data[LK_ERR]                 = arr_err;
  assign lk_push_data[LK_DST_OK]              = cfg_id_set & (arr_dst == cfg_node_id);
  assign lk_push_data[LK_HIT_LSB+:NUM_IB_WIN] = arr_first;
  assign lk_push_data[LK_ANY]                 = |arr_hit;
  assign lk_push_data[LK_NEED_RD]             = ~(arr_opcode == OPC_WR || arr_opcode == OPC_WRP);
  assign lk_push_data[LK_NEED_WR]             = ~arr_is_rd;
  assign lk_push_data[LK_WRITE]               = ~arr_is_rd;
  assign lk_push_data[LK_ATOMIC]              = arr_is_atm;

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
      .count     (lk_count)
  );

  // --------------------------------------------------------------------------
  // Firewall port: sweep, then software, then queued lookup, then arrival
  // --------------------------------------------------------------------------
  // The choice is registered and drives the memory in the next cycle, so
  // the memory inputs leave flops. Software is served in the first cycle it
  // asks, and two cycles pass behind each access before the next. The gap
  // bounds how fast lookups can back up.
  reg         sweep_active_q;
  reg  [ 9:0] sweep_row_q;
  reg         sw_busy_q;
  reg         sw_done_q;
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

  assign sw_grant   = csr_exe_fw_req & ~sweep_active_q & ~sw_busy_q & ~sw_done_q;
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
      sw_done_q  <= sw_busy_q;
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

  assign exe_csr_fw_done  = sw_done_q;
  assign exe_csr_fw_rdata = fw_rdata;
  assign sweep_done       = ~sweep_active_q;

  // --------------------------------------------------------------------------
  // Decision, two cycles after the choice
  // --------------------------------------------------------------------------
  reg                   s0_valid_q;
  reg  [      LK_W-1:0] s0_q;
  reg                   s1_valid_q;
  reg  [      LK_W-1:0] s1_q;
  wire [NUM_IB_WIN-1:0] perm_read;
  wire [NUM_IB_WIN-1:0] perm_write;
  wire [NUM_IB_WIN-1:0] perm_need;
  wire                  granted;
  reg  [           1:0] status;
  wire [    NODE_W-1:0] s1_src = s1_q[LK_SRC_LSB+:NODE_W];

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

  generate
    for (w = 0; w < NUM_IB_WIN; w = w + 1) begin : g_perm
      assign perm_read[w]  = fw_rdata[2*w];
      assign perm_write[w] = fw_rdata[2*w+1];
    end
  endgenerate

  assign perm_need = (perm_read | {NUM_IB_WIN{~s1_q[LK_NEED_RD]}}) &
      (perm_write | {NUM_IB_WIN{~s1_q[LK_NEED_WR]}});
  assign granted = |(s1_q[LK_HIT_LSB+:NUM_IB_WIN] & perm_need);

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
