// ============================================================================
// dsl_ib_exe_free.v : index allocator with its ring in a register file
// ============================================================================

module dsl_ib_exe_free #(
    parameter COUNT       = 128,
    // Derived, keep the default
    parameter INDEX_WIDTH = $clog2(COUNT)
) (
    input wire clk,
    input wire rst_n,

    output wire                   alloc_valid,
    input  wire                   alloc_ready,
    output wire [INDEX_WIDTH-1:0] alloc_index,

    input wire                   free_valid,
    input wire [INDEX_WIDTH-1:0] free_index
);

  localparam [INDEX_WIDTH:0] LAST_INDEX = COUNT - 1;

  // ==========================================================================
  // Initial hand-out from a counter
  // ==========================================================================
  reg  [INDEX_WIDTH-1:0] init_index_q;
  reg                    init_active_q;
  wire                   ring_valid;
  wire [INDEX_WIDTH-1:0] ring_index;
  wire [INDEX_WIDTH-1:0] ring_next;
  // The ring holds at most COUNT indices
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   ring_ready;
  wire [  INDEX_WIDTH:0] ring_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q  <= {INDEX_WIDTH{1'b0}};
      init_active_q <= 1'b1;
    end else if (init_active_q && alloc_ready) begin
      init_index_q  <= init_index_q + 1'b1;
      init_active_q <= ({1'b0, init_index_q} != LAST_INDEX);
    end
  end

  // ==========================================================================
  // Ring of freed indices
  // ==========================================================================
  dsl_ib_exe_rfq #(
      .WIDTH(INDEX_WIDTH),
      .DEPTH(COUNT),
      .MACRO("fakeregfile_128x64")
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_valid),
      .push_ready(ring_ready),
      .push_data (free_index),
      .pop_valid (ring_valid),
      .pop_ready (alloc_ready & ~init_active_q),
      .pop_data  (ring_index),
      .next_data (ring_next),
      .count     (ring_count)
  );

  // ==========================================================================
  // Index register
  // ==========================================================================
  // The index of the next cycle is registered, so the slot leaves a flop
  // toward the write data partition
  reg [INDEX_WIDTH-1:0] alloc_index_q;
  wire ring_pop = alloc_ready & ~init_active_q;
  wire init_take = init_active_q & alloc_ready;
  wire init_stays = init_active_q & ~(init_take & ({1'b0, init_index_q} == LAST_INDEX));
  wire [INDEX_WIDTH-1:0] ring_head_next = (ring_pop | ~ring_valid) ? ring_next : ring_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_index_q <= {INDEX_WIDTH{1'b0}};
    end else if (init_stays) begin
      alloc_index_q <= init_index_q + {{(INDEX_WIDTH - 1) {1'b0}}, init_take};
    end else begin
      alloc_index_q <= ring_head_next;
    end
  end

  assign alloc_valid = init_active_q | ring_valid;
  assign alloc_index = alloc_index_q;

endmodule
