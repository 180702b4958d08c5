// ============================================================================
// dsl_tx_pack_rsp.v : response staging slot control
// ============================================================================

module dsl_tx_pack_rsp (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          lnk_up,
    input  wire          accept_en,
    input  wire          flush,
    input  wire          in_valid,
    output wire          in_ready,
    input  wire [   5:0] in_len,
    output wire          head_ready,
    output wire [   5:0] head_len,
    input  wire          claim,
    input  wire          release_valid,
    output wire          staged,
    output wire          taken_at_flush,
    output wire          empty
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Slot and head
  // --------------------------------------------------------------------------
  // One slot, with its header and data in dsl_tx_pack_rsp_data, and the
  // output register of dsl_ib_exe as the second stage. The fill stage takes
  // the slot when it holds an unclaimed response and otherwise the one
  // presented at the input, which is loaded into the slot at the end of the
  // same cycle, so the placement stage always reads the slot. A claim can only happen while the slot is free or released in
  // that cycle, because the plan register holds the claimed response.
  // The input is claimed only from its second cycle on, with its length
  // registered in the cycle before, so the port stays off the decision.
  reg  [PK_SLOT_ST_W-1:0] state_q;
  reg  [      QLEN_W-1:0] len_q;
  reg                     seen_valid_q;
  reg  [      QLEN_W-1:0] seen_len_q;

  wire                    loadable;
  wire                    load_fire;
  wire                    slot_ready;
  wire                    claim_slot;
  wire                    claim_input;

  assign loadable = (state_q == SLOT_FREE) || ((state_q == SLOT_CLAIMED) && release_valid);
  assign slot_ready = (state_q == SLOT_READY);

  // The ready leaves flops only. A response taken in the loss cycle is
  // flushed with the slot and counted here, not by dsl_ib_exe.
  assign in_ready = accept_en && loadable;
  assign load_fire = in_valid && in_ready;
  assign claim_slot = claim && slot_ready;
  assign claim_input = claim && !slot_ready;

  // Presented response left waiting, held by the source while the link is up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid_q <= 1'b0;
      seen_len_q   <= {QLEN_W{1'b0}};
    end else begin
      seen_valid_q <= in_valid && !load_fire && lnk_up && !flush;
      seen_len_q   <= in_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SLOT_FREE;
    end else if (flush) begin
      state_q <= SLOT_FREE;
    end else if (claim_slot) begin
      state_q <= SLOT_CLAIMED;
    end else if (load_fire) begin
      state_q <= claim_input ? SLOT_CLAIMED : SLOT_READY;
    end else if ((state_q == SLOT_CLAIMED) && release_valid) begin
      state_q <= SLOT_FREE;
    end
  end

  always @(posedge clk) begin
    if (load_fire) begin
      len_q <= in_len;
    end
  end

  assign head_ready     = slot_ready || (seen_valid_q && in_ready);
  assign head_len       = slot_ready ? len_q : seen_len_q;
  assign staged         = (state_q != SLOT_FREE);
  assign taken_at_flush = load_fire && flush;
  assign empty          = (state_q == SLOT_FREE);

endmodule
