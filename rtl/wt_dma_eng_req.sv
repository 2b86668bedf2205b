// Requester of the DMA engine: masks sources, picks round robin and forms RQ beats.
module wt_dma_eng_req
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
#(
    parameter type req_beat_t = wt_req_beat_t
) (
    input logic clk,
    input logic rst_n,

    output req_beat_t  rq,
    input  logic       rq_ready,
    input  wt_credit_t credit,
    input  wt_link_t   link,

    input  wt_dma_rd_req_t  [  WT_DMA_CHANS-1:0] rd_req,
    output logic            [  WT_DMA_CHANS-1:0] rd_grant,
    input  wt_dma_wr_req_t  [WT_DMA_SOURCES-1:0] wr_req,
    output logic            [WT_DMA_SOURCES-1:0] wr_grant,
    input  wt_dma_wr_beat_t [WT_DMA_SOURCES-1:0] wr_beat,
    output logic            [WT_DMA_SOURCES-1:0] wr_pop,

    input logic [WT_DMA_CHANS-1:0] chan_block,  // stopped or in error
    input logic [WT_DMA_CHANS-1:0] chan_room,   // under the tag quota

    input  logic          free_any,
    input  wt_dma_index_t free_index,
    input  wt_dma_gen_t   free_gen,
    output wt_dma_issue_t issue
);

  localparam int unsigned SrcW = $clog2(WT_DMA_SRC_ALL);
  localparam int unsigned DataCreditW = 9;  // data credits of one write, up to 256
  localparam int unsigned HdrSumW = 9;
  localparam int unsigned DataSumW = 13;
  localparam int unsigned DwordW = 11;

  // Credits one TLP takes
  typedef struct packed {
    logic posted_hdr;
    logic [DataCreditW-1:0] posted_data;
    logic nonposted_hdr;
  } cost_t;

  req_beat_t rq_d;
  cost_t cost_d;
  cost_t sent_q;  // sent in the previous cycle
  cost_t sent2_q;  // sent two cycles before

  logic wr_active_q;
  logic [$clog2(WT_DMA_SOURCES)-1:0] wr_src_q;
  logic [WT_DMA_BEAT_W-1:0] wr_left_q;

  // RQ SKID
  // A head register that drives RQ and one spare place, so RQ's ready reaches only these and
  // not the pick. A beat can be loaded whenever the spare is free at the start of the cycle,
  // which keeps RQ busy in every cycle.
  req_beat_t rq_head;
  req_beat_t rq_spare;
  cost_t cost_head;
  cost_t cost_spare;
  logic rq_room;
  logic rq_pop;

  assign rq_room = !rq_spare.valid;
  assign rq_pop  = rq_head.valid && rq_ready;

  // CREDITS
  // The levels come through the boundary register and are registered once more here, less the
  // TLPs they may not show yet: those sent in the three cycles before the load, the last of them
  // while it is accepted. A level that the sends take below zero reads as zero. A TLP is picked
  // only while a skid place is free, so at most one TLP waits ahead of it. By the time it is sent
  // the level may already show the waiting TLP, and the rule still takes that off as sent in
  // the previous cycle, so the waiting TLP counts twice.
  cost_t pend;
  cost_t sent_now;
  logic link_ok;
  logic nonposted_ok;
  logic posted_ok;
  logic [HdrSumW:0] nonposted_diff;  // with a borrow bit
  logic [HdrSumW:0] posted_diff;
  logic [DataSumW:0] data_diff;
  logic [HdrSumW-1:0] nonposted_left_q;
  logic [HdrSumW-1:0] posted_left_q;
  logic [DataSumW-1:0] data_left_q;
  logic [WT_DMA_SOURCES-1:0][DataCreditW-1:0] wr_cost;
  logic [WT_DMA_SOURCES-1:0] data_ok;

  assign pend = (rq_head.valid && rq_head.sop) ? cost_head : '0;
  assign sent_now = (rq_pop && rq_head.sop) ? cost_head : '0;
  assign link_ok = link.link_up && link.bus_master;

  assign nonposted_diff = (HdrSumW + 1)'(credit.nonposted_hdr) - (HdrSumW + 1)'(sent_now.nonposted_hdr)
      - (HdrSumW + 1)'(sent_q.nonposted_hdr) - (HdrSumW + 1)'(sent2_q.nonposted_hdr);
  assign posted_diff = (HdrSumW + 1)'(credit.posted_hdr) - (HdrSumW + 1)'(sent_now.posted_hdr)
      - (HdrSumW + 1)'(sent_q.posted_hdr) - (HdrSumW + 1)'(sent2_q.posted_hdr);
  assign data_diff = (DataSumW + 1)'(credit.posted_data) - (DataSumW + 1)'(sent_now.posted_data)
      - (DataSumW + 1)'(sent_q.posted_data) - (DataSumW + 1)'(sent2_q.posted_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonposted_left_q <= '0;
      posted_left_q    <= '0;
      data_left_q      <= '0;
    end else begin
      nonposted_left_q <= nonposted_diff[HdrSumW] ? '0 : nonposted_diff[HdrSumW-1:0];
      posted_left_q    <= posted_diff[HdrSumW] ? '0 : posted_diff[HdrSumW-1:0];
      data_left_q      <= data_diff[DataSumW] ? '0 : data_diff[DataSumW-1:0];
    end
  end

  assign nonposted_ok = nonposted_left_q >= HdrSumW'({pend.nonposted_hdr, 1'b0}) + HdrSumW'(1);
  assign posted_ok = posted_left_q >= HdrSumW'({pend.posted_hdr, 1'b0}) + HdrSumW'(1);

  always_comb begin
    for (int unsigned s = 0; s < WT_DMA_SOURCES; s++) begin
      wr_cost[s] = DataCreditW'((DwordW'(wr_req[s].dwords) + DwordW'(3)) >> 2);
      data_ok[s] = data_left_q >= DataSumW'({pend.posted_data, 1'b0}) + DataSumW'(wr_cost[s]);
    end
  end

  // MASKS
  logic [WT_DMA_SRC_ALL-1:0] eligible;
  logic can_start;

  assign can_start = rq_room && !wr_active_q;

  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      eligible[c] = rd_req[c].valid && link_ok && nonposted_ok && free_any && chan_room[c] &&
          !chan_block[c];
    end
    for (int unsigned s = 0; s < WT_DMA_SOURCES; s++) begin
      eligible[WT_DMA_CHANS+s] = wr_req[s].valid && link_ok && posted_ok && data_ok[s] &&
          ((s >= WT_DMA_CHANS) || !chan_block[s]);
    end
  end

  // ROUND ROBIN
  // Descriptor fetches go first, so channels with deep read FIFOs cannot keep every tag from a
  // ring that waits for its descriptors. Reads and writes take turns when both wait, and each
  // kind keeps its own round robin, so the writes picked between reads do not hand every freed
  // tag to the lowest channel.
  localparam logic [WT_DMA_SRC_ALL-1:0] READS = WT_DMA_SRC_ALL'((1 << WT_DMA_CHANS) - 1);

  logic pick_valid;
  logic [SrcW-1:0] pick;
  logic [SrcW-1:0] rr_read_q;
  logic [SrcW-1:0] rr_write_q;
  logic last_write_q;
  logic [WT_DMA_SRC_ALL-1:0] fetching;
  logic [WT_DMA_SRC_ALL-1:0] pool;
  logic [WT_DMA_SRC_ALL-1:0] read_pool;
  logic [WT_DMA_SRC_ALL-1:0] write_pool;
  logic [SrcW-1:0] read_pick;
  logic [SrcW-1:0] write_pick;
  logic take_write;

  function automatic logic [SrcW-1:0] rr_next(input logic [WT_DMA_SRC_ALL-1:0] mask,
                                              input logic [SrcW-1:0] last);
    logic found_high;
    logic [SrcW-1:0] high;
    logic [SrcW-1:0] low;
    found_high = 1'b0;
    high = '0;
    low = '0;
    for (int i = WT_DMA_SRC_ALL - 1; i >= 0; i--) begin
      if (mask[i]) begin
        low = SrcW'(i);
        if (SrcW'(i) > last) begin
          found_high = 1'b1;
          high = SrcW'(i);
        end
      end
    end
    return found_high ? high : low;
  endfunction

  always_comb begin
    fetching = '0;
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      fetching[c] = eligible[c] && rd_req[c].desc;
    end
    pool = (fetching != '0) ? fetching : eligible;
  end

  assign read_pool = pool & READS;
  assign write_pool = pool & ~READS;
  assign read_pick = rr_next(read_pool, rr_read_q);
  assign write_pick = rr_next(write_pool, rr_write_q);
  assign take_write = (write_pool != '0) && ((read_pool == '0) || !last_write_q);
  assign pick_valid = can_start && (|eligible);
  assign pick = take_write ? write_pick : read_pick;

  // READ HEADER
  wt_dma_rd_req_t read;
  wt_dma_chan_t read_chan;
  logic [DwordW-1:0] read_dwords;
  logic [1:0] read_end;
  logic [3:0] read_first_be;
  logic [3:0] read_last_be;

  // Last byte of every request, ahead of the pick
  wt_dma_offset_t [WT_DMA_CHANS-1:0] read_last;

  always_comb begin
    for (int unsigned c = 0; c < WT_DMA_CHANS; c++) begin
      read_last[c] = rd_req[c].addr[WT_DMA_OFFSET_W-1:0] + WT_DMA_OFFSET_W'(rd_req[c].bytes - 1'b1);
    end
  end

  assign read_chan = WT_DMA_CHAN_W'(pick);
  assign read = rd_req[read_chan];
  assign read_dwords = (DwordW'(read.addr[1:0]) + DwordW'(read.bytes) + DwordW'(3)) >> 2;
  assign read_end = read.addr[1:0] + 2'(read.bytes - 1'b1);

  always_comb begin
    read_first_be = 4'b1111 << read.addr[1:0];
    read_last_be  = 4'b1111 >> (2'd3 - read_end);
    if (read_dwords == DwordW'(1)) begin
      read_first_be = read_first_be & read_last_be;
      read_last_be  = 4'b0000;
    end
  end

  // WRITE SOURCE
  logic [$clog2(WT_DMA_SOURCES)-1:0] write_src;
  wt_dma_wr_req_t write;
  logic [WT_DMA_BEAT_W-1:0] write_beats;

  wt_dma_wr_beat_t write_beat;
  wt_dma_wr_beat_t stream_beat;
  logic [DataCreditW-1:0] write_cost;

  assign write_src = (pick >= SrcW'(WT_DMA_CHANS)) ? $bits(
      write_src
  )'(pick - SrcW'(WT_DMA_CHANS)) : '0;

  // Selects by compare, so no index passes the nine sources
  always_comb begin
    write = '0;
    write_beat = '0;
    write_cost = '0;
    stream_beat = '0;
    for (int unsigned s = 0; s < WT_DMA_SOURCES; s++) begin
      if (write_src == $bits(write_src)'(s)) begin
        write = wr_req[s];
        write_beat = wr_beat[s];
        write_cost = wr_cost[s];
      end
      if (wr_src_q == $bits(wr_src_q)'(s)) begin
        stream_beat = wr_beat[s];
      end
    end
  end

  assign write_beats = WT_DMA_BEAT_W'((DwordW'(write.dwords) + DwordW'(7)) >> 3);

  // BEAT
  logic pick_read;
  logic pick_write;

  assign pick_read  = pick_valid && (pick < SrcW'(WT_DMA_CHANS));
  assign pick_write = pick_valid && (pick >= SrcW'(WT_DMA_CHANS));

  always_comb begin
    rq_d     = '0;
    cost_d   = '0;
    rd_grant = '0;
    wr_grant = '0;
    wr_pop   = '0;
    issue    = '0;
    if (rq_room && wr_active_q) begin
      rq_d.valid = 1'b1;
      rq_d.eop = wr_left_q == WT_DMA_BEAT_W'(1);
      rq_d.dw_keep = stream_beat.dw_keep;
      rq_d.data = stream_beat.data;
      for (int unsigned s = 0; s < WT_DMA_SOURCES; s++) begin
        wr_pop[s] = wr_src_q == $bits(wr_src_q)'(s);
      end
    end else if (pick_read) begin
      rq_d.valid = 1'b1;
      rq_d.sop = 1'b1;
      rq_d.eop = 1'b1;
      rq_d.hdr.kind = WT_TLP_MRD;
      rq_d.hdr.addr = {read.addr[63:2], 2'b00};
      rq_d.hdr.dwords = read_dwords;
      rq_d.hdr.first_be = read_first_be;
      rq_d.hdr.last_be = read_last_be;
      rq_d.hdr.requester_id = link.requester_id;
      rq_d.hdr.tag = {free_gen, free_index};
      cost_d.nonposted_hdr = 1'b1;
      rd_grant[read_chan] = 1'b1;
      issue.valid = 1'b1;
      issue.index = free_index;
      issue.chan = read_chan;
      issue.bytes = read.bytes;
      issue.offset = read.addr[WT_DMA_OFFSET_W-1:0];
      issue.last = read_last[read_chan];
      issue.desc = read.desc;
    end else if (pick_write) begin
      rq_d.valid = 1'b1;
      rq_d.sop = 1'b1;
      rq_d.eop = write_beats == WT_DMA_BEAT_W'(1);
      rq_d.dw_keep = write_beat.dw_keep;
      rq_d.data = write_beat.data;
      rq_d.hdr.kind = WT_TLP_MWR;
      rq_d.hdr.addr = write.addr;
      rq_d.hdr.dwords = write.dwords;
      rq_d.hdr.first_be = write.first_be;
      rq_d.hdr.last_be = write.last_be;
      rq_d.hdr.requester_id = link.requester_id;
      cost_d.posted_hdr = 1'b1;
      cost_d.posted_data = write_cost;
      for (int unsigned s = 0; s < WT_DMA_SOURCES; s++) begin
        wr_grant[s] = write_src == $bits(write_src)'(s);
        wr_pop[s]   = write_src == $bits(write_src)'(s);
      end
    end
  end

  // REQUEST STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head <= '0;
      rq_spare <= '0;
      cost_head <= '0;
      cost_spare <= '0;
    end else if (!rq_head.valid || rq_pop) begin
      if (rq_spare.valid) begin
        rq_head <= rq_spare;
        cost_head <= cost_spare;
        rq_spare.valid <= 1'b0;
      end else begin
        rq_head   <= rq_d;
        cost_head <= cost_d;
      end
    end else if (rq_d.valid) begin
      rq_spare   <= rq_d;
      cost_spare <= cost_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q       <= '0;
      sent2_q      <= '0;
      wr_active_q  <= 1'b0;
      wr_src_q     <= '0;
      wr_left_q    <= '0;
      rr_read_q    <= '0;
      rr_write_q   <= '0;
      last_write_q <= 1'b0;
    end else begin
      sent_q  <= sent_now;
      sent2_q <= sent_q;
      if (rq_room && wr_active_q) begin
        wr_left_q   <= wr_left_q - 1'b1;
        wr_active_q <= wr_left_q != WT_DMA_BEAT_W'(1);
      end else if (pick_write) begin
        wr_src_q    <= write_src;
        wr_left_q   <= write_beats - 1'b1;
        wr_active_q <= write_beats != WT_DMA_BEAT_W'(1);
      end
      if (pick_valid && take_write) begin
        rr_write_q   <= pick;
        last_write_q <= 1'b1;
      end else if (pick_valid) begin
        rr_read_q    <= pick;
        last_write_q <= 1'b0;
      end
    end
  end

  assign rq = rq_head;

  // ASSERTIONS
  a_rq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rq.valid && !rq_ready |=> $stable(rq))
  else $error("wt_dma_eng_req: RQ beat changed before it was accepted");

  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_d.valid |-> rq_room)
  else $error("wt_dma_eng_req: RQ beat loaded into a full skid");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_grant, wr_grant}))
  else $error("wt_dma_eng_req: two requests granted in one cycle");

  a_pop_granted :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_pop))
  else $error("wt_dma_eng_req: two write sources popped in one cycle");

  a_issue_link :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_grant != '0) || (wr_grant != '0) |-> link_ok)
  else $error("wt_dma_eng_req: request issued while the link is down or bus mastering is off");

  a_no_grant_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) wr_active_q |-> !pick_valid)
  else $error("wt_dma_eng_req: request granted while a write is streaming");

  for (genvar c = 0; c < WT_DMA_CHANS; c++) begin : g_assert_read
    // A stopped or failed channel may withdraw its request.
    a_rd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[c].valid && !rd_grant[c] && !chan_block[c] |=>
        chan_block[c] || (rd_req[c].valid && $stable(
        rd_req[c]
    )))
    else $error("wt_dma_eng_req: read request %0d changed before its grant", c);

    // A channel forms a read in the cycle before it first presents it, from its own register
    // of the setting seen here a cycle earlier, and may hold the read past a later change. The
    // size is checked when the read is first presented, and a_rd_stable keeps it to the grant.
    a_rd_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[c].valid |-> (rd_req[c].bytes != '0) && (32'(rd_req[c].bytes) <= WT_DMA_SLOT_BYTES) &&
        (($past(
        rd_req[c].valid && !rd_grant[c]
    ) && $stable(
        rd_req[c]
    )) || (32'(rd_req[c].bytes) <= (32'd128 << $past(
        link.max_read, 2
    )))))
    else $error("wt_dma_eng_req: read request %0d over the maximum read size", c);

    a_rd_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[c].valid |-> 32'(rd_req[c].addr[8:0]) + 32'(rd_req[c].bytes) <= WT_DMA_SLOT_BYTES)
    else $error("wt_dma_eng_req: read request %0d crosses a 512-byte block", c);

    a_rd_grant_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) rd_grant[c] |-> !chan_block[c] && chan_room[c])
    else $error("wt_dma_eng_req: read granted to a blocked channel %0d", c);
  end

  for (genvar s = 0; s < WT_DMA_SOURCES; s++) begin : g_assert_write
    // A stopped or failed channel may withdraw its request.
    if (s < WT_DMA_CHANS) begin : g_chan
      a_wr_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_req[s].valid && !wr_grant[s] && !chan_block[s] |=>
          chan_block[s] || (wr_req[s].valid && $stable(
          wr_req[s]
      )))
      else $error("wt_dma_eng_req: write request %0d changed before its grant", s);
    end else begin : g_msix
      a_wr_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_req[s].valid && !wr_grant[s] |=> wr_req[s].valid && $stable(
          wr_req[s]
      ))
      else $error("wt_dma_eng_req: write request %0d changed before its grant", s);
    end

    // A C2H channel queues its writes with the size they were formed with, and checks that
    // size itself. Here a write is bounded by the largest block that any setting gives.
    a_wr_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req[s].valid |-> (wr_req[s].dwords != '0) &&
        (32'(wr_req[s].dwords) * 4 <= WT_DMA_SLOT_BYTES))
    else $error("wt_dma_eng_req: write request %0d over the max payload", s);

    a_wr_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req[s].valid |-> 32'(wr_req[s].addr[11:2]) + 32'(wr_req[s].dwords) <= 32'd1024)
    else $error("wt_dma_eng_req: write request %0d crosses a 4 KB boundary", s);
  end

endmodule
