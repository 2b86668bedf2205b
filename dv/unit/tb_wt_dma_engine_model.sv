// Behavioural DMA engine for the channel testbench: host memory, read latency and errors.
package tb_dma_host_pkg;

  logic [7:0] mem[longint unsigned];

  function automatic logic [7:0] read_byte(input longint unsigned addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return 8'(addr * 7 + 3);
  endfunction

  function automatic void write_byte(input longint unsigned addr, input logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic logic [63:0] read_word(input longint unsigned addr);
    logic [63:0] w;
    for (int i = 0; i < 8; i++) begin
      w[8*i+:8] = read_byte(addr + longint'(i));
    end
    return w;
  endfunction

  function automatic void write_word(input longint unsigned addr, input logic [63:0] w);
    for (int i = 0; i < 8; i++) begin
      write_byte(addr + longint'(i), w[8*i+:8]);
    end
  endfunction

  // Write log: one entry per write request, for MSI-X and ordering checks
  typedef struct {
    int source;
    longint unsigned addr;
    int dwords;
    logic [31:0] first_dword;
    longint cycle;
  } write_log_t;

  write_log_t write_log[$];

  // Knobs
  int read_latency = 250;  // cycles from grant to first data beat
  int latency_spread = 0;  // extra random cycles per read
  int fail_chan = -1;  // channel whose next read fails
  logic [3:0] fail_cause = 4'd2;
  longint unsigned reads_granted[8];
  longint unsigned read_bytes[8];

endpackage

module wt_dma_engine
  import wt_pkg::*;
  import tb_dma_host_pkg::*;
#(
    parameter type req_beat_t = wt_req_beat_t,
    parameter type cpl_beat_t = wt_cpl_beat_t
) (
    input logic clk,
    input logic rst_n,
    output req_beat_t rq,
    input logic rq_ready,
    input cpl_beat_t rc,
    output logic rc_ready,
    input wt_credit_t credit,
    input wt_link_t link,
    input wt_dma_cfg_t cfg,
    output wt_dma_stat_t stat,
    input wt_dma_rd_req_t [WT_DMA_CHANS-1:0] rd_req,
    output logic [WT_DMA_CHANS-1:0] rd_grant,
    output wt_dma_rd_data_t rd_data,
    input wt_dma_wr_req_t [WT_DMA_SOURCES-1:0] wr_req,
    output logic [WT_DMA_SOURCES-1:0] wr_grant,
    input wt_dma_wr_beat_t [WT_DMA_SOURCES-1:0] wr_beat,
    output logic [WT_DMA_SOURCES-1:0] wr_pop,
    input logic [WT_DMA_CHANS-1:0] chan_stop,
    output wt_dma_err_t [WT_DMA_CHANS-1:0] chan_err,
    output logic [WT_DMA_CHANS-1:0][5:0] chan_tags,
    output logic [WT_DMA_CHANS-1:0] chan_drained
);

  typedef struct {
    longint unsigned addr;
    int bytes;
    logic desc;
    longint due;
    logic fail;
  } read_t;

  read_t pending[WT_DMA_CHANS][$];
  longint now;
  int live;
  logic [WT_DMA_CHANS-1:0] errored;     // waiting for stop high then low
  logic [WT_DMA_CHANS-1:0] stop_seen;
  int rq_rr;
  int deliver_rr;

  // Write in progress
  int wr_src;
  int wr_beats_left;
  longint unsigned wr_addr;
  int wr_dwords_left;
  logic [3:0] wr_first_be;
  logic [3:0] wr_last_be;
  int wr_dword_index;

  // Delivery in progress
  int dl_chan;
  read_t dl_read;
  longint unsigned dl_block;
  longint unsigned dl_end;
  logic dl_first;

  assign rq = '0;
  assign rc_ready = 1'b1;

  function automatic logic usable_read(int c);
    return rd_req[c].valid && !chan_stop[c] && !errored[c]
        && (pending[c].size() < int'(cfg.quota)) && (live < WT_DMA_TAGS) && link.link_up
        && link.bus_master;
  endfunction

  function automatic logic usable_write(int s);
    return wr_req[s].valid && (s == WT_DMA_SOURCES - 1 || (!chan_stop[s] && !errored[s]))
        && link.link_up && link.bus_master;
  endfunction

  logic rq_busy;
  logic fetch_waits;

  // Grants, pops and data change on the falling edge, so the channel side sees them in the
  // same cycle as the requests they answer, as if the engine decided combinationally.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_grant = '0;
      wr_grant = '0;
      wr_pop = '0;
      rd_data = '0;
      chan_err = '0;
      chan_tags = '0;
      chan_drained = '1;
      stat = '0;
      now = 0;
      live = 0;
      errored = '0;
      stop_seen = '0;
      rq_rr = 0;
      deliver_rr = 0;
      wr_src = -1;
      wr_beats_left = 0;
      dl_chan = -1;
      for (int c = 0; c < WT_DMA_CHANS; c++) begin
        pending[c].delete();
      end
    end else begin
      now++;
      rd_grant = '0;
      wr_grant = '0;
      wr_pop   = '0;
      rd_data  = '0;
      chan_err = '0;
      rq_busy  = 1'b0;

      // Error recovery: stop high then low
      for (int c = 0; c < WT_DMA_CHANS; c++) begin
        if (errored[c] && chan_stop[c]) begin
          stop_seen[c] = 1'b1;
        end
        if (errored[c] && stop_seen[c] && !chan_stop[c]) begin
          errored[c]   = 1'b0;
          stop_seen[c] = 1'b0;
        end
      end

      // Write payload: one RQ beat a cycle
      if (wr_beats_left > 0) begin
        wr_pop[wr_src] = 1'b1;
        take_beat();
        rq_busy = 1'b1;
      end else begin
        // New write or read request, one a cycle on RQ, round robin over all sources with
        // descriptor fetches first
        fetch_waits = 1'b0;
        for (int c = 0; c < WT_DMA_CHANS; c++) begin
          if (usable_read(c) && rd_req[c].desc) begin
            fetch_waits = 1'b1;
          end
        end
        for (int k = 0; k < WT_DMA_SOURCES + WT_DMA_CHANS && !rq_busy; k++) begin
          int p;
          p = (rq_rr + k) % (WT_DMA_SOURCES + WT_DMA_CHANS);
          if (fetch_waits && (p < WT_DMA_SOURCES || !rd_req[p-WT_DMA_SOURCES].desc)) begin
            continue;
          end
          if (p < WT_DMA_SOURCES && usable_write(p)) begin
            wr_grant[p] = 1'b1;
            wr_src = p;
            wr_addr = wr_req[p].addr;
            wr_dwords_left = int'(wr_req[p].dwords);
            wr_first_be = wr_req[p].first_be;
            wr_last_be = wr_req[p].last_be;
            wr_dword_index = 0;
            wr_beats_left = (int'(wr_req[p].dwords) + 7) / 8;
            write_log.push_back('{p, wr_req[p].addr, int'(wr_req[p].dwords), wr_beat[p].data[31:0],
                                now});
            wr_pop[p] = 1'b1;
            take_beat();
            rq_rr   = (p + 1) % (WT_DMA_SOURCES + WT_DMA_CHANS);
            rq_busy = 1'b1;
          end else if (p >= WT_DMA_SOURCES && usable_read(p - WT_DMA_SOURCES)) begin
            read_t r;
            int c;
            c = p - WT_DMA_SOURCES;
            rd_grant[c] = 1'b1;
            r.addr = rd_req[c].addr;
            r.bytes = int'(rd_req[c].bytes);
            r.desc = rd_req[c].desc;
            r.due = now + longint'(read_latency) +
                longint'(latency_spread > 0 ? $urandom_range(latency_spread, 0) : 0);
            r.fail = (fail_chan == c);
            if (r.fail) begin
              fail_chan = -1;
            end
            // Reads of one channel complete in issue order
            if (pending[c].size() > 0 && pending[c][$].due > r.due) begin
              r.due = pending[c][$].due;
            end
            pending[c].push_back(r);
            live++;
            reads_granted[c]++;
            read_bytes[c] += longint'(r.bytes);
            rq_rr   = (p + 1) % (WT_DMA_SOURCES + WT_DMA_CHANS);
            rq_busy = 1'b1;
          end
        end
      end

      // Read data: one beat a cycle on the shared bus
      if (dl_chan < 0) begin
        for (int k = 0; k < WT_DMA_CHANS && dl_chan < 0; k++) begin
          int c;
          c = (deliver_rr + k) % WT_DMA_CHANS;
          if (pending[c].size() > 0 && pending[c][0].due <= now) begin
            read_t r;
            r = pending[c].pop_front();
            live--;
            deliver_rr = (c + 1) % WT_DMA_CHANS;
            if (r.fail && !chan_stop[c] && !errored[c]) begin
              chan_err[c].valid = 1'b1;
              chan_err[c].cause = wt_dma_cause_e'(fail_cause);
              errored[c] = 1'b1;
            end else if (!chan_stop[c] && !errored[c]) begin
              dl_chan  = c;
              dl_read  = r;
              dl_block = r.addr & ~longint'(31);
              dl_end   = r.addr + longint'(r.bytes);
              dl_first = 1'b1;
            end
          end
        end
      end
      if (dl_chan >= 0) begin
        if (chan_stop[dl_chan] || errored[dl_chan]) begin
          dl_chan = -1;
        end else begin
          rd_data.valid = 1'b1;
          rd_data.chan  = WT_DMA_CHAN_W'(dl_chan);
          rd_data.desc  = dl_read.desc;
          rd_data.first = dl_first;
          for (int i = 0; i < 32; i++) begin
            longint unsigned a;
            a = dl_block + longint'(i);
            rd_data.data[8*i+:8] = read_byte(a);
            rd_data.keep[i] = (a >= dl_read.addr) && (a < dl_end);
          end
          dl_first = 1'b0;
          dl_block += 32;
          rd_data.last = (dl_block >= dl_end);
          if (rd_data.last) begin
            dl_chan = -1;
          end
        end
      end

      for (int c = 0; c < WT_DMA_CHANS; c++) begin
        chan_tags[c] = 6'(pending[c].size());
        chan_drained[c] = (pending[c].size() == 0) && (dl_chan != c);
      end
      stat = '0;
      stat.live = 6'(live);
    end
  end

  task automatic take_beat();
    for (int d = 0; d < 8 && wr_dwords_left > 0; d++) begin
      logic [3:0] be;
      be = 4'hf;
      if (wr_dword_index == 0) begin
        be = wr_first_be;
      end else if (wr_dwords_left == 1) begin
        be = wr_last_be;
      end
      if (!wr_beat[wr_src].dw_keep[d]) begin
        $error("engine model: payload dword %0d of source %0d not kept", d, wr_src);
      end
      for (int b = 0; b < 4; b++) begin
        if (be[b]) begin
          write_byte(wr_addr + longint'(4 * wr_dword_index + b), wr_beat[wr_src].data[32*d+8*b+:8]);
        end
      end
      wr_dword_index++;
      wr_dwords_left--;
    end
    wr_beats_left--;
  endtask

endmodule
