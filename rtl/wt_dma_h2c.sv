// Host-to-card DMA channel: buffer reads, realignment, data FIFO and the 256-bit port.
module wt_dma_h2c
  import wt_pkg::*;
#(
    parameter type         fifo_t     = wt_fifo_t,
    parameter type         out_t      = wt_fifo_t,  // wt_stream_t for H2C0
    parameter int unsigned CHAN       = 0,          // H2C index, 0 feeds the table loader
    parameter int unsigned FIFO_WORDS = 512,        // 32-byte words of read data
    parameter int unsigned INFO_DEPTH = 16,         // descriptors with data in flight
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
    output out_t h2c,
    input  logic h2c_ready
);

  localparam int unsigned WORD_BYTES = 32;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_WORDS);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int unsigned INFO_CNT_W = INFO_PTR_W + 1;
  localparam int unsigned READ_WORDS_W = 6;
  localparam int unsigned OUTSTANDING_W = 7;
  localparam int unsigned RECORD_BYTES = 16;  // table-write record on H2C0
  localparam int unsigned WORDS_W = 20;  // 32-byte words of one buffer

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
      .port_error(1'b0),
      .desc_done(desc_done),
      .quiet(quiet),
      .busy_write(busy_write),
      .active(active),
      .graceful(graceful),
      .flush(flush)
  );

  logic mine;
  assign mine = rd_data.valid && (rd_data.chan == WT_DMA_CHAN_W'(CHAN));
  assign desc_beat = mine && rd_data.desc;

  // CURRENT DESCRIPTOR
  logic cur_valid;
  logic [63:0] cur_addr;
  logic [24:0] cur_left;
  logic [INFO_CNT_W-1:0] info_count;
  logic info_room;
  logic desc_length_bad;

  assign info_room = (info_count != INFO_CNT_W'(INFO_DEPTH));
  assign desc_length_bad = desc_bad || ((CHAN == 0) && ((desc_len & 25'(RECORD_BYTES - 1)) != 25'd0));
  assign desc_pop = active && desc_valid && !cur_valid && info_room;
  assign desc_error = desc_pop && desc_length_bad;

  // READ SIZE
  logic [WT_DMA_READ_W-1:0] read_max;
  logic [WT_DMA_READ_W-1:0] block_left;
  logic [WT_DMA_READ_W-1:0] read_bytes;
  logic [READ_WORDS_W-1:0] read_words;
  logic [FIFO_CNT_W-1:0] pending;  // words reserved by reads and not yet in the FIFO
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic data_valid;
  logic data_take;
  logic [10:0] span;

  // The link setting is registered, because the read size feeds the FIFO reservation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_max <= WT_DMA_READ_W'(128);
    end else begin
      unique case (link.max_read)
        3'd0: read_max <= WT_DMA_READ_W'(128);
        3'd1: read_max <= WT_DMA_READ_W'(256);
        default: read_max <= WT_DMA_READ_W'(512);
      endcase
    end
  end

  assign block_left = read_max - (WT_DMA_READ_W'(cur_addr) & (read_max - 1'b1));
  assign read_bytes = (cur_left < 25'(block_left)) ? WT_DMA_READ_W'(cur_left) : block_left;
  assign span = 11'(cur_addr[4:0]) + 11'(read_bytes) + 11'(WORD_BYTES - 1);
  assign read_words = READ_WORDS_W'(span >> 5);
  assign data_valid = cur_valid && (active || graceful)
      && (32'(fifo_count) + 32'(pending) + 32'(read_words) <= FIFO_WORDS);

  // READ REQUEST REGISTER
  // A request is loaded into an empty register only, so each channel leaves a cycle between
  // grants. That is far above the one read per 16 words that a full stream needs. The fields
  // follow the next read in every cycle without a request, so the engine's grant does not reach
  // them.
  logic [OUTSTANDING_W-1:0] outstanding;
  logic rd_load;

  assign rd_load = !rd_req.valid && !chan_stop && !flush;
  assign fetch_take = rd_load && fetch_valid;
  assign data_take = rd_load && !fetch_valid && data_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req.valid <= 1'b0;
    end else if (flush || (rd_req.valid && rd_grant) || chan_stop) begin
      rd_req.valid <= 1'b0;
    end else if (fetch_take || data_take) begin
      rd_req.valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req.addr  <= '0;
      rd_req.bytes <= '0;
      rd_req.desc  <= 1'b0;
    end else if (!rd_req.valid) begin
      rd_req.addr  <= fetch_valid ? fetch_addr : cur_addr;
      rd_req.bytes <= fetch_valid ? fetch_bytes : read_bytes;
      rd_req.desc  <= fetch_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_addr <= '0;
      cur_left <= '0;
      outstanding <= '0;
    end else if (flush) begin
      cur_valid   <= 1'b0;
      outstanding <= '0;
    end else begin
      if (desc_pop && !desc_length_bad) begin
        cur_valid <= 1'b1;
        cur_addr  <= desc_addr;
        cur_left  <= desc_len;
      end else if (data_take) begin
        // Only the last read of a buffer ends before a block boundary, and cur_addr is not
        // used after it, so the next address needs no read length.
        cur_addr <= (cur_addr & ~64'(read_max - 1'b1)) + 64'(read_max);
        cur_left <= cur_left - 25'(read_bytes);
        if (cur_left == 25'(read_bytes)) begin
          cur_valid <= 1'b0;
        end
      end
      outstanding <= outstanding + OUTSTANDING_W'(rd_req.valid && rd_grant)
          - OUTSTANDING_W'(mine && rd_data.last);
    end
  end

  // DESCRIPTOR INFO QUEUE
  // The realigner reads the entry of the descriptor whose words arrive, the packer the entry
  // of the descriptor it sends. An entry is freed when its last beat is sent.
  logic [INFO_DEPTH-1:0][4:0] info_offset;
  logic [INFO_DEPTH-1:0][24:0] info_len;
  logic [INFO_DEPTH-1:0][WORDS_W-1:0] info_last_word;  // words of the buffer less one
  logic [INFO_DEPTH-1:0] info_alone;  // last beat lies in the last word alone
  logic [INFO_DEPTH-1:0] info_eop;
  logic [INFO_DEPTH-1:0] info_irq;
  logic [INFO_PTR_W-1:0] info_wptr;
  logic [INFO_PTR_W-1:0] info_rptr;
  logic [INFO_PTR_W-1:0] info_next;
  logic [INFO_PTR_W-1:0] align_ptr;
  logic info_push;
  logic info_pop;
  logic [25:0] span_end;  // offset of the last byte from the first word

  assign info_push = desc_pop && !desc_length_bad;
  assign info_next = info_rptr + INFO_PTR_W'(1);
  assign span_end  = 26'(desc_addr[4:0]) + 26'(desc_len) - 26'd1;

  always_ff @(posedge clk) begin
    if (info_push) begin
      info_offset[info_wptr] <= desc_addr[4:0];
      info_len[info_wptr] <= desc_len;
      info_last_word[info_wptr] <= WORDS_W'(span_end >> 5);
      info_alone[info_wptr] <= (span_end[4:0] >= desc_addr[4:0]);
      info_eop[info_wptr] <= desc_eop;
      info_irq[info_wptr] <= desc_irq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_wptr  <= '0;
      info_rptr  <= '0;
      info_count <= '0;
    end else if (flush) begin
      info_wptr  <= '0;
      info_rptr  <= '0;
      info_count <= '0;
    end else begin
      info_wptr  <= info_wptr + INFO_PTR_W'(info_push);
      info_rptr  <= info_rptr + INFO_PTR_W'(info_pop);
      info_count <= info_count + INFO_CNT_W'(info_push) - INFO_CNT_W'(info_pop);
    end
  end

  // REALIGNMENT
  // Words arrive aligned to 32-byte host addresses. Beat k of a buffer is bytes 32k to
  // 32k + 31 of the buffer, taken from words k and k + 1 of it by one funnel shift.
  logic arrive;
  logic [WORDS_W-1:0] align_word;
  logic align_first;
  logic align_last;
  logic s1_valid;
  logic [255:0] s1_data;
  logic [4:0] s1_offset;
  logic s1_first;
  logic s1_last;
  logic s1_alone;
  logic [255:0] carry;
  logic [511:0] shifted;
  logic write_low;
  logic write_high;
  logic [1:0] push;
  logic [1:0][255:0] push_data;

  assign arrive = mine && !rd_data.desc && !chan_stop;
  assign align_first = (align_word == '0);
  assign align_last = (align_word == info_last_word[align_ptr]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_ptr <= '0;
      align_word <= '0;
      s1_valid <= 1'b0;
      s1_offset <= '0;
      s1_first <= 1'b0;
      s1_last <= 1'b0;
      s1_alone <= 1'b0;
    end else if (flush) begin
      align_ptr  <= '0;
      align_word <= '0;
      s1_valid   <= 1'b0;
    end else begin
      s1_valid <= arrive;
      if (arrive) begin
        s1_offset <= info_offset[align_ptr];
        s1_first  <= align_first;
        s1_last   <= align_last;
        s1_alone  <= info_alone[align_ptr];
        if (align_last) begin
          align_ptr  <= align_ptr + INFO_PTR_W'(1);
          align_word <= '0;
        end else begin
          align_word <= align_word + WORDS_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      s1_data <= rd_data.data;
    end
    if (s1_valid) begin
      carry <= s1_data;
    end
  end

  assign shifted = {s1_data, carry} >> {s1_offset, 3'b000};
  assign write_low = s1_valid && (s1_offset != 5'd0) && !s1_first;
  assign write_high = s1_valid && ((s1_offset == 5'd0) || (s1_last && s1_alone));
  assign push = 2'(write_low) + 2'(write_high);
  assign push_data[0] = write_low ? shifted[255:0] : shifted[511:256];
  assign push_data[1] = shifted[511:256];

  // A reservation is released as beats are written, and the word a buffer reads beyond its
  // beats at its last word, so a held first word keeps its place.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (flush) begin
      pending <= '0;
    end else begin
      pending <= pending + (data_take ? FIFO_CNT_W'(read_words) : '0) - FIFO_CNT_W'(push)
          - FIFO_CNT_W'(s1_valid && s1_last && (s1_offset != 5'd0) && !s1_alone);
    end
  end

  // DATA FIFO
  logic [0:0][255:0] fifo_head;
  logic [2:0] head_count;
  logic [1:0] fifo_pop;

  wt_dma_fifo #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(256),
      .HEAD_OUT(1)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push(push),
      .push_data(push_data),
      .pop(fifo_pop),
      .head(fifo_head),
      .head_count(head_count),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_next(),
      /* verilator lint_on PINCONNECTEMPTY */
      .count(fifo_count)
  );

  // BEATS
  // Every FIFO word is one beat. The packer counts the buffer down and loads the next
  // descriptor in the cycle of a last beat, so descriptors follow without a gap.

  logic pack_active;
  logic [24:0] pack_left;
  logic pack_last;
  logic emit;
  logic [31:0] beat_keep;
  logic [255:0] beat_data;

  // OUTPUT SKID
  // Two places, so the port's ready reaches only the skid and not the FIFO head.
  fifo_t [1:0] skid;
  logic [1:0] skid_count;
  logic skid_wptr;
  logic skid_rptr;
  logic skid_pop;
  fifo_t beat_out;
  logic beat_out_ready;
  logic port_busy;

  // HALT SEQUENCE
  // Once the channel stops, the port keeps the beat it presents until it is taken, closes an
  // open packet with one error beat and then stays idle.
  logic port_stop;
  logic held;  // the presented beat stays on the port
  logic close_load;
  logic [1:0] skid_next;
  logic skid_rptr_next;
  fifo_t close_beat;

  assign pack_last = (pack_left <= 25'(WORD_BYTES));
  assign emit = pack_active && !port_stop && (head_count != '0) && (skid_count != 2'd2);
  assign fifo_pop = 2'(emit);
  assign beat_keep = pack_last ? 32'((33'd1 << pack_left[5:0]) - 33'd1) : '1;

  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      beat_data[8*i+:8] = beat_keep[i] ? fifo_head[0][8*i+:8] : 8'd0;
    end
  end

  assign info_pop  = emit && pack_last;
  assign desc_done = info_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_active <= 1'b0;
      pack_left   <= '0;
    end else if (flush) begin
      pack_active <= 1'b0;
    end else if (!pack_active) begin
      if (info_count != '0 && !chan_stop) begin
        pack_active <= 1'b1;
        pack_left   <= info_len[info_rptr];
      end
    end else if (emit) begin
      if (!pack_last) begin
        pack_left <= pack_left - 25'(WORD_BYTES);
      end else if (info_count >= INFO_CNT_W'(2)) begin
        pack_left <= info_len[info_next];
      end else begin
        pack_active <= 1'b0;
      end
    end
  end

  assign skid_pop = beat_out.valid && beat_out_ready;
  assign skid_rptr_next = skid_rptr ^ skid_pop;

  // H2C0 runs its halt sequence at the narrow port, so its skid, which the port does not show,
  // is emptied at once.
  if (CHAN == 0) begin : g_skid_table
    assign port_stop  = chan_stop;
    assign held       = 1'b0;
    assign close_load = 1'b0;
  end else begin : g_skid_port
    assign held       = (skid_count != '0) && !skid_pop;

    wt_dma_hold #(
        .port_t(fifo_t)
    ) u_hold (
        .clk(clk),
        .rst_n(rst_n),
        .stop(chan_stop),
        .held(held),
        .taken(skid_pop),
        .port(beat_out),
        .port_ready(beat_out_ready),
        .port_stop(port_stop),
        .close_load(close_load),
        /* verilator lint_off PINCONNECTEMPTY */
        .open()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_comb begin
    close_beat = '0;
    close_beat.valid = 1'b1;
    close_beat.keep = '1;
    close_beat.last = 1'b1;
    close_beat.user = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      skid[skid_wptr].valid <= 1'b1;
      skid[skid_wptr].data  <= beat_data;
      skid[skid_wptr].keep  <= beat_keep;
      skid[skid_wptr].last  <= pack_last && info_eop[info_rptr];
      skid[skid_wptr].user  <= 1'b0;
    end else if (close_load) begin
      skid[skid_rptr_next] <= close_beat;
    end
  end

  // A stopped port keeps only the beat it presents, or the closing beat.
  assign skid_next = port_stop ? (2'(held) + 2'(close_load)) : (skid_count + 2'(emit) - 2'(skid_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count <= '0;
      skid_wptr  <= 1'b0;
      skid_rptr  <= 1'b0;
    end else begin
      skid_count <= skid_next;
      skid_rptr  <= skid_rptr_next;
      skid_wptr  <= port_stop ? (skid_rptr_next ^ (skid_next != '0)) : (skid_wptr ^ emit);
    end
  end

  // The port shows zeros while it holds no beat.
  assign beat_out = (skid_count != '0) ? skid[skid_rptr] : '0;

  // PORT
  if (CHAN == 0) begin : g_narrow
    logic narrow_busy;

    wt_dma_narrow #(
        .wide_t  (fifo_t),
        .stream_t(out_t)
    ) u_narrow (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .stop(chan_stop),
        .wide(beat_out),
        .wide_ready(beat_out_ready),
        .narrow(h2c),
        .narrow_ready(h2c_ready),
        .busy(narrow_busy)
    );

    assign port_busy = narrow_busy || beat_out.valid;
  end else begin : g_wide
    assign h2c = beat_out;
    assign beat_out_ready = h2c_ready;
    assign port_busy = h2c.valid;
  end

  // HEAD WRITE-BACK
  // Descriptors that finish while a write-back waits for its grant share the next one.
  logic wb_pending;
  logic wb_active;
  logic [15:0] wb_head;

  logic wb_load;

  assign wb_load = wb_pending && !wr_req.valid && !wb_active && !chan_stop && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pending <= 1'b0;
      wb_active <= 1'b0;
      wb_head <= '0;
      wr_req.valid <= 1'b0;
    end else if (flush) begin
      wb_pending <= 1'b0;
      wb_active <= 1'b0;
      wr_req.valid <= 1'b0;
    end else begin
      wb_pending <= (wb_pending && !wb_load) || (desc_done && wb_en);

      if (wr_req.valid && wr_grant) begin
        wr_req.valid <= 1'b0;
        wb_active <= !wr_pop;
      end else if (wb_active && wr_pop) begin
        wb_active <= 1'b0;
      end else if (chan_stop) begin
        wr_req.valid <= 1'b0;
      end else if (wb_load) begin
        wb_head <= head;
        wr_req.valid <= 1'b1;
      end
    end
  end

  // The write-back request's fields are loaded while none is presented, so the grant does not
  // reach them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req.addr <= '0;
      wr_req.dwords <= '0;
      wr_req.first_be <= '0;
      wr_req.last_be <= '0;
    end else if (!wr_req.valid) begin
      wr_req.addr <= {wb_addr[63:3], 3'b000};
      wr_req.dwords <= 11'd2;
      wr_req.first_be <= 4'hf;
      wr_req.last_be <= 4'hf;
    end
  end

  assign wr_beat.dw_keep = 8'b0000_0011;
  assign wr_beat.data = {192'd0, 48'd0, wb_head};
  // Registers only, because the flush that follows fans out widely.
  assign busy_write = wb_active || wr_req.valid;

  assign quiet = !cur_valid && (info_count == '0) && !pack_active && !port_busy
      && (outstanding == '0) && !rd_req.valid && !wb_pending && !wr_req.valid && !wb_active;

  // INTERRUPT EVENTS
  wt_dma_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .done(desc_done && info_irq[info_rptr]),
      .wb_en(wb_en),
      .wb_load(wb_load),
      .wb_grant(wr_req.valid && wr_grant),
      .halt_event(halt_event),
      .irq_events(irq_events)
  );

  // ASSERTIONS
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid && !rd_grant && !chan_stop && !flush |=> rd_req.valid && $stable(
      rd_req
  ))
  else $error("wt_dma_h2c: read request changed before its grant");

  a_rd_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_req.valid)
  else $error("wt_dma_h2c: grant without a read request");

  a_rd_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> (32'(rd_req.addr[8:0]) + 32'(rd_req.bytes) <= 512) && (rd_req.bytes != '0))
  else $error("wt_dma_h2c: read crosses a 512-byte block");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid && !wr_grant && !chan_stop && !flush |=> wr_req.valid && $stable(
      wr_req
  ))
  else $error("wt_dma_h2c: write request changed before its grant");

  a_wr_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_pop |-> wb_active || (wr_req.valid && wr_grant))
  else $error("wt_dma_h2c: write beat popped outside a granted write");

  a_fifo_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) + 32'(pending) <= FIFO_WORDS)
  else $error("wt_dma_h2c: data FIFO beyond the room reserved by reads");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> pending != '0)
  else $error("wt_dma_h2c: read data beyond the reserved words");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      mine && rd_data.last && !chan_stop |-> outstanding != '0)
  else $error("wt_dma_h2c: read data without an outstanding read");

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_out.valid && !beat_out_ready && !port_stop |=> beat_out.valid && $stable(
      beat_out
  ))
  else $error("wt_dma_h2c: stream beat changed before it was taken");

  // A port with ready high shows no idle cycle while the FIFO head holds a beat.
  a_beat_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_count != '0) && !port_stop && !flush |=> beat_out.valid)
  else $error("wt_dma_h2c: port idle while its FIFO holds a beat");

  a_pack_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_count != '0) && !chan_stop && !flush |-> pack_active)
  else $error("wt_dma_h2c: FIFO holds a beat that no descriptor sends");

  a_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= 2'd2)
  else $error("wt_dma_h2c: output skid overflow");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_out.valid |-> (beat_out.keep != '0) && ((beat_out.keep & (beat_out.keep + 32'd1)) == '0))
  else $error("wt_dma_h2c: beat keep not contiguous from byte 0");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) emit && !pack_last |-> beat_keep == '1)
  else $error("wt_dma_h2c: partial beat before the end of a descriptor");

  a_low_second :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && write_low |-> !s1_first)
  else $error("wt_dma_h2c: beat written before its second word");

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_room)
  else $error("wt_dma_h2c: descriptor info queue overflow");

endmodule
