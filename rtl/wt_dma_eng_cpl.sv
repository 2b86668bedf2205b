// Completion pipeline of the DMA engine: tag check, entry update and data into the reorder buffer.
module wt_dma_eng_cpl
  import wt_pkg::*;
  import wt_dma_eng_pkg::*;
#(
    parameter type cpl_beat_t = wt_cpl_beat_t
) (
    input logic clk,
    input logic rst_n,

    input  cpl_beat_t rc,
    output logic      rc_ready,

    input  wt_dma_tag_t     [WT_DMA_TAGS-1:0] entry,
    output wt_dma_tag_upd_t                   upd,
    output logic            [WT_DMA_TAGS-1:0] defer,  // timeout waits for these indexes
    output logic            [WT_DMA_TAGS-1:0] busy,   // slot data still being written

    output logic          err_valid,
    output wt_dma_chan_t  err_chan,
    output wt_dma_cause_e err_cause,
    output logic          dropped,
    output logic          poisoned,

    output logic             [WT_DMA_LANES-1:0]       ram_we,
    output wt_dma_ram_addr_t [WT_DMA_LANES-1:0]       ram_waddr,
    output logic             [WT_DMA_LANES-1:0][31:0] ram_wdata
);

  localparam int unsigned ByteCountW = 13;
  localparam int unsigned SpanW = 14;

  // Entry fields read in stage 1
  typedef struct packed {
    logic hit;
    wt_dma_chan_t owner;
    wt_dma_bytes_t remain;
    wt_dma_offset_t next;
    logic err;
  } snap_t;

  logic ready_q;
  logic s1_valid_q;
  logic s2_valid_q;
  cpl_beat_t s1_data_q;
  cpl_beat_t s2_data_q;
  cpl_beat_t s1_q;
  cpl_beat_t s2_q;
  snap_t s2_snap_q;
  snap_t s1_snap;

  // Length checks of a part, from its header alone
  typedef struct packed {
    logic [ByteCountW-1:0] part_bytes;
    logic dwords_ok;
  } part_t;

  part_t s1_part;
  part_t s2_part_q;
  wt_dma_index_t s1_index;
  wt_dma_index_t s2_index;
  wt_dma_tag_t s1_entry;

  // INPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign rc_ready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rc.valid && ready_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_comb begin
    s1_q = s1_data_q;
    s1_q.valid = s1_valid_q;
    s2_q = s2_data_q;
    s2_q.valid = s2_valid_q;
  end

  always_ff @(posedge clk) begin
    s1_data_q <= rc;
    s2_data_q <= s1_q;
    s2_snap_q <= s1_snap;
    s2_part_q <= s1_part;
  end


  // STAGE 1
  // The stage 2 write of this cycle is forwarded to a read of the same index.
  assign s1_index = s1_q.hdr.tag[WT_DMA_TAG_W-1:0];

  always_comb begin
    s1_entry = entry[s1_index];
    if (upd.valid && (upd.index == s1_index)) begin
      s1_entry.state  = upd.state;
      s1_entry.remain = upd.remain;
      s1_entry.next   = upd.next;
      s1_entry.err    = upd.err;
    end
    s1_snap.hit = s1_q.sop && (s1_entry.state == WT_TAG_LIVE) &&
        (s1_entry.gen == s1_q.hdr.tag[WT_DMA_TAG_W+:WT_DMA_GEN_W]);
    s1_snap.owner = s1_entry.owner;
    s1_snap.remain = s1_entry.remain;
    s1_snap.next = s1_entry.next;
    s1_snap.err = s1_entry.err;
  end

  // STAGE 1 LENGTH CHECKS
  // A stage 2 error blocks its channel's requests in the same cycle, so the arithmetic on the
  // header is done here and stage 2 keeps only the compares with the entry.
  logic [      1:0] first_byte;
  logic [SpanW-1:0] span;
  logic [SpanW-1:0] need_dwords;
  logic             last_part;

  assign first_byte = s1_q.hdr.lower_addr[1:0];
  assign span = SpanW'(first_byte) + SpanW'(s1_q.hdr.byte_count);
  assign need_dwords = (span + SpanW'(3)) >> 2;

  always_comb begin
    last_part = SpanW'(s1_q.hdr.dwords) >= need_dwords;
    s1_part.part_bytes = last_part ? s1_q.hdr.byte_count
        : ByteCountW'({s1_q.hdr.dwords, 2'b00}) - ByteCountW'(first_byte);
    s1_part.dwords_ok = (s1_q.hdr.dwords != '0) && (SpanW'(s1_q.hdr.dwords) <= need_dwords);
  end

  // STAGE 2 CHECKS
  logic                  s2_head;
  logic [ByteCountW-1:0] part_bytes;
  logic                  sound;
  logic                  status_ur;
  logic                  status_ca;
  logic                  status_sc;
  logic                  take_data;

  assign s2_head = s2_q.valid && s2_q.sop;
  assign s2_index = s2_q.hdr.tag[WT_DMA_TAG_W-1:0];
  assign part_bytes = s2_part_q.part_bytes;
  assign sound = (s2_q.hdr.byte_count == ByteCountW'(s2_snap_q.remain)) &&
      (s2_q.hdr.lower_addr == s2_snap_q.next[6:0]) && s2_part_q.dwords_ok;
  assign status_sc = s2_q.hdr.status == WT_CPL_SC;
  assign status_ur = s2_q.hdr.status == WT_CPL_UR;
  assign status_ca = s2_q.hdr.status == WT_CPL_CA;
  assign take_data = s2_head && s2_snap_q.hit && status_sc && sound;

  // STAGE 2 ENTRY WRITE
  always_comb begin
    upd.valid = s2_head && s2_snap_q.hit;
    upd.index = s2_index;
    upd.owner = s2_snap_q.owner;
    upd.state = WT_TAG_FREE;
    upd.remain = s2_snap_q.remain;
    upd.next = s2_snap_q.next;
    upd.err = 1'b1;
    err_valid = upd.valid;
    err_chan = s2_snap_q.owner;
    err_cause = WT_DMA_CAUSE_MALFORMED;
    poisoned = 1'b0;
    if (status_ur || status_ca) begin
      err_cause = status_ur ? WT_DMA_CAUSE_UR : WT_DMA_CAUSE_CA;
      poisoned  = upd.valid;
    end else if (!status_sc || !sound) begin
      upd.state = WT_TAG_QUAR;
    end else begin
      upd.remain = s2_snap_q.remain - WT_DMA_READ_W'(part_bytes);
      upd.next = s2_snap_q.next + WT_DMA_OFFSET_W'(part_bytes);
      upd.err = s2_snap_q.err || s2_q.hdr.poisoned;
      upd.state = (upd.remain == '0) ? WT_TAG_FREE : WT_TAG_LIVE;
      err_valid = upd.valid && s2_q.hdr.poisoned;
      err_cause = WT_DMA_CAUSE_POISONED;
      poisoned = upd.valid && s2_q.hdr.poisoned;
    end
  end

  assign dropped = s2_head && !s2_snap_q.hit;

  // DATA CONTEXT
  // Beats after the head of a completion write where the head put them, even after the head
  // retired the tag. The drain waits on busy until the last beat is written.
  logic ctx_write_q;
  wt_dma_index_t ctx_index_q;
  logic [WT_DMA_LANE_W-1:0] ctx_rot_q;
  logic [WT_DMA_BLOCK_W-1:0] ctx_block_q;
  logic beat_write;
  wt_dma_index_t beat_index;
  logic [WT_DMA_LANE_W-1:0] beat_rot;
  logic [WT_DMA_BLOCK_W-1:0] beat_block;

  always_comb begin
    if (s2_q.sop) begin
      beat_write = take_data;
      beat_index = s2_index;
      beat_rot   = s2_snap_q.next[2+:WT_DMA_LANE_W];
      beat_block = s2_snap_q.next[5+:WT_DMA_BLOCK_W];
    end else begin
      beat_write = s2_q.valid && ctx_write_q;
      beat_index = ctx_index_q;
      beat_rot   = ctx_rot_q;
      beat_block = ctx_block_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_write_q <= 1'b0;
      ctx_index_q <= '0;
      ctx_rot_q   <= '0;
      ctx_block_q <= '0;
    end else if (s2_q.valid) begin
      ctx_write_q <= beat_write && !s2_q.eop;
      ctx_index_q <= beat_index;
      ctx_rot_q   <= beat_rot;
      ctx_block_q <= beat_block + 1'b1;
    end
  end

  // LANE WRITES
  // Lane l holds the dword at slot offset 4l of each 32-byte block, so one beat is one write per
  // lane and a split completion writes only its own dwords.
  always_comb begin
    for (int unsigned l = 0; l < WT_DMA_LANES; l++) begin
      logic [WT_DMA_LANE_W-1:0] k;
      k = WT_DMA_LANE_W'(l) - beat_rot;
      ram_we[l] = beat_write && s2_q.dw_keep[k];
      ram_waddr[l] = {beat_index, beat_block + WT_DMA_BLOCK_W'(WT_DMA_LANE_W'(l) < beat_rot)};
      ram_wdata[l] = s2_q.data[32*k+:32];
    end
  end

  always_comb begin
    busy  = '0;
    defer = '0;
    // The head beat needs no mark, because its tag still reads live in this cycle.
    if (ctx_write_q) begin
      busy[ctx_index_q] = 1'b1;
    end
    if (s1_q.valid && s1_q.sop) begin
      defer[s1_index] = 1'b1;
    end
    if (s2_head) begin
      defer[s2_index] = 1'b1;
    end
  end

  // ASSERTIONS
  a_rc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |=> rc_ready)
  else $error("wt_dma_eng_cpl: completions held back out of reset");

  logic in_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_part_q <= 1'b0;
    end else if (rc.valid && rc_ready) begin
      in_part_q <= !rc.eop;
    end
  end

  a_rc_framing :
  assert property (@(posedge clk) disable iff (!rst_n) rc.valid && rc_ready |-> rc.sop == !in_part_q)
  else $error("wt_dma_eng_cpl: completion beat outside its frame");

  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_data |-> (entry[s2_index].state == WT_TAG_LIVE) && entry[s2_index].held)
  else $error("wt_dma_eng_cpl: completion data for a tag that is not live");

  a_write_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_write |-> busy[beat_index] || (entry[beat_index].state == WT_TAG_LIVE))
  else $error("wt_dma_eng_cpl: slot written while the drain may read it");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_write |-> entry[beat_index].held)
  else $error("wt_dma_eng_cpl: data written into a slot that is not held");

  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_data |-> 32'(s2_snap_q.next) + 32'(part_bytes) <= WT_DMA_SLOT_BYTES)
  else $error("wt_dma_eng_cpl: completion data past the end of its slot");

  a_keep_dwords :
  assert property (@(posedge clk) disable iff (!rst_n) take_data |-> $countones(
      s2_q.dw_keep
  ) <= 32'(s2_q.hdr.dwords))
  else $error("wt_dma_eng_cpl: more dwords kept than the header gives");

  a_err_hit :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> upd.valid)
  else $error("wt_dma_eng_cpl: error raised by a dropped completion");

endmodule
