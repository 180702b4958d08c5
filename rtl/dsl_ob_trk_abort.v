// ============================================================================
// dsl_ob_trk_abort.v : abort epochs and deadline timers
// ============================================================================

module dsl_ob_trk_abort (
    input wire clk,
    input wire rst_n,

    input wire [23:0] cfg_abort_bound,
    input wire        lnk_loss,

    // Tags of each epoch still outstanding, per class
    input wire [1:0] rtags_marked,
    input wire [1:0] wtags_marked,

    // Marking and flush
    output wire       mark_valid,
    output wire       mark_epoch,
    output wire [1:0] flush
);

  localparam integer NUM_EPOCHS = 2;
  // Two sweeps of 256 tags and the completion pipeline fit between the flush
  // and the programmed bound
  localparam [23:0] SWEEP_ALLOW = 24'd528;
  localparam integer ES_W = 2;
  localparam [ES_W-1:0] ES_IDLE = 2'd0;
  localparam [ES_W-1:0] ES_RUN = 2'd1;
  localparam [ES_W-1:0] ES_FLUSH = 2'd2;

  // The marked flags come from registered reductions of the tag states, two
  // cycles behind a mark, so an epoch stays busy for that long after one
  reg     [      ES_W-1:0] epoch_state_q  [0:NUM_EPOCHS-1];
  reg     [          23:0] timer_q        [0:NUM_EPOCHS-1];
  reg     [          23:0] timer_load_q;
  reg     [NUM_EPOCHS-1:0] mark_recent_q;
  reg     [NUM_EPOCHS-1:0] mark_recent2_q;
  reg                      later_q;
  reg                      mark_valid_q;
  reg                      mark_epoch_q;

  wire    [NUM_EPOCHS-1:0] idle;
  wire                     start_any;
  wire                     start_epoch;
  wire                     join_epoch;
  wire    [NUM_EPOCHS-1:0] marked;

  integer                  e;

  // --------------------------------------------------------------------------
  // Epoch choice at a loss
  // --------------------------------------------------------------------------
  // An idle epoch is started. With both busy the tags join the later one,
  // whose deadline is the earlier of the two that are still ahead.
  assign idle[0]     = (epoch_state_q[0] == ES_IDLE);
  assign idle[1]     = (epoch_state_q[1] == ES_IDLE);
  assign start_any   = idle[0] | idle[1];
  assign start_epoch = ~idle[0];
  assign join_epoch  = start_any ? start_epoch : later_q;
  assign marked      = rtags_marked | wtags_marked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < NUM_EPOCHS; e = e + 1) begin
        epoch_state_q[e] <= ES_IDLE;
        timer_q[e]       <= 24'd0;
      end
      timer_load_q   <= 24'd0;
      mark_recent_q  <= {NUM_EPOCHS{1'b0}};
      mark_recent2_q <= {NUM_EPOCHS{1'b0}};
      later_q        <= 1'b0;
      mark_valid_q   <= 1'b0;
      mark_epoch_q   <= 1'b0;
    end else begin
      timer_load_q   <= (cfg_abort_bound > SWEEP_ALLOW) ? cfg_abort_bound - SWEEP_ALLOW : 24'd0;
      mark_valid_q   <= lnk_loss;
      mark_epoch_q   <= join_epoch;
      mark_recent2_q <= mark_recent_q;
      for (e = 0; e < NUM_EPOCHS; e = e + 1) begin
        mark_recent_q[e] <= mark_valid_q & (mark_epoch_q == e[0]);
      end

      for (e = 0; e < NUM_EPOCHS; e = e + 1) begin
        case (epoch_state_q[e])
          ES_RUN: begin
            if (timer_q[e] == 24'd0) begin
              epoch_state_q[e] <= ES_FLUSH;
            end else begin
              timer_q[e] <= timer_q[e] - 24'd1;
            end
          end
          ES_FLUSH: begin
            // A loss joining this epoch now marks into it next cycle
            if (!marked[e] && !mark_recent_q[e] && !mark_recent2_q[e] &&
                !(mark_valid_q && (mark_epoch_q == e[0])) &&
                !(lnk_loss && (join_epoch == e[0]))) begin
              epoch_state_q[e] <= ES_IDLE;
            end
          end
          default: begin
            if (lnk_loss && start_any && (start_epoch == e[0])) begin
              epoch_state_q[e] <= ES_RUN;
              timer_q[e]       <= timer_load_q;
            end
          end
        endcase
      end
      if (lnk_loss && start_any) begin
        later_q <= start_epoch;
      end
    end
  end

  assign mark_valid = mark_valid_q;
  assign mark_epoch = mark_epoch_q;
  assign flush[0]   = (epoch_state_q[0] == ES_FLUSH);
  assign flush[1]   = (epoch_state_q[1] == ES_FLUSH);

endmodule
