// Sample port

interface oui_smp_if
  import oui_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                            valid;
  logic [NUM_ANT-1:0][2*SMP_W-1:0] data;

  // check strobe and data known
  a_valid_known :
  assert property (@(posedge clk) !$isunknown(valid))
  else $error("sample strobe unknown");

  a_data_known :
  assert property (@(posedge clk) valid |-> !$isunknown(data))
  else $error("sample data unknown on a strobe");

endinterface
