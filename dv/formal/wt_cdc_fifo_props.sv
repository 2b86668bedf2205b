// Ordering, capacity and pointer properties of the asynchronous FIFO.
`ifdef WT_FORMAL_TAPS

// FORMAL TAPS
// Read with the unit, whose own implications the proof front end cannot take. The half resets
// and the clears come from the harness, which stands for the reset handshake.
module wt_cdc_fifo_taps #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic wclk,
    input logic rclk,
    input logic wrst_n,
    input logic wclear,
    input logic rrst_n,
    input logic rclear,
    input logic push,
    input logic [WIDTH-1:0] wdata,
    input logic pop,
    output logic [PTR_W-1:0] wfree,
    output logic rvalid,
    output logic [WIDTH-1:0] rdata,
    output logic [PTR_W-1:0] write_bin,
    output logic [PTR_W-1:0] write_gray,
    output logic written,
    output logic [PTR_W-1:0] read_bin,
    output logic [PTR_W-1:0] read_gray,
    output logic [SYNC_STAGES-1:0][PTR_W-1:0] read_sync,  // read pointer in the write domain
    output logic [SYNC_STAGES-1:0][PTR_W-1:0] write_sync,  // write pointer in the read domain
    output logic out_valid,
    output logic out_fresh,
    output logic [WIDTH-1:0] out_hold,
    output logic [WIDTH-1:0] ram_rdata,
    output logic [DEPTH-1:0][WIDTH-1:0] ram
);

  wt_cdc_fifo #(
      .data_t(logic [WIDTH-1:0]),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wclk(wclk),
      .wrst_n(wrst_n),
      .wclear(wclear),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .rclear(rclear),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop)
  );

  assign write_bin = u_fifo.write_bin;
  assign write_gray = u_fifo.write_gray;
  assign written = u_fifo.written;
  assign read_bin = u_fifo.read_bin;
  assign read_gray = u_fifo.read_gray;
  assign read_sync = u_fifo.u_read_ptr_sync.chain;
  assign write_sync = u_fifo.u_write_ptr_sync.chain;
  assign out_valid = u_fifo.out_valid;
  assign out_fresh = u_fifo.out_fresh;
  assign out_hold = u_fifo.out_hold;
  assign ram_rdata = u_fifo.ram_rdata;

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
    input logic             wclear,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic [PTR_W-1:0] wfree,
    input logic             rclk,
    input logic             rrst_n,
    input logic             rclear,
    input logic             rvalid,
    input logic [WIDTH-1:0] rdata,
    input logic             pop,
    input logic [PTR_W-1:0] write_bin,
    input logic [PTR_W-1:0] write_gray,
    input logic             written,
    input logic [PTR_W-1:0] read_bin,
    input logic [PTR_W-1:0] read_gray,
    input logic             tag_pick     // tag the next accepted write while no tag is out
);

  // Counts wrap at the pointer width, which still tells apart the DEPTH + 1 entries held.
  localparam int unsigned COUNT_W = PTR_W;
  localparam int unsigned VISIBLE_BOUND = SYNC_STAGES + 1;  // read clocks, publish to rvalid

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] value);
    logic [PTR_W-1:0] result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // TRANSFER COUNTS
  // The counts follow the pointers: they hold through a reset of their half and restart at
  // the clear of the handshake, so a half may run on against the other half's frozen pointer.
  logic accept_write;
  logic accept_read;
  count_t written_count;
  count_t popped;
  count_t held;
  logic [PTR_W-1:0] published;  // entries the read half may see
  logic [PTR_W-1:0] read_published;  // entries the write half may overwrite
  logic [PTR_W-1:0] ram_used;
  logic [PTR_W-1:0] read_room;  // published entries the read half has not read

  assign accept_write = push && (wfree != '0);
  assign accept_read = pop && rvalid;
  assign held = written_count - popped;
  assign published = from_gray(write_gray);
  assign read_published = from_gray(read_gray);
  assign ram_used = write_bin - read_published;
  assign read_room = published - read_bin;

  always_ff @(posedge wclk) begin
    if (wclear) begin
      written_count <= '0;
    end else if (accept_write) begin
      written_count <= written_count + 1'b1;
    end
  end

  always_ff @(posedge rclk) begin
    if (rclear) begin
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

  always_ff @(posedge wclk) begin
    if (wclear) begin
      tag_taken <= 1'b0;
      tag_position <= '0;
      tag_data <= '0;
    end else if (accept_write && tag_pick && !tag_out) begin
      tag_taken <= !tag_taken;
      tag_position <= written_count;
      tag_data <= wdata;
    end
  end

  always_ff @(posedge rclk) begin
    if (rclear) begin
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
    end else if (rvalid || (published == popped)) begin
      hidden_cycles <= '0;
    end else if (hidden_cycles != '1) begin
      hidden_cycles <= hidden_cycles + 1'b1;
    end
  end

  // POINTER HISTORY
  // A half's pointer is cleared while the half is in reset, so a step is checked only from the
  // second clock edge out of reset on.
  logic [PTR_W-1:0] write_gray_last;
  logic [PTR_W-1:0] read_gray_last;
  logic write_ran;
  logic read_ran;

  always_ff @(posedge wclk) begin
    write_gray_last <= write_gray;
    write_ran <= wrst_n;
  end

  always_ff @(posedge rclk) begin
    read_gray_last <= read_gray;
    read_ran <= rrst_n;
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
  assert property (@(posedge rclk) disable iff (!rrst_n) !rvalid || published != popped)
  else $error("wt_cdc_fifo_props: entry presented that was never written");

  a_ram_read :
  assert property (@(posedge rclk) disable iff (!rrst_n) 32'(read_room) <= DEPTH)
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
  assert property (@(posedge wclk) disable iff (!wrst_n) write_gray == to_gray(
      write_bin - PTR_W'(written)
  ))
  else $error("wt_cdc_fifo_props: write pointer not gray");

  a_read_gray :
  assert property (@(posedge rclk) disable iff (!rrst_n) read_gray == to_gray(read_bin))
  else $error("wt_cdc_fifo_props: read pointer not gray");

  a_write_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) !write_ran || $countones(
      write_gray ^ write_gray_last
  ) <= 1)
  else $error("wt_cdc_fifo_props: write pointer changed more than one bit");

  a_read_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) !read_ran || $countones(
      read_gray ^ read_gray_last
  ) <= 1)
  else $error("wt_cdc_fifo_props: read pointer changed more than one bit");

endmodule

`ifdef WT_FORMAL

