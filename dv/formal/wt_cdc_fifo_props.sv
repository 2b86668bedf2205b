// Ordering, capacity and pointer properties of the asynchronous FIFO.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take. The two
// reset synchronizers stand for the crossing resets of the integration.
module wt_cdc_fifo_taps #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic wclk,
    input logic rclk,
    input logic reset_n,
    input logic push,
    input logic [WIDTH-1:0] wdata,
    input logic pop,
    output logic wrst_n,
    output logic rrst_n,
    output logic [PTR_W-1:0] wfree,
    output logic rvalid,
    output logic [WIDTH-1:0] rdata,
    output logic [PTR_W-1:0] write_bin,
    output logic [PTR_W-1:0] write_gray,
    output logic [PTR_W-1:0] read_bin,
    output logic [PTR_W-1:0] read_gray,
    output logic [SYNC_STAGES-1:0][PTR_W-1:0] read_sync,  // read pointer in the write domain
    output logic [SYNC_STAGES-1:0][PTR_W-1:0] write_sync,  // write pointer in the read domain
    output logic out_valid,
    output logic out_fresh,
    output logic [WIDTH-1:0] out_hold,
    output logic [WIDTH-1:0] ram_rdata,
    output logic [DEPTH-1:0][WIDTH-1:0] ram,
    output logic [SYNC_STAGES-1:0] write_reset_chain,
    output logic [SYNC_STAGES-1:0] read_reset_chain
);

  wt_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_write_rst (
      .clk(wclk),
      .rst_n(reset_n),
      .rst_sync_n(wrst_n)
  );

  wt_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_read_rst (
      .clk(rclk),
      .rst_n(reset_n),
      .rst_sync_n(rrst_n)
  );

  wt_cdc_fifo #(
      .data_t(logic [WIDTH-1:0]),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wclk(wclk),
      .wrst_n(wrst_n),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop)
  );

  assign write_bin = u_fifo.write_bin;
  assign write_gray = u_fifo.write_gray;
  assign read_bin = u_fifo.read_bin;
  assign read_gray = u_fifo.read_gray;
  assign read_sync = u_fifo.u_read_ptr_sync.chain;
  assign write_sync = u_fifo.u_write_ptr_sync.chain;
  assign out_valid = u_fifo.out_valid;
  assign out_fresh = u_fifo.out_fresh;
  assign out_hold = u_fifo.out_hold;
  assign ram_rdata = u_fifo.ram_rdata;

  assign write_reset_chain = u_write_rst.chain;
  assign read_reset_chain = u_read_rst.chain;

  for (genvar i = 0; i < DEPTH; i++) begin : g_ram
    assign ram[i] = u_fifo.u_ram.g_model.mem[i];
  end

endmodule

