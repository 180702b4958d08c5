// ============================================================================
// dsl_apb_chk.sv : APB4 protocol assertions
// ============================================================================

`ifndef DSL_APB_CHK_SV
`define DSL_APB_CHK_SV

module dsl_apb_chk #(
    parameter int ADDR_W   = 16,
    parameter int DATA_W   = 32,
    // Longest run of wait states the completer may insert
    parameter int MAX_WAIT = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic                pready,
    input logic [  DATA_W-1:0] prdata,
    input logic                pslverr
);

  // Assertions start with the first reset, so random power-up state before
  // it is not checked. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped, because there each
  // port copy of rst_n starts at its own random value and can show an edge
  // that the design never saw.
  logic reset_seen[$];
  logic armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end
  assign armed = rst_n && (reset_seen.size() != 0);

  logic access;
  logic last;
  int   wait_count;

  assign access = psel && penable;
  assign last   = psel && penable && pready;

  // Known control values
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({psel, penable}))
  else $error("apb: PSEL or PENABLE unknown");

  assert property (@(posedge clk) disable iff (!armed) psel |-> !$isunknown({pwrite, paddr, pprot}))
  else $error("apb: control unknown during a transfer");

  assert property (@(posedge clk) disable iff (!armed) access |-> !$isunknown(pready))
  else $error("apb: PREADY unknown in the access phase");

  assert property (@(posedge clk) disable iff (!armed) last |-> !$isunknown(pslverr))
  else $error("apb: PSLVERR unknown in the last cycle");

  assert property (@(posedge clk) disable iff (!armed) last && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("apb: PRDATA unknown in the last cycle of a read");

  // Phase sequence
  assert property (@(posedge clk) disable iff (!armed) penable |-> psel)
  else $error("apb: PENABLE without PSEL");

  assert property (@(posedge clk) disable iff (!armed) psel && !penable |=> psel && penable)
  else $error("apb: setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!armed) access && !pready |=> access)
  else $error("apb: transfer abandoned while PREADY low");

  assert property (@(posedge clk) disable iff (!armed) last |=> !penable)
  else $error("apb: PENABLE held after the last cycle");

  // Requester signals stable from setup to the last cycle
  assert property (@(posedge clk) disable iff (!armed) psel && !last |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ))
  else $error("apb: address or direction changed during a transfer");

  assert property (@(posedge clk) disable iff (!armed) psel && pwrite && !last |=> $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb: write data or strobes changed during a transfer");

  assert property (@(posedge clk) disable iff (!armed) psel && !pwrite |-> pstrb == '0)
  else $error("apb: PSTRB not zero for a read");

  // Completer answers within MAX_WAIT wait states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= 0;
    end else if (access && !pready) begin
      wait_count <= wait_count + 1;
    end else begin
      wait_count <= 0;
    end
  end

  assert property (@(posedge clk) disable iff (!armed) wait_count <= MAX_WAIT)
  else $error("apb: more than %0d wait states", MAX_WAIT);

endmodule

`endif  // DSL_APB_CHK_SV
