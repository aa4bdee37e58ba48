// Header-return port

interface oui_hdr_if
  import oui_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                    valid;
  logic                    ready;
  logic        [TAG_W-1:0] tag;
  logic                    ok;
  logic        [      2:0] nss;
  logic        [      1:0] modu;
  logic        [LEN_W-1:0] len;

  // count transfers
  int unsigned             xfer_count;

  always @(posedge clk) begin
    if (rst_n && valid && ready) xfer_count <= xfer_count + 1;
  end

  // Mask the first edge, because it has no past and sees random power-up values.
  logic past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  // check ready is known
  a_ready_known :
  assert property (@(posedge clk) !$isunknown(ready))
  else $error("o_hdr_ready unknown");

  // check ready around reset
  a_ready_in_reset :
  assert property (@(posedge clk) past_valid && $past(!rst_n) |-> !ready)
  else $error("o_hdr_ready high in reset");

  a_ready_out_of_reset :
  assert property (@(posedge clk) past_valid && $past(rst_n) && rst_n |-> ready)
  else $error("o_hdr_ready low outside reset");

endinterface
