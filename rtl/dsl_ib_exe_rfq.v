// ============================================================================
// dsl_ib_exe_rfq.v : register-file queue with a two-entry output buffer
// ============================================================================

module dsl_ib_exe_rfq #(
    parameter         WIDTH      = 16,
    parameter         DEPTH      = 128,
    parameter [159:0] MACRO      = "fakeregfile_128x64",
    // Derived, keep the default
    parameter         ADDR_WIDTH = $clog2(DEPTH),
    parameter         COUNT_W    = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,

    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,
    output wire [WIDTH-1:0] next_data,

    output wire [COUNT_W-1:0] count
);

  localparam integer LAST = DEPTH - 1;
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];
  localparam [ADDR_WIDTH:0] LAST_ADDR = LAST[ADDR_WIDTH:0];

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [   COUNT_W-1:0] file_count_q;
  reg  [   COUNT_W-1:0] count_q;
  reg                   rd_busy_q;
  reg  [     WIDTH-1:0] buf_q                                                        [0:1];
  reg                   buf_head_q;
  reg  [           1:0] buf_count_q;
  wire [     WIDTH-1:0] file_rdata;

  // ==========================================================================
  // Pop, bypass and file read
  // ==========================================================================
  wire                  pop = pop_ready & (buf_count_q != 2'd0);
  wire                  push = push_valid & push_ready;
  wire [           1:0] buf_kept = buf_count_q - {1'b0, pop};
  wire [           1:0] buf_landed = buf_kept + {1'b0, rd_busy_q};
  wire                  file_empty = (file_count_q == {COUNT_W{1'b0}});

  // A push goes straight into the buffer only while nothing older waits
  wire                  bypass = push & file_empty & ~rd_busy_q & (buf_kept != 2'd2);
  wire                  file_we = push & ~bypass;

  // Read only when the word will find room next cycle whatever is popped
  wire                  file_re = ~file_empty & (buf_landed <= 2'd1);

  wire                  buf_we = rd_busy_q | bypass;
  wire [     WIDTH-1:0] buf_wdata = rd_busy_q ? file_rdata : push_data;
  wire                  buf_wslot = buf_head_q ^ pop ^ buf_kept[0];

  function automatic [ADDR_WIDTH-1:0] next_addr;
    input [ADDR_WIDTH-1:0] addr;
    begin
      if ({1'b0, addr} == LAST_ADDR) begin
        next_addr = {ADDR_WIDTH{1'b0}};
      end else begin
        next_addr = addr + 1'b1;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q     <= {ADDR_WIDTH{1'b0}};
      file_count_q <= {COUNT_W{1'b0}};
      count_q      <= {COUNT_W{1'b0}};
      rd_busy_q    <= 1'b0;
      buf_head_q   <= 1'b0;
      buf_count_q  <= 2'd0;
    end else begin
      if (file_we) begin
        wr_ptr_q <= next_addr(wr_ptr_q);
      end
      if (file_re) begin
        rd_ptr_q <= next_addr(rd_ptr_q);
      end
      file_count_q <= file_count_q + {{(COUNT_W - 1) {1'b0}}, file_we} -
          {{(COUNT_W - 1) {1'b0}}, file_re};
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
      rd_busy_q <= file_re;
      if (pop) begin
        buf_head_q <= ~buf_head_q;
      end
      buf_count_q <= buf_kept + {1'b0, buf_we};
    end
  end

  always @(posedge clk) begin
    if (buf_we) begin
      buf_q[buf_wslot] <= buf_wdata;
    end
  end

  // ==========================================================================
  // Entry storage
  // ==========================================================================
  dsl_rf_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_file (
      .clk  (clk),
      .we   (file_we),
      .waddr(wr_ptr_q),
      .wmask({WIDTH{1'b1}}),
      .wdata(push_data),
      .re   (file_re),
      .raddr(rd_ptr_q),
      .rdata(file_rdata)
  );

  assign push_ready = (count_q != FULL);
  assign pop_valid  = (buf_count_q != 2'd0);
  assign pop_data   = buf_q[buf_head_q];
  assign count      = count_q;

  // Head after a pop, or the word entering an empty buffer
  assign next_data  = (buf_count_q == 2'd2) ? buf_q[~buf_head_q] : buf_wdata;

endmodule
