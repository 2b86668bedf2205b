// Reset properties of the crossings: each half moves only on its own clock or its own reset.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// The reset handshake of wt_csr with one FIFO from the host to the line and one handshake back,
// each domain reset by its pin through a reset synchronizer as in wt_top. The taps bring out
// every flop of each domain that the crossings hold, in one vector per domain.
module wt_cdc_reset_taps #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1,
    localparam int unsigned FLOPS_W = 128
) (
    input  logic               clk_host,
    input  logic               rst_host_pin_n,
    input  logic               clk,
    input  logic               rst_line_pin_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,
    input  logic               src_valid,
    input  logic [  WIDTH-1:0] src_data,
    output logic               rst_host_n,
    output logic               rst_n,
    output logic               cross_host_rst_n,
    output logic               cross_line_rst_n,
    output logic               host_clear,
    output logic               line_clear,
    output logic [  PTR_W-1:0] wfree,
    output logic               rvalid,
    output logic [  WIDTH-1:0] rdata,
    output logic               src_ready,
    output logic               dst_valid,
    output logic [  WIDTH-1:0] dst_data,
    output logic [  PTR_W-1:0] write_bin,
    output logic [  PTR_W-1:0] write_gray,
    output logic               written,
    output logic [  PTR_W-1:0] read_bin,
    output logic [  PTR_W-1:0] read_gray,
    output logic               request,
    output logic               acknowledge,
    output logic [  WIDTH-1:0] hold,
    output logic [FLOPS_W-1:0] host_flops,
    output logic [FLOPS_W-1:0] line_flops
);

  logic line_up;
  logic host_up;

  wt_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_host_rst (
      .clk(clk_host),
      .rst_n(rst_host_pin_n),
      .rst_sync_n(rst_host_n)
  );

  wt_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_line_rst (
      .clk(clk),
      .rst_n(rst_line_pin_n),
      .rst_sync_n(rst_n)
  );

  wt_csr_reset #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reset (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .host_rst_n(cross_host_rst_n),
      .host_clear(host_clear),
      .line_up(line_up),
      .clk(clk),
      .rst_n(rst_n),
      .line_rst_n(cross_line_rst_n),
      .line_clear(line_clear),
      .host_up(host_up)
  );

  wt_cdc_fifo #(
      .data_t(logic [WIDTH-1:0]),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wclk(clk_host),
      .wrst_n(cross_host_rst_n),
      .wclear(host_clear),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(clk),
      .rrst_n(cross_line_rst_n),
      .rclear(line_clear),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop)
  );

  wt_cdc_handshake #(
      .data_t(logic [WIDTH-1:0]),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reply (
      .src_clk  (clk),
      .src_rst_n(cross_line_rst_n),
      .src_clear(line_clear),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (clk_host),
      .dst_rst_n(cross_host_rst_n),
      .dst_clear(host_clear),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  assign write_bin = u_fifo.write_bin;
  assign write_gray = u_fifo.write_gray;
  assign written = u_fifo.written;
  assign read_bin = u_fifo.read_bin;
  assign read_gray = u_fifo.read_gray;
  assign request = u_reply.request;
  assign acknowledge = u_reply.acknowledge;
  assign hold = u_reply.hold;

  logic [DEPTH-1:0][WIDTH-1:0] ram;

  for (genvar i = 0; i < DEPTH; i++) begin : g_ram
    assign ram[i] = u_fifo.u_ram.g_model.mem[i];
  end

  // Host flops: the handshake's host side, the FIFO's write half and storage, the reply's
  // destination half
  assign host_flops = FLOPS_W'({
    2'(u_reset.host_state),
    u_reset.host_ready,
    u_reset.host_rst_n,
    4'(u_reset.host_wait),
    u_reset.u_line_ready_sync.chain,
    u_reset.u_line_up_sync.chain,
    u_host_rst.chain,
    u_fifo.write_up,
    u_fifo.written,
    u_fifo.write_bin,
    u_fifo.write_gray,
    u_fifo.u_read_ptr_sync.chain,
    ram,
    u_reply.dst_up,
    u_reply.dst_valid,
    u_reply.dst_data,
    u_reply.u_request_sync.chain,
    u_reply.acknowledge
  });

  // Line flops: the handshake's line side, the FIFO's read half, the reply's source half
  assign line_flops = FLOPS_W'({
    2'(u_reset.line_state),
    u_reset.line_ready,
    u_reset.line_rst_n,
    5'(u_reset.line_wait),
    u_reset.u_host_ready_sync.chain,
    u_reset.u_line_settled.chain,
    u_reset.u_host_up_sync.chain,
    u_fifo.out_valid,
    u_fifo.out_fresh,
    u_fifo.ram_rdata,
    u_fifo.out_hold,
    u_fifo.read_bin,
    u_fifo.read_gray,
    u_fifo.u_write_ptr_sync.chain,
    u_line_rst.chain,
    u_reply.src_up,
    u_reply.loaded,
    u_reply.hold,
    u_reply.request,
    u_reply.u_ack_sync.chain
  });

