// Testbench system port

interface oui_sys_if (
    input logic clk
);

  logic   rst_n;
  logic   irq;
  longint cycle;

endinterface
