// Harness probe for the wt_top netlist, taking applied commits and arm pulses from its registers.
module wt_tb_probe_gate
  import wt_pkg::*;
(
    input logic                clk,
    input logic                clear_n,       // clear pin of the commit counter's low bit
    input logic                count_next,    // its D pin
    input logic                count_held_n,  // its QN pin
    input logic [WT_RULES-1:0] arm_held_n     // QN pins of the arm register
);

  import "DPI-C" function void wt_tb_commit_applied();
  import "DPI-C" function void wt_tb_arm_applied(
    input longint unsigned word0,
    input longint unsigned word1,
    input longint unsigned word2,
    input longint unsigned word3
  );

  export "DPI-C" function wt_tb_deposit_counter;
  import "DPI-C" context function void wt_tb_probe_scope();

  initial wt_tb_probe_scope();

  // The netlist has no counter register to load, so a case that deposits fails here.
  function automatic void wt_tb_deposit_counter(input int index, input int unsigned low);
    $fatal(1, "counter %0d: deposits need the RTL, the netlist has no counter register to load",
           index);
  endfunction

  // SAMPLE MID-CYCLE
  // The commit counter's low bit changes on every applied commit, so a D pin that differs from
  // the held value marks the cycle in which the RTL raises commit_go. Pins are read at the falling
  // edge, because the cell models update their outputs in the time step of the rising edge.
  logic                commit_seen;
  logic [WT_RULES-1:0] arm_seen;

  always @(negedge clk) begin
    commit_seen <= clear_n === 1'b1 && count_next === count_held_n;
    arm_seen <= clear_n === 1'b1 ? ~arm_held_n : '0;
  end

  // REPORT AT THE EDGE
  always @(posedge clk) begin
    if (commit_seen) begin
      wt_tb_commit_applied();
    end
    if (|arm_seen) begin
      wt_tb_arm_applied(arm_seen[63:0], arm_seen[127:64], arm_seen[191:128], arm_seen[255:192]);
    end
  end

endmodule
