// Header-return port

module oui_ctl_hdr
  import oui_pkg::*;
  import oui_ctl_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // sample index
    input  logic                        i_in_valid,
    input  logic        [SMP_IDX_W-1:0] i_in_idx,
    // await control from the sequencer
    input  logic                        i_start,
    input  logic        [    TAG_W-1:0] i_start_tag,
    input  logic        [SMP_IDX_W-1:0] i_start_p0,
    input  logic                        i_cancel,
    // header-return port
    input  logic                        i_hdr_valid,
    output logic                        o_hdr_ready,
    input  logic        [    TAG_W-1:0] i_hdr_tag,
    input  logic                        i_hdr_ok,
    input  logic        [          2:0] i_hdr_nss,
    input  logic        [          1:0] i_hdr_mod,
    input  logic        [    LEN_W-1:0] i_hdr_len,
    // outcome, valid in the transfer or deadline cycle
    output logic                        o_result_valid,
    output hdr_result_e                 o_result,
    output hdr_info_t                   o_info,
    output logic        [    TAG_W-1:0] o_tag,
    output logic                        o_discard,
    output logic                        o_awaited
);

  localparam logic [DEADLINE_W-1:0] DEADLINE = DEADLINE_W'(HDR_DEADLINE_CYCLES);
  localparam logic [DEADLINE_W-1:0] DEADLINE_START = DEADLINE_W'(IN_LAT + 1);
  localparam logic [2:0] NSS_MAX = 3'(MAX_STREAMS);

  logic                         ready_r;
  logic                         await_r;
  logic        [     TAG_W-1:0] tag_r;
  logic        [ SMP_IDX_W-1:0] deadline_index_r;
  logic                         deadline_run_r;
  logic        [DEADLINE_W-1:0] deadline_count_r;

  logic                         transfer;
  logic                         match;
  logic                         deadline_cycle;
  logic                         timeout;
  logic                         strobe_735;
  hdr_result_e                  check;

  // raise ready outside reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  assign transfer = i_hdr_valid && ready_r;
  assign match = await_r && !i_cancel && (i_hdr_tag == tag_r);

  // count the deadline from the port strobe of sample 735
  assign strobe_735 = await_r && !deadline_run_r && i_in_valid && (i_in_idx == deadline_index_r);
  assign deadline_cycle = await_r && deadline_run_r && (deadline_count_r == DEADLINE);
  assign timeout = deadline_cycle && !i_cancel && !(transfer && match);

  // check an awaited transfer
  always_comb begin
    if (!i_hdr_ok) check = HDR_INVALID;
    else if ((i_hdr_nss == 3'd0) || (i_hdr_nss > NSS_MAX)) check = HDR_UNSUPPORTED;
    else if (i_hdr_len == '0) check = HDR_INVALID;
    else check = HDR_ACCEPTED;
  end

  // await the header of the running packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      await_r          <= 1'b0;
      tag_r            <= '0;
      deadline_index_r <= '0;
      deadline_run_r   <= 1'b0;
      deadline_count_r <= '0;
    end else if (i_start) begin
      await_r          <= 1'b1;
      tag_r            <= i_start_tag;
      deadline_index_r <= i_start_p0 + SMP_IDX_W'(HEADER_DEADLINE_SAMPLE);
      deadline_run_r   <= 1'b0;
      deadline_count_r <= '0;
    end else if (i_cancel || o_result_valid) begin
      await_r        <= 1'b0;
      deadline_run_r <= 1'b0;
    end else if (strobe_735) begin
      deadline_run_r   <= 1'b1;
      deadline_count_r <= DEADLINE_START;
    end else if (deadline_run_r) begin
      deadline_count_r <= deadline_count_r + 1'b1;
    end
  end

  assign o_hdr_ready    = ready_r;
  assign o_result_valid = (transfer && match) || timeout;
  assign o_result       = timeout ? HDR_TIMEOUT : check;
  assign o_info.nss     = i_hdr_nss;
  assign o_info.modu    = mod_e'(i_hdr_mod);
  assign o_info.len     = i_hdr_len;
  assign o_tag          = tag_r;
  assign o_discard      = transfer && !match;
  assign o_awaited      = await_r;

`ifndef SYNTHESIS
  // the deadline never passes unseen
  a_deadline_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deadline_count_r <= DEADLINE);

  // one outcome per await
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !await_r || $past(
      i_start
  ));

  // ready held outside reset
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_hdr_ready);

  // header return on the deadline cycle
  c_header_on_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) deadline_cycle && transfer);
  c_header_accept_on_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      deadline_cycle && transfer && match && (check == HDR_ACCEPTED));
`endif

endmodule
