// Card-to-host DMA channel: buffer filling, data writes and status write-back.
module wt_dma_c2h
  import wt_pkg::*;
#(
    parameter type         stream_t   = wt_stream_t,
    parameter int unsigned CHAN       = 0,            // C2H index, 0 event log, 1 capture
    parameter int unsigned FIFO_WORDS = 64,           // 32-byte words awaiting their write
    parameter int unsigned JOB_DEPTH  = 8,            // queued writes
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
    input  stream_t c2h,
    output logic    c2h_ready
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

  // INPUT SKID
  stream_t [1:0] in_beat;
  logic [1:0] in_count;
  logic in_wptr;
  logic in_rptr;
  logic in_push;
  logic in_pop;
  logic mid_record;
  logic skip;
  logic drop;
  stream_t beat;

  // While RUN is cleared a record already begun is taken to its end, so no record is cut.
  assign c2h_ready = (in_count != 2'd2) && (active || (graceful && RECORDS && mid_record));
  assign in_push = c2h.valid && c2h_ready;
  assign beat = in_beat[in_rptr];

  always_ff @(posedge clk) begin
    if (in_push) begin
      in_beat[in_wptr] <= c2h;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
      in_wptr <= 1'b0;
      in_rptr <= 1'b0;
      mid_record <= 1'b0;
      skip <= 1'b0;
    end else if (flush) begin
      in_count <= '0;
      in_wptr <= 1'b0;
      in_rptr <= 1'b0;
      mid_record <= 1'b0;
      skip <= RECORDS && mid_record;
    end else begin
      in_count <= in_count + 2'(in_push) - 2'(in_pop);
      in_wptr  <= in_wptr ^ in_push;
      in_rptr  <= in_rptr ^ in_pop;
      if (in_push) begin
        mid_record <= !c2h.last;
      end
      if (drop && beat.last) begin
        skip <= 1'b0;
      end
    end
  end

  // CURRENT BUFFER
  logic buf_valid;
  logic [24:0] buf_len;
  logic [24:0] buf_fill;
  logic [15:0] buf_index;
  logic buf_irq;
  logic [63:0] beat_addr;
  logic [63:0] seg_addr;
  logic [SEG_W-1:0] seg_bytes;
  logic at_boundary;
  logic [255:0] assembly;

  logic [FIFO_CNT_W-1:0] stored;
  logic [JOB_CNT_W-1:0] job_count;
  logic room;
  logic want_buffer;
  logic buffer_bad;
  logic [3:0] beat_bytes;
  logic [10:0] record_bytes;
  logic record_start;
  logic fits;
  logic [24:0] fill_next;
  logic full;
  logic end_by_last;
  logic buffer_end;
  logic [8:0] write_max;
  logic seg_boundary;
  logic seg_end;
  logic accept;
  logic close;
  logic too_big;
  logic [1:0] lane;
  logic [255:0] word_next;
  logic ram_we;
  logic [255:0] ram_wdata;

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

  function automatic logic [3:0] keep_bytes(input logic [7:0] keep);
    logic [3:0] n;
    n = 4'd0;
    for (int i = 0; i < 8; i++) begin
      if (keep[i]) begin
        n = 4'(i + 1);
      end
    end
    return n;
  endfunction

  assign room = (stored != FIFO_CNT_W'(FIFO_WORDS)) && (32'(job_count) + 2 <= JOB_DEPTH);
  assign want_buffer = !buf_valid && desc_valid && (active || (graceful && in_count != '0));
  assign buffer_bad = desc_bad || (desc_addr[4:0] != 5'd0) || (desc_len[2:0] != 3'd0);
  assign desc_pop = want_buffer && !chan_stop;

  assign beat_bytes = keep_bytes(beat.keep);
  assign record_bytes = (CHAN == 0) ? 11'(EVENT_BYTES)
      : ((beat.data[13:9] == 5'd0) ? 11'(CAPTURE_UNIT) : {1'b0, beat.data[13:9], 5'd0});
  assign record_start = RECORDS && at_boundary;
  assign fits = (26'(buf_fill) + 26'(record_bytes)) <= 26'(buf_len);
  assign fill_next = buf_fill + 25'(beat_bytes);
  assign full = (fill_next >= buf_len);
  assign end_by_last = !RECORDS && beat.last;
  assign buffer_end = full || end_by_last;
  assign seg_boundary = ((beat_addr[8:0] | ~write_max) == 9'h1f8);
  assign seg_end = buffer_end || seg_boundary;
  assign lane = buf_fill[4:3];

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
    end else if (flush || accept || !buf_valid || (buf_fill == '0) || (in_count != '0)) begin
      idle_time <= '0;
    end else if (tick && !idle_expired) begin
      idle_time <= idle_time + 16'd1;
    end
  end

  // One of three steps a cycle: take a beat, end the buffer before a record that does not fit,
  // or end it because RUN was cleared or the log went quiet.
  // A halt can leave a record half taken, so its rest is dropped when the channel runs again.
  assign drop = skip && (in_count != '0) && !chan_stop;
  assign accept = buf_valid && (in_count != '0) && !skip && (!record_start || fits) && room
      && !chan_stop;
  assign too_big = buf_valid && (in_count != '0) && !skip && record_start && !fits
      && (buf_fill == '0) && !chan_stop;
  assign close = buf_valid && room && !chan_stop && (buf_fill != '0) && (
      ((in_count != '0) && !skip && record_start && !fits)
      || (graceful && (in_count == '0) && (!RECORDS || !mid_record))
      || (RECORDS && idle_expired && (in_count == '0) && !mid_record));
  assign in_pop = accept || drop;
  assign desc_error = (desc_pop && buffer_bad) || too_big;

  always_comb begin
    word_next = assembly;
    word_next[{lane, 6'd0}+:64] = beat.data;
  end

  assign ram_we = (accept && ((lane == 2'd3) || buffer_end)) || (close && (buf_fill[4:0] != 5'd0));
  assign ram_wdata = accept ? word_next : assembly;

  // Job entries: data writes carry their address and length, status write-backs the ring
  // index and the bytes written.
  logic push_data;
  logic push_status;
  logic [SEG_W-1:0] data_bytes;
  logic status_eop;
  logic status_user;

  assign data_bytes  = accept ? (seg_bytes + SEG_W'(beat_bytes)) : seg_bytes;
  assign push_data   = (accept && seg_end) || (close && (seg_bytes != '0));
  assign push_status = (accept && buffer_end) || close;
  assign status_eop  = accept && end_by_last;
  assign status_user = accept && end_by_last && beat.user;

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
        buf_fill <= fill_next;
        beat_addr <= beat_addr + 64'd8;
        at_boundary <= beat.last;
        if (seg_end) begin
          seg_addr  <= beat_addr + 64'd8;
          seg_bytes <= '0;
        end else begin
          seg_bytes <= data_bytes;
        end
        if ((lane == 2'd3) || buffer_end) begin
          assembly <= '0;
        end else begin
          assembly <= word_next;
        end
        if (buffer_end) begin
          buf_valid <= 1'b0;
        end
      end else if (close) begin
        buf_valid <= 1'b0;
        seg_bytes <= '0;
        assembly  <= '0;
      end
    end
  end

  // JOB QUEUE
  logic [JOB_DEPTH-1:0][1:0] job_kind;
  logic [JOB_DEPTH-1:0][63:0] job_addr;
  logic [JOB_DEPTH-1:0][24:0] job_count_bytes;
  logic [JOB_DEPTH-1:0] job_eop;
  logic [JOB_DEPTH-1:0] job_user;
  logic [JOB_DEPTH-1:0] job_irq;
  logic [JOB_PTR_W-1:0] job_wptr;
  logic [JOB_PTR_W-1:0] job_rptr;
  logic job_pop;
  logic [JOB_PTR_W-1:0] status_slot;

  assign status_slot = job_wptr + JOB_PTR_W'(push_data);

  always_ff @(posedge clk) begin
    if (push_data) begin
      job_kind[job_wptr] <= KIND_DATA;
      job_addr[job_wptr] <= seg_addr;
      job_count_bytes[job_wptr] <= 25'(data_bytes);
      job_eop[job_wptr] <= 1'b0;
      job_user[job_wptr] <= 1'b0;
      job_irq[job_wptr] <= 1'b0;
    end
    if (push_status) begin
      job_kind[status_slot] <= KIND_STATUS;
      job_addr[status_slot] <= {48'd0, buf_index};
      job_count_bytes[status_slot] <= accept ? fill_next : buf_fill;
      job_eop[status_slot] <= status_eop;
      job_user[status_slot] <= status_user;
      job_irq[status_slot] <= buf_irq;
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
      job_wptr <= job_wptr + JOB_PTR_W'(push_data) + JOB_PTR_W'(push_status);
      job_rptr <= job_rptr + JOB_PTR_W'(job_pop);
      job_count <= job_count + JOB_CNT_W'(push_data) + JOB_CNT_W'(push_status)
          - JOB_CNT_W'(job_pop);
    end
  end

  // DATA FIFO
  logic [FIFO_PTR_W-1:0] ram_waddr;
  logic [FIFO_PTR_W-1:0] ram_raddr;
  logic ram_re;
  logic [255:0] ram_rdata;

  wt_ram_1r1w #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(256)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // PREFETCH
  // Three places ahead keep pops gapless at one a cycle while the read is decided from
  // registers alone, so the engine's pop never reaches the RAM port.
  localparam int unsigned AHEAD = 3;

  logic [AHEAD-1:0][255:0] ahead;
  logic [1:0] ahead_count;
  logic read_inflight;
  logic word_pop;
  logic [1:0] after_pop;

  assign after_pop = ahead_count - 2'(word_pop);
  assign ram_re = (stored != '0) && ((32'(ahead_count) + 32'(read_inflight)) < AHEAD) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_waddr <= '0;
      ram_raddr <= '0;
      stored <= '0;
      ahead_count <= '0;
      read_inflight <= 1'b0;
    end else if (flush) begin
      ram_waddr <= '0;
      ram_raddr <= '0;
      stored <= '0;
      ahead_count <= '0;
      read_inflight <= 1'b0;
    end else begin
      ram_waddr <= ram_waddr + FIFO_PTR_W'(ram_we);
      ram_raddr <= ram_raddr + FIFO_PTR_W'(ram_re);
      stored <= stored + FIFO_CNT_W'(ram_we) - FIFO_CNT_W'(ram_re);
      ahead_count <= after_pop + 2'(read_inflight);
      read_inflight <= ram_re;
    end
  end

  always_ff @(posedge clk) begin
    if (word_pop) begin
      ahead[0] <= ahead[1];
      ahead[1] <= ahead[2];
    end
    if (read_inflight) begin
      ahead[after_pop] <= ram_rdata;
    end
  end

  // WRITE REQUESTS
  write_kind_e wr_kind;
  logic [5:0] beats_left;
  logic [10:0] dwords_left;
  logic [63:0] wr_payload;
  logic wr_irq;
  logic granted;
  logic wb_pending;
  logic load_head;
  logic load_job;
  logic [24:0] head_bytes;
  logic [5:0] head_words;
  logic [10:0] head_dwords;
  logic [3:0] tail_be;
  logic job_ready;
  logic wr_idle;
  logic status_granted;

  assign head_bytes = job_count_bytes[job_rptr];
  assign head_words = 6'((head_bytes + 25'd31) >> 5);
  assign head_dwords = 11'((head_bytes + 25'd3) >> 2);
  assign tail_be = (head_bytes[1:0] == 2'd0) ? 4'hf : 4'((5'd1 << head_bytes[1:0]) - 5'd1);
  assign job_ready = (job_count != '0) && ((job_kind[job_rptr] != KIND_DATA)
      || (ahead_count >= ((head_words > 6'd1) ? 2'd2 : 2'd1)));
  assign wr_idle = !wr_req.valid && (beats_left == '0) && !chan_stop && !flush;
  assign load_head = wr_idle && wb_pending;
  assign load_job = wr_idle && !wb_pending && job_ready;
  assign job_pop = load_job;
  assign word_pop = wr_pop && (wr_kind == KIND_DATA);
  assign status_granted = wr_req.valid && wr_grant && (wr_kind == KIND_STATUS);
  assign desc_done = status_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req <= '0;
      wr_kind <= KIND_DATA;
      beats_left <= '0;
      dwords_left <= '0;
      wr_payload <= '0;
      wr_irq <= 1'b0;
      granted <= 1'b0;
      wb_pending <= 1'b0;
    end else if (flush) begin
      wr_req.valid <= 1'b0;
      beats_left <= '0;
      granted <= 1'b0;
      wb_pending <= 1'b0;
    end else begin
      wb_pending <= (wb_pending && !load_head) || (status_granted && wb_en);

      if (wr_req.valid && wr_grant) begin
        wr_req.valid <= 1'b0;
        granted <= !(wr_pop && beats_left == 6'd1);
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
        wr_irq <= job_irq[job_rptr];
        if (job_kind[job_rptr] == KIND_DATA) begin
          wr_req.addr <= job_addr[job_rptr];
          wr_req.dwords <= head_dwords;
          wr_req.first_be <= (head_dwords == 11'd1) ? tail_be : 4'hf;
          wr_req.last_be <= (head_dwords == 11'd1) ? 4'h0 : tail_be;
          wr_kind <= KIND_DATA;
        end else begin
          wr_req.addr <= ring_base + {44'd0, job_addr[job_rptr][15:0], 4'd8};
          wr_req.dwords <= 11'd2;
          wr_req.first_be <= 4'hf;
          wr_req.last_be <= 4'hf;
          wr_kind <= KIND_STATUS;
          wr_payload <= {
            29'd0, job_user[job_rptr], job_eop[job_rptr], 1'b1, 7'd0, job_count_bytes[job_rptr]
          };
        end
      end

      if (load_head || (load_job && job_kind[job_rptr] != KIND_DATA)) begin
        beats_left  <= 6'd1;
        dwords_left <= 11'd2;
      end else if (load_job) begin
        beats_left  <= head_words;
        dwords_left <= head_dwords;
      end else if (wr_pop) begin
        beats_left  <= beats_left - 6'd1;
        dwords_left <= (dwords_left > 11'd8) ? (dwords_left - 11'd8) : 11'd0;
        if (beats_left == 6'd1) begin
          granted <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (wr_kind == KIND_DATA) begin
      wr_beat.data = ahead[0];
      wr_beat.dw_keep = (dwords_left >= 11'd8) ? 8'hff : 8'((9'd1 << dwords_left[2:0]) - 9'd1);
    end else begin
      wr_beat.data = {192'd0, wr_payload};
      wr_beat.dw_keep = 8'b0000_0011;
    end
  end

  // Registers only, because the flush that follows fans out widely.
  assign busy_write = granted || wr_req.valid;

  assign quiet = (in_count == '0) && (!buf_valid || (buf_fill == '0)) && (job_count == '0)
      && !wr_req.valid && (beats_left == '0) && !wb_pending && (outstanding == '0)
      && !rd_req.valid;

  // INTERRUPT EVENTS
  // With WB_EN an event waits until the head write-back that follows its status write-back is
  // granted, so the message can never overtake either on RQ. Events then leave one a cycle.
  localparam int unsigned EVENT_W = 8;

  logic [EVENT_W-1:0] owed;
  logic [EVENT_W-1:0] covered;
  logic [EVENT_W-1:0] release_count;
  logic irq_done;
  logic head_granted;

  assign irq_done = status_granted && wr_irq;
  assign head_granted = wr_req.valid && wr_grant && (wr_kind == KIND_HEAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      covered <= '0;
      release_count <= '0;
    end else if (flush) begin
      owed <= '0;
      covered <= '0;
      release_count <= release_count + owed + covered - EVENT_W'(release_count != '0);
    end else begin
      if (load_head) begin
        covered <= owed;
        owed <= EVENT_W'(irq_done && wb_en);
      end else begin
        owed <= owed + EVENT_W'(irq_done && wb_en);
      end
      release_count <= release_count + EVENT_W'(irq_done && !wb_en)
          + (head_granted ? covered : '0) - EVENT_W'(release_count != '0);
    end
  end

  assign irq_events = 2'(release_count != '0) + 2'(halt_event);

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
      wr_pop && (wr_kind == KIND_DATA) |-> ahead_count != '0)
  else $error("wt_dma_c2h: write beat popped before its data was ready");

  a_wr_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid |-> (32'(wr_req.addr[11:0]) + 32'(wr_req.dwords) * 4 <= 4096))
  else $error("wt_dma_c2h: write crosses a 4 KB boundary");

  a_wr_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid |-> (32'(wr_req.dwords) * 4 <= (128 << link.max_payload)) && (wr_req.dwords != '0))
  else $error("wt_dma_c2h: write above the max payload");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> stored != FIFO_CNT_W'(FIFO_WORDS))
  else $error("wt_dma_c2h: data FIFO overflow");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(job_count) + 32'(push_data) + 32'(push_status) <= JOB_DEPTH)
  else $error("wt_dma_c2h: job queue overflow");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2)
  else $error("wt_dma_c2h: input skid overflow");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_push |-> (c2h.keep == 8'hff) || (c2h.last && c2h.keep != 8'h00
          && ((c2h.keep & (c2h.keep + 8'd1)) == 8'h00)))
  else $error("wt_dma_c2h: beat with gaps in keep or a partial beat before last");

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && close))
  else $error("wt_dma_c2h: beat taken and buffer closed in one cycle");

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid |-> buf_fill <= buf_len)
  else $error("wt_dma_c2h: buffer overfilled");

endmodule