endmodule

`elsif WT_FORMAL

// FORMAL HARNESS
// Both reset pins fall and rise at any instant, and the two clocks run at any phase with one or
// two line clock edges in every host clock period, as 390.625 and 250 MHz give.
module wt_cdc_reset_formal #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1,
    localparam int unsigned FLOPS_W = 128
) (
    input logic clk_host,
    input logic rst_host_pin_n,
    input logic clk,
    input logic rst_line_pin_n,
    input logic push,
    input logic [WIDTH-1:0] wdata,
    input logic pop,
    input logic src_valid,
    input logic [WIDTH-1:0] src_data,
    input logic tag_pick
);

  logic rst_host_n;
  logic rst_n;
  logic cross_host_rst_n;
  logic cross_line_rst_n;
  logic host_clear;
  logic line_clear;
  logic [PTR_W-1:0] wfree;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic src_ready;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic [PTR_W-1:0] write_bin;
  logic [PTR_W-1:0] write_gray;
  logic written;
  logic [PTR_W-1:0] read_bin;
  logic [PTR_W-1:0] read_gray;
  logic request;
  logic acknowledge;
  logic [WIDTH-1:0] hold;
  logic [FLOPS_W-1:0] host_flops;
  logic [FLOPS_W-1:0] line_flops;

  wt_cdc_reset_taps u_taps (
      .clk_host(clk_host),
      .rst_host_pin_n(rst_host_pin_n),
      .clk(clk),
      .rst_line_pin_n(rst_line_pin_n),
      .push(push),
      .wdata(wdata),
      .pop(pop),
      .src_valid(src_valid),
      .src_data(src_data),
      .rst_host_n(rst_host_n),
      .rst_n(rst_n),
      .cross_host_rst_n(cross_host_rst_n),
      .cross_line_rst_n(cross_line_rst_n),
      .host_clear(host_clear),
      .line_clear(line_clear),
      .wfree(wfree),
      .rvalid(rvalid),
      .rdata(rdata),
      .src_ready(src_ready),
      .dst_valid(dst_valid),
      .dst_data(dst_data),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .written(written),
      .read_bin(read_bin),
      .read_gray(read_gray),
      .request(request),
      .acknowledge(acknowledge),
      .hold(hold),
      .host_flops(host_flops),
      .line_flops(line_flops)
  );

  // The FIFO's ordering and capacity properties, with counts that restart at the clears. The
  // order proof tags the first word of each round, which a word left from an earlier round would
  // meet; the other proofs take no tag, and the FIFO's own proof covers the order within a round.
  logic tag_first;

`ifdef WT_FORMAL_ORDER
  assign tag_first = tag_pick && u_fifo_props.written_count == '0;
