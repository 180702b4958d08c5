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
  localparam [COUNT_WIDTH-1:0] TWO_WORDS = 2;

  reg  [ ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] count_q;
  reg                    head_valid_q;
  reg                    full_q;

  // Register-file ports, driven straight from flops
  reg                    rf_we_q;
  reg  [ ADDR_WIDTH-1:0] rf_waddr_q;
  reg  [      WIDTH-1:0] rf_wdata_q;
  reg                    rf_re_q;
  reg  [ ADDR_WIDTH-1:0] rf_raddr_q;
  wire [      WIDTH-1:0] rf_rdata;

  // Head word, from the read port or held in flops
  reg  [      WIDTH-1:0] head_q;
  reg                    head_from_rf_q;
  wire [      WIDTH-1:0] head;

  wire                   push;
  wire                   pop;
  wire [ ADDR_WIDTH-1:0] rd_ptr_next;
  wire [ ADDR_WIDTH-1:0] rd_ptr_after;
  wire [COUNT_WIDTH-1:0] count_next;
  wire [COUNT_WIDTH-1:0] count_left;
  wire                   read_next;
  wire                   next_in_write;

  function automatic [ADDR_WIDTH-1:0] step;
    input [ADDR_WIDTH-1:0] addr;
    begin
      step = (addr == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : addr + 1'b1;
    end
  endfunction

  assign push = push_valid && !full_q;
  assign pop = head_valid_q && pop_ready;
  assign rd_ptr_next = pop ? step(rd_ptr_q) : rd_ptr_q;
  assign rd_ptr_after = step(rd_ptr_next);
  assign count_next = count_q + {{(COUNT_WIDTH - 1) {1'b0}}, push} -
      {{(COUNT_WIDTH - 1) {1'b0}}, pop};
  assign count_left = count_q - {{(COUNT_WIDTH - 1) {1'b0}}, pop};

  // A word pushed in this cycle is not counted yet, so the head is presented
  // two cycles after a push to an empty queue
  assign read_next = (count_q > {{(COUNT_WIDTH - 1) {1'b0}}, pop});

  // The next head is the word in the write register, written in this cycle
  assign next_in_write = rf_we_q && (rf_waddr_q == rd_ptr_next);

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
        wr_ptr_q <= step(wr_ptr_q);
      end
      rd_ptr_q     <= rd_ptr_next;
      count_q      <= count_next;
      head_valid_q <= read_next;
      full_q       <= (count_next == FULL_COUNT);
    end
  end

  // --------------------------------------------------------------------------
  // Register-file ports
  // --------------------------------------------------------------------------
  // A push is written one cycle later from the write register. The read
  // port always fetches the word after the next head, which is the head of
  // the cycle after a pop. The fetch is issued only for a word written in an
  // earlier cycle, so a read never meets the write of its own word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_we_q    <= 1'b0;
      rf_waddr_q <= {ADDR_WIDTH{1'b0}};
      rf_re_q    <= 1'b0;
      rf_raddr_q <= {ADDR_WIDTH{1'b0}};
    end else begin
      rf_we_q <= push;
      if (push) begin
        rf_waddr_q <= wr_ptr_q;
      end
      rf_re_q    <= (count_left >= TWO_WORDS);
      rf_raddr_q <= rd_ptr_after;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      rf_wdata_q <= push_data;
    end
  end

  dsl_rf_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_rf (
      .clk  (clk),
      .we   (rf_we_q),
      .waddr(rf_waddr_q),
      .wmask({WIDTH{1'b1}}),
      .wdata(rf_wdata_q),
      .re   (rf_re_q),
      .raddr(rf_raddr_q),
      .rdata(rf_rdata)
  );

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  // After a pop the new head comes from the read port, or from the write
  // register when it was pushed one cycle before. Otherwise the head stays
  // in head_q, which also takes a first word from the write register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_from_rf_q <= 1'b0;
    end else begin
      head_from_rf_q <= pop && !next_in_write;
    end
  end

  always @(posedge clk) begin
    if (next_in_write) begin
      head_q <= rf_wdata_q;
    end else if (!pop) begin
      head_q <= head;
    end
  end

  assign head       = head_from_rf_q ? rf_rdata : head_q;

  assign push_ready = !full_q;
  assign pop_valid  = head_valid_q;
  assign pop_data   = head;
  assign count      = count_q;
  assign empty      = (count_q == {COUNT_WIDTH{1'b0}});

endmodule
