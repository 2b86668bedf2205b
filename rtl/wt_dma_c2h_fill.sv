// C2H buffer filling: port beats packed at any byte address and cut into host writes.
module wt_dma_c2h_fill
  import wt_pkg::*;
#(
    parameter type         in_t       = wt_fifo_t,
    parameter type         job_t,
    parameter int unsigned CHAN       = 0,
    parameter int unsigned PORT_WORDS = 64,
    parameter int unsigned SEG_W      = 10
) (
    input logic clk,
    input logic rst_n,

    // SETTINGS
    input wt_link_t        link,
    input logic            run,
    input logic     [15:0] irq_time,
    input logic            tick,

    // RING
    input  logic [ 1:0] state,
    input  logic        active,
    input  logic        graceful,
    input  logic        flush,
    input  logic        halt_event,
    input  logic        chan_stop,
    input  logic        desc_valid,
    input  logic [63:0] desc_addr,
    input  logic [24:0] desc_len,
    input  logic        desc_irq,
    input  logic        desc_bad,
    input  logic [15:0] desc_index,
    output logic        desc_pop,
    output logic        desc_error,
    output logic        port_error,
    output logic        quiet,

    // WRITES
    input  logic              room,            // two words and two jobs free
    input  logic              writes_left,     // jobs, requests or a write-back still to go
    input  logic              drain_requests,  // writes left or descriptor reads outstanding
    output logic [1:0]        push,
    output logic [1:0][255:0] push_data,
    output logic              push_a,
    output logic              push_b,
    output job_t              job_a,
    output job_t              job_b,

    // STREAM
    input  in_t  c2h,
    output logic c2h_ready
);

  localparam bit RECORDS = (CHAN < 2);  // records never span buffers
  localparam int unsigned EVENT_BYTES = 64;
  localparam int unsigned CAPTURE_UNIT = 32;
  localparam logic [1:0] STATE_RUNNING = 2'd1;  // STATUS state field

  // INPUT
  // A beat in the skid carries its byte count and a keep check, so no wide compare follows the
  // port. C2H0 and C2H1 gather 8-byte record beats into 32-byte beats first. C2H2 and C2H3 hold
  // their beats in a FIFO ahead of the skid, so the port takes beats while no buffer is open.
  typedef struct packed {
    logic [255:0] data;
    logic [5:0] bytes;  // 1 to 32
    logic last;
    logic user;
    logic bad;  // keep breaks the port rule
  } in_beat_t;

  in_beat_t [1:0] in_beat;
  in_beat_t in_next;
  logic [1:0] in_count;
  logic in_wptr;
  logic in_rptr;
  logic in_push;
  logic in_pop;
  logic mid_record;
  logic wide_busy;
  logic in_empty;  // nothing held ahead of the buffer step
  logic input_flush;
  in_beat_t beat;

  assign beat = in_beat[in_rptr];

  if (RECORDS) begin : g_records
    wt_dma_gather #(
        .stream_t(in_t)
    ) u_gather (
        .clk(clk),
        .rst_n(rst_n),
        .flush(input_flush),
        .rec(c2h),
        .rec_ready(c2h_ready),
        .in_count(in_count),
        .active(active),
        .graceful(graceful),
        .push(in_push),
        .data(in_next.data),
        .bytes(in_next.bytes),
        .last(in_next.last),
        .user(in_next.user),
        .mid_record(mid_record),
        .busy(wide_busy)
    );

    assign in_next.bad = 1'b0;
    assign in_empty = (in_count == '0);
    assign input_flush = halt_event;
  end else begin : g_port
    localparam int unsigned PORT_CNT_W = $clog2(PORT_WORDS) + 1;

    in_beat_t port_beat;
    logic refused;  // a beat with a bad keep was taken
    logic contiguous;
    logic port_take;
    logic [2:0] port_head_count;
    logic [2:0] port_head_next;
    logic unused_head_next;
    logic [PORT_CNT_W-1:0] port_count;
    in_beat_t [0:0] port_head;
    logic [1:0][$bits(in_beat_t)-1:0] port_push_data;

    // Port
    assign contiguous = ((c2h.keep & (c2h.keep + 32'd1)) == '0);

    always_comb begin
      port_beat.bytes = 6'd0;
      for (int i = 0; i < 32; i++) begin
        if (c2h.keep[i]) begin
          port_beat.bytes = 6'(i + 1);
        end
      end
    end

    assign port_beat.data = c2h.data;
    assign port_beat.last = c2h.last;
    assign port_beat.user = c2h.user;
    assign port_beat.bad = (c2h.keep == '0) || !contiguous || (!c2h.last && (c2h.keep != '1));

    assign c2h_ready = active && !refused && (port_count != PORT_CNT_W'(PORT_WORDS));
    assign port_take = c2h.valid && c2h_ready;

    // The held beats survive a return to idle and go to the buffers of the next run. Only a halt
    // discards them.
    assign input_flush = halt_event;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        refused <= 1'b0;
      end else if (input_flush) begin
        refused <= 1'b0;
      end else if (port_take && port_beat.bad) begin
        refused <= 1'b1;
      end
    end

    // Port FIFO
    assign port_push_data[0] = port_beat;
    assign port_push_data[1] = '0;

    wt_dma_fifo #(
        .DEPTH(PORT_WORDS),
        .WIDTH($bits(in_beat_t)),
        .HEAD_OUT(1)
    ) u_port_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(input_flush),
        .push({1'b0, port_take}),
        .push_data(port_push_data),
        .pop({1'b0, in_push}),
        .head(port_head),
        .head_count(port_head_count),
        .head_next(port_head_next),
        .count(port_count)
    );

    assign in_push = (port_head_count != '0) && (in_count != 2'd2);
    assign unused_head_next = ^port_head_next;
    assign in_next = port_head[0];
    assign in_empty = (in_count == '0) && (port_count == '0);
    assign mid_record = 1'b0;
    assign wide_busy = 1'b0;

    // PORT ASSERTIONS
    a_port_room :
    assert property (@(posedge clk) disable iff (!rst_n) c2h_ready |-> port_count < PORT_CNT_W'(PORT_WORDS))
    else $error("wt_dma_c2h_fill: port ready with a full FIFO");

    // A running port takes every beat while its FIFO has room, whatever the descriptors.
    a_ready_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == STATE_RUNNING) && run && !refused && (port_count < PORT_CNT_W'(PORT_WORDS))
        |-> c2h_ready)
    else $error("wt_dma_c2h_fill: port ready low while its FIFO has room");

    a_ready_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state != STATE_RUNNING) || !run |-> !c2h_ready)
    else $error("wt_dma_c2h_fill: port ready outside a run");

    a_keep_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_take && port_beat.bad && !input_flush |=> refused && !c2h_ready)
    else $error("wt_dma_c2h_fill: port took a beat after a bad keep");

    a_skid_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_head_count != '0) && (in_count == '0) |=> (in_count != '0) || $past(input_flush))
    else $error("wt_dma_c2h_fill: skid left empty with a beat in the port FIFO");
  end

  always_ff @(posedge clk) begin
    if (in_push) begin
      in_beat[in_wptr] <= in_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
      in_wptr  <= 1'b0;
      in_rptr  <= 1'b0;
    end else if (input_flush) begin
      in_count <= '0;
      in_wptr  <= 1'b0;
      in_rptr  <= 1'b0;
    end else begin
      in_count <= in_count + 2'(in_push) - 2'(in_pop);
      in_wptr  <= in_wptr ^ in_push;
      in_rptr  <= in_rptr ^ in_pop;
    end
  end

  // CURRENT BUFFER
  logic buf_valid;
  logic [24:0] buf_len;
  logic [24:0] buf_fill;
  logic [15:0] buf_index;
  logic buf_irq;
  logic [63:0] beat_addr;  // host address of the next byte
  logic [63:0] seg_addr;
  logic [SEG_W-1:0] seg_bytes;
  logic at_boundary;
  logic [255:0] assembly;  // word of beat_addr, bytes below it filled

  logic want_buffer;
  logic buffer_bad;
  logic [SEG_W-1:0] record_bytes;
  logic record_start;
  logic fits;
  logic [24:0] fill_next;
  logic full;
  logic end_by_last;
  logic buffer_end;
  logic [8:0] write_max;
  logic [SEG_W-1:0] block_left;
  logic crossing;
  logic exact;
  logic [63:0] bound;
  logic accept;
  logic close;
  logic too_big;

  // The link setting is registered, because the segment end feeds the buffer step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_max <= 9'd127;
    end else begin
      unique case (link.max_payload)
        3'd0: write_max <= 9'd127;
        3'd1: write_max <= 9'd255;
        default: write_max <= 9'd511;
      endcase
    end
  end

  // C2H2 and C2H3 buffers hold whole 32-byte beats, so no beat spans two buffers.
  assign want_buffer = !buf_valid && desc_valid && (active || (graceful && !in_empty));
  assign buffer_bad = desc_bad || (desc_len[2:0] != 3'd0) || (!RECORDS && (desc_len[4:3] != 2'd0));
  // The next buffer is taken in the cycle that ends the last one, so beats flow on unbroken.
  assign desc_pop = (want_buffer || (accept && buffer_end && desc_valid && active)) && !chan_stop;

  assign record_bytes = (CHAN == 0) ? SEG_W'(EVENT_BYTES)
      : ((beat.data[13:9] == 5'd0) ? SEG_W'(CAPTURE_UNIT) : {beat.data[13:9], 5'd0});
  assign record_start = RECORDS && at_boundary;
  assign fits = (26'(buf_fill) + 26'(record_bytes)) <= 26'(buf_len);
  assign fill_next = buf_fill + 25'(beat.bytes);
  assign full = (fill_next >= buf_len);
  assign end_by_last = !RECORDS && beat.last;
  assign buffer_end = full || end_by_last;

  // A write ends at a block of the write size. Blocks are at least 128 bytes, so a beat meets
  // at most one block end.
  assign block_left = SEG_W'(write_max) + SEG_W'(1) - SEG_W'(beat_addr[8:0] & write_max);
  assign crossing = (SEG_W'(beat.bytes) > block_left);
  assign exact = (SEG_W'(beat.bytes) == block_left);
  assign bound = beat_addr + 64'(block_left);

  // FLUSH TIMER
  // A C2H0 or C2H1 buffer that holds whole records is ended once no beat has come for the
  // channel's IRQ time threshold, so a quiet log still reaches the host.
  logic [15:0] idle_time;
  logic [15:0] idle_limit;
  logic idle_expired;

  assign idle_limit   = (irq_time == 16'd0) ? 16'd1 : irq_time;
  assign idle_expired = (idle_time >= idle_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_time <= '0;
    end else if (flush || accept || !buf_valid || (buf_fill == '0) || (in_count != '0)
        || wide_busy) begin
      idle_time <= '0;
    end else if (tick && !idle_expired) begin
      idle_time <= idle_time + 16'd1;
    end
  end

  // One of three steps a cycle: take a beat, end the buffer before a record that does not fit,
  // or end it because RUN was cleared or the log went quiet. A port beat with a bad keep is
  // taken and halts the channel, but not while it is idle, since it must still be held for the
  // next run. The halt waits for the writes queued ahead of it, because beats held in the port
  // FIFO can end buffers just before it and those must still be written back.
  assign port_error = !RECORDS && (in_count != '0) && beat.bad && !chan_stop && (active || graceful)
      && !writes_left;
  assign accept = buf_valid && (in_count != '0) && !beat.bad && (!record_start || fits) && room
      && !chan_stop;
  assign too_big = buf_valid && (in_count != '0) && record_start && !fits && (buf_fill == '0)
      && !chan_stop;
  assign close = buf_valid && room && !chan_stop && (buf_fill != '0) && (
      ((in_count != '0) && record_start && !fits)
      || (graceful && in_empty && (!RECORDS || !mid_record))
      || (RECORDS && idle_expired && (in_count == '0) && !mid_record));
  assign in_pop = accept || port_error;
  assign desc_error = (desc_pop && buffer_bad) || too_big;

  // PACKING
  // The FIFO holds the buffer in host address order, 32-byte aligned, so a beat is shifted by
  // the low address bits and meets the word already begun.
  logic [4:0] pos;
  logic [511:0] rotated;
  logic [255:0] merged;
  logic [5:0] pos_end;
  logic complete;

  assign pos = beat_addr[4:0];
  assign rotated = {256'd0, beat.data} << {pos, 3'b000};
  assign pos_end = 6'(pos) + beat.bytes;
  assign complete = (pos_end >= 6'd32);

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      merged[8*i+:8] = (5'(i) < pos) ? assembly[8*i+:8] : rotated[8*i+:8];
    end
    push = 2'd0;
    push_data[0] = merged;
    push_data[1] = rotated[511:256];
    if (accept) begin
      push = 2'(complete || buffer_end) + 2'(complete && buffer_end && (pos_end != 6'd32));
    end else if (close && (pos != 5'd0)) begin
      push = 2'd1;
      push_data[0] = assembly;
    end
  end

  // JOBS
  // A beat that crosses a block end and ends its buffer gives two jobs.
  always_comb begin
    job_a = '0;
    job_a.addr = seg_addr;
    job_a.index = buf_index;
    job_a.irq = buf_irq;
    job_a.filled = accept ? fill_next : buf_fill;
    job_a.eop = accept && end_by_last;
    job_a.user = accept && end_by_last && beat.user;
    if (!accept) begin
      job_a.bytes  = seg_bytes;
      job_a.status = 1'b1;
    end else if (crossing) begin
      job_a.bytes  = seg_bytes + block_left;
      job_a.status = 1'b0;
    end else begin
      job_a.bytes  = seg_bytes + SEG_W'(beat.bytes);
      job_a.status = buffer_end;
    end
    job_b = job_a;
    job_b.addr = bound;
    job_b.bytes = SEG_W'(beat.bytes) - block_left;
    job_b.status = 1'b1;
  end

  assign push_a = (accept && (crossing || exact || buffer_end)) || close;
  assign push_b = accept && crossing && buffer_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid <= 1'b0;
      buf_len <= '0;
      buf_fill <= '0;
      buf_index <= '0;
      buf_irq <= 1'b0;
      beat_addr <= '0;
      seg_addr <= '0;
      seg_bytes <= '0;
      at_boundary <= 1'b1;
      assembly <= '0;
    end else if (flush) begin
      buf_valid <= 1'b0;
      seg_bytes <= '0;
      at_boundary <= 1'b1;
      assembly <= '0;
    end else begin
      if (accept) begin
        at_boundary <= beat.last;
      end
      if (desc_pop && !buffer_bad) begin
        buf_valid <= 1'b1;
        buf_len   <= desc_len;
        buf_fill  <= '0;
        buf_index <= desc_index;
        buf_irq   <= desc_irq;
        beat_addr <= desc_addr;
        seg_addr  <= desc_addr;
        seg_bytes <= '0;
        assembly  <= '0;
      end else if (accept) begin
        buf_fill  <= fill_next;
        beat_addr <= beat_addr + 64'(beat.bytes);
        if (buffer_end) begin
          buf_valid <= 1'b0;
          seg_bytes <= '0;
        end else if (crossing) begin
          seg_addr  <= bound;
          seg_bytes <= SEG_W'(beat.bytes) - block_left;
        end else if (exact) begin
          seg_addr  <= bound;
          seg_bytes <= '0;
        end else begin
          seg_bytes <= seg_bytes + SEG_W'(beat.bytes);
        end
        assembly <= complete ? rotated[511:256] : merged;
      end else if (close) begin
        buf_valid <= 1'b0;
        seg_bytes <= '0;
        assembly  <= '0;
      end
    end
  end

  // DRAIN
  // Beats that no fetched buffer can take stay held for the next run, a bad beat among them. A
  // bad beat already at the buffer step halts the channel instead.
  logic keep_held;

  assign keep_held = !buf_valid && !desc_valid && !((in_count != '0) && beat.bad);
  assign quiet = (keep_held || (in_empty && !wide_busy)) && (!buf_valid || (buf_fill == '0))
      && !drain_requests;

  // ASSERTIONS
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2)
  else $error("wt_dma_c2h_fill: input skid overflow");

  a_keep_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !beat.bad)
  else $error("wt_dma_c2h_fill: beat with a bad keep written to a buffer");

  a_partial_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !RECORDS && !buffer_end |-> beat.bytes == 6'd32)
  else $error("wt_dma_c2h_fill: partial beat inside a buffer");

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && close))
  else $error("wt_dma_c2h_fill: beat taken and buffer closed in one cycle");

  // The source holds a beat until it is taken, in every state of the channel.
  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2h.valid && !c2h_ready |=> c2h.valid && $stable(
      c2h
  ))
  else $error("wt_dma_c2h_fill: source beat changed or withdrawn before it was taken");

  // Words and jobs leave only with room for them, and the second job of a beat follows the first.
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) (push != '0) || push_a |-> room && !chan_stop)
  else $error("wt_dma_c2h_fill: word or job pushed without room");

  a_job_pair :
  assert property (@(posedge clk) disable iff (!rst_n) push_b |-> push_a && accept)
  else $error("wt_dma_c2h_fill: second job of a beat pushed alone");

  // The skid drains into a buffer with room in one cycle, also at a buffer end when the next
  // descriptor is fetched.
  if (!RECORDS) begin : g_assert_port
    a_skid_flow :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && buf_valid && room && (in_count != '0) && !beat.bad |-> accept)
    else $error("wt_dma_c2h_fill: beat held back while its buffer and FIFO have room");

    a_buffer_flow :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && accept && buffer_end && desc_valid && !buffer_bad |=> buf_valid)
    else $error("wt_dma_c2h_fill: gap between buffers with the next descriptor fetched");
  end

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid |-> buf_fill <= buf_len)
  else $error("wt_dma_c2h_fill: buffer overfilled");

  // RUN cleared: once no request is left and no held beat can reach an open or fetched buffer,
  // the channel leaves draining in the next cycle, whatever the beats still held.
  logic drain_work;

  assign drain_work = drain_requests || (buf_valid && ((buf_fill != '0) || !in_empty || wide_busy))
      || (desc_valid && (!in_empty || wide_busy));

  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n) graceful && !drain_work |=> !graceful)
  else $error("wt_dma_c2h_fill: channel still draining with nothing left to do");

  c_drain_held :
  cover property (@(posedge clk) disable iff (!rst_n) graceful && !drain_work && !in_empty);

endmodule
