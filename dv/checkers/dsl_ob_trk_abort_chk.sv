// ============================================================================
// dsl_ob_trk_abort_chk.sv : assertions for the abort epochs
// ============================================================================

module dsl_ob_trk_abort_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] state0,
    input logic [ 1:0] state1,
    input logic [23:0] timer0,
    input logic [23:0] timer1,
    input logic        mark_valid,
    input logic        mark_epoch,
    input logic [ 1:0] marked,
    input logic [23:0] cfg_abort_bound,
    input logic [23:0] timer_load
);

  // Checks are armed by the first reset, so the random power-up state before
  // it is never checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);

  localparam logic [1:0] ES_IDLE = 2'd0;
  localparam logic [1:0] ES_RUN = 2'd1;
  localparam logic [1:0] ES_FLUSH = 2'd2;

  // A running deadline only counts down, so no loss extends it
  assert property (@(posedge clk) disable iff (!armed)
                   state0 == ES_RUN && timer0 != 0 |=> state0 == ES_RUN && timer0 == $past(
      timer0
  ) - 24'd1)
  else $error("ob_trk abort: epoch 0 deadline moved");
  assert property (@(posedge clk) disable iff (!armed)
                   state1 == ES_RUN && timer1 != 0 |=> state1 == ES_RUN && timer1 == $past(
      timer1
  ) - 24'd1)
  else $error("ob_trk abort: epoch 1 deadline moved");

  // No running deadline is further out than a fresh one, so a loss that
  // joins a busy epoch is flushed no later than its own bound. The bound
  // can be changed at run time, so the largest load seen is the limit.
  localparam logic [23:0] SWEEP_ALLOW = 24'd528;

  logic [23:0] load_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_max <= 24'd0;
    end else if (timer_load > load_max) begin
      load_max <= timer_load;
    end
  end

  assert property (@(posedge clk) disable iff (!armed)
                   $past(rst_n) && $stable(cfg_abort_bound) |->
                   timer_load == ((cfg_abort_bound > SWEEP_ALLOW) ? cfg_abort_bound - SWEEP_ALLOW : 24'd0))
  else $error("ob_trk abort: deadline load differs from the bound less the sweep allowance");

  assert property (@(posedge clk) disable iff (!armed) state0 == ES_RUN |-> timer0 <= load_max)
  else $error("ob_trk abort: epoch 0 deadline beyond every programmed bound");
  assert property (@(posedge clk) disable iff (!armed) state1 == ES_RUN |-> timer1 <= load_max)
  else $error("ob_trk abort: epoch 1 deadline beyond every programmed bound");

  // Tags are marked only into a started epoch
  assert property (@(posedge clk) disable iff (!armed)
                   mark_valid |-> (mark_epoch ? state1 : state0) != ES_IDLE)
  else $error("ob_trk abort: tags marked into an idle epoch");

  // An epoch that still holds tags stays busy
  assert property (@(posedge clk) disable iff (!armed) marked[0] |-> state0 != ES_IDLE)
  else $error("ob_trk abort: epoch 0 idle while tags hold its deadline");
  assert property (@(posedge clk) disable iff (!armed) marked[1] |-> state1 != ES_IDLE)
  else $error("ob_trk abort: epoch 1 idle while tags hold its deadline");

  c_both_epochs_busy :
  cover property (@(posedge clk) armed && state0 != ES_IDLE && state1 != ES_IDLE);

endmodule

bind dsl_ob_trk_abort dsl_ob_trk_abort_chk u_dsl_ob_trk_abort_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .state0    (epoch_state_q[0]),
    .state1    (epoch_state_q[1]),
    .timer0    (timer_q[0]),
    .timer1    (timer_q[1]),
    .mark_valid(mark_valid_q),
    .mark_epoch(mark_epoch_q),
    .marked         (rtags_marked | wtags_marked),
    .cfg_abort_bound(cfg_abort_bound),
    .timer_load     (timer_load_q)
);
