// ============================================================================
// dsl_fifo.v : synchronous FIFO with registered flags
// ============================================================================

module dsl_fifo #(
    parameter WIDTH       = 32,
    parameter DEPTH       = 4,
    // Derived, keep the defaults
    parameter ADDR_WIDTH  = $clog2(DEPTH),
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push_valid,
    output wire                   push_ready,
    input  wire [      WIDTH-1:0] push_data,
    output wire                   pop_valid,
    input  wire                   pop_ready,
    output wire [      WIDTH-1:0] pop_data,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam integer LAST = DEPTH - 1;
  localparam integer FULL = DEPTH;
  localparam [ADDR_WIDTH-1:0] LAST_SLOT = LAST[ADDR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = FULL[COUNT_WIDTH-1:0];

  reg  [      WIDTH-1:0] mem        [0:DEPTH-1];
  reg  [ ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] count_q;
  reg                    full_q;
  reg                    empty_q;

  wire                   push_fire;
  wire                   pop_fire;
  reg  [COUNT_WIDTH-1:0] count_next;

  assign push_fire = push_valid & ~full_q;
  assign pop_fire  = pop_ready & ~empty_q;

  // Occupancy
  always @(*) begin
    count_next = count_q;
    if (push_fire & ~pop_fire) begin
      count_next = count_q + 1'b1;
    end else if (pop_fire & ~push_fire) begin
      count_next = count_q - 1'b1;
    end
  end

  // Pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q <= {ADDR_WIDTH{1'b0}};
      count_q  <= {COUNT_WIDTH{1'b0}};
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {ADDR_WIDTH{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {ADDR_WIDTH{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == FULL_COUNT);
      empty_q <= (count_next == {COUNT_WIDTH{1'b0}});
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push_fire) begin
      mem[wr_ptr_q] <= push_data;
    end
  end

  assign push_ready = ~full_q;
  assign pop_valid  = ~empty_q;
  assign pop_data   = mem[rd_ptr_q];
  assign count      = count_q;

endmodule
