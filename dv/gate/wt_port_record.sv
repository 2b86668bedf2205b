// Writes the ports of wt_top at every rising clock edge, for the four-state replay.
module wt_port_record
  import wt_pkg::*;
  import wt_replay_pkg::*;
(
    input logic         clk_line,
    input logic         rst_line_n,
    input logic         clk_host,
    input logic         rst_host_n,
    input logic  [63:0] rx0_tdata,
    input logic  [ 7:0] rx0_tkeep,
    input logic         rx0_tvalid,
    input logic         rx0_tlast,
    input logic         rx0_tuser,
    input logic         rx0_tready,
    input logic  [63:0] rx1_tdata,
    input logic  [ 7:0] rx1_tkeep,
    input logic         rx1_tvalid,
    input logic         rx1_tlast,
    input logic         rx1_tuser,
    input logic         rx1_tready,
    input logic  [63:0] ord_tdata,
    input logic  [ 7:0] ord_tkeep,
    input logic         ord_tvalid,
    input logic         ord_tlast,
    input logic         ord_tuser,
    input logic         ord_tready,
    input wt_tod_t      tod,
    input logic         kill,
    input wt_req_beat_t cq,
    input logic         cq_ready,
    input wt_cpl_beat_t cc,
    input logic         cc_ready,
    input wt_req_beat_t rq,
    input logic         rq_ready,
    input wt_cpl_beat_t rc,
    input logic         rc_ready,
    input wt_credit_t   credit,
    input wt_link_t     link,
    input wt_fifo_t     h2c1,
    input logic         h2c1_ready,
    input wt_fifo_t     h2c2,
    input logic         h2c2_ready,
    input wt_fifo_t     h2c3,
    input logic         h2c3_ready,
    input wt_fifo_t     c2h2,
    input logic         c2h2_ready,
    input wt_fifo_t     c2h3,
    input logic         c2h3_ready
);
  timeunit 1ps; timeprecision 1ps;

  inputs_t  inputs;
  outputs_t outputs;
  int       file = 0;

  // PORTS
  assign inputs = '{
          rst_line_n: rst_line_n,
          rst_host_n: rst_host_n,
          rx0_tdata: rx0_tdata,
          rx0_tkeep: rx0_tkeep,
          rx0_tvalid: rx0_tvalid,
          rx0_tlast: rx0_tlast,
          rx0_tuser: rx0_tuser,
          rx1_tdata: rx1_tdata,
          rx1_tkeep: rx1_tkeep,
          rx1_tvalid: rx1_tvalid,
          rx1_tlast: rx1_tlast,
          rx1_tuser: rx1_tuser,
          ord_tready: ord_tready,
          tod: tod,
          kill: kill,
          cq: cq,
          cc_ready: cc_ready,
          rq_ready: rq_ready,
          rc: rc,
          credit: credit,
          link: link,
          h2c1_ready: h2c1_ready,
          h2c2_ready: h2c2_ready,
          h2c3_ready: h2c3_ready,
          c2h2: c2h2,
          c2h3: c2h3
      };

  assign outputs = '{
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

  // RECORD
  // One line an edge: the clock, the time in ps, then inputs and outputs as they stand before
  // the edge takes effect. The harness drives its inputs just after each rising edge.
  initial begin
    string path;
    if ($value$plusargs("record=%s", path)) begin
      file = $fopen(path, "w");
    end
  end

  always @(posedge clk_line) begin
    if (file != 0) begin
      $fwrite(file, "L %0d %h %h\n", $time, inputs, outputs);
    end
  end

  always @(posedge clk_host) begin
    if (file != 0) begin
      $fwrite(file, "H %0d %h %h\n", $time, inputs, outputs);
    end
  end

  final begin
    if (file != 0) begin
      $fclose(file);
    end
  end

endmodule

bind wt_top wt_port_record u_port_record (.*);
