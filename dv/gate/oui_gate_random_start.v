// Flop model with a random power-up state

// This stands in for the platform's model of the one flop cell that the netlists use, so
// that a replay can start every flop at 0 or 1 as silicon does. The value is drawn from
// +random_start=<seed> and the instance path, so it does not depend on the order in which
// the simulator runs the initial blocks. Without the plusarg every flop starts at X.
`timescale 1ns / 10ps
`celldefine
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D, CLK;

  reg state_r;

  initial begin : power_up
    integer seed;
    if ($value$plusargs("random_start=%d", seed)) state_r = oui_gate_power_up(seed, $sformatf("%m"));
  end

  always @(posedge CLK) state_r <= D;

  buf (Q, state_r);

  // Hash the seed and the instance path into one bit
  function automatic oui_gate_power_up(input integer seed, input string path);
    integer hash;
    hash = seed;
    for (int i = 0; i < path.len(); i++) hash = hash * 31 + path[i];
    oui_gate_power_up = ^$random(hash);
  endfunction

endmodule
`endcelldefine
