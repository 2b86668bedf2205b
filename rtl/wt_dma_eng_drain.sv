// Per-channel drain queues of the DMA engine and the reader that delivers slots on rd_data.
module wt_dma_eng_drain
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input wt_dma_issue_t                    issue,
    input wt_dma_tag_t   [ WT_DMA_TAGS-1:0] entry,
    input logic          [ WT_DMA_TAGS-1:0] busy,
    input logic          [WT_DMA_CHANS-1:0] discard,     // stopped or in error
    input logic          [WT_DMA_CHANS-1:0] discard_now, // the same with the errors of this cycle

    output logic          [ WT_DMA_TAGS-1:0] release_mask,
    output wt_dma_count_t [WT_DMA_CHANS-1:0] queue_count,
    output logic          [WT_DMA_CHANS-1:0] delivering,

    output logic                     ram_re,
    output wt_dma_ram_addr_t         ram_raddr,
    input  logic             [255:0] ram_rdata,

    output wt_dma_rd_data_t rd_data
);

  localparam int unsigned KeepW = 32;
  localparam int unsigned ByteW = 5;

  // REQUEST INFO
  wt_dma_offset_t [WT_DMA_TAGS-1:0] info_start_q;
  wt_dma_offset_t [WT_DMA_TAGS-1:0] info_end_q;
  logic [WT_DMA_TAGS-1:0] info_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_start_q <= '0;
      info_end_q   <= '0;
      info_desc_q  <= '0;
    end else if (issue.valid) begin
      info_start_q[issue.index] <= issue.offset;
      info_end_q[issue.index]   <= issue.last;
      info_desc_q[issue.index]  <= issue.desc;
    end
  end

  // QUEUES
  // Each queue is a list threaded through one link per index, so eight queues of up to 32
  // entries cost 32 links.
  wt_dma_index_t [WT_DMA_TAGS-1:0] link_q;
  wt_dma_index_t [WT_DMA_CHANS-1:0] head_q;
  wt_dma_index_t [WT_DMA_CHANS-1:0] tail_q;
  wt_dma_count_t [WT_DMA_CHANS-1:0] count_q;
  logic [WT_DMA_CHANS-1:0] head_ready;
  logic [WT_DMA_CHANS-1:0] head_error;
  logic [WT_DMA_CHANS-1:0] want;
  logic [WT_DMA_CHANS-1:0] drop_pop;
  logic [WT_DMA_CHANS-1:0] pop;

  // READER
  logic reader_q;
  wt_dma_chan_t reader_chan_q;
  wt_dma_index_t reader_index_q;
  logic [WT_DMA_BLOCK_W-1:0] reader_block_q;
  logic [WT_DMA_BLOCK_W-1:0] reader_last_block_q;
  logic reader_first_q;
  logic [ByteW-1:0] reader_lo_q;
  logic [ByteW-1:0] reader_hi_q;
  logic reader_desc_q;
  logic reader_last;
  logic reader_abort;
  logic reader_done;
  logic reader_take;
  logic pick_valid;
  wt_dma_chan_t pick;
  wt_dma_chan_t rr_q;

  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      logic reading;
      reading = reader_q && (reader_chan_q == WT_DMA_CHAN_W'(c));
      head_ready[c] = (count_q[c] != '0) && (entry[head_q[c]].state != WT_TAG_LIVE) &&
          !busy[head_q[c]];
      head_error[c] = entry[head_q[c]].err;
      drop_pop[c] = head_ready[c] && (discard[c] || head_error[c]) && !reading;
      want[c] = head_ready[c] && !discard[c] && !head_error[c] && !reading;
    end
  end

  assign reader_last  = reader_q && (reader_block_q == reader_last_block_q);
  assign reader_abort = reader_q && discard[reader_chan_q];
  assign reader_done  = reader_last || reader_abort;
  assign reader_take  = (!reader_q || reader_done) && pick_valid;

  // Round robin after the last channel picked
  always_comb begin
    logic found_high;
    logic found_low;
    wt_dma_chan_t high;
    wt_dma_chan_t low;
    found_high = 1'b0;
    found_low = 1'b0;
    high = '0;
    low = '0;
    for (int c = WT_DMA_CHANS - 1; c >= 0; c--) begin
      if (want[c]) begin
        found_low = 1'b1;
        low = WT_DMA_CHAN_W'(c);
        if (WT_DMA_CHAN_W'(c) > rr_q) begin
          found_high = 1'b1;
          high = WT_DMA_CHAN_W'(c);
        end
      end
    end
    pick_valid = found_low;
    pick = found_high ? high : low;
  end

  always_comb begin
    pop = drop_pop;
    if (reader_done) begin
      pop[reader_chan_q] = 1'b1;
    end
    release_mask = '0;
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      if (pop[c]) begin
        release_mask[head_q[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
        logic push;
        push = issue.valid && (issue.chan == WT_DMA_CHAN_W'(c));
        count_q[c] <= count_q[c] + WT_DMA_COUNT_W'(push) - WT_DMA_COUNT_W'(pop[c]);
        if (push) begin
          tail_q[c] <= issue.index;
        end
        // The tail of an empty queue is stale and may be another channel's entry.
        if (push && (count_q[c] != '0)) begin
          link_q[tail_q[c]] <= issue.index;
        end
        if (push && ((count_q[c] == '0) || ((count_q[c] == WT_DMA_COUNT_W'(1)) && pop[c]))) begin
          head_q[c] <= issue.index;
        end else if (pop[c]) begin
          head_q[c] <= link_q[head_q[c]];
        end
      end
    end
  end

  assign queue_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_q            <= 1'b0;
      reader_chan_q       <= '0;
      reader_index_q      <= '0;
      reader_block_q      <= '0;
      reader_last_block_q <= '0;
      reader_first_q      <= 1'b0;
      reader_lo_q         <= '0;
      reader_hi_q         <= '0;
      reader_desc_q       <= 1'b0;
      rr_q                <= '0;
    end else if (reader_take) begin
      reader_q            <= 1'b1;
      reader_chan_q       <= pick;
      reader_index_q      <= head_q[pick];
      reader_block_q      <= info_start_q[head_q[pick]][ByteW+:WT_DMA_BLOCK_W];
      reader_last_block_q <= info_end_q[head_q[pick]][ByteW+:WT_DMA_BLOCK_W];
      reader_first_q      <= 1'b1;
      reader_lo_q         <= info_start_q[head_q[pick]][ByteW-1:0];
      reader_hi_q         <= info_end_q[head_q[pick]][ByteW-1:0];
      reader_desc_q       <= info_desc_q[head_q[pick]];
      rr_q                <= pick;
    end else if (reader_done) begin
      reader_q <= 1'b0;
    end else if (reader_q) begin
      reader_block_q <= reader_block_q + 1'b1;
      reader_first_q <= 1'b0;
    end
  end

  // SLOT READ
  wt_dma_rd_data_t read_q;
  wt_dma_rd_data_t out_q;
  logic [KeepW-1:0] keep_lo;
  logic [KeepW-1:0] keep_hi;

  assign ram_re = reader_q && !reader_abort;
  assign ram_raddr = {reader_index_q, reader_block_q};
  assign keep_lo = reader_first_q ? ({KeepW{1'b1}} << reader_lo_q) : {KeepW{1'b1}};
  assign keep_hi   = reader_last ? ({KeepW{1'b1}} >> (ByteW'(KeepW - 1) - reader_hi_q)) : {KeepW{1'b1}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      out_q  <= '0;
    end else begin
      read_q.valid <= ram_re;
      read_q.chan  <= reader_chan_q;
      read_q.desc  <= reader_desc_q;
      read_q.first <= reader_first_q;
      read_q.last  <= reader_last;
      read_q.keep  <= keep_lo & keep_hi;
      out_q        <= read_q;
      out_q.valid  <= read_q.valid && !discard_now[read_q.chan];
      out_q.data   <= ram_rdata;
    end
  end

  // A channel that stops or fails in the cycle its beat is registered still loses the beat. The
  // queues see an error one cycle late, which only delays a pop, and beats read meanwhile are
  // dropped here.
  always_comb begin
    rd_data = out_q;
    rd_data.valid = out_q.valid && !discard_now[out_q.chan];
  end

  always_comb begin
    delivering = '0;
    if (reader_q) begin
      delivering[reader_chan_q] = 1'b1;
    end
    if (read_q.valid) begin
      delivering[read_q.chan] = 1'b1;
    end
    if (out_q.valid) begin
      delivering[out_q.chan] = 1'b1;
    end
  end

  // ASSERTIONS
  function automatic wt_dma_count_t held_of(input wt_dma_tag_t [WT_DMA_TAGS-1:0] e, input int c);
    wt_dma_count_t n;
    n = '0;
    for (int unsigned i = 0; i < WT_DMA_TAGS; i++) begin
      if (e[i].held && (e[i].owner == WT_DMA_CHAN_W'(c))) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  for (genvar c = 0; c < WT_DMA_CHANS; c++) begin : g_assert_chan
    a_queue_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[c]) <= WT_DMA_TAGS)
    else $error("wt_dma_eng_drain: queue of channel %0d over the tag count", c);

    a_queue_head_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[c] != '0 |-> entry[head_q[c]].held && (entry[head_q[c]].owner == WT_DMA_CHAN_W'(c)))
    else $error("wt_dma_eng_drain: head of channel %0d not held by it", c);

    a_queue_held :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[c] == held_of(entry, c))
    else $error("wt_dma_eng_drain: queue of channel %0d differs from its held indexes", c);
  end

  a_read_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_re |-> entry[reader_index_q].held && (entry[reader_index_q].state != WT_TAG_LIVE) &&
      !busy[reader_index_q] && !entry[reader_index_q].err)
  else $error("wt_dma_eng_drain: read of a slot that is not ready for delivery");

  a_one_pop_per_index :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(release_mask) == $countones(pop))
  else $error("wt_dma_eng_drain: two pops release one index");

  a_read_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_take |-> (count_q[pick] != '0) && !discard[pick])
  else $error("wt_dma_eng_drain: delivery picked an empty or stopped channel");

endmodule
