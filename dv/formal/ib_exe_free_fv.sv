// ============================================================================
// ib_exe_free_fv.sv : slot allocator proof
// ============================================================================

module ib_exe_free_fv #(
    parameter int COUNT = 4
) (
    input logic                     clk,
    input logic                     alloc_ready,
    input logic                     free_valid,
    input logic [$clog2(COUNT)-1:0] free_index
);

  localparam int INDEX_W = $clog2(COUNT);
  localparam int COUNT_W = $clog2(COUNT + 1);

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic               alloc_valid;
  logic [INDEX_W-1:0] alloc_index;

  dsl_ib_exe_free #(
      .COUNT(COUNT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_index(alloc_index),
      .free_valid (free_valid),
      .free_index (free_index)
  );

  // ==========================================================================
  // Slots held by the unit
  // ==========================================================================
  wire alloc = alloc_valid && alloc_ready;

  logic [COUNT-1:0] held_q;
  logic [COUNT_W-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (free_valid) begin
        held_q[free_index] <= 1'b0;
      end
      if (alloc) begin
        held_q[alloc_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    held_count = '0;
    for (int i = 0; i < COUNT; i++) begin
      held_count = held_count + COUNT_W'(held_q[i]);
    end
  end

  // The unit frees only a slot it holds
  always_comb begin
    if (rst_n) begin
      assume (!free_valid || held_q[free_index]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A slot is handed out only while free. The slots not held are exactly
  // those still to come from the counter or queued in the ring, so none is
  // lost or queued twice.
  wire [COUNT_W-1:0] fresh = dut.init_active_q ? COUNT_W'(COUNT) - COUNT_W'(dut.init_index_q) : '0;

  always_comb begin
    if (rst_n) begin
      if (alloc) begin
        assert (!held_q[alloc_index]);
      end
      assert (fresh + dut.u_ring.count + held_count == COUNT_W'(COUNT));
    end
  end

endmodule
