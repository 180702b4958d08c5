// ============================================================================
// dsl_ob_trk_ring.v : tag ring in a register file
// ============================================================================

module dsl_ob_trk_ring #(
    parameter         WIDTH      = 8,
    parameter         DEPTH      = 256,
    parameter [159:0] MACRO      = "fakeregfile_128x64",
    // Derived, keep the default
    parameter         ADDR_WIDTH = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    // Push, always taken
    input wire             push_valid,
    input wire [WIDTH-1:0] push_data,

    // Pop
    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,

    // Head after this edge
    output wire             next_valid,
    output wire [WIDTH-1:0] next_data
);

  localparam integer BUF_DEPTH = 3;
  localparam integer FILE_COUNT_W = ADDR_WIDTH + 1;
  localparam [1:0] BUF_FULL = 2'd3;

  // --------------------------------------------------------------------------
  // Pointers and output buffer
  // --------------------------------------------------------------------------
  reg     [  ADDR_WIDTH-1:0] wr_ptr_q;
  reg     [  ADDR_WIDTH-1:0] rd_ptr_q;
  reg     [FILE_COUNT_W-1:0] file_count_q;
  reg                        land_q;
  reg     [       WIDTH-1:0] buf_q        [0:BUF_DEPTH-1];
  reg     [             1:0] buf_count_q;

  wire    [       WIDTH-1:0] file_rdata;
  wire                       pop;
  wire    [             1:0] buf_kept;
  wire                       file_empty;
  wire                       bypass;
  wire                       file_write;
  wire                       file_read;
  wire                       buf_load;
  wire    [       WIDTH-1:0] buf_in;

  integer                    i;

  assign pop        = pop_ready & (buf_count_q != 2'd0);
  assign buf_kept   = buf_count_q - {1'b0, pop};
  assign file_empty = (file_count_q == {FILE_COUNT_W{1'b0}});

  // A push skips the file only when nothing older is in it or on its way out
  assign bypass     = push_valid & file_empty & ~land_q & (buf_kept != BUF_FULL);
  assign file_write = push_valid & ~bypass;

  // The landing entry and the one read now must both fit the buffer
  assign file_read  = ~file_empty & ((buf_kept + {1'b0, land_q}) < BUF_FULL);

  assign buf_load   = land_q | bypass;
  assign buf_in     = land_q ? file_rdata : push_data;

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q     <= {ADDR_WIDTH{1'b0}};
      file_count_q <= {FILE_COUNT_W{1'b0}};
      land_q       <= 1'b0;
      buf_count_q  <= 2'd0;
    end else begin
      if (file_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (file_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      file_count_q <= file_count_q + {{ADDR_WIDTH{1'b0}}, file_write} -
          {{ADDR_WIDTH{1'b0}}, file_read};
      land_q <= file_read;
      buf_count_q <= buf_kept + {1'b0, buf_load};
    end
  end

  // Shift on pop, then fill the first free entry
  always @(posedge clk) begin
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (buf_load && (buf_kept == i[1:0])) begin
        buf_q[i] <= buf_in;
      end else if (pop && (i < BUF_DEPTH - 1)) begin
        buf_q[i] <= buf_q[i+1];
      end
    end
  end

  assign pop_valid  = (buf_count_q != 2'd0);
  assign pop_data   = buf_q[0];

  // Head look-ahead, so a user can register the head it offers in the next
  // cycle. It follows the shift above for entry 0.
  assign next_valid = (buf_kept != 2'd0) | buf_load;
  assign next_data  = (buf_load && (buf_kept == 2'd0)) ? buf_in : (pop ? buf_q[1] : buf_q[0]);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  dsl_rf_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_file (
      .clk  (clk),
      .we   (file_write),
      .waddr(wr_ptr_q),
      .wmask({WIDTH{1'b1}}),
      .wdata(push_data),
      .re   (file_read),
      .raddr(rd_ptr_q),
      .rdata(file_rdata)
  );

endmodule
