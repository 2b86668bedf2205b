// Card-to-host DMA channel: buffer filling at any byte address, data writes and status write-back.
module wt_dma_c2h
  import wt_pkg::*;
#(
    parameter type         in_t       = wt_fifo_t,  // wt_stream_t for the record channels
    parameter int unsigned CHAN       = 0,          // C2H index, 0 event log, 1 capture
    parameter int unsigned FIFO_WORDS = 64,         // 32-byte words awaiting their write
    parameter int unsigned PORT_WORDS = 64,         // port beats awaiting a buffer, C2H2 and C2H3
    parameter int unsigned JOB_DEPTH  = 8,          // queued writes
    parameter int unsigned DESC_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // SETTINGS
    input wt_link_t        link,
    input logic     [63:0] ring_base,
    input logic     [ 3:0] ring_size,
    input logic     [15:0] tail,
    input logic            run,
    input logic            abort_cmd,
    input logic            clear_cmd,
    input logic            wb_en,
    input logic     [63:0] wb_addr,
    input logic            head_we,
    input logic     [15:0] head_wdata,
    input logic     [15:0] irq_time,    // microseconds, also the flush time of C2H0 and C2H1
    input logic            tick,        // one cycle a microsecond

    // STATUS
    output logic          [15:0] head,
    output logic          [ 1:0] state,
    output wt_dma_cause_e        cause,
    output logic          [ 1:0] irq_events,

    // ENGINE
    output wt_dma_rd_req_t  rd_req,
    input  logic            rd_grant,
    input  wt_dma_rd_data_t rd_data,
    output wt_dma_wr_req_t  wr_req,
    input  logic            wr_grant,
    output wt_dma_wr_beat_t wr_beat,
    input  logic            wr_pop,
    output logic            chan_stop,
    input  wt_dma_err_t     chan_err,
    input  logic            chan_drained,

    // STREAM
    input  in_t  c2h,
    output logic c2h_ready
);

  localparam int unsigned ENGINE_CHAN = CHAN + 4;
  localparam bit RECORDS = (CHAN < 2);  // records never span buffers
  localparam int unsigned EVENT_BYTES = 64;
  localparam int unsigned CAPTURE_UNIT = 32;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_WORDS);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned JOB_CNT_W = JOB_PTR_W + 1;
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned SEG_W = 10;  // write length, up to 512 bytes
  localparam logic [1:0] STATE_RUNNING = 2'd1;  // STATUS state field

  // Write kinds
  typedef enum logic [1:0] {
    KIND_DATA   = 2'd0,
    KIND_STATUS = 2'd1,
    KIND_HEAD   = 2'd2
  } write_kind_e;

  // RING
  logic fetch_valid;
  logic [63:0] fetch_addr;
  logic [WT_DMA_READ_W-1:0] fetch_bytes;
  logic fetch_take;
  logic desc_beat;
  logic desc_valid;
  logic [63:0] desc_addr;
  logic [24:0] desc_len;
  logic desc_irq;
  logic desc_eop;
  logic desc_bad;
  logic [15:0] desc_index;
  logic desc_pop;
  logic desc_error;
  logic desc_done;
  logic quiet;
  logic busy_write;
  logic active;
  logic graceful;
  logic flush;
  logic halt_event;
  logic port_error;

  wt_dma_ring #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .tail(tail),
      .run(run),
      .abort_cmd(abort_cmd),
      .clear_cmd(clear_cmd),
      .head_we(head_we),
      .head_wdata(head_wdata),
      .head(head),
      .state(state),
      .cause(cause),
      .halt_event(halt_event),
      .engine_err(chan_err),
      .engine_drained(chan_drained),
      .stop(chan_stop),
      .fetch_valid(fetch_valid),
      .fetch_addr(fetch_addr),
      .fetch_bytes(fetch_bytes),
      .fetch_take(fetch_take),
      .desc_beat(desc_beat),
      .rd_data(rd_data),
      .desc_valid(desc_valid),
      .desc_addr(desc_addr),
      .desc_len(desc_len),
      .desc_irq(desc_irq),
      .desc_eop(desc_eop),
      .desc_bad(desc_bad),
      .desc_index(desc_index),
      .desc_pop(desc_pop),
      .desc_error(desc_error),
      .port_error(port_error),
      .desc_done(desc_done),
      .quiet(quiet),
      .busy_write(busy_write),
      .active(active),
      .graceful(graceful),
      .flush(flush)
  );

  logic mine;
  assign mine = rd_data.valid && (rd_data.chan == WT_DMA_CHAN_W'(ENGINE_CHAN));
  assign desc_beat = mine && rd_data.desc;

  // DESCRIPTOR FETCH
  logic [OUTSTANDING_W-1:0] outstanding;

  assign fetch_take = !rd_req.valid && !chan_stop && !flush && fetch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req <= '0;
      outstanding <= '0;
    end else if (flush) begin
      rd_req <= '0;
      outstanding <= '0;
    end else begin
      if (rd_req.valid && rd_grant) begin
        rd_req.valid <= 1'b0;
      end else if (chan_stop) begin
        rd_req.valid <= 1'b0;
      end else if (fetch_take) begin
        rd_req.valid <= 1'b1;
        rd_req.addr  <= fetch_addr;
        rd_req.bytes <= fetch_bytes;
        rd_req.desc  <= 1'b1;
      end
      outstanding <= outstanding + OUTSTANDING_W'(rd_req.valid && rd_grant)
          - OUTSTANDING_W'(mine && rd_data.last);
    end
  end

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

    // ASSERTIONS
    a_port_room :
    assert property (@(posedge clk) disable iff (!rst_n) c2h_ready |-> port_count < PORT_CNT_W'(PORT_WORDS))
    else $error("wt_dma_c2h: port ready with a full FIFO");

    // A running port takes every beat while its FIFO has room, whatever the descriptors.
    a_ready_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state == STATE_RUNNING) && run && !refused && (port_count < PORT_CNT_W'(PORT_WORDS))
        |-> c2h_ready)
    else $error("wt_dma_c2h: port ready low while its FIFO has room");

    a_ready_stopped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state != STATE_RUNNING) || !run |-> !c2h_ready)
    else $error("wt_dma_c2h: port ready outside a run");

    a_keep_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_take && port_beat.bad && !input_flush |=> refused && !c2h_ready)
    else $error("wt_dma_c2h: port took a beat after a bad keep");

    a_skid_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_head_count != '0) && (in_count == '0) |=> (in_count != '0) || $past(input_flush))
    else $error("wt_dma_c2h: skid left empty with a beat in the port FIFO");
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

  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [JOB_CNT_W-1:0] job_count;
  logic room;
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
  assign room = (32'(fifo_count) + 2 <= FIFO_WORDS) && (32'(job_count) + 2 <= JOB_DEPTH);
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
  logic writes_left;  // a queued job, a request or its beats, or a head write-back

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
  logic [1:0] push;
  logic [1:0][255:0] push_data;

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
  // A job is a data write, a status write-back, or both. A beat that crosses a block end
  // and ends its buffer gives two jobs.
  typedef struct packed {
    logic [63:0] addr;
    logic [SEG_W-1:0] bytes;  // data bytes, 0 for a status write-back alone
    logic status;
    logic [15:0] index;
    logic [24:0] filled;
    logic eop;
    logic user;
    logic irq;
  } job_t;

  job_t job_a;
  job_t job_b;
  logic push_a;
  logic push_b;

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

  // JOB QUEUE
  job_t [JOB_DEPTH-1:0] job_q;
  job_t job;
  logic [JOB_PTR_W-1:0] job_wptr;
  logic [JOB_PTR_W-1:0] job_rptr;
  logic job_pop;

  assign job = job_q[job_rptr];

  always_ff @(posedge clk) begin
    if (push_a) begin
      job_q[job_wptr] <= job_a;
    end
    if (push_b) begin
      job_q[job_wptr+JOB_PTR_W'(1)] <= job_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wptr  <= '0;
      job_rptr  <= '0;
      job_count <= '0;
    end else if (flush) begin
      job_wptr  <= '0;
      job_rptr  <= '0;
      job_count <= '0;
    end else begin
      job_wptr  <= job_wptr + JOB_PTR_W'(push_a) + JOB_PTR_W'(push_b);
      job_rptr  <= job_rptr + JOB_PTR_W'(job_pop);
      job_count <= job_count + JOB_CNT_W'(push_a) + JOB_CNT_W'(push_b) - JOB_CNT_W'(job_pop);
    end
  end

  // DATA FIFO
  logic [1:0][255:0] fifo_head;
  logic [2:0] head_count;
  logic [2:0] head_next;
  logic [1:0] fifo_pop;

  wt_dma_fifo #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(256)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(push),
      .push_data(push_data),
      .pop(fifo_pop),
      .head(fifo_head),
      .head_count(head_count),
      .head_next(head_next),
      .count(fifo_count)
  );

  // WRITE REQUESTS
  // RQ carries payload dword 0 in lane 0, so the first write of a buffer that starts inside a
  // 32-byte word is shifted down by whole dwords, taking two FIFO words a beat.
  write_kind_e wr_kind;
  logic [5:0] beats_left;
  logic [5:0] words_left;
  logic [10:0] dwords_left;
  logic [2:0] lane;
  logic [63:0] wr_payload;
  logic wr_irq;
  logic granted;
  logic wb_pending;
  logic job_phase;  // data of the head job is issued, its status write-back follows
  logic has_data;
  logic load_head;
  logic load_job;
  logic [SEG_W:0] job_span;
  logic [5:0] head_words;
  logic [10:0] head_dwords;
  logic [1:0] end_byte;
  logic [3:0] first_be;
  logic [3:0] last_be;
  logic job_ready;
  logic wr_idle;
  logic last_pop;
  logic [2:0] held_words;
  logic status_granted;
  logic [255:0] pair;
  logic [1:0] word_need;

  assign has_data = (job.bytes != '0) && !job_phase;
  assign job_span = (SEG_W + 1)'(job.addr[1:0]) + (SEG_W + 1)'(job.bytes);
  assign head_words = 6'(((SEG_W + 1)'(job.addr[4:0]) + (SEG_W + 1)'(job.bytes) + 11'd31) >> 5);
  assign head_dwords = 11'((job_span + 11'd3) >> 2);
  assign end_byte = 2'(job_span - 11'd1);

  always_comb begin
    first_be = 4'b1111 << job.addr[1:0];
    last_be  = 4'b1111 >> (2'd3 - end_byte);
    if (head_dwords == 11'd1) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
  end

  // The next request is loaded in the cycle of the last beat, so the engine can grant it in the
  // cycle after. Its first beat then needs its own words behind those the last beat takes.
  assign last_pop = wr_pop && (beats_left == 6'd1);
  assign held_words = ((beats_left != '0) && (wr_kind == KIND_DATA)) ? 3'(words_left) : 3'd0;
  assign job_ready = (job_count != '0)
      && (!has_data || (head_next >= held_words + ((head_words > 6'd1) ? 3'd2 : 3'd1)));
  assign wr_idle = !wr_req.valid && ((beats_left == '0) || last_pop) && !chan_stop && !flush;
  assign load_head = wr_idle && wb_pending;
  assign load_job = wr_idle && !wb_pending && job_ready;
  assign job_pop = load_job && !(has_data && job.status);
  assign status_granted = wr_req.valid && wr_grant && (wr_kind == KIND_STATUS);
  assign desc_done = status_granted;
  assign word_need = (beats_left == 6'd1) ? 2'(words_left) : ((lane != 3'd0) ? 2'd2 : 2'd1);
  assign fifo_pop = (wr_pop && (wr_kind == KIND_DATA)) ? ((beats_left == 6'd1) ? 2'(words_left) : 2'd1)
      : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req <= '0;
      wr_kind <= KIND_DATA;
      beats_left <= '0;
      words_left <= '0;
      dwords_left <= '0;
      lane <= '0;
      wr_payload <= '0;
      wr_irq <= 1'b0;
      granted <= 1'b0;
      wb_pending <= 1'b0;
      job_phase <= 1'b0;
    end else if (flush) begin
      wr_req.valid <= 1'b0;
      beats_left <= '0;
      granted <= 1'b0;
      wb_pending <= 1'b0;
      job_phase <= 1'b0;
    end else begin
      wb_pending <= (wb_pending && !load_head) || (status_granted && wb_en);
      if (last_pop) begin
        granted <= 1'b0;
      end

      if (wr_req.valid && wr_grant) begin
        wr_req.valid <= 1'b0;
        granted <= !last_pop;
      end else if (wr_req.valid && chan_stop) begin
        wr_req.valid <= 1'b0;
        beats_left   <= '0;
      end else if (load_head) begin
        wr_req.valid <= 1'b1;
        wr_req.addr <= {wb_addr[63:3], 3'b000};
        wr_req.dwords <= 11'd2;
        wr_req.first_be <= 4'hf;
        wr_req.last_be <= 4'hf;
        wr_kind <= KIND_HEAD;
        wr_payload <= {48'd0, head};
        wr_irq <= 1'b0;
      end else if (load_job) begin
        wr_req.valid <= 1'b1;
        if (has_data) begin
          wr_req.addr <= {job.addr[63:2], 2'b00};
          wr_req.dwords <= head_dwords;
          wr_req.first_be <= first_be;
          wr_req.last_be <= last_be;
          wr_kind <= KIND_DATA;
          wr_irq <= 1'b0;
          lane <= job.addr[4:2];
          job_phase <= job.status;
        end else begin
          wr_req.addr <= ring_base + {44'd0, job.index, 4'd8};
          wr_req.dwords <= 11'd2;
          wr_req.first_be <= 4'hf;
          wr_req.last_be <= 4'hf;
          wr_kind <= KIND_STATUS;
          wr_irq <= job.irq;
          wr_payload <= {29'd0, job.user, job.eop, 1'b1, 7'd0, job.filled};
          job_phase <= 1'b0;
        end
      end

      if (load_head || (load_job && !has_data)) begin
        beats_left  <= 6'd1;
        dwords_left <= 11'd2;
      end else if (load_job) begin
        beats_left  <= 6'((head_dwords + 11'd7) >> 3);
        words_left  <= head_words;
        dwords_left <= head_dwords;
      end else if (wr_pop) begin
        beats_left  <= beats_left - 6'd1;
        words_left  <= words_left - 6'd1;
        dwords_left <= (dwords_left > 11'd8) ? (dwords_left - 11'd8) : 11'd0;
      end
    end
  end

  assign pair = 256'({fifo_head[1], fifo_head[0]} >> {lane, 5'd0});

  always_comb begin
    if (wr_kind == KIND_DATA) begin
      wr_beat.data = pair;
      wr_beat.dw_keep = (dwords_left >= 11'd8) ? 8'hff : 8'((9'd1 << dwords_left[2:0]) - 9'd1);
    end else begin
      wr_beat.data = {192'd0, wr_payload};
      wr_beat.dw_keep = 8'b0000_0011;
    end
  end

  // Registers only, because the flush that follows fans out widely.
  assign busy_write = granted || wr_req.valid;

  // DRAIN
  // Beats that no fetched buffer can take stay held for the next run, a bad beat among them. A
  // bad beat already at the buffer step halts the channel instead.
  logic keep_held;
  logic drain_requests;

  assign keep_held = !buf_valid && !desc_valid && !((in_count != '0) && beat.bad);
  assign writes_left = (job_count != '0) || wr_req.valid || (beats_left != '0) || wb_pending;
  assign drain_requests = writes_left || (outstanding != '0) || rd_req.valid;
  assign quiet = (keep_held || (in_empty && !wide_busy)) && (!buf_valid || (buf_fill == '0))
      && !drain_requests;

  // INTERRUPT EVENTS
  wt_dma_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .done(status_granted && wr_irq),
      .wb_en(wb_en),
      .wb_load(load_head),
      .wb_grant(wr_req.valid && wr_grant && (wr_kind == KIND_HEAD)),
      .halt_event(halt_event),
      .irq_events(irq_events)
  );

  // ASSERTIONS
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid && !rd_grant && !chan_stop && !flush |=> rd_req.valid && $stable(
      rd_req
  ))
  else $error("wt_dma_c2h: read request changed before its grant");

  a_rd_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req.valid)
  else $error("wt_dma_c2h: grant without a read request");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid && !wr_grant && !chan_stop && !flush |=> wr_req.valid && $stable(
      wr_req
  ))
  else $error("wt_dma_c2h: write request changed before its grant");

  a_wr_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req.valid)
  else $error("wt_dma_c2h: grant without a write request");

  a_wr_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pop |-> beats_left != '0)
  else $error("wt_dma_c2h: write beat popped beyond its request");

  a_wr_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_pop && (wr_kind == KIND_DATA) |-> head_count >= 3'(word_need))
  else $error("wt_dma_c2h: write beat popped before its data was ready");

  a_wr_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid |-> (32'(wr_req.addr[11:0]) + 32'(wr_req.dwords) * 4 <= 4096))
  else $error("wt_dma_c2h: write crosses a 4 KB boundary");

  a_wr_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid |-> (32'(wr_req.dwords) * 4 <= (128 << link.max_payload)) && (wr_req.dwords != '0))
  else $error("wt_dma_c2h: write above the max payload");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(job_count) + 32'(push_a) + 32'(push_b) <= JOB_DEPTH)
  else $error("wt_dma_c2h: job queue overflow");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2)
  else $error("wt_dma_c2h: input skid overflow");

  a_keep_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !beat.bad)
  else $error("wt_dma_c2h: beat with a bad keep written to a buffer");

  a_partial_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !RECORDS && !buffer_end |-> beat.bytes == 6'd32)
  else $error("wt_dma_c2h: partial beat inside a buffer");

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && close))
  else $error("wt_dma_c2h: beat taken and buffer closed in one cycle");

  // The source holds a beat until it is taken, in every state of the channel.
  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      c2h.valid && !c2h_ready |=> c2h.valid && $stable(
      c2h
  ))
  else $error("wt_dma_c2h: source beat changed or withdrawn before it was taken");

  // The skid drains into a buffer with room in one cycle, also at a buffer end when the next
  // descriptor is fetched.
  if (!RECORDS) begin : g_assert_port
    a_skid_flow :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && buf_valid && room && (in_count != '0) && !beat.bad |-> accept)
    else $error("wt_dma_c2h: beat held back while its buffer and FIFO have room");

    a_buffer_flow :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && accept && buffer_end && desc_valid && !buffer_bad |=> buf_valid)
    else $error("wt_dma_c2h: gap between buffers with the next descriptor fetched");
  end

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid |-> buf_fill <= buf_len)
  else $error("wt_dma_c2h: buffer overfilled");

  // RUN cleared: once no request is left and no held beat can reach an open or fetched buffer,
  // the channel leaves draining in the next cycle, whatever the beats still held.
  logic drain_work;

  assign drain_work = drain_requests || (buf_valid && ((buf_fill != '0) || !in_empty || wide_busy))
      || (desc_valid && (!in_empty || wide_busy));

  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n) graceful && !drain_work |=> !graceful)
  else $error("wt_dma_c2h: channel still draining with nothing left to do");

  c_drain_held :
  cover property (@(posedge clk) disable iff (!rst_n) graceful && !drain_work && !in_empty);

endmodule
