// Dumps the netlist under test eight clocks after its reset is first released, then ends the run.
module wt_flop_probe (
    input logic clk,
    input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SETTLE_CYCLES = 8;

  initial begin
    string path;
    if ($value$plusargs("probe=%s", path)) begin
      wait (rst_n === 1'b0);
      wait (rst_n === 1'b1);
      repeat (SETTLE_CYCLES) @(posedge clk);
      #0.1;
      $dumpfile(path);
      $dumpvars;
      #0.001;
      $dumpflush;
      $display("PROBE dumped at %0t", $realtime);
      $finish;
    end
  end

endmodule
