// ============================================================================
// link_chan_fv.sv : lossy flit channel for the link proofs
// ============================================================================

module link_chan_fv (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          tx_valid,
    input  logic          tx_ready_in,
    output logic          tx_ready,
    input  logic [1023:0] tx_flit,
    input  logic          drop,
    input  logic          corrupt,
    input  logic          repeat_last,
    input  logic [1023:0] noise,
    output logic          rx_valid,
    output logic [1023:0] rx_flit
);

  // A flit taken from the transmitter arrives one cycle later, unless it is
  // dropped. In a cycle without a new flit the last one can arrive again.
  // Any arriving flit can be corrupted: its bits are changed freely and its
  // CRC field is made nonzero, so the CRC stand-in flags it.
  logic          new_q;
  logic [1023:0] new_flit_q;
  logic          has_last_q;
  logic [1023:0] last_flit_q;
  logic [1023:0] base;

  assign tx_ready = tx_ready_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_q      <= 1'b0;
      has_last_q <= 1'b0;
    end else begin
      new_q <= tx_valid && tx_ready_in;
      if (new_q) begin
        has_last_q <= 1'b1;
      end
    end
    if (tx_valid && tx_ready_in) begin
      new_flit_q <= tx_flit;
    end
    if (new_q) begin
      last_flit_q <= new_flit_q;
    end
  end

  assign base     = new_q ? new_flit_q : last_flit_q;
  assign rx_valid = new_q ? !drop : (repeat_last && has_last_q);
  assign rx_flit  = corrupt ? {(base[1023:992] ^ noise[1023:992]) | 32'h0000_0001, base[991:0] ^ noise[991:0]} : base;

endmodule
