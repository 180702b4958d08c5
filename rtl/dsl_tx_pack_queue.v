// ============================================================================
// dsl_tx_pack_queue.v : request queue on a register file
// ============================================================================

module dsl_tx_pack_queue #(
    parameter         WIDTH       = 134,
    parameter         DEPTH       = 6,
    parameter [159:0] MACRO       = "fakeregfile_32x46",
    // Derived, keep the defaults
    parameter         ADDR_WIDTH  = $clog2(DEPTH),
    parameter         COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push_valid,
    output wire                   push_ready,
    input  wire [      WIDTH-1:0] push_data,
    output wire                   pop_valid,
    input  wire                   pop_ready,
    output wire [      WIDTH-1:0] pop_data,
    output wire [COUNT_WIDTH-1:0] count,
    output wire                   empty
);

  localparam [ADDR_WIDTH-1:0] LAST_ADDR = DEPTH - 1;
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH;

  reg  [ ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] count_q;
  reg                    head_valid_q;
  reg                    full_q;

  wire                   push;
  wire                   pop;
  wire [ ADDR_WIDTH-1:0] rd_ptr_next;
  wire [COUNT_WIDTH-1:0] count_next;
  wire                   read_next;

  assign push = push_valid && !full_q;
  assign pop = head_valid_q && pop_ready;
  assign rd_ptr_next = !pop ? rd_ptr_q : (rd_ptr_q == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} :
      rd_ptr_q + 1'b1;
  assign count_next = count_q + {{(COUNT_WIDTH - 1) {1'b0}}, push} -
      {{(COUNT_WIDTH - 1) {1'b0}}, pop};

  // The head is read again in every cycle, at the pointer after this cycle's
  // pop, so it sits at the read port whenever head_valid_q is set. A word
  // pushed in this cycle is not counted yet, which keeps the read off the
  // word being written.
  assign read_next = (count_q > {{(COUNT_WIDTH - 1) {1'b0}}, pop});

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q     <= {ADDR_WIDTH{1'b0}};
      count_q      <= {COUNT_WIDTH{1'b0}};
      head_valid_q <= 1'b0;
      full_q       <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : wr_ptr_q + 1'b1;
      end
      rd_ptr_q     <= rd_ptr_next;
      count_q      <= count_next;
      head_valid_q <= read_next;
      full_q       <= (count_next == FULL_COUNT);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  dsl_rf_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_rf (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr_q),
      .wmask({WIDTH{1'b1}}),
      .wdata(push_data),
      .re   (read_next),
      .raddr(rd_ptr_next),
      .rdata(pop_data)
  );

  assign push_ready = !full_q;
  assign pop_valid  = head_valid_q;
  assign count      = count_q;
  assign empty      = (count_q == {COUNT_WIDTH{1'b0}});

endmodule
