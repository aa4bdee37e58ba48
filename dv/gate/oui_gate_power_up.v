// Flop models with a fixed power-up state

// dv/gate/power_up.py gives every flop of a netlist copy one of these two cells in place of
// DFFHQx4_ASAP7_75t_R, so that a replay starts each flop at 0 or 1 as silicon does. They
// follow the platform model without its timing checks, and a UDP keeps them as fast as it.
`timescale 1ns / 10ps

primitive oui_gate_dff_low (q, clk, d);
  output q;
  reg q;
  input clk, d;
  initial q = 1'b0;
  table
    // clk  d : q : q+
      (01)  0 : ? : 0;
      (01)  1 : ? : 1;
      (x1)  0 : ? : 0;
      (x1)  1 : ? : 1;
      (bx)  0 : 0 : -;
      (bx)  1 : 1 : -;
      (x0)  ? : ? : -;
      (10)  ? : ? : -;
       b    * : ? : -;
  endtable
endprimitive

primitive oui_gate_dff_high (q, clk, d);
  output q;
  reg q;
  input clk, d;
  initial q = 1'b1;
  table
    // clk  d : q : q+
      (01)  0 : ? : 0;
      (01)  1 : ? : 1;
      (x1)  0 : ? : 0;
      (x1)  1 : ? : 1;
      (bx)  0 : 0 : -;
      (bx)  1 : 1 : -;
      (x0)  ? : ? : -;
      (10)  ? : ? : -;
       b    * : ? : -;
  endtable
endprimitive

`celldefine
module oui_gate_dff_power_low (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;
  oui_gate_dff_low u_state (Q, CLK, D);
endmodule
`endcelldefine

`celldefine
module oui_gate_dff_power_high (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;
  oui_gate_dff_high u_state (Q, CLK, D);
endmodule
`endcelldefine
