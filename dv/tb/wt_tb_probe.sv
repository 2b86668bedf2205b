// Harness probe that reports the line cycles in which commits and ARM writes are applied, and
// deposits into and reads the line frame counters.
module wt_tb_probe
  import wt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                commit_go,
    input logic [WT_RULES-1:0] arm
);

  import "DPI-C" function void wt_tb_commit_applied();
  import "DPI-C" function void wt_tb_arm_applied(
    input longint unsigned word0,
    input longint unsigned word1,
    input longint unsigned word2,
    input longint unsigned word3
  );

  export "DPI-C" function wt_tb_deposit_counter;
  export "DPI-C" function wt_tb_counter_low;
  import "DPI-C" context function void wt_tb_probe_scope();

  initial wt_tb_probe_scope();

  // The harness calls this between two clock edges, while the counter does not count, so the
  // deposit acts as a register load. The reference count of the counter assertions takes the
  // same low half.
  function automatic void wt_tb_deposit_counter(input int index, input int unsigned low);
    case (index)
      0: begin
        wt_csr_line.counter_low[0] = low;
        wt_csr_line.g_counter_assert[0].count_reference[31:0] = low;
      end
      1: begin
        wt_csr_line.counter_low[1] = low;
        wt_csr_line.g_counter_assert[1].count_reference[31:0] = low;
      end
      default: ;
    endcase
  endfunction

  // Low half of RX_FRAMES0 or RX_FRAMES1 as it stands, read by the harness once a line cycle
  function automatic int unsigned wt_tb_counter_low(input int index);
    return index == 0 ? wt_csr_line.counter_low[0] : wt_csr_line.counter_low[1];
  endfunction

  // The loader pops a commit record in the cycle commit_go is high, and the versions, settings
  // and rule enable are registered at its end. The arm pulse of the same register stage reaches
  // the armed flags one cycle later. The harness adds these offsets.
  always @(posedge clk) begin
    if (rst_n && commit_go) begin
      wt_tb_commit_applied();
    end
    if (rst_n && (|arm)) begin
      wt_tb_arm_applied(arm[63:0], arm[127:64], arm[191:128], arm[255:192]);
    end
  end

endmodule

bind wt_csr_line wt_tb_probe u_tb_probe (
    .clk(clk),
    .rst_n(rst_n),
    .commit_go(commit_go),
    .arm(arm)
);
