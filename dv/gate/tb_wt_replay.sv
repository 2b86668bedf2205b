// Replays the recorded ports of a two-state top-level run into wt_top from X and checks outputs.
module tb_wt_replay;
  timeunit 1ps; timeprecision 1ps;
  import wt_pkg::*;
  import wt_replay_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;

  // PORTS OF THE TOP
  logic         clk_line;
  logic         rst_line_n;
  logic         clk_host;
  logic         rst_host_n;
  logic  [63:0] rx0_tdata;
  logic  [ 7:0] rx0_tkeep;
  logic         rx0_tvalid;
  logic         rx0_tlast;
  logic         rx0_tuser;
  logic         rx0_tready;
  logic  [63:0] rx1_tdata;
  logic  [ 7:0] rx1_tkeep;
  logic         rx1_tvalid;
  logic         rx1_tlast;
  logic         rx1_tuser;
  logic         rx1_tready;
  logic  [63:0] ord_tdata;
  logic  [ 7:0] ord_tkeep;
  logic         ord_tvalid;
  logic         ord_tlast;
  logic         ord_tuser;
  logic         ord_tready;
  wt_tod_t      tod;
  logic         kill;
  wt_req_beat_t cq;
  logic         cq_ready;
  wt_cpl_beat_t cc;
  logic         cc_ready;
  wt_req_beat_t rq;
  logic         rq_ready;
  wt_cpl_beat_t rc;
  logic         rc_ready;
  wt_credit_t   credit;
  wt_link_t     link;
  wt_fifo_t     h2c1;
  logic         h2c1_ready;
  wt_fifo_t     h2c2;
  logic         h2c2_ready;
  wt_fifo_t     h2c3;
  logic         h2c3_ready;
  wt_fifo_t     c2h2;
  logic         c2h2_ready;
  wt_fifo_t     c2h3;
  logic         c2h3_ready;

  wt_top u_top (.*);

  // REPLAY STATE
  inputs_t inputs;
  outputs_t seen;
  outputs_t want;
  longint unsigned events = 0;
  longint unsigned checked = 0;
  longint unsigned errors = 0;
  longint unsigned data_x = 0;  // events with x on data fields while their valid was low
  longint unsigned data_x_by_port[string];
  bit released = 0;
  longint unsigned release_time = 0;

  assign seen = '{
          rx0_tready: rx0_tready,
          rx1_tready: rx1_tready,
          ord_tdata: ord_tdata,
          ord_tkeep: ord_tkeep,
          ord_tvalid: ord_tvalid,
          ord_tlast: ord_tlast,
          ord_tuser: ord_tuser,
          cq_ready: cq_ready,
          cc: cc,
          rq: rq,
          rc_ready: rc_ready,
          h2c1: h2c1,
          h2c2: h2c2,
          h2c3: h2c3,
          c2h2_ready: c2h2_ready,
          c2h3_ready: c2h3_ready
      };

  task automatic apply(input inputs_t value);
    rst_line_n = value.rst_line_n;
    rst_host_n = value.rst_host_n;
    rx0_tdata  = value.rx0_tdata;
    rx0_tkeep  = value.rx0_tkeep;
    rx0_tvalid = value.rx0_tvalid;
    rx0_tlast  = value.rx0_tlast;
    rx0_tuser  = value.rx0_tuser;
    rx1_tdata  = value.rx1_tdata;
    rx1_tkeep  = value.rx1_tkeep;
    rx1_tvalid = value.rx1_tvalid;
    rx1_tlast  = value.rx1_tlast;
    rx1_tuser  = value.rx1_tuser;
    ord_tready = value.ord_tready;
    tod        = value.tod;
    kill       = value.kill;
    cq         = value.cq;
    cc_ready   = value.cc_ready;
    rq_ready   = value.rq_ready;
    rc         = value.rc;
    credit     = value.credit;
    link       = value.link;
    h2c1_ready = value.h2c1_ready;
    h2c2_ready = value.h2c2_ready;
    h2c3_ready = value.h2c3_ready;
    c2h2       = value.c2h2;
    c2h3       = value.c2h3;
  endtask

  function automatic void report(input string port, input string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR event %0d at %0d ps: %s %s", events, $time, port, what);
    end
  endfunction

  // A control signal must be known and equal to the record.
  function automatic void check_control(input string port, input logic [1023:0] value,
                                        input logic [1023:0] expected);
    if ($isunknown(value)) begin
      report(port, "is unknown");
    end else if (value !== expected) begin
      report(port, $sformatf("is %0h, the record holds %0h", value, expected));
    end
  endfunction

  // A data field must be known and equal while its valid is high. While valid is low an
  // unknown value is only counted, and a known one must still equal the record.
  function automatic bit check_data(input string port, input logic valid, input logic [1023:0] value,
                                    input logic [1023:0] expected);
    if ($isunknown(value)) begin
      if (valid) begin
        report(port, "is unknown while valid");
      end else begin
        data_x_by_port[port]++;
      end
      return !valid;
    end
    if (value !== expected) begin
      report(port, $sformatf("is %0h, the record holds %0h", value, expected));
    end
    return 0;
  endfunction

  function automatic void check_outputs();
    bit held_x = 0;
    checked++;
    check_control("rx0_tready", seen.rx0_tready, want.rx0_tready);
    check_control("rx1_tready", seen.rx1_tready, want.rx1_tready);
    check_control("ord_tvalid", seen.ord_tvalid, want.ord_tvalid);
    check_control("cq_ready", seen.cq_ready, want.cq_ready);
    check_control("cc.valid", seen.cc.valid, want.cc.valid);
    check_control("rq.valid", seen.rq.valid, want.rq.valid);
    check_control("rc_ready", seen.rc_ready, want.rc_ready);
    check_control("h2c1.valid", seen.h2c1.valid, want.h2c1.valid);
    check_control("h2c2.valid", seen.h2c2.valid, want.h2c2.valid);
    check_control("h2c3.valid", seen.h2c3.valid, want.h2c3.valid);
    check_control("c2h2_ready", seen.c2h2_ready, want.c2h2_ready);
    check_control("c2h3_ready", seen.c2h3_ready, want.c2h3_ready);
    held_x |= check_data("ord_tdata", seen.ord_tvalid, seen.ord_tdata, want.ord_tdata);
    held_x |= check_data("ord_tkeep", seen.ord_tvalid, seen.ord_tkeep, want.ord_tkeep);
    held_x |= check_data("ord_tlast", seen.ord_tvalid, seen.ord_tlast, want.ord_tlast);
    held_x |= check_data("ord_tuser", seen.ord_tvalid, seen.ord_tuser, want.ord_tuser);
    held_x |= check_data("cc", seen.cc.valid, seen.cc, want.cc);
    held_x |= check_data("rq", seen.rq.valid, seen.rq, want.rq);
    held_x |= check_data("h2c1", seen.h2c1.valid, seen.h2c1, want.h2c1);
    held_x |= check_data("h2c2", seen.h2c2.valid, seen.h2c2, want.h2c2);
    held_x |= check_data("h2c3", seen.h2c3.valid, seen.h2c3, want.h2c3);
    if (held_x) begin
      data_x++;
    end
  endfunction

  // REPLAY
  // Each record line is one rising edge. Its inputs are applied just after the previous edge,
  // as the harness drives them, the outputs are checked just before the edge, and the clock
  // falls half a period after it rises.
  initial begin
    string path;
    int file;
    string kind;
    longint unsigned at;
    longint unsigned last_line;
    longint unsigned last_host;
    inputs_t next_inputs;
    outputs_t next_outputs;

    clk_line = 0;
    clk_host = 0;
    last_line = 0;
    last_host = 0;
    if (!$value$plusargs("record=%s", path)) begin
      $fatal(1, "FAIL no +record=FILE");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "FAIL cannot open %s", path);
    end

    while ($fscanf(file, "%s %d %h %h\n", kind, at, next_inputs, next_outputs) == 4) begin
      if (events == 0) begin
        // Only the resets are applied ahead of the first edge, as in the harness.
        #100;
        apply(next_inputs);
      end else begin
        #1;
        apply(next_inputs);
      end
      if (at < $time + 2) begin
        $fatal(1, "FAIL record line %0d at %0d ps is not after the replay time %0d ps", events, at, $time);
      end
      #(at - $time - 1);
      want = next_outputs;
      if (!released && next_inputs.rst_line_n === 1'b1 && next_inputs.rst_host_n === 1'b1) begin
        released = 1;
        release_time = at;
      end
      if (released) begin
        check_outputs();
      end
      #1;
      if (kind == "L") begin
        if (last_line != 0 && at - last_line != 2 * LINE_HALF_PS) begin
          $fatal(1, "FAIL line edges %0d ps apart at %0d ps", at - last_line, at);
        end
        last_line = at;
        clk_line = 1;
        fork
          #(LINE_HALF_PS) clk_line = 0;
        join_none
      end else if (kind == "H") begin
        if (last_host != 0 && at - last_host != 2 * HOST_HALF_PS) begin
          $fatal(1, "FAIL host edges %0d ps apart at %0d ps", at - last_host, at);
        end
        last_host = at;
        clk_host = 1;
        fork
          #(HOST_HALF_PS) clk_host = 0;
        join_none
      end else begin
        $fatal(1, "FAIL unknown record line kind %s", kind);
      end
      events++;
    end
    // a line that does not parse ends the loop above, so the replay must have reached the end
    if (!$feof(file)) begin
      $fatal(1, "FAIL record line %0d does not parse", events);
    end
    $fclose(file);

    $display("RESULT events %0d, checked %0d after reset release at %0d ps, errors %0d", events, checked,
             release_time, errors);
    $display("RESULT events with x on data fields while their valid was low: %0d", data_x);
    foreach (data_x_by_port[port]) begin
      $display("RESULT   %s unknown while its valid was low in %0d events", port, data_x_by_port[port]);
    end
    if (events == 0 || checked == 0 || errors != 0) begin
      $display("FAIL replay from X");
      $fatal(1);
    end else begin
      $display("PASS replay from X");
    end
    $finish;
  end

endmodule
