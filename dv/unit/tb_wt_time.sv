// Unit testbench of wt_time: cycle count, sampled ToD, seconds tick and history reads.
module tb_wt_time;
  import wt_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int HISTORY = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  wt_tod_t tod = '0;
  wt_stamp_t cycle;
  wt_tod_t tod_sampled;
  logic second_tick;
  wt_stamp_t [1:0] hist_stamp;
  wt_tod_t [1:0] hist_tod;

  always #1.28 clk = ~clk;

  wt_time u_time (
      .clk(clk),
      .rst_n(rst_n),
      .tod(tod),
      .cycle(cycle),
      .tod_sampled(tod_sampled),
      .second_tick(second_tick),
      .hist_stamp(hist_stamp),
      .hist_tod(hist_tod)
  );

  // REFERENCE
  // The model counts the cycles since reset and remembers the ToD of every stamp it handed out.
  int unsigned since_reset = 0;  // edges with rst_n high
  wt_stamp_t   model_cycle = '0;
  wt_tod_t     tod_of_stamp                                 [wt_stamp_t];
  int unsigned age_limit = 0;  // stamps written since reset
  wt_tod_t     previous_tod;
  wt_tod_t     before_previous_tod;
  bit          request_valid                                [         2];
  wt_tod_t     request_expected                             [         2];
  int          errors = 0;
  int          reads_checked = 0;
  int          ticks_seen = 0;
  int          bypass_reads = 0;
  int          oldest_reads = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, message);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit tick_expected;
      if (cycle !== model_cycle) fail($sformatf("cycle %h expected %h", cycle, model_cycle));
      if (since_reset >= 1 && tod_sampled !== previous_tod)
        fail($sformatf("tod_sampled %h expected %h", tod_sampled, previous_tod));
      tick_expected = (since_reset >= 2) && (previous_tod[63:32] != before_previous_tod[63:32]);
      if (second_tick !== tick_expected)
        fail($sformatf("second_tick %b expected %b", second_tick, tick_expected));
      ticks_seen += int'(second_tick);
      for (int port = 0; port < 2; port++) begin
        if (request_valid[port]) begin
          reads_checked++;
          if (hist_tod[port] !== request_expected[port]) begin
            fail($sformatf(
                 "port %0d hist_tod %h expected %h", port, hist_tod[port], request_expected[port]));
          end
        end
      end
      // Requests of this cycle, answered in the next one
      tod_of_stamp[model_cycle] = tod;
      for (int port = 0; port < 2; port++) begin
        int unsigned age;
        age = 16'(model_cycle - hist_stamp[port]);
        request_valid[port] = (age <= HISTORY) && (age <= since_reset) &&
            tod_of_stamp.exists(hist_stamp[port]);
        if (request_valid[port]) begin
          request_expected[port] = tod_of_stamp[hist_stamp[port]];
          if (age == 0) bypass_reads++;
          if (age == HISTORY) oldest_reads++;
        end
      end
      before_previous_tod = previous_tod;
      previous_tod = tod;
      model_cycle = model_cycle + 1'b1;
      since_reset++;
    end else begin
      request_valid[0] = 0;
      request_valid[1] = 0;
    end
  end

  // STIMULUS
  // Seconds change at random intervals, nanoseconds step and sometimes jump.
  int unsigned until_second = 5;

  task automatic step_tod();
    if (until_second == 0) begin
      tod[63:32] = tod[63:32] + (($urandom_range(0, 9) == 0) ? 32'($urandom_range(2, 5)) : 32'd1);
      tod[31:0] = 32'($urandom_range(0, 20));
      until_second = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 40);
    end else begin
      until_second--;
      tod[31:0] = ($urandom_range(0, 99) == 0) ? 32'($urandom()) : tod[31:0] + 32'd3;
    end
  endtask

  task automatic pick_stamps();
    for (int port = 0; port < 2; port++) begin
      int kind;
      kind = $urandom_range(0, 9);
      if (kind == 0) hist_stamp[port] = model_cycle;
      else if (kind == 1) hist_stamp[port] = model_cycle - wt_stamp_t'(HISTORY);
      else if (kind == 2) hist_stamp[port] = wt_stamp_t'($urandom());
      else hist_stamp[port] = model_cycle - wt_stamp_t'($urandom_range(0, HISTORY));
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      step_tod();
      pick_stamps();
    end
  endtask

  task automatic line_reset(input int cycles);
    @(negedge clk);
    #0.2 rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      step_tod();
    end
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    since_reset = 0;
    model_cycle = '0;
    tod_of_stamp.delete();
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_wt_time: watchdog");
    $fatal(1);
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tod = {32'd1700000000, 32'd0};
    hist_stamp[0] = '0;
    hist_stamp[1] = '0;
    #0.3 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    // First cycle after reset: both ports read the current stamp
    @(negedge clk);
    hist_stamp[0] = model_cycle;
    hist_stamp[1] = model_cycle;
    step_tod();
    run(1000);
    line_reset(2);
    run(500);
    line_reset(5);
    // Past the 16-bit wrap of the cycle count
    run(70000);
    line_reset(1);
    run(2000);
    @(negedge clk);
    if (reads_checked < 100000 || ticks_seen < 100 || bypass_reads < 1000 || oldest_reads < 1000) begin
      fail($sformatf(
           "coverage too thin: reads %0d ticks %0d bypass %0d oldest %0d",
           reads_checked,
           ticks_seen,
           bypass_reads,
           oldest_reads
           ));
    end
    $display("reads %0d, ticks %0d, current-stamp reads %0d, oldest reads %0d", reads_checked,
             ticks_seen, bypass_reads, oldest_reads);
    if (errors == 0) begin
      $display("PASS tb_wt_time");
      $finish;
    end else begin
      $display("FAIL tb_wt_time: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
