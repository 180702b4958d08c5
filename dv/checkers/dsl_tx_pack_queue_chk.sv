// ============================================================================
// dsl_tx_pack_queue_chk.sv : assertions for dsl_tx_pack_queue
// ============================================================================

module dsl_tx_pack_queue_chk #(
    parameter int WIDTH       = 134,
    parameter int DEPTH       = 6,
    parameter int ADDR_WIDTH  = 3,
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   empty,
    input logic                   we,
    input logic [ ADDR_WIDTH-1:0] waddr,
    input logic                   re,
    input logic [ ADDR_WIDTH-1:0] raddr,
    input logic                   head_from_rf
);

  // Assertions start with the first reset, so random power-up state before
  // it is not checked
  // The reset record is a queue because it starts empty, while a flag would
  // start random. Time 0 is skipped, because there each port copy of rst_n
  // starts at its own random value and can show an edge that the design
  // never saw.
  logic reset_seen[$];
  logic armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && $time != 0 && reset_seen.size() == 0) begin
      reset_seen.push_back(1'b1);
    end
  end
  assign armed = rst_n && (reset_seen.size() != 0);

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop_valid && pop_ready) begin
        assert (!armed || shadow.size() != 0)
        else $error("dsl_tx_pack_queue: pop from an empty queue");
        if (shadow.size() != 0) begin
          assert (!armed || pop_data === shadow[0])
          else $error("dsl_tx_pack_queue: popped word differs from the word pushed");
          void'(shadow.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        shadow.push_back(push_data);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flags and the register-file port
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!armed) count <= COUNT_WIDTH'(DEPTH))
  else $error("dsl_tx_pack_queue: count above the depth");

  assert property (@(posedge clk) disable iff (!armed) push_ready == (count != COUNT_WIDTH'(DEPTH)))
  else $error("dsl_tx_pack_queue: push_ready does not follow the count");

  assert property (@(posedge clk) disable iff (!armed) pop_valid |-> count != '0 && !empty)
  else $error("dsl_tx_pack_queue: head presented from an empty queue");

  assert property (@(posedge clk) disable iff (!armed) empty == (count == '0))
  else $error("dsl_tx_pack_queue: empty does not follow the count");

  assert property (@(posedge clk) disable iff (!armed) count == COUNT_WIDTH'(shadow.size()))
  else $error("dsl_tx_pack_queue: count differs from the reference queue");

  assert property (@(posedge clk) disable iff (!armed) !(we && re && waddr == raddr))
  else $error("dsl_tx_pack_queue: register file read of the word being written");

  assert property (@(posedge clk) disable iff (!armed) pop_valid && head_from_rf |-> $past(
      re
  ))
  else $error("dsl_tx_pack_queue: head taken from the read port without a read");

  assert property (@(posedge clk) disable iff (!armed)
                   pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("dsl_tx_pack_queue: head withdrawn or changed while waiting");

  // A word is presented at most two cycles after it became the head
  assert property (@(posedge clk) disable iff (!armed)
                   count != '0 && !(pop_valid && pop_ready) |=> pop_valid)
  else $error("dsl_tx_pack_queue: stored head not presented");

  cover property (@(posedge clk) armed && push_valid && push_ready && pop_valid && pop_ready);
  cover property (@(posedge clk) armed && !push_ready && pop_valid && pop_ready);

endmodule

bind dsl_tx_pack_queue dsl_tx_pack_queue_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .ADDR_WIDTH (ADDR_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_dsl_tx_pack_queue_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_data   (push_data),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_data    (pop_data),
    .count       (count),
    .empty       (empty),
    .we          (rf_we_q),
    .waddr       (rf_waddr_q),
    .re          (rf_re_q),
    .raddr       (rf_raddr_q),
    .head_from_rf(head_from_rf_q)
);
