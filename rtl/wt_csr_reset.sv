// Reset handshake that takes the host and line halves of the crossings down and up together.
module wt_csr_reset #(
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned HOST_WAIT   = 8,  // host cycles from going down to the host clear
    parameter int unsigned LINE_WAIT   = 16  // line cycles from going down to the line clear
) (
    // HOST CLOCK
    input  logic clk_host,
    // Assertions sample rst_host_n for their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_host_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic host_rst_n,  // host halves of the crossings out of reset
    output logic host_clear,  // host halves clear their crossing outputs
    output logic line_up,     // line domain out of reset, on clk_host

    // LINE CLOCK
    input  logic clk,
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic line_rst_n,  // line halves of the crossings out of reset
    output logic line_clear,  // line halves clear their crossing outputs
    output logic host_up      // host domain out of reset, on clk
);

  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT + 1);
  localparam int unsigned LINE_WAIT_W = $clog2(LINE_WAIT + 1);

  // Each side goes down at its own reset or when it sees the other side's ready level fall.
  // Down, it holds its halves in reset and keeps their crossing outputs as they are until the
  // other side has surely held its own halves, then clears those outputs and raises its ready
  // level. It releases its halves once it sees the other side ready. The waits cover the other
  // side's synchronizer and reaction with margin while every host clock period holds one or two
  // line clock edges.
  typedef enum logic [1:0] {
    DOWN,
    READY,
    UP
  } side_e;

  // Ready levels, one from each side to the other
  logic host_ready;
  logic line_ready;

  // HOST SIDE
  side_e host_state;
  logic host_run;
  logic [HOST_WAIT_W-1:0] host_wait;
  logic line_ready_host;

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_line_ready_sync (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .d(line_ready),
      .q(line_ready_host)
  );

  assign host_clear = host_state == DOWN && host_wait == HOST_WAIT_W'(HOST_WAIT);

  // The own reset is ANDed in, so the halves are in reset from the first instant even when a
  // simulation starts from random state with the reset already low and no edge to act on.
  assign host_rst_n = host_run && rst_host_n;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      host_state <= DOWN;
      host_ready <= 1'b0;
      host_run   <= 1'b0;
      host_wait  <= '0;
    end else begin
      case (host_state)
        DOWN: begin
          if (host_clear) begin
            host_state <= READY;
            host_ready <= 1'b1;
          end else begin
            host_wait <= host_wait + 1'b1;
          end
        end
        READY: begin
          if (line_ready_host) begin
            host_state <= UP;
            host_run   <= 1'b1;
          end
        end
        default: begin
          if (!line_ready_host) begin
            host_state <= DOWN;
            host_ready <= 1'b0;
            host_run   <= 1'b0;
            host_wait  <= '0;
          end
        end
      endcase
    end
  end

  // LINE SIDE
  side_e line_state;
  logic line_run;
  logic [LINE_WAIT_W-1:0] line_wait;
  logic host_ready_line;

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_host_ready_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(host_ready),
      .q(host_ready_line)
  );

  assign line_clear = line_state == DOWN && line_wait == LINE_WAIT_W'(LINE_WAIT);
  assign line_rst_n = line_run && rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_state <= DOWN;
      line_ready <= 1'b0;
      line_run   <= 1'b0;
      line_wait  <= '0;
    end else begin
      case (line_state)
        DOWN: begin
          if (line_clear) begin
            line_state <= READY;
            line_ready <= 1'b1;
          end else begin
            line_wait <= line_wait + 1'b1;
          end
        end
        READY: begin
          if (host_ready_line) begin
            line_state <= UP;
            line_run   <= 1'b1;
          end
        end
        default: begin
          if (!host_ready_line) begin
            line_state <= DOWN;
            line_ready <= 1'b0;
            line_run   <= 1'b0;
            line_wait  <= '0;
          end
        end
      endcase
    end
  end

  // RESET LEVELS ACROSS
  // The line reset can be shorter than a host cycle, so it is stretched by a release chain
  // before the host samples it. The host reset always spans a line cycle.
  logic line_settled;

  wt_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_line_settled (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(line_settled)
  );

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_line_up_sync (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .d(line_settled),
      .q(line_up)
  );

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_host_up_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(rst_host_n),
      .q(host_up)
  );

  // ASSERTIONS
  if (HOST_WAIT < 2 * (SYNC_STAGES + 1) || LINE_WAIT < 2 * (SYNC_STAGES + 1)) begin : g_wait_check
    $error("wt_csr_reset: a side must wait out both synchronizer delays before its clear");
  end

  a_host_clear_held :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) host_clear |-> !host_rst_n)
  else $error("wt_csr_reset: host outputs cleared with the host halves running");

  a_line_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n) line_clear |-> !line_rst_n)
  else $error("wt_csr_reset: line outputs cleared with the line halves running");

  a_host_up_ready :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) host_rst_n |-> host_ready)
  else $error("wt_csr_reset: host halves running without the host ready level");

  a_line_up_ready :
  assert property (@(posedge clk) disable iff (!rst_n) line_rst_n |-> line_ready)
  else $error("wt_csr_reset: line halves running without the line ready level");

  a_host_wait_bound :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) host_wait <= HOST_WAIT_W'(
      HOST_WAIT
  ))
  else $error("wt_csr_reset: host wait past its end");

  a_line_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) line_wait <= LINE_WAIT_W'(LINE_WAIT))
  else $error("wt_csr_reset: line wait past its end");

endmodule