`else
  assign tag_first = 1'b0;
`endif

  wt_cdc_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo_props (
      .wclk(clk_host),
      .wrst_n(cross_host_rst_n),
      .wclear(host_clear),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(clk),
      .rrst_n(cross_line_rst_n),
      .rclear(line_clear),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .written(written),
      .read_bin(read_bin),
      .read_gray(read_gray),
      .tag_pick(tag_first)
  );

  // STEP HISTORY
  // The proof front end has no global clock, so each step's values reach the next step through
  // a module that the Verilog front end reads.
  logic started;
  logic clk_host_last;
  logic clk_last;
  logic rst_host_n_last;
  logic rst_n_last;
  logic cross_host_rst_n_last;
  logic cross_line_rst_n_last;
  logic [FLOPS_W-1:0] host_flops_last;
  logic [FLOPS_W-1:0] line_flops_last;
  logic [PTR_W-1:0] write_gray_last;
  logic [PTR_W-1:0] read_gray_last;
  logic request_last;
  logic acknowledge_last;
  logic [WIDTH-1:0] hold_last;
  logic [1:0] line_edges;  // line clock edges in the current host clock period
  logic [1:0] line_edges_next;
  logic host_rise;
  logic line_rise;
  logic [127:0] signals;
  logic [127:0] signals_last;

  assign host_rise = clk_host && !clk_host_last;
  assign line_rise = clk && !clk_last;
  assign line_edges_next = host_rise ? 2'd0 : line_edges + 2'(line_rise);

  assign signals = 128'({
    1'b1,
    clk_host,
    clk,
    rst_host_n,
    rst_n,
    cross_host_rst_n,
    cross_line_rst_n,
    write_gray,
    read_gray,
    request,
    acknowledge,
    hold,
    line_edges_next
  });

  assign {
    started,
    clk_host_last,
    clk_last,
    rst_host_n_last,
    rst_n_last,
    cross_host_rst_n_last,
    cross_line_rst_n_last,
    write_gray_last,
    read_gray_last,
    request_last,
    acknowledge_last,
    hold_last,
    line_edges
  } = signals_last[10+2*PTR_W+WIDTH:0];

  wt_formal_past u_signals_past (
      .d(signals),
      .q(signals_last)
  );

  wt_formal_past u_host_past (
      .d(host_flops),
      .q(host_flops_last)
  );

  wt_formal_past u_line_past (
      .d(line_flops),
      .q(line_flops_last)
  );

  // ENVIRONMENT
  always_comb begin
    if (!started) begin
      assume (!rst_host_pin_n && !rst_line_pin_n && !clk_host && !clk);
    end
    assume (line_edges + 2'(line_rise) <= 2'd2);
    if (started && host_rise) begin
      assume (line_edges + 2'(line_rise) >= 2'd1);
    end
  end

  // THE REPLY HANDSHAKE'S WORDS
  // Counts of words sent and taken, restarted by the clears like the FIFO's
  logic [1:0] sent;
  logic [1:0] taken;
  logic [WIDTH-1:0] sent_data;

  always_ff @(posedge clk) begin
    if (line_clear) begin
      sent <= '0;
    end else if (src_valid && src_ready) begin
      sent <= sent + 1'b1;
      sent_data <= src_data;
    end
  end

  always_ff @(posedge clk_host) begin
    if (host_clear) begin
      taken <= '0;
    end else if (dst_valid) begin
      taken <= taken + 1'b1;
    end
  end

  // ASSERTIONS
  always_comb begin
    if (started) begin
      // each half changes only at an edge of its own clock or in its own domain's reset
      if (!host_rise && rst_host_n && rst_host_n_last) begin
        assert (host_flops == host_flops_last);
      end
      if (!line_rise && rst_n && rst_n_last) begin
        assert (line_flops == line_flops_last);
      end

      // a pointer or toggle that the other half samples moves by one bit at most
      if (cross_line_rst_n && cross_line_rst_n_last) begin
        assert ($countones(write_gray ^ write_gray_last) <= 1);
      end
      if (cross_host_rst_n && cross_host_rst_n_last) begin
        assert ($countones(read_gray ^ read_gray_last) <= 1);
        if (request != acknowledge && request_last != acknowledge_last) begin
          assert (hold == hold_last);
        end
      end

      // a half clears its crossing outputs only while the other half is held in reset
      if (host_clear) begin
        assert (!cross_line_rst_n && !cross_host_rst_n);
      end
      if (line_clear) begin
        assert (!cross_host_rst_n && !cross_line_rst_n);
      end

      // every word taken is the last word sent
      if (dst_valid && cross_host_rst_n) begin
        assert (dst_data == sent_data && 2'(sent - taken) == 2'd1);
      end
    end
  end

  // REACHABILITY
  logic [127:0] reach;
  logic [127:0] reach_last;
  logic host_came_back;
  logic line_came_back;
  logic both_up_once;

  assign reach = 128'({
    both_up_once || (cross_host_rst_n && cross_line_rst_n),
    host_came_back || (both_up_once && !rst_host_n),
    line_came_back || (both_up_once && !rst_n)
  });
  assign {both_up_once, host_came_back, line_came_back} = reach_last[2:0];

  wt_formal_past u_reach_past (
      .d(reach),
      .q(reach_last)
  );

  always_comb begin
    cover (both_up_once && rvalid && pop && dst_valid);
    cover (host_came_back && cross_host_rst_n && cross_line_rst_n);
    cover (line_came_back && cross_host_rst_n && cross_line_rst_n);
  end

endmodule

`endif
