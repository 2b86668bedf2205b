// Line cycle counter, sampled time of day, seconds tick and the ToD history by beat stamp.
module wt_time
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL
) (
    input  logic            clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  wt_tod_t         tod,
    output wt_stamp_t       cycle,
    output wt_tod_t         tod_sampled,  // ToD of the previous cycle
    output logic            second_tick,
    input  wt_stamp_t [1:0] hist_stamp,
    output wt_tod_t   [1:0] hist_tod      // ToD of the stamped cycle, one cycle after the stamp
);

  localparam int unsigned HISTORY = CFG.history;
  localparam int unsigned HIST_W = $clog2(HISTORY);
  localparam int unsigned PORTS = 2;

  if ((1 << HIST_W) != HISTORY) begin : g_history_check
    $error("wt_time: history depth must be a power of two");
  end

  // CYCLE AND TOD
  logic sampled_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      tod_sampled <= '0;
      sampled_valid <= 1'b0;
      second_tick <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      tod_sampled <= tod;
      sampled_valid <= 1'b1;
      second_tick <= sampled_valid && (tod[63:32] != tod_sampled[63:32]);
    end
  end

  // HISTORY
  // The entry of the current cycle is written while it may be read, so a stamp equal to
  // cycle is answered from tod_sampled one cycle later instead of the RAM.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    wt_tod_t read_tod;
    logic bypass;

    wt_ram_1r1w #(
        .DEPTH(HISTORY),
        .WIDTH(WT_TOD_W)
    ) u_history (
        .clk(clk),
        .rst_n(rst_n),
        .we(1'b1),
        .waddr(cycle[HIST_W-1:0]),
        .wdata(tod),
        .re(1'b1),
        .raddr(hist_stamp[port][HIST_W-1:0]),
        .rdata(read_tod)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass <= 1'b0;
      end else begin
        bypass <= (hist_stamp[port] == cycle);
      end
    end

    assign hist_tod[port] = bypass ? tod_sampled : read_tod;
  end

  // ASSERTIONS
  a_cycle_counts :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> cycle == $past(
      cycle
  ) + 1'b1)
  else $error("wt_time: cycle counter skipped");

  a_tod_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) sampled_valid |-> tod_sampled == $past(tod))
  else $error("wt_time: tod_sampled is not the previous tod");

  a_tick_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) second_tick |-> $past(
      sampled_valid
  ) && $past(
      tod[63:32]
  ) != $past(
      tod_sampled[63:32]
  ))
  else $error("wt_time: second tick without a change of seconds");

endmodule
