// ============================================================================
// dsl_ib_exe_free_chk.sv : assertions for the inbound slot allocator
// ============================================================================

module dsl_ib_exe_free_chk #(
    parameter int COUNT       = 128,
    parameter int INDEX_WIDTH = 7,
    parameter int RING_W      = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input logic [INDEX_WIDTH-1:0] alloc_index,
    input logic                   free_valid,
    input logic [INDEX_WIDTH-1:0] free_index,
    input logic                   init_active,
    input logic [INDEX_WIDTH-1:0] init_index,
    input logic [     RING_W-1:0] ring_count
);

  // Checks start one cycle after the first reset
  // Time 0 is skipped, because there each port copy of rst_n starts at its
  // own random value and can show an edge that the design never saw.
  logic reset_seen[$];
  logic active_q;
  logic checking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      if ($time != 0 && reset_seen.size() == 0) begin
        reset_seen.push_back(1'b1);
      end
    end else begin
      active_q <= 1'b1;
    end
  end

  assign checking = active_q && (reset_seen.size() != 0);

  // ==========================================================================
  // Slots held by the unit
  // ==========================================================================
  logic [COUNT-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (free_valid) begin
        held[free_index] <= 1'b0;
      end
      if (alloc_valid && alloc_ready) begin
        held[alloc_index] <= 1'b1;
      end
    end
  end

  int fresh;
  int held_count;

  assign fresh      = init_active ? COUNT - int'(init_index) : 0;
  assign held_count = $countones(held);

  // ==========================================================================
  // No slot handed out twice, freed twice or lost
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!checking)
                   alloc_valid && alloc_ready |-> !held[alloc_index])
  else $error("dsl_ib_exe_free: slot %0d handed out twice", alloc_index);

  assert property (@(posedge clk) disable iff (!checking) free_valid |-> held[free_index])
  else $error("dsl_ib_exe_free: slot %0d freed while not held", free_index);

  assert property (@(posedge clk) disable iff (!checking)
                   fresh + int'(ring_count) + held_count == COUNT)
  else $error("dsl_ib_exe_free: %0d fresh, %0d queued and %0d held slots", fresh, ring_count,
              held_count);

endmodule

bind dsl_ib_exe_free dsl_ib_exe_free_chk #(
    .COUNT      (COUNT),
    .INDEX_WIDTH(INDEX_WIDTH),
    .RING_W     (INDEX_WIDTH + 1)
) u_dsl_ib_exe_free_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_index(alloc_index),
    .free_valid (free_valid),
    .free_index (free_index),
    .init_active(init_active_q),
    .init_index (init_index_q),
    .ring_count (ring_count)
);
