// ============================================================================
// dsl_ib_exe_wr.v : inbound write data lines and W beats
// ============================================================================

module dsl_ib_exe_wr #(
    parameter integer JOB_DEPTH   = 5,
    parameter integer JOB_COUNT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Arriving request, written into the data memories
    input wire          arr_valid,
    input wire [   5:0] arr_opcode,
    input wire [   6:0] arr_slot,
    input wire [2047:0] arr_data,
    input wire [ 255:0] arr_mask,

    // Write jobs in AW order
    input  wire                   job_valid,
    input  wire [            6:0] job_slot,
    input  wire [            7:0] job_start,
    input  wire [            2:0] job_size,
    input  wire [            7:0] job_beats_m1,
    input  wire                   job_atomic,
    output wire [JOB_COUNT_W-1:0] job_count,

    // W channel
    output wire [1023:0] m_axi_wdata,
    output wire [ 127:0] m_axi_wstrb,
    output wire          m_axi_wlast,
    output wire          m_axi_wvalid,
    input  wire          m_axi_wready,

    // Slot release
    output wire       free_valid,
    output wire [6:0] free_slot
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Job fields
  // --------------------------------------------------------------------------
  localparam integer JOB_SLOT_LSB = 0;
  localparam integer JOB_START_LSB = 7;
  localparam integer JOB_SIZE_LSB = 15;
  localparam integer JOB_BEATS_LSB = 18;
  localparam integer JOB_ATOMIC = 26;
  localparam integer JOB_W = 27;
  localparam integer DATA_ROWS = 2;
  localparam integer ROW_SLOT_W = IB_SLOT_W - 1;
  localparam integer HALF_W = LINE_W / 2;
  localparam integer HALF_BYTES = LINE_BYTES / 2;
  localparam integer HALF_MASK_W = MASK_W / 2;

  wire [JOB_W-1:0] job_push_data;
  wire             job_head_valid;
  wire [JOB_W-1:0] job_head;
  wire             job_pop;
  // The issue stage counts the entries, so the queue never refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire             job_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_push_data = {job_atomic, job_beats_m1, job_size, job_start, job_slot};

  dsl_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid),
      .push_ready(job_push_ready),
      .push_data (job_push_data),
      .pop_valid (job_head_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // --------------------------------------------------------------------------
  // Data memories
  // --------------------------------------------------------------------------
  // Write data and byte mask, one memory per row of 64 slots. Arrival writes
  // win the port and block reads of both rows.
  wire                             data_write = arr_valid & (arr_opcode != OPC_RD);
  wire [            DATA_ROWS-1:0] data_row_we;
  wire                             data_rd_en;
  wire [            IB_SLOT_W-1:0] data_rd_slot;
  wire [ DATA_ROWS*ROW_SLOT_W-1:0] data_addr;
  wire [DATA_ROWS*LINE_MASK_W-1:0] data_row_rdata;
  reg                              data_rd_row_q;
  wire [          LINE_MASK_W-1:0] data_rdata;

  assign data_row_we = {DATA_ROWS{data_write}} & {arr_slot[IB_SLOT_W-1], ~arr_slot[IB_SLOT_W-1]};

  genvar data_row;
  generate
    for (data_row = 0; data_row < DATA_ROWS; data_row = data_row + 1) begin : g_data_row
      localparam [0:0] ROW_INDEX = data_row;
      wire row_read = data_rd_en & (data_rd_slot[IB_SLOT_W-1] == ROW_INDEX);

      // Each row has its own address multiplexer, selected by its own write,
      // which halves the macro pins behind the late arrival valid
      assign data_addr[data_row*ROW_SLOT_W+:ROW_SLOT_W] = data_row_we[data_row] ?
          arr_slot[ROW_SLOT_W-1:0] : data_rd_slot[ROW_SLOT_W-1:0];

      dsl_ram_1p #(
          .WIDTH    (LINE_MASK_W),
          .DEPTH    (IB_SLOTS / DATA_ROWS),
          .COL_WIDTH(256),
          .MACRO    ("fakeram7_64x256")
      ) u_data_ram (
          .clk   (clk),
          .en    (data_row_we[data_row] | row_read),
          .we    (data_row_we[data_row]),
          .addr  (data_addr[data_row*ROW_SLOT_W+:ROW_SLOT_W]),
          .col_we({9{1'b1}}),
          .wdata ({arr_mask, arr_data}),
          .rdata (data_row_rdata[data_row*LINE_MASK_W+:LINE_MASK_W])
      );
    end
  endgenerate

  // Row of the last read, the memory outputs have no reset either
  always @(posedge clk) begin
    if (data_rd_en) begin
      data_rd_row_q <= data_rd_slot[IB_SLOT_W-1];
    end
  end

  assign data_rdata = data_rd_row_q ? data_row_rdata[LINE_MASK_W+:LINE_MASK_W] :
      data_row_rdata[0+:LINE_MASK_W];

  // --------------------------------------------------------------------------
  // Line read, two line buffers
  // --------------------------------------------------------------------------
  reg  [LINE_MASK_W-1:0] line_q        [0:1];
  reg  [            7:0] line_addr_q   [0:1];
  reg  [            2:0] line_size_q   [0:1];
  reg  [            7:0] line_beats_q  [0:1];
  reg  [            1:0] line_valid_q;
  reg  [            1:0] line_atomic_q;
  reg                    fill_ptr_q;
  reg                    emit_ptr_q;
  reg                    rd_valid_q;
  reg  [      JOB_W-1:0] rd_job_q;
  wire [            1:0] held;
  wire                   line_room;

  // A read is issued only when a buffer is certain to be free when the word
  // returns, because the memory output does not hold across arrival writes.
  assign held = {1'b0, line_valid_q[0]} + {1'b0, line_valid_q[1]} + {1'b0, rd_valid_q};
  assign line_room = (held < 2'd2);
  assign job_pop = job_head_valid & ~data_write & line_room;

  assign data_rd_en = job_pop;
  assign data_rd_slot = job_head[JOB_SLOT_LSB+:IB_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= job_pop;
    end
  end

  always @(posedge clk) begin
    if (job_pop) begin
      rd_job_q <= job_head;
    end
  end

  assign free_valid = rd_valid_q;
  assign free_slot  = rd_job_q[JOB_SLOT_LSB+:IB_SLOT_W];

  // --------------------------------------------------------------------------
  // Beat generation
  // --------------------------------------------------------------------------
  // W is driven from the staging line itself, so no third copy of the line is
  // kept. The beat position and lane enables come from flops.
  wire                   beat_valid = line_valid_q[emit_ptr_q];
  wire                   emit_fire = beat_valid & m_axi_wready;
  wire [            7:0] beat_addr = line_addr_q[emit_ptr_q];
  wire [            2:0] beat_size = line_size_q[emit_ptr_q];
  wire [            7:0] beat_left = line_beats_q[emit_ptr_q];
  wire [LINE_MASK_W-1:0] beat_line = line_q[emit_ptr_q];
  wire [            7:0] size_mask = (8'd1 << beat_size) - 8'd1;
  wire [            7:0] next_addr = (beat_addr & ~size_mask) + (8'd1 << beat_size);
  wire [ HALF_BYTES-1:0] lane_en;
  wire [ HALF_BYTES-1:0] half_mask;
  wire [     HALF_W-1:0] half_data;

  genvar lane;
  generate
    for (lane = 0; lane < HALF_BYTES; lane = lane + 1) begin : g_lane
      localparam [6:0] LANE = lane;
      assign lane_en[lane] = (((LANE ^ beat_addr[6:0]) & ~size_mask[6:0]) == 7'd0);
    end
  endgenerate

  assign half_data = beat_addr[7] ? beat_line[HALF_W+:HALF_W] : beat_line[0+:HALF_W];
  assign half_mask = beat_addr[7] ? beat_line[LINE_W+HALF_MASK_W+:HALF_MASK_W] :
      beat_line[LINE_W+:HALF_MASK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q  <= 2'b00;
      line_atomic_q <= 2'b00;
      fill_ptr_q    <= 1'b0;
      emit_ptr_q    <= 1'b0;
    end else begin
      if (emit_fire && beat_left == 8'd0) begin
        line_valid_q[emit_ptr_q] <= 1'b0;
        emit_ptr_q               <= ~emit_ptr_q;
      end
      if (rd_valid_q) begin
        line_valid_q[fill_ptr_q]  <= 1'b1;
        line_atomic_q[fill_ptr_q] <= rd_job_q[JOB_ATOMIC];
        fill_ptr_q                <= ~fill_ptr_q;
      end
    end
  end

  // Line contents and beat position
  always @(posedge clk) begin
    if (rd_valid_q) begin
      line_q[fill_ptr_q]       <= data_rdata;
      line_addr_q[fill_ptr_q]  <= rd_job_q[JOB_START_LSB+:8];
      line_size_q[fill_ptr_q]  <= rd_job_q[JOB_SIZE_LSB+:3];
      line_beats_q[fill_ptr_q] <= rd_job_q[JOB_BEATS_LSB+:8];
    end
    if (emit_fire) begin
      line_addr_q[emit_ptr_q]  <= next_addr;
      line_beats_q[emit_ptr_q] <= beat_left - 8'd1;
    end
  end

  // An atomic's strobes cover its whole container
  assign m_axi_wvalid = beat_valid;
  assign m_axi_wdata  = half_data;
  assign m_axi_wstrb  = (line_atomic_q[emit_ptr_q] ? {HALF_BYTES{1'b1}} : half_mask) & lane_en;
  assign m_axi_wlast  = (beat_left == 8'd0);

endmodule
