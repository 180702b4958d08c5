// ============================================================================
// dsl_ob_trk_ring_chk.sv : assertions for the tag ring
// ============================================================================

module dsl_ob_trk_ring_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic             file_read,
    input logic             file_write,
    input logic             file_empty,
    input logic             land,
    input logic [      1:0] buf_count
);

  // Checks are armed by the first reset, and the model checks start one
  // cycle after it. The reset record is a queue because it starts empty,
  // while a flag would start random. Time 0 is skipped because there the
  // port copies of rst_n start at independent random values and can show an
  // edge that the design never saw.
  logic reset_seen[$];
  logic active_q;
  logic armed;
  logic checking;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      if ($time != 0 && reset_seen.size() == 0) begin
        reset_seen.push_back(1'b1);
      end
    end else begin
      active_q <= 1'b1;
    end
  end

  assign armed = rst_n && (reset_seen.size() != 0);
  assign checking = active_q && (reset_seen.size() != 0);

  // Reference queue
  logic [WIDTH-1:0] model_q       [$];
  int               hidden_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      hidden_cycles <= 0;
    end else begin
      if (pop_valid && pop_ready) begin
        assert (!checking || model_q.size() > 0)
        else $error("ob_trk ring: pop with nothing pushed");
        if (model_q.size() > 0) begin
          void'(model_q.pop_front());
        end
      end
      if (push_valid) begin
        assert (!checking || model_q.size() < DEPTH)
        else $error("ob_trk ring: push into a full ring");
        model_q.push_back(push_data);
      end
      hidden_cycles <= (model_q.size() != 0 && !pop_valid) ? hidden_cycles + 1 : 0;
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      if (pop_valid) begin
        assert (model_q.size() > 0 && pop_data == model_q[0])
        else $error("ob_trk ring: head %0h does not match the oldest entry", pop_data);
      end
      // A pushed entry reaches the head within three cycles
      assert (hidden_cycles <= 3)
      else $error("ob_trk ring: entries held back from the head for %0d cycles", hidden_cycles);
    end
  end

  // Read and buffer bounds
  assert property (@(posedge clk) disable iff (!armed) file_read |-> !file_empty)
  else $error("ob_trk ring: file read while empty");
  // The head stays offered, unchanged, until it is taken
  assert property (@(posedge clk) disable iff (!checking)
                   pop_valid && !pop_ready |=> pop_valid && $stable(pop_data))
  else $error("ob_trk ring: head withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!armed)
                   land |-> buf_count != 2'd3 || (pop_valid && pop_ready))
  else $error("ob_trk ring: landing entry finds the buffer full");

endmodule

bind dsl_ob_trk_ring dsl_ob_trk_ring_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dsl_ob_trk_ring_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .file_read (file_read),
    .file_write(file_write),
    .file_empty(file_empty),
    .land      (land_q),
    .buf_count (buf_count_q)
);
