// =============================================================================
// aload_hold.v
// Async load of a register's own value as an enable
// =============================================================================

// A register whose reset branch assigns it its own value comes out of the
// reader as an async load with AD tied to Q, which async2sync turns into a
// combinational loop. The load then only holds the register, so it is mapped
// to an enable. Every other async load fails the map and is left as it is.
(* techmap_celltype = "$aldff" *)
module aload_hold #(
    parameter WIDTH                = 1,
    parameter CLK_POLARITY         = 1'b1,
    parameter ALOAD_POLARITY       = 1'b1,
    parameter _TECHMAP_CONNMAP_AD_ = 0,
    parameter _TECHMAP_CONNMAP_Q_  = 0
) (
    input              CLK,
    input              ALOAD,
    input  [WIDTH-1:0] AD,
    input  [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);

  wire _TECHMAP_FAIL_ = _TECHMAP_CONNMAP_AD_ != _TECHMAP_CONNMAP_Q_;

  \$dffe #(
      .WIDTH        (WIDTH),
      .CLK_POLARITY (CLK_POLARITY),
      .EN_POLARITY  (!ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN (ALOAD),
      .D  (D),
      .Q  (Q)
  );

endmodule
