// ============================================================================
// dsl_mgt_ntf.v : attach and detach notifications with resend
// ============================================================================

module dsl_mgt_ntf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  9:0] cfg_node_id,
    input  wire [127:0] cfg_ntf_registrant,
    input  wire [511:0] cfg_ntf_route,
    input  wire [ 63:0] cfg_ntf_interval,
    input  wire [ 63:0] cfg_ntf_timeout,
    input  wire         lnk_attach,
    input  wire         lnk_detach,
    input  wire         ack_valid,
    input  wire [ 15:0] ack_tid,
    input  wire [ 31:0] ack_mgr,
    output wire         ntf_valid,
    input  wire         ntf_grant,
    output wire         ntf_resend,
    output wire [319:0] ntf_msg,
    output wire         ntf_tmo
);

  /* verilator lint_off UNUSEDPARAM */
  `include "dsl_defs.vh"
  `include "dsl_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Entries and slots
  // --------------------------------------------------------------------------
  // Each entry has two slots, detach (even) and attach (odd). Slot order is
  // the send order: lowest entry first, its detach ahead of its attach.
  localparam integer ENTRIES = NTF_ENTRIES;
  localparam integer IDX_W = 2;
  localparam integer SLOTS = 2 * ENTRIES;
  localparam integer SLOT_W = IDX_W + 1;
  localparam integer UNIT_W = NTF_TIMING_INTERVAL_W;
  localparam integer NEXT_W = UNIT_W + 1;
  localparam integer PRESCALE_W = NTF_TIME_UNIT_W;
  localparam integer COUNT_W = EVT_ATTACH_W;
  localparam integer TID_W = 16;
  localparam integer ROUTE_W = NTF_ROUTE_WORDS * REG_DATA_W;
  localparam integer VALUE_W = MGT_MSG_W - MG_VALUE_LSB;

  localparam [QLEN_W-1:0] MGT_LEN = MGT_MSG_QUANTA[QLEN_W-1:0];

  wire [ENTRIES-1:0] registered;
  wire [ENTRIES-1:0] changed;
  wire [ENTRIES-1:0] entry_drop;

  // A new registrant never inherits the resends of the old one, so an entry
  // whose NTF_REG differs from the previous cycle drops its round.
  reg [ENTRIES*MG_MGR_W-1:0] registrant_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      registrant_q <= {(ENTRIES * MG_MGR_W) {1'b0}};
    end else begin
      registrant_q <= cfg_ntf_registrant;
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_registered
      assign registered[e] = |cfg_ntf_registrant[e*MG_MGR_W+:MG_MGR_W];
      assign changed[e] = (cfg_ntf_registrant[e*MG_MGR_W+:MG_MGR_W] !=
                           registrant_q[e*MG_MGR_W+:MG_MGR_W]);
      assign entry_drop[e] = !registered[e] || changed[e];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Link events
  // --------------------------------------------------------------------------
  // The counts match EVT_STATUS from the cycle after the event, one cycle
  // ahead of the register, so the first notification never sees old counts.
  reg  [COUNT_W-1:0] attach_count_q;
  reg  [COUNT_W-1:0] detach_count_q;
  reg                held_q;
  reg                round_q;

  wire [  TID_W-1:0] tid_detach;
  wire [  TID_W-1:0] tid_attach;

  assign tid_detach = {detach_count_q, attach_count_q - 1'b1};
  assign tid_attach = {detach_count_q, attach_count_q};

  // --------------------------------------------------------------------------
  // Round timer
  // --------------------------------------------------------------------------
  // Time is counted in units of 1024 cycles from the attach. Entry n is
  // examined once per unit, in the cycle in which the prescaler equals n, so
  // the resend times live in a table with one read and one write port.
  reg  [PRESCALE_W-1:0] prescale_q;
  reg  [    UNIT_W-1:0] units_q;
  reg  [    NEXT_W-1:0] next_q         [0:ENTRIES-1];

  wire                  sweep;
  wire [     IDX_W-1:0] sweep_idx;
  wire                  sweep_init;
  wire [    UNIT_W-1:0] sweep_interval;
  wire [    UNIT_W-1:0] sweep_timeout;
  wire [    NEXT_W-1:0] sweep_next;
  wire                  sweep_expire;
  wire                  sweep_resend;

  assign sweep          = round_q && (prescale_q[PRESCALE_W-1:IDX_W] == 0);
  assign sweep_idx      = prescale_q[IDX_W-1:0];
  assign sweep_init     = (units_q == 0);
  assign sweep_interval = cfg_ntf_interval[sweep_idx*UNIT_W+:UNIT_W];
  assign sweep_timeout  = cfg_ntf_timeout[sweep_idx*UNIT_W+:UNIT_W];
  assign sweep_next     = next_q[sweep_idx];

  // A timeout of 0 acts as 1, because unit 0 only loads the resend time
  assign sweep_expire   = sweep && !sweep_init && (units_q >= sweep_timeout);
  assign sweep_resend   = sweep && !sweep_init && !sweep_expire && ({1'b0, units_q} == sweep_next);

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        next_q[i] <= {NEXT_W{1'b0}};
      end
    end else if (sweep && sweep_init) begin
      next_q[sweep_idx] <= {1'b0, sweep_interval};
    end else if (sweep_resend) begin
      next_q[sweep_idx] <= {1'b0, units_q} + {1'b0, sweep_interval};
    end
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  reg  [  SLOTS-1:0] active_q;
  reg  [  SLOTS-1:0] due_q;
  reg  [  SLOTS-1:0] sent_q;
  reg                tmo_q;

  wire [  SLOTS-1:0] start_mask;
  wire [  SLOTS-1:0] stop_mask;
  wire [  SLOTS-1:0] drop_mask;
  wire [  SLOTS-1:0] due_live;
  wire [  SLOTS-1:0] resend_mask;
  reg  [  SLOTS-1:0] take_mask;
  reg  [ SLOT_W-1:0] pick;
  wire [ENTRIES-1:0] entry_active;
  wire [ENTRIES-1:0] entry_stop;
  wire [ENTRIES-1:0] mgr_match;
  wire               ack_detach;
  wire               ack_attach;

  assign ack_detach = ack_valid && (ack_tid == tid_detach);
  assign ack_attach = ack_valid && (ack_tid == tid_attach);

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign entry_active[e] = |active_q[2*e+:2];
      assign mgr_match[e] = (ack_mgr == cfg_ntf_registrant[e*MG_MGR_W+:MG_MGR_W]);

      // Deregistration, a new registrant or the entry's timeout
      assign entry_stop[e] = entry_drop[e] || (sweep_expire && (sweep_idx == e));
      assign drop_mask[2*e+:2] = {2{entry_drop[e]}};

      assign start_mask[2*e] = registered[e] && held_q;
      assign start_mask[2*e+1] = registered[e];
      assign stop_mask[2*e] = entry_stop[e] || (ack_detach && mgr_match[e]);
      assign stop_mask[2*e+1] = entry_stop[e] || (ack_attach && mgr_match[e]);
      assign resend_mask[2*e+:2] = {2{sweep_resend && (sweep_idx == e)}};
    end
  endgenerate

  // The grant takes the lowest live slot. It does not wait for ntf_valid,
  // so the slot pick does not run through the output arbitration of dsl_mgt.
  integer q;
  always @* begin
    take_mask = {SLOTS{1'b0}};
    for (q = SLOTS - 1; q >= 0; q = q - 1) begin
      if (due_live[q]) begin
        take_mask = {SLOTS{1'b0}};
        take_mask[q] = ntf_grant;
      end
    end
  end

  // Lowest due slot first, never one of a dropped entry
  assign due_live = due_q & ~drop_mask;

  integer p;
  always @* begin
    pick = {SLOT_W{1'b0}};
    for (p = SLOTS - 1; p >= 0; p = p - 1) begin
      if (due_live[p]) begin
        pick = p[SLOT_W-1:0];
      end
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attach_count_q <= {COUNT_W{1'b0}};
      detach_count_q <= {COUNT_W{1'b0}};
      held_q         <= 1'b0;
      round_q        <= 1'b0;
      prescale_q     <= {PRESCALE_W{1'b0}};
      units_q        <= {UNIT_W{1'b0}};
      active_q       <= {SLOTS{1'b0}};
      due_q          <= {SLOTS{1'b0}};
      sent_q         <= {SLOTS{1'b0}};
      tmo_q          <= 1'b0;
    end else begin
      tmo_q <= sweep_expire && entry_active[sweep_idx] && !entry_drop[sweep_idx];

      attach_count_q <= attach_count_q + {{(COUNT_W - 1) {1'b0}}, lnk_attach};
      detach_count_q <= detach_count_q + {{(COUNT_W - 1) {1'b0}}, lnk_detach};

      // A detach ends the round and is reported after the next attach
      if (lnk_detach) begin
        held_q   <= 1'b1;
        round_q  <= 1'b0;
        active_q <= {SLOTS{1'b0}};
        due_q    <= {SLOTS{1'b0}};
      end else if (lnk_attach) begin
        held_q     <= 1'b0;
        round_q    <= 1'b1;
        prescale_q <= {PRESCALE_W{1'b0}};
        units_q    <= {UNIT_W{1'b0}};
        active_q   <= start_mask;
        due_q      <= start_mask;
        sent_q     <= {SLOTS{1'b0}};
      end else if (round_q) begin
        prescale_q <= prescale_q + 1'b1;
        if ((&prescale_q) && !(&units_q)) begin
          units_q <= units_q + 1'b1;
        end
        active_q <= active_q & ~stop_mask;
        due_q    <= ((due_q & ~take_mask) | (active_q & resend_mask)) & ~stop_mask;
        sent_q   <= sent_q | take_mask;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Notification message
  // --------------------------------------------------------------------------
  wire [    IDX_W-1:0] pick_entry = pick[SLOT_W-1:1];
  wire                 pick_attach = pick[0];
  wire [  ROUTE_W-1:0] pick_route = cfg_ntf_route[pick_entry*ROUTE_W+:ROUTE_W];
  wire [  ENTRIES-1:0] route_path;
  wire                 pick_path = route_path[pick_entry];
  wire [  VALUE_W-1:0] pick_value;
  wire [MGT_MSG_W-1:0] message;

  // The path flag of every entry is formed ahead of the pick, so the pick
  // selects one bit instead of reducing the selected length field.
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_route_path
      assign route_path[e] = (cfg_ntf_route[e*ROUTE_W+NTF_ROUTE_LEN_LSB+:NTF_ROUTE_LEN_W] != 0);
    end
  endgenerate

  assign pick_value = {
    {(VALUE_W - NTF_VALUE_EVENT - 1) {1'b0}}, pick_attach, pick_attach ? tid_attach : tid_detach
  };

  assign message[MQ_OPC_LSB+:MQ_OPC_W] = OPC_MGT_NTF;
  assign message[MQ_LEN_LSB+:QLEN_W] = MGT_LEN;
  assign message[MQ_DST_LSB+:NODE_W] = pick_path ? {NODE_W{1'b0}} :
      pick_route[NTF_ROUTE_NODE_LSB+:NTF_ROUTE_NODE_W];
  assign message[MQ_SRC_LSB+:NODE_W] = cfg_node_id;
  assign message[MG_PATH] = pick_path;
  assign message[MG_TID_LSB-1:MG_OP_LSB] = {(MG_TID_LSB - MG_OP_LSB) {1'b0}};
  assign message[MG_TID_LSB+:TID_W] = pick_attach ? tid_attach : tid_detach;
  assign message[MG_MGR_LSB+:MG_MGR_W] = cfg_ntf_registrant[pick_entry*MG_MGR_W+:MG_MGR_W];
  assign message[MG_PADDR_LSB+:MG_PADDR_W] = REG_EVT_STATUS;
  assign message[MG_RLEN_LSB-1:MG_PADDR_LSB+MG_PADDR_W] = {(MG_RLEN_LSB - MG_PADDR_LSB - MG_PADDR_W) {1'b0}};
  assign message[MG_RLEN_LSB+:ROUTE_W] = pick_path ? pick_route : {ROUTE_W{1'b0}};
  assign message[MG_VALUE_LSB+:VALUE_W] = pick_value;

  assign ntf_valid = |due_live;
  assign ntf_resend = sent_q[pick];
  assign ntf_msg = message;
  assign ntf_tmo = tmo_q;

endmodule
