// Reset synchronizer, asserted asynchronously and released on the clock.
module wt_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    // The assertion below also samples rst_n for its disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n,      // asynchronous, active low
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_sync_n  // asserted with rst_n, released STAGES clocks after it
);

  // RELEASE CHAIN
  (* async_reg = "true" *) logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain[STAGES-1];

  // ASSERTIONS
  if (STAGES < 2) begin : g_stages_check
    $error("wt_rst_sync: at least two stages");
  end

  a_release_stays :
  assert property (@(posedge clk) disable iff (!rst_n) rst_sync_n |=> rst_sync_n)
  else $error("wt_rst_sync: reset reasserted without the input reset");

endmodule