`else

module wt_cdc_fifo_props #(
    parameter  int unsigned WIDTH       = 64,
    parameter  int unsigned DEPTH       = 16,
    parameter  int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W       = $clog2(DEPTH) + 1
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic [PTR_W-1:0] wfree,
    input logic             rclk,
    input logic             rrst_n,
    input logic             rvalid,
    input logic [WIDTH-1:0] rdata,
    input logic             pop,
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] write_gray,
    input logic [PTR_W-1:0] read_bin,
    input logic [PTR_W-1:0] read_gray,
    input logic             tag_pick     // tag the next accepted write while no tag is out
);

  // Counts wrap at the pointer width, which still tells apart the DEPTH + 1 entries held.
  localparam int unsigned COUNT_W = PTR_W;
  localparam int unsigned VISIBLE_BOUND = SYNC_STAGES + 1;  // read clocks, write to rvalid

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // TRANSFER COUNTS
  logic accept_write;
  logic accept_read;
  count_t written;
  count_t popped;
  count_t held;
  logic [PTR_W-1:0] ram_used;

  assign accept_write = push && (wfree != '0);
  assign accept_read = pop && rvalid;
  assign held = written - popped;
  assign ram_used = write_bin - read_bin;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      written <= '0;
    end else if (accept_write) begin
      written <= written + 1'b1;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      popped <= '0;
    end else if (accept_read) begin
      popped <= popped + 1'b1;
    end
  end

  // TAGGED TOKEN
  // The tag is taken in the write domain and returned in the read domain, each side
  // toggling its own flag.
  logic tag_taken;
  logic tag_returned;
  logic tag_out;
  logic tag_here;
  count_t tag_position;
  logic [WIDTH-1:0] tag_data;

  assign tag_out  = tag_taken != tag_returned;
  assign tag_here = tag_out && (popped == tag_position);

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      tag_taken <= 1'b0;
      tag_position <= '0;
      tag_data <= '0;
    end else if (accept_write && tag_pick && !tag_out) begin
      tag_taken <= !tag_taken;
      tag_position <= written;
      tag_data <= wdata;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      tag_returned <= 1'b0;
    end else if (accept_read && tag_here) begin
      tag_returned <= !tag_returned;
    end
  end

  // VISIBILITY
  logic [COUNT_W-1:0] hidden_cycles;

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      hidden_cycles <= '0;
    end else if (rvalid || (held == '0)) begin
      hidden_cycles <= '0;
    end else if (hidden_cycles != '1) begin
      hidden_cycles <= hidden_cycles + 1'b1;
    end
  end

  // POINTER HISTORY
  logic [PTR_W-1:0] write_gray_last;
  logic [PTR_W-1:0] read_gray_last;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      write_gray_last <= '0;
    end else begin
      write_gray_last <= write_gray;
    end
  end

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      read_gray_last <= '0;
    end else begin
      read_gray_last <= read_gray;
    end
  end

  // ASSERTIONS
  // Each property is one expression under its clock, so the proof and the simulator
  // read the same text.
  a_tag_order :
  assert property (@(posedge rclk) disable iff (!rrst_n) !(tag_here && rvalid) || rdata == tag_data)
  else $error("wt_cdc_fifo_props: entry read out of order or changed");

  a_tag_kept :
  assert property (@(posedge rclk) disable iff (!rrst_n) !tag_out || (tag_position - popped) < held)
  else $error("wt_cdc_fifo_props: tagged entry lost or read twice");

  a_held_bound :
  assert property (@(posedge rclk) disable iff (!rrst_n) held <= count_t'(DEPTH + 1))
  else $error("wt_cdc_fifo_props: more entries held than RAM and output register");

  a_no_underflow :
  assert property (@(posedge rclk) disable iff (!rrst_n) !rvalid || held != '0)
  else $error("wt_cdc_fifo_props: entry presented that was never written");

  a_ram_read :
  assert property (@(posedge rclk) disable iff (!rrst_n) 32'(ram_used) <= DEPTH)
  else $error("wt_cdc_fifo_props: RAM read past the write pointer");

  a_ram_write :
  assert property (@(posedge wclk) disable iff (!wrst_n) 32'(ram_used) <= DEPTH)
  else $error("wt_cdc_fifo_props: RAM write over an unread entry");

  a_write_free :
  assert property (@(posedge wclk) disable iff (!wrst_n) 32'(wfree) + 32'(ram_used) <= DEPTH)
  else $error("wt_cdc_fifo_props: free space above the RAM space left");

  a_visible :
  assert property (@(posedge rclk) disable iff (!rrst_n) hidden_cycles <= count_t'(VISIBLE_BOUND))
  else $error("wt_cdc_fifo_props: written entry not presented in time");

  a_write_gray :
  assert property (@(posedge wclk) disable iff (!wrst_n) write_gray == to_gray(write_bin))
  else $error("wt_cdc_fifo_props: write pointer not gray");

  a_read_gray :
  assert property (@(posedge rclk) disable iff (!rrst_n) read_gray == to_gray(read_bin))
  else $error("wt_cdc_fifo_props: read pointer not gray");

  a_write_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) $countones(
      write_gray ^ write_gray_last
  ) <= 1)
  else $error("wt_cdc_fifo_props: write pointer changed more than one bit");

  a_read_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $countones(
      read_gray ^ read_gray_last
  ) <= 1)
  else $error("wt_cdc_fifo_props: read pointer changed more than one bit");

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
module wt_cdc_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wclk,
    input logic             rclk,
    input logic             reset_n,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop,
    input logic             tag_pick
);

  logic wrst_n;
  logic rrst_n;
  logic [PTR_W-1:0] wfree;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic [PTR_W-1:0] write_bin;
  logic [PTR_W-1:0] write_gray;
  logic [PTR_W-1:0] read_bin;
  logic [PTR_W-1:0] read_gray;
  logic [SYNC_STAGES-1:0][PTR_W-1:0] read_sync;
  logic [SYNC_STAGES-1:0][PTR_W-1:0] write_sync;
  logic out_valid;
  logic out_fresh;
  logic [WIDTH-1:0] out_hold;
  logic [WIDTH-1:0] ram_rdata;
  logic [DEPTH-1:0][WIDTH-1:0] ram;
  logic [SYNC_STAGES-1:0] write_reset_chain;
  logic [SYNC_STAGES-1:0] read_reset_chain;

  // Every run starts in reset, held until the first write clock.
  logic started = 1'b0;

  always_ff @(posedge wclk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!reset_n);
    end
  end

  wt_cdc_fifo_taps u_taps (
      .wclk(wclk),
      .rclk(rclk),
      .reset_n(reset_n),
      .push(push),
      .wdata(wdata),
      .pop(pop),
      .wrst_n(wrst_n),
      .rrst_n(rrst_n),
      .wfree(wfree),
      .rvalid(rvalid),
      .rdata(rdata),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .read_bin(read_bin),
      .read_gray(read_gray),
      .read_sync(read_sync),
      .write_sync(write_sync),
      .out_valid(out_valid),
      .out_fresh(out_fresh),
      .out_hold(out_hold),
      .ram_rdata(ram_rdata),
      .ram(ram),
      .write_reset_chain(write_reset_chain),
      .read_reset_chain(read_reset_chain)
  );

  wt_cdc_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_props (
      .wclk(wclk),
      .wrst_n(wrst_n),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .read_bin(read_bin),
      .read_gray(read_gray),
      .tag_pick(tag_pick)
  );

  // PROOF LEMMAS
  if (SYNC_STAGES != 2) begin : g_stages_check
    $error("wt_cdc_fifo_formal: the lemmas below are written for two synchronizer stages");
  end

  // Invariants of every state, asserted on every step so that the induction needs no
  // depth. They restate how the pointers, their synchronized copies, the counts of the
  // properties and the storage relate.
  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t from_gray(input ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  ptr_t read_seen_first;
  ptr_t read_seen_last;
  ptr_t write_seen_first;
  ptr_t write_seen_last;
  ptr_t tag_position;
  logic [WIDTH-1:0] out_data;

  assign read_seen_first = from_gray(read_sync[0]);
  assign read_seen_last = from_gray(read_sync[SYNC_STAGES-1]);
  assign write_seen_first = from_gray(write_sync[0]);
  assign write_seen_last = from_gray(write_sync[SYNC_STAGES-1]);
  assign tag_position = u_props.tag_position;
  assign out_data = out_fresh ? ram_rdata : out_hold;

  always_comb begin
    assert (!wrst_n || (&write_reset_chain));
    assert (!rrst_n || (&read_reset_chain));
    assert (u_props.written == write_bin);
    assert (read_bin == ptr_t'(u_props.popped + ptr_t'(out_valid)));
    assert (write_gray == (write_bin ^ (write_bin >> 1)));
    assert (read_gray == (read_bin ^ (read_bin >> 1)));
    assert (ptr_t'(read_seen_first - read_seen_last) <= ptr_t'(read_bin - read_seen_last));
    assert (ptr_t'(read_bin - read_seen_last) <= ptr_t'(write_bin - read_seen_last));
    assert (32'(ptr_t'(write_bin - read_seen_last)) <= DEPTH);
    assert (ptr_t'(write_seen_last - read_bin) <= ptr_t'(write_seen_first - read_bin));
    assert (ptr_t'(write_seen_first - read_bin) <= ptr_t'(write_bin - read_bin));
    assert (!out_fresh || out_valid);
    assert (ptr_t'(write_bin - from_gray(u_props.write_gray_last)) <= 1);
    assert (ptr_t'(read_bin - from_gray(u_props.read_gray_last)) <= 1);
    assert (u_props.hidden_cycles <= 3);
    if (!out_valid) begin
      assert (u_props.hidden_cycles <= 2);
      if (u_props.hidden_cycles >= 1) begin
        assert (write_seen_first != read_bin);
      end
      if (u_props.hidden_cycles >= 2) begin
        assert (write_seen_last != read_bin);
      end
    end
    if (u_props.tag_out) begin
      assert (ptr_t'(tag_position - u_props.popped) < u_props.held);
      if (out_valid && tag_position == u_props.popped) begin
        assert (out_data == u_props.tag_data);
      end else begin
        assert (ram[tag_position[PTR_W-2:0]] == u_props.tag_data);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    cover (u_props.tag_here && rvalid && pop);
    cover (u_props.held == ptr_t'(DEPTH + 1));
    cover (u_props.hidden_cycles == 3);
    cover (u_props.written == ptr_t'(2 * DEPTH - 1) && u_props.tag_out);
  end

endmodule

`else

// SIMULATION BINDING
bind wt_cdc_fifo wt_cdc_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .SYNC_STAGES(SYNC_STAGES)
) u_props (
    .wclk(wclk),
    .wrst_n(wrst_n),
    .push(push),
    .wdata(wdata),
    .wfree(wfree),
    .rclk(rclk),
    .rrst_n(rrst_n),
    .rvalid(rvalid),
    .rdata(rdata),
    .pop(pop),
    .write_bin(write_bin),
    .write_gray(write_gray),
    .read_bin(read_bin),
    .read_gray(read_gray),
    .tag_pick(1'b1)
);

`endif

`endif
