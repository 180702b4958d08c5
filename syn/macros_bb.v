// ============================================================================
// macros_bb.v : black-box declarations of the SRAM macros
// ============================================================================

// Declarations only, the macros have no body here, and one file holds all of them
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

(* blackbox *)
module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output wire [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    output wire [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule

(* blackbox *)
module fakeram_256x64 (
    output wire [63:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);
endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
