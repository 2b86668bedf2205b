// Host-to-card DMA channel: buffer reads, data FIFO and stream repacking.
module wt_dma_h2c
  import wt_pkg::*;
#(
    parameter type         stream_t   = wt_stream_t,
    parameter int unsigned CHAN       = 0,            // H2C index, 0 feeds the table loader
    parameter int unsigned FIFO_WORDS = 128,          // 32-byte words of read data
    parameter int unsigned INFO_DEPTH = 16,           // descriptors with data in flight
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
    output stream_t h2c,
    input  logic    h2c_ready
);

  localparam int unsigned WORD_BYTES = 32;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_WORDS);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int unsigned INFO_CNT_W = INFO_PTR_W + 1;
  localparam int unsigned READ_WORDS_W = 6;
  localparam int unsigned OUTSTANDING_W = 7;
  localparam int unsigned RECORD_BYTES = 16;  // table-write record on H2C0
  localparam int unsigned BEAT_BYTES = WT_BEAT_BYTES;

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
  logic [FIFO_CNT_W-1:0] committed;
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
      && (32'(committed) + 32'(read_words) <= FIFO_WORDS);

  // READ REQUEST REGISTER
  // A request is loaded into an empty register only, so each channel leaves a cycle between
  // grants. That is far above the one read per 16 beats that a full stream needs.
  logic [OUTSTANDING_W-1:0] outstanding;
  logic rd_load;

  assign rd_load = !rd_req.valid && !chan_stop && !flush;
  assign fetch_take = rd_load && fetch_valid;
  assign data_take = rd_load && !fetch_valid && data_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req <= '0;
    end else if (flush || (rd_req.valid && rd_grant)) begin
      rd_req <= '0;
    end else if (chan_stop) begin
      rd_req.valid <= 1'b0;
    end else if (fetch_take) begin
      rd_req.valid <= 1'b1;
      rd_req.addr  <= fetch_addr;
      rd_req.bytes <= fetch_bytes;
      rd_req.desc  <= 1'b1;
    end else if (data_take) begin
      rd_req.valid <= 1'b1;
      rd_req.addr  <= cur_addr;
      rd_req.bytes <= read_bytes;
      rd_req.desc  <= 1'b0;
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
        cur_addr <= cur_addr + 64'(read_bytes);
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
  logic [INFO_DEPTH-1:0][4:0] info_offset;
  logic [INFO_DEPTH-1:0][24:0] info_len;
  logic [INFO_DEPTH-1:0] info_eop;
  logic [INFO_DEPTH-1:0] info_irq;
  logic [INFO_PTR_W-1:0] info_wptr;
  logic [INFO_PTR_W-1:0] info_rptr;
  logic info_push;
  logic info_pop;

  assign info_push = desc_pop && !desc_length_bad;

  always_ff @(posedge clk) begin
    if (info_push) begin
      info_offset[info_wptr] <= desc_addr[4:0];
      info_len[info_wptr] <= desc_len;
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

  // DATA FIFO
  logic ram_we;
  logic [FIFO_PTR_W-1:0] ram_waddr;
  logic ram_re;
  logic [FIFO_PTR_W-1:0] ram_raddr;
  logic [255:0] ram_rdata;
  logic [FIFO_CNT_W-1:0] stored;

  assign ram_we = mine && !rd_data.desc && !chan_stop;

  wt_ram_1r1w #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(256)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .we(ram_we),
      .waddr(ram_waddr),
      .wdata(rd_data.data),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // WORD WINDOW
  // Two words give every 8-byte beat whatever its offset in the first word. A third place lets
  // the RAM read be decided from registers alone, so the port's ready never reaches the RAM.
  localparam int unsigned WINDOW = 3;

  logic [WINDOW-1:0][255:0] window;
  logic [1:0] window_count;
  logic read_inflight;
  logic [1:0] word_pops;
  logic [1:0] after_pop;

  assign after_pop = window_count - word_pops;
  assign ram_re = (stored != '0) && ((32'(window_count) + 32'(read_inflight)) < WINDOW) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_waddr <= '0;
      ram_raddr <= '0;
      stored <= '0;
      committed <= '0;
      window_count <= '0;
      read_inflight <= 1'b0;
    end else if (flush) begin
      ram_waddr <= '0;
      ram_raddr <= '0;
      stored <= '0;
      committed <= '0;
      window_count <= '0;
      read_inflight <= 1'b0;
    end else begin
      ram_waddr <= ram_waddr + FIFO_PTR_W'(ram_we);
      ram_raddr <= ram_raddr + FIFO_PTR_W'(ram_re);
      stored <= stored + FIFO_CNT_W'(ram_we) - FIFO_CNT_W'(ram_re);
      committed <= committed + (data_take ? FIFO_CNT_W'(read_words) : '0) - FIFO_CNT_W'(ram_re);
      window_count <= after_pop + 2'(read_inflight);
      read_inflight <= ram_re;
    end
  end

  always_ff @(posedge clk) begin
    if (word_pops == 2'd1) begin
      window[0] <= window[1];
      window[1] <= window[2];
    end else if (word_pops == 2'd2) begin
      window[0] <= window[2];
    end
    if (read_inflight) begin
      window[after_pop] <= ram_rdata;
    end
  end

  // REPACKING
  logic pack_active;
  logic [4:0] pack_pos;
  logic [24:0] pack_left;
  logic [3:0] take_bytes;
  logic need_second;
  logic [5:0] pos_next;
  logic emit;
  logic out_free;
  logic [511:0] window_bits;
  logic [63:0] beat_data;
  logic [7:0] beat_keep;
  logic pack_last;

  assign take_bytes = (pack_left < 25'(BEAT_BYTES)) ? 4'(pack_left) : 4'(BEAT_BYTES);
  assign need_second = (6'(pack_pos) + 6'(take_bytes)) > 6'(WORD_BYTES);
  assign pos_next = 6'(pack_pos) + 6'(BEAT_BYTES);
  assign out_free = !h2c.valid || h2c_ready;
  assign emit = pack_active && !chan_stop && out_free
      && (window_count >= (need_second ? 2'd2 : 2'd1));
  assign pack_last = (pack_left == 25'(take_bytes));
  assign window_bits = {window[1], window[0]};
  assign beat_data = window_bits[{1'b0, pack_pos, 3'b000}+:64];
  assign beat_keep = 8'((9'd1 << take_bytes) - 9'd1);

  always_comb begin
    word_pops = 2'd0;
    if (emit) begin
      if (pack_last) begin
        word_pops = need_second ? 2'd2 : 2'd1;
      end else if (pos_next >= 6'(WORD_BYTES)) begin
        word_pops = 2'd1;
      end
    end
  end

  assign info_pop  = emit && pack_last;
  assign desc_done = info_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_active <= 1'b0;
      pack_pos <= '0;
      pack_left <= '0;
    end else if (flush) begin
      pack_active <= 1'b0;
    end else if (!pack_active) begin
      if (info_count != '0 && !chan_stop) begin
        pack_active <= 1'b1;
        pack_pos <= info_offset[info_rptr];
        pack_left <= info_len[info_rptr];
      end
    end else if (emit) begin
      pack_pos  <= 5'(pos_next);
      pack_left <= pack_left - 25'(take_bytes);
      if (pack_last) begin
        pack_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2c <= '0;
    end else if (flush) begin
      h2c <= '0;
    end else if (emit) begin
      h2c.valid <= 1'b1;
      h2c.data  <= beat_data;
      h2c.keep  <= beat_keep;
      h2c.last  <= pack_last && info_eop[info_rptr];
      h2c.user  <= 1'b0;
    end else if (h2c_ready) begin
      h2c.valid <= 1'b0;
    end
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
      wr_req <= '0;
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
        wr_req.addr <= {wb_addr[63:3], 3'b000};
        wr_req.dwords <= 11'd2;
        wr_req.first_be <= 4'hf;
        wr_req.last_be <= 4'hf;
      end
    end
  end

  assign wr_beat.dw_keep = 8'b0000_0011;
  assign wr_beat.data = {192'd0, 48'd0, wb_head};
  // Registers only, because the flush that follows fans out widely.
  assign busy_write = wb_active || wr_req.valid;

  assign quiet = !cur_valid && (info_count == '0) && !pack_active && !h2c.valid
      && (outstanding == '0) && !rd_req.valid && !wb_pending && !wr_req.valid && !wb_active;

  // INTERRUPT EVENTS
  // With WB_EN an event waits until the head write-back that covers its descriptor is granted,
  // so the message can never overtake it on RQ. Events then leave one a cycle.
  localparam int unsigned EVENT_W = 8;

  logic [EVENT_W-1:0] owed;
  logic [EVENT_W-1:0] covered;
  logic [EVENT_W-1:0] release_count;
  logic irq_done;
  logic wb_granted;

  assign irq_done   = desc_done && info_irq[info_rptr];
  assign wb_granted = wr_req.valid && wr_grant;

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
      if (wb_load) begin
        covered <= owed;
        owed <= EVENT_W'(irq_done && wb_en);
      end else begin
        owed <= owed + EVENT_W'(irq_done && wb_en);
      end
      release_count <= release_count + EVENT_W'(irq_done && !wb_en)
          + (wb_granted ? covered : '0) - EVENT_W'(release_count != '0);
    end
  end

  assign irq_events = 2'(release_count != '0) + 2'(halt_event);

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

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> stored != FIFO_CNT_W'(FIFO_WORDS))
  else $error("wt_dma_h2c: data FIFO overflow");

  a_fifo_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= committed)
  else $error("wt_dma_h2c: data beyond the reserved room");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      mine && rd_data.last && !chan_stop |-> outstanding != '0)
  else $error("wt_dma_h2c: read data without an outstanding read");

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      h2c.valid && !h2c_ready && !flush |=> h2c.valid && $stable(
      h2c
  ))
  else $error("wt_dma_h2c: stream beat changed before it was taken");

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(window_count) <= WINDOW)
  else $error("wt_dma_h2c: word window overflow");

  a_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_room)
  else $error("wt_dma_h2c: descriptor info queue overflow");

endmodule
