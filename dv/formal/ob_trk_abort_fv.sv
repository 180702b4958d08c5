// ============================================================================
// ob_trk_abort_fv.sv : abort deadline proof
// ============================================================================

module ob_trk_abort_fv (
    input logic       clk,
    input logic       lnk_loss,
    input logic [1:0] rtags_marked,
    input logic [1:0] wtags_marked,
    input logic       pick
);

  // Two sweeps of the tag states and the completion pipeline, as in the
  // design, are left between the flush and the bound
  localparam [23:0] SWEEP_ALLOW = 24'd528;
  localparam [24:0] FLUSH_SLACK = 25'd2;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started_q;
  logic rst_n;

  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // ==========================================================================
  // Design, with a free and constant bound
  // ==========================================================================
  logic [23:0] abort_bound;
  logic        mark_valid;
  logic        mark_epoch;
  logic [ 1:0] flush;

  always_ff @(posedge clk) abort_bound <= abort_bound;

  dsl_ob_trk_abort dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_abort_bound(abort_bound),
      .lnk_loss       (lnk_loss),
      .rtags_marked   (rtags_marked),
      .wtags_marked   (wtags_marked),
      .mark_valid     (mark_valid),
      .mark_epoch     (mark_epoch),
      .flush          (flush)
  );

  // ==========================================================================
  // Tracked loss
  // ==========================================================================
  // One loss, picked freely, is followed from the cycle it is seen until its
  // epoch flushes. The tags of that loss are marked into mark_epoch one
  // cycle later.
  wire [24:0] deadline = ((abort_bound > SWEEP_ALLOW) ? {1'b0, abort_bound - SWEEP_ALLOW} : 25'd0) +
                         FLUSH_SLACK;

  logic        tracked_q;
  logic        epoch_known_q;
  logic        epoch_q;
  logic        done_q;
  logic [24:0] elapsed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q     <= 1'b0;
      epoch_known_q <= 1'b0;
      done_q        <= 1'b0;
      elapsed_q     <= '0;
    end else if (!tracked_q) begin
      if (lnk_loss && pick && !done_q) begin
        tracked_q     <= 1'b1;
        epoch_known_q <= 1'b0;
        elapsed_q     <= 25'd1;
      end
    end else begin
      elapsed_q <= elapsed_q + 25'd1;
      if (!epoch_known_q) begin
        epoch_known_q <= 1'b1;
        epoch_q       <= mark_epoch;
      end
      if (epoch_known_q && flush[epoch_q]) begin
        tracked_q <= 1'b0;
        done_q    <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [23:0] load = (abort_bound > SWEEP_ALLOW) ? abort_bound - SWEEP_ALLOW : 24'd0;
  wire [ 1:0] state0 = dut.epoch_state_q[0];
  wire [ 1:0] state1 = dut.epoch_state_q[1];
  wire [23:0] timer0 = dut.timer_q[0];
  wire [23:0] timer1 = dut.timer_q[1];
  wire        run0 = (state0 == 2'd1);
  wire        run1 = (state1 == 2'd1);
  wire        idle0 = (state0 == 2'd0);
  wire        idle1 = (state1 == 2'd0);

  wire [ 1:0] mark_state = mark_epoch ? state1 : state0;
  wire [23:0] mark_timer = mark_epoch ? timer1 : timer0;
  wire [ 1:0] own_state = epoch_q ? state1 : state0;
  wire [23:0] own_timer = epoch_q ? timer1 : timer0;

  always_comb begin
    if (rst_n) begin
      // No running deadline is ever further out than a fresh one
      assert (dut.timer_load_q <= load);
      assert (!run0 || timer0 <= load);
      assert (!run1 || timer1 <= load);
      assert (state0 != 2'd3 && state1 != 2'd3);
      assert (!mark_valid || mark_state != 2'd0);

      if (tracked_q) begin
        assert (elapsed_q <= deadline);
        if (!epoch_known_q) begin
          // The loss marks its tags into a started epoch next cycle
          assert (elapsed_q == 25'd1);
          assert (mark_valid);
          assert (mark_state != 2'd0);
        end else begin
          // Its epoch stays busy and its deadline stays within reach
          assert (own_state != 2'd0);
          if (own_state == 2'd1) begin
            assert (elapsed_q + {1'b0, own_timer} + 25'd1 <= deadline);
          end
        end
      end
    end
  end

endmodule
