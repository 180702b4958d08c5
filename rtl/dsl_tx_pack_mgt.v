// ============================================================================
// dsl_tx_pack_mgt.v : management message staging slots
// ============================================================================

module dsl_tx_pack_mgt (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         accept_en,
    input  wire         flush,
    input  wire         in_valid,
    output wire         in_ready,
    input  wire [319:0] in_msg,
    output wire         head_ready,
    output wire         head_slot,
    input  wire         claim,
    input  wire [  1:0] release_slots,
    output wire [319:0] slot0_stream,
    output wire [319:0] slot1_stream,
    output wire         empty
);

  // Shared tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_tx_pack.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [PK_SLOT_ST_W-1:0] state_q    [0:PK_SLOTS-1];
  reg  [   MGT_MSG_W-1:0] msg_q      [0:PK_SLOTS-1];
  reg                     load_ptr_q;
  reg                     head_ptr_q;

  wire                    load_fire;
  wire                    claim_fire;


  // The ready leaves flops only, so a slot released in this cycle is loaded
  // from the next one
  assign in_ready   = accept_en && (state_q[load_ptr_q] == SLOT_FREE);
  assign load_fire  = in_valid && in_ready;
  assign claim_fire = claim && (state_q[head_ptr_q] == SLOT_READY);

  // Slot control
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        state_q[k] <= SLOT_FREE;
      end
      load_ptr_q <= 1'b0;
      head_ptr_q <= 1'b0;
    end else if (flush) begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        state_q[k] <= SLOT_FREE;
      end
      load_ptr_q <= 1'b0;
      head_ptr_q <= 1'b0;
    end else begin
      for (k = 0; k < PK_SLOTS; k = k + 1) begin
        if ((state_q[k] == SLOT_CLAIMED) && release_slots[k]) begin
          state_q[k] <= SLOT_FREE;
        end
      end
      if (claim_fire) begin
        state_q[head_ptr_q] <= SLOT_CLAIMED;
        head_ptr_q          <= ~head_ptr_q;
      end
      if (load_fire) begin
        state_q[load_ptr_q] <= SLOT_READY;
        load_ptr_q          <= ~load_ptr_q;
      end
    end
  end

  // Slot contents
  always @(posedge clk) begin
    if (load_fire) begin
      msg_q[load_ptr_q] <= in_msg;
    end
  end

  assign head_ready   = (state_q[head_ptr_q] == SLOT_READY);
  assign head_slot    = head_ptr_q;
  assign slot0_stream = msg_q[0];
  assign slot1_stream = msg_q[1];
  assign empty        = (state_q[0] == SLOT_FREE) && (state_q[1] == SLOT_FREE);

endmodule
