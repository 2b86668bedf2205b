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
      rd_req.valid <= 1'b0;
      outstanding  <= '0;
    end else if (flush) begin
      rd_req.valid <= 1'b0;
      outstanding  <= '0;
    end else begin
      if (rd_req.valid && rd_grant) begin
        rd_req.valid <= 1'b0;
      end else if (chan_stop) begin
        rd_req.valid <= 1'b0;
      end else if (fetch_take) begin
        rd_req.valid <= 1'b1;
      end
      outstanding <= outstanding + OUTSTANDING_W'(rd_req.valid && rd_grant)
          - OUTSTANDING_W'(mine && rd_data.last);
    end
  end

  // The fields follow the next fetch in every cycle without a request, so the grant does not
  // reach them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req.addr  <= '0;
      rd_req.bytes <= '0;
      rd_req.desc  <= 1'b0;
    end else if (!rd_req.valid) begin
      rd_req.addr  <= fetch_addr;
      rd_req.bytes <= fetch_bytes;
      rd_req.desc  <= 1'b1;
    end
  end

  // JOBS
  // A job is a data write, a status write-back, or both.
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

  // BUFFER FILLING
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [JOB_CNT_W-1:0] job_count;
  logic room;
  logic writes_left;  // a queued job, a request or its beats, or a head write-back
  logic drain_requests;
  logic [1:0] push;
  logic [1:0][255:0] push_data;
  logic push_a;
  logic push_b;
  job_t job_a;
  job_t job_b;

  assign room = (32'(fifo_count) + 2 <= FIFO_WORDS) && (32'(job_count) + 2 <= JOB_DEPTH);

  wt_dma_c2h_fill #(
      .in_t(in_t),
      .job_t(job_t),
      .CHAN(CHAN),
      .PORT_WORDS(PORT_WORDS),
      .SEG_W(SEG_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .link(link),
      .run(run),
      .irq_time(irq_time),
      .tick(tick),
      .state(state),
      .active(active),
      .graceful(graceful),
      .flush(flush),
      .halt_event(halt_event),
      .chan_stop(chan_stop),
      .desc_valid(desc_valid),
      .desc_addr(desc_addr),
      .desc_len(desc_len),
      .desc_irq(desc_irq),
      .desc_bad(desc_bad),
      .desc_index(desc_index),
      .desc_pop(desc_pop),
      .desc_error(desc_error),
      .port_error(port_error),
      .quiet(quiet),
      .room(room),
      .writes_left(writes_left),
      .drain_requests(drain_requests),
      .push(push),
      .push_data(push_data),
      .push_a(push_a),
      .push_b(push_b),
      .job_a(job_a),
      .job_b(job_b),
      .c2h(c2h),
      .c2h_ready(c2h_ready)
  );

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
      wr_req.valid <= 1'b0;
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
        wr_kind <= KIND_HEAD;
        wr_payload <= {48'd0, head};
        wr_irq <= 1'b0;
      end else if (load_job) begin
        wr_req.valid <= 1'b1;
        if (has_data) begin
          wr_kind <= KIND_DATA;
          wr_irq <= 1'b0;
          lane <= job.addr[4:2];
          job_phase <= job.status;
        end else begin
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

  // REQUEST FIELDS
  // Address and length follow the next write in every cycle without a request, from registers
  // of the channel alone, so the engine's grant does not reach them.
  logic [ 63:0] next_addr;
  logic [ 20:0] status_low;
  logic [63:20] base_high_next;
  logic [ 10:0] next_dwords;
  logic [  3:0] next_first_be;
  logic [  3:0] next_last_be;

  // The status slot is at ring_base + 16 * index + 8. Only the low 20 bits depend on the job,
  // and their carry selects the incremented upper bits, so no carry runs from the job through
  // all 64 bits.
  assign status_low = {1'b0, ring_base[19:0]} + {1'b0, job.index, 4'd8};
  assign base_high_next = ring_base[63:20] + 44'd1;

  always_comb begin
    next_dwords   = 11'd2;
    next_first_be = 4'hf;
    next_last_be  = 4'hf;
    if (wb_pending) begin
      next_addr = {wb_addr[63:3], 3'b000};
    end else if (has_data) begin
      next_addr = {job.addr[63:2], 2'b00};
      next_dwords = head_dwords;
      next_first_be = first_be;
      next_last_be = last_be;
    end else begin
      next_addr = {(status_low[20] ? base_high_next : ring_base[63:20]), status_low[19:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req.addr <= '0;
      wr_req.dwords <= '0;
      wr_req.first_be <= '0;
      wr_req.last_be <= '0;
    end else if (!wr_req.valid) begin
      wr_req.addr <= next_addr;
      wr_req.dwords <= next_dwords;
      wr_req.first_be <= next_first_be;
      wr_req.last_be <= next_last_be;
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
  assign writes_left = (job_count != '0) || wr_req.valid || (beats_left != '0) || wb_pending;
  assign drain_requests = writes_left || (outstanding != '0) || rd_req.valid;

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

  // A data write is formed over the cycles from the first beat of its segment to its job, and
  // keeps its size while it waits in the job queue, so its bound is the largest max_payload in
  // force over those cycles. The setting is registered as the buffer step registers it, and each
  // job takes the largest one since the job before it.
  logic [2:0] payload_in_force;
  logic [2:0] payload_since_job;
  logic [2:0] payload_formed;
  logic [JOB_DEPTH-1:0][2:0] job_payload;
  logic [2:0] wr_formed;
  logic [31:0] wr_formed_bytes;

  assign payload_formed = (payload_in_force > payload_since_job) ? payload_in_force
      : payload_since_job;
  assign wr_formed_bytes = (wr_formed >= 3'd2) ? 32'd512 : (32'd128 << wr_formed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_in_force <= '0;
      payload_since_job <= '0;
      job_payload <= '0;
      wr_formed <= '0;
    end else begin
      payload_in_force  <= link.max_payload;
      payload_since_job <= push_a ? payload_in_force : payload_formed;
      if (push_a) begin
        job_payload[job_wptr] <= payload_formed;
      end
      if (push_b) begin
        job_payload[job_wptr+JOB_PTR_W'(1)] <= payload_formed;
      end
      if (load_job) begin
        wr_formed <= job_payload[job_rptr];
      end
    end
  end

  a_wr_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid |-> (wr_req.dwords != '0)
          && ((wr_kind != KIND_DATA) || (32'(wr_req.dwords) * 4 <= wr_formed_bytes)))
  else $error("wt_dma_c2h: write above the max payload it was formed under");

  a_wr_small :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid && (wr_kind != KIND_DATA) |-> wr_req.dwords == 11'd2)
  else $error("wt_dma_c2h: status or head write-back of other than 8 bytes");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(job_count) + 32'(push_a) + 32'(push_b) <= JOB_DEPTH)
  else $error("wt_dma_c2h: job queue overflow");

endmodule
