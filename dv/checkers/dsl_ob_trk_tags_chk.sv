// ============================================================================
// dsl_ob_trk_tags_chk.sv : assertions for the tag states
// ============================================================================

module dsl_ob_trk_tags_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_valid,
    input logic       alloc_fire,
    input logic [7:0] alloc_tag,
    input logic [2:0] alloc_state,
    input logic       cmp_valid,
    input logic [2:0] cmp_state,
    input logic       dlv_valid,
    input logic [2:0] dlv_state,
    input logic       free_valid,
    input logic [7:0] free_tag
);

  // Checks start one cycle after the first reset
  logic reset_seen[$];
  logic active_q;
  logic checking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      if (reset_seen.size() == 0) begin
        reset_seen.push_back(1'b1);
      end
    end else begin
      active_q <= 1'b1;
    end
  end

  assign checking = active_q && (reset_seen.size() != 0);

  localparam logic [2:0] TS_FREE = 3'd0;

  function automatic logic is_out(input logic [2:0] state);
    return state == 3'd1 || state == 3'd2 || state == 3'd3 || state == 3'd5;
  endfunction

  function automatic logic is_done(input logic [2:0] state);
    return state == 3'd4 || state == 3'd6 || state == 3'd7;
  endfunction

  // ==========================================================================
  // Tags held by requests, from allocation to free
  // ==========================================================================
  logic [255:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (free_valid) begin
        held[free_tag] <= 1'b0;
      end
      if (alloc_fire) begin
        held[alloc_tag] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // One state per tag, never handed out twice
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!checking) alloc_fire |-> alloc_valid)
  else $error("ob_trk tags: allocation without an offered tag");

  assert property (@(posedge clk) disable iff (!checking)
                   alloc_fire |-> !held[alloc_tag] && alloc_state == TS_FREE)
  else $error("ob_trk tags: tag %0d handed out twice", alloc_tag);

  assert property (@(posedge clk) disable iff (!checking) free_valid |-> held[free_tag])
  else $error("ob_trk tags: tag %0d freed while not held", free_tag);

  assert property (@(posedge clk) disable iff (!checking) cmp_valid |-> is_out(cmp_state))
  else $error("ob_trk tags: completion of a tag that is not outstanding");

  assert property (@(posedge clk) disable iff (!checking) dlv_valid |-> is_done(dlv_state))
  else $error("ob_trk tags: delivery of a tag that has not completed");

endmodule

bind dsl_ob_trk_tags dsl_ob_trk_tags_chk u_dsl_ob_trk_tags_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_fire (alloc_fire),
    .alloc_tag  (alloc_tag),
    .alloc_state(state_q[alloc_tag]),
    .cmp_valid  (cmp_valid),
    .cmp_state  (state_q[cmp_tag]),
    .dlv_valid  (dlv_valid),
    .dlv_state  (state_q[dlv_tag]),
    .free_valid (free_valid),
    .free_tag   (free_tag)
);
