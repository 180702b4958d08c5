// ============================================================================
// gate_flops.v : ASAP7 flops without reset, starting at 0
// ============================================================================
// These replace the PDK models of the same cells in netlist-test. The PDK
// models start at X, where the RTL tests start every flop without reset at a
// known value under Verilator. A start value in a UDP must be a constant, so
// every such flop holds 0 (QN cells hold 1). A clock that leaves X is not
// taken for an edge, because it does so only at time 0. The models stay
// UDPs, because an always block per flop makes the Icarus compile of the
// integrated netlist run for more than half an hour. netlist-xreset keeps
// the PDK models.

`timescale 1ns / 1ps

// ----------------------------------------------------------------------------
// Flop primitives
// ----------------------------------------------------------------------------
primitive gate_flop_rise (q, clk, d);
  output q;
  reg q;
  input clk, d;

  initial q = 1'b0;

  table
    // clk  d : q : q+
      (01)  0 : ? : 0;
      (01)  1 : ? : 1;
      (0x)  0 : 0 : 0;
      (0x)  1 : 1 : 1;
      (?0)  ? : ? : -;
      (1x)  ? : ? : -;
      (x1)  ? : ? : -;
       ?    * : ? : -;
  endtable
endprimitive

primitive gate_flop_fall (q, clk, d);
  output q;
  reg q;
  input clk, d;

  initial q = 1'b0;

  table
    // clk  d : q : q+
      (10)  0 : ? : 0;
      (10)  1 : ? : 1;
      (1x)  0 : 0 : 0;
      (1x)  1 : 1 : 1;
      (?1)  ? : ? : -;
      (0x)  ? : ? : -;
      (x0)  ? : ? : -;
       ?    * : ? : -;
  endtable
endprimitive

// ----------------------------------------------------------------------------
// Cells
// ----------------------------------------------------------------------------

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_rise (state, CLK, D);
  not (QN, state);
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_rise (state, CLK, D);
  not (QN, state);
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_rise (state, CLK, D);
  not (QN, state);
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D;
  input CLK;

  gate_flop_rise (Q, CLK, D);
endmodule

module DFFLQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_fall (state, CLK, D);
  not (QN, state);
endmodule

module DFFLQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_fall (state, CLK, D);
  not (QN, state);
endmodule

module DFFLQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output QN;
  input D;
  input CLK;

  wire state;

  gate_flop_fall (state, CLK, D);
  not (QN, state);
endmodule

module DFFLQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D;
  input CLK;

  gate_flop_fall (Q, CLK, D);
endmodule
