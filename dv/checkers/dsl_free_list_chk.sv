// ============================================================================
// dsl_free_list_chk.sv : assertions for dsl_free_list
// ============================================================================

module dsl_free_list_chk #(
    parameter int COUNT       = 256,
    parameter int INDEX_WIDTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input logic [INDEX_WIDTH-1:0] alloc_index,
    input logic                   free_valid,
    input logic [INDEX_WIDTH-1:0] free_index
);

  // Checks start one cycle after the first reset. The reset record is a
  // queue because it starts empty, while a flag would start random. The
  // flopped enable keeps rst_n an asynchronous net only, as in the design.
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

  if (COUNT < 2) begin : g_bad_count
    $fatal(1, "dsl_free_list: COUNT %0d below 2", COUNT);
  end
  if (INDEX_WIDTH != $clog2(COUNT)) begin : g_bad_index_width
    $fatal(1, "dsl_free_list: INDEX_WIDTH %0d is not the derived value", INDEX_WIDTH);
  end

  // Indices held by users
  logic [COUNT-1:0] held;
  int               held_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= '0;
      held_count <= 0;
    end else begin
      logic [COUNT-1:0] held_next;
      held_next = held;

      if (free_valid) begin
        assert (!checking || (int'(free_index) < COUNT && held[free_index]))
        else $error("dsl_free_list: index %0d freed but not allocated", free_index);
        held_next[free_index] = 1'b0;
      end

      if (alloc_valid && alloc_ready) begin
        assert (!checking || (int'(alloc_index) < COUNT && !held[alloc_index]))
        else $error("dsl_free_list: index %0d handed out twice", alloc_index);
        held_next[alloc_index] = 1'b1;
      end

      held       <= held_next;
      held_count <= $countones(held_next);
    end
  end

  // Every index not held is offered, including one freed in the last cycle
  always @(negedge clk) begin
    if (checking) begin
      assert (alloc_valid == (held_count < COUNT))
      else $error("dsl_free_list: alloc_valid %0b with %0d held", alloc_valid, held_count);
    end
  end

endmodule

bind dsl_free_list dsl_free_list_chk #(
    .COUNT      (COUNT),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_dsl_free_list_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_index(alloc_index),
    .free_valid (free_valid),
    .free_index (free_index)
);