// FORMAL HARNESS
// Both halves start in reset. Each clears its pointer on its own clock, and both leave reset
// once both have cleared, as the reset handshake orders them; resets that come later are
// proved in the handshake's own proof.
module wt_cdc_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic             wclk,
    input logic             rclk,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop,
    input logic             tag_pick
);

  logic [PTR_W-1:0] wfree;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic [PTR_W-1:0] write_bin;
  logic [PTR_W-1:0] write_gray;
  logic written;
  logic [PTR_W-1:0] read_bin;
  logic [PTR_W-1:0] read_gray;
  logic [SYNC_STAGES-1:0][PTR_W-1:0] read_sync;
  logic [SYNC_STAGES-1:0][PTR_W-1:0] write_sync;
  logic out_valid;
  logic out_fresh;
  logic [WIDTH-1:0] out_hold;
  logic [WIDTH-1:0] ram_rdata;
  logic [DEPTH-1:0][WIDTH-1:0] ram;

  // START-UP
  logic write_cleared = 1'b0;
  logic read_cleared = 1'b0;
  logic wrst_n = 1'b0;
  logic rrst_n = 1'b0;
  logic wclear;
  logic rclear;

  assign wclear = !wrst_n;
  assign rclear = !rrst_n;

  always_ff @(posedge wclk) begin
    write_cleared <= 1'b1;
    wrst_n <= wrst_n || (write_cleared && read_cleared);
  end

  always_ff @(posedge rclk) begin
    read_cleared <= 1'b1;
    rrst_n <= rrst_n || (write_cleared && read_cleared);
  end

  wt_cdc_fifo_taps u_taps (
      .wclk(wclk),
      .rclk(rclk),
      .wrst_n(wrst_n),
      .wclear(wclear),
      .rrst_n(rrst_n),
      .rclear(rclear),
      .push(push),
      .wdata(wdata),
      .pop(pop),
      .wfree(wfree),
      .rvalid(rvalid),
      .rdata(rdata),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .written(written),
      .read_bin(read_bin),
      .read_gray(read_gray),
      .read_sync(read_sync),
      .write_sync(write_sync),
      .out_valid(out_valid),
      .out_fresh(out_fresh),
      .out_hold(out_hold),
      .ram_rdata(ram_rdata),
      .ram(ram)
  );

  wt_cdc_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_props (
      .wclk(wclk),
      .wrst_n(wrst_n),
      .wclear(wclear),
      .push(push),
      .wdata(wdata),
      .wfree(wfree),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .rclear(rclear),
      .rvalid(rvalid),
      .rdata(rdata),
      .pop(pop),
      .write_bin(write_bin),
      .write_gray(write_gray),
      .written(written),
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

  ptr_t published;
  ptr_t read_seen_first;
  ptr_t read_seen_last;
  ptr_t write_seen_first;
  ptr_t write_seen_last;
  ptr_t tag_position;
  logic [WIDTH-1:0] out_data;

  assign published = ptr_t'(write_bin - ptr_t'(written));
  assign read_seen_first = from_gray(read_sync[0]);
  assign read_seen_last = from_gray(read_sync[SYNC_STAGES-1]);
  assign write_seen_first = from_gray(write_sync[0]);
  assign write_seen_last = from_gray(write_sync[SYNC_STAGES-1]);
  assign tag_position = u_props.tag_position;
  assign out_data = out_fresh ? ram_rdata : out_hold;

  always_comb begin
    // start-up order
    assert (wrst_n || (write_bin == '0 && !written));
    assert (rrst_n || (read_bin == '0 && !out_valid && !out_fresh));
    assert (!wrst_n || (write_cleared && read_cleared));
    assert (!rrst_n || (write_cleared && read_cleared));
    if (!write_cleared) begin
      assert (!wrst_n && !rrst_n);
    end
    if (!read_cleared) begin
      assert (!wrst_n && !rrst_n);
    end
    if (write_cleared) begin
      assert (u_props.written_count == write_bin);
      assert (write_gray == (published ^ (published >> 1)));
      assert (!u_props.tag_taken || wrst_n);
    end
    if (wrst_n) begin
      assert (ptr_t'(published - from_gray(u_props.write_gray_last)) <= 1);
    end
    if (read_cleared) begin
      assert (read_bin == ptr_t'(u_props.popped + ptr_t'(out_valid)));
      assert (read_gray == (read_bin ^ (read_bin >> 1)));
      assert (!u_props.tag_returned || rrst_n);
    end
    if (rrst_n) begin
      assert (ptr_t'(read_bin - from_gray(u_props.read_gray_last)) <= 1);
    end
    if (write_cleared && !wrst_n) begin
      assert (u_props.written_count == '0 && write_gray == '0);
    end
    if (read_cleared && !wrst_n) begin
      assert (u_props.popped == '0 && read_gray == '0 && !u_props.tag_returned);
    end
    if (read_cleared && !rrst_n) begin
      assert (u_props.popped == '0 && read_gray == '0);
    end
    if (!wrst_n) begin
      assert (read_sync == '0);
    end
    if (!rrst_n) begin
      assert (write_sync == '0);
    end
    // running
    if (write_cleared && read_cleared) begin
      assert (ptr_t'(read_seen_first - read_seen_last) <= ptr_t'(read_bin - read_seen_last));
      assert (ptr_t'(read_bin - read_seen_last) <= ptr_t'(published - read_seen_last));
      assert (ptr_t'(published - read_seen_last) <= ptr_t'(write_bin - read_seen_last));
      assert (32'(ptr_t'(write_bin - read_seen_last)) <= DEPTH);
      assert (32'(ptr_t'(published - read_bin)) <= DEPTH);
      assert (ptr_t'(write_seen_last - read_bin) <= ptr_t'(write_seen_first - read_bin));
      assert (ptr_t'(write_seen_first - read_bin) <= ptr_t'(published - read_bin));
      assert (!out_fresh || out_valid);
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
  end

  // REACHABILITY
  always_comb begin
    cover (u_props.tag_here && rvalid && pop);
    cover (u_props.held == ptr_t'(DEPTH + 1));
    cover (u_props.hidden_cycles == 3);
    cover (u_props.written_count == ptr_t'(2 * DEPTH - 1) && u_props.tag_out);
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
    .wclear(wclear),
    .push(push),
    .wdata(wdata),
    .wfree(wfree),
    .rclk(rclk),
    .rrst_n(rrst_n),
    .rclear(rclear),
    .rvalid(rvalid),
    .rdata(rdata),
    .pop(pop),
    .write_bin(write_bin),
    .write_gray(write_gray),
    .written(written),
    .read_bin(read_bin),
    .read_gray(read_gray),
    .tag_pick(1'b1)
);

`endif

`endif
