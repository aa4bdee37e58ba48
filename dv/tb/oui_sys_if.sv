// Testbench clock, reset and cycle count

interface oui_sys_if (
    input logic clk
);

  logic   rst_n;
  longint cycle;

endinterface
