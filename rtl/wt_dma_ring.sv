// Descriptor ring of one DMA channel: state, HEAD, descriptor prefetch.
module wt_dma_ring
  import wt_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 8,  // prefetched descriptors
    parameter int unsigned FETCH_MAX = 4,  // descriptors per fetch, one 64-byte group
    localparam int unsigned DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int unsigned DESC_CNT_W = DESC_PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // SETTINGS
    input logic [63:0] ring_base,
    input logic [ 3:0] ring_size,
    input logic [15:0] tail,
    input logic        run,
    input logic        abort_cmd,
    input logic        clear_cmd,
    input logic        head_we,
    input logic [15:0] head_wdata,

    // STATUS
    output logic          [15:0] head,
    output logic          [ 1:0] state,
    output wt_dma_cause_e        cause,
    output logic                 halt_event,

    // ENGINE
    input  wt_dma_err_t engine_err,
    input  logic        engine_drained,
    output logic        stop,

    // DESCRIPTOR FETCH
    output logic fetch_valid,
    output logic [63:0] fetch_addr,
    output logic [WT_DMA_READ_W-1:0] fetch_bytes,
    input logic fetch_take,
    input logic desc_beat,  // rd_data is a descriptor beat of this channel
    input wt_dma_rd_data_t rd_data,

    // DESCRIPTORS TO THE DATA SIDE
    output logic        desc_valid,
    output logic [63:0] desc_addr,
    output logic [24:0] desc_len,
    output logic        desc_irq,
    output logic        desc_eop,
    output logic        desc_bad,    // length 0 or above 2^24
    output logic [15:0] desc_index,
    input  logic        desc_pop,
    input  logic        desc_error,
    input  logic        port_error,  // C2H port beat with a bad keep
    input  logic        desc_done,

    // DATA SIDE STATE
    input  logic quiet,       // nothing in flight or buffered
    input  logic busy_write,  // a granted write still has beats to give
    output logic active,      // running, new descriptors may start
    output logic graceful,    // RUN cleared, work in hand finishes
    output logic flush        // return the data side to its reset state
);

  // STATES
  typedef enum logic [1:0] {
    ST_IDLE     = 2'd0,
    ST_RUNNING  = 2'd1,
    ST_DRAINING = 2'd2,
    ST_HALTED   = 2'd3
  } ring_state_e;

  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned FETCH_W = $clog2(FETCH_MAX) + 1;
  localparam logic [31:0] LEN_MAX = 32'h0100_0000;
  localparam int unsigned STOP_SETTLE = 3;  // cycles of stop before drained is trusted

  ring_state_e state_q;
  logic stopping;
  logic [1:0] stop_age;
  logic [15:0] mask;
  logic [15:0] head_next;
  logic [15:0] fetch_index;
  logic [15:0] consume_index;
  logic [15:0] tail_masked;
  logic [15:0] available;
  logic [FETCH_W-1:0] group_left;
  logic [FETCH_W-1:0] fetch_count;
  logic [DESC_CNT_W-1:0] count;
  logic [DESC_CNT_W-1:0] reserved;
  logic [DESC_CNT_W:0] free;

  // Descriptor store
  logic [DESC_DEPTH-1:0][63:0] store_addr;
  logic [DESC_DEPTH-1:0][24:0] store_len;
  logic [DESC_DEPTH-1:0] store_irq;
  logic [DESC_DEPTH-1:0] store_eop;
  logic [DESC_DEPTH-1:0] store_bad;
  logic [DESC_PTR_W-1:0] write_ptr;
  logic [DESC_PTR_W-1:0] read_ptr;

  logic [1:0] push_count;
  logic low_push;
  logic high_push;
  logic [127:0] low_desc;
  logic [127:0] high_desc;
  logic [127:0] first_desc;
  logic [127:0] second_desc;
  logic fail;
  wt_dma_cause_e fail_cause;
  logic settled;
  logic to_idle;
  logic to_halted;

  // RING ARITHMETIC
  assign mask = 16'((17'd1 << ring_size) - 17'd1);
  assign tail_masked = tail & mask;
  assign head_next = ((head & mask) + 16'd1) & mask;
  assign available = (tail_masked - fetch_index) & mask;
  assign group_left = FETCH_W'(FETCH_MAX) - FETCH_W'(fetch_index & 16'(FETCH_MAX - 1));
  assign fetch_count = (available < 16'(group_left)) ? FETCH_W'(available) : group_left;
  assign free = (DESC_CNT_W + 1)'(DESC_DEPTH) - (DESC_CNT_W + 1)'(count) - (DESC_CNT_W + 1)'(reserved);

  assign fetch_valid = (state_q == ST_RUNNING) && run && (available != 16'd0)
      && (free >= (DESC_CNT_W + 1)'(fetch_count));
  assign fetch_addr = ring_base + {44'd0, fetch_index, 4'd0};
  assign fetch_bytes = WT_DMA_READ_W'(fetch_count) * WT_DMA_READ_W'(DESC_BYTES);

  // INCOMING DESCRIPTORS
  // A beat covers one 32-byte block, so it holds the descriptor at offset 0, at 16, or both.
  assign low_push = desc_beat && rd_data.keep[0];
  assign high_push = desc_beat && rd_data.keep[16];
  assign low_desc = rd_data.data[127:0];
  assign high_desc = rd_data.data[255:128];
  assign push_count = {1'b0, low_push} + {1'b0, high_push};
  assign first_desc = low_push ? low_desc : high_desc;
  assign second_desc = high_desc;

  function automatic logic desc_len_bad(input logic [127:0] d);
    return (d[95:64] == 32'd0) || (d[95:64] > LEN_MAX);
  endfunction

  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      store_addr[write_ptr] <= first_desc[63:0];
      store_len[write_ptr]  <= first_desc[88:64];
      store_irq[write_ptr]  <= first_desc[96];
      store_eop[write_ptr]  <= first_desc[97];
      store_bad[write_ptr]  <= desc_len_bad(first_desc);
    end
    if (push_count == 2'd2) begin
      store_addr[write_ptr+1'b1] <= second_desc[63:0];
      store_len[write_ptr+1'b1]  <= second_desc[88:64];
      store_irq[write_ptr+1'b1]  <= second_desc[96];
      store_eop[write_ptr+1'b1]  <= second_desc[97];
      store_bad[write_ptr+1'b1]  <= desc_len_bad(second_desc);
    end
  end

  assign desc_valid = (count != '0) && (state_q != ST_IDLE) && (state_q != ST_HALTED) && !stopping;
  assign desc_addr  = store_addr[read_ptr];
  assign desc_len   = store_len[read_ptr];
  assign desc_irq   = store_irq[read_ptr];
  assign desc_eop   = store_eop[read_ptr];
  assign desc_bad   = store_bad[read_ptr];
  assign desc_index = consume_index;

  // STATE
  always_comb begin
    fail = 1'b1;
    fail_cause = WT_DMA_CAUSE_ABORT;
    if (abort_cmd) begin
      fail_cause = WT_DMA_CAUSE_ABORT;
    end else if (engine_err.valid) begin
      fail_cause = engine_err.cause;
    end else if (desc_error) begin
      fail_cause = WT_DMA_CAUSE_DESC;
    end else if (port_error) begin
      fail_cause = WT_DMA_CAUSE_KEEP;
    end else begin
      fail = 1'b0;
    end
  end

  assign settled = (stop_age == 2'(STOP_SETTLE));
  // Quiet rules out the other errors: a descriptor or port error needs a descriptor or beat in
  // hand, and an engine error a read still outstanding, since a failed read never delivers its
  // last beat. Only ABORT, a register, then holds off the return to idle, which keeps the
  // completion checks and the data side off the flush.
  assign to_idle = (state_q == ST_DRAINING) && !stopping && !abort_cmd && quiet;
  assign to_halted = (state_q == ST_DRAINING) && stopping && settled && engine_drained && !busy_write;
  assign flush = to_idle || to_halted;
  assign halt_event = to_halted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      stopping <= 1'b0;
      stop_age <= '0;
      cause <= WT_DMA_CAUSE_NONE;
    end else begin
      if (stopping && !settled) begin
        stop_age <= stop_age + 2'd1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (abort_cmd) begin
            state_q <= ST_DRAINING;
            stopping <= 1'b1;
            stop_age <= '0;
            cause <= WT_DMA_CAUSE_ABORT;
          end else if (run) begin
            state_q <= ST_RUNNING;
          end
        end
        ST_RUNNING: begin
          if (fail) begin
            state_q <= ST_DRAINING;
            stopping <= 1'b1;
            stop_age <= '0;
            cause <= fail_cause;
          end else if (!run) begin
            state_q <= ST_DRAINING;
          end
        end
        ST_DRAINING: begin
          if (fail && !stopping) begin
            stopping <= 1'b1;
            stop_age <= '0;
            cause <= fail_cause;
          end else if (to_idle) begin
            state_q <= ST_IDLE;
          end else if (to_halted) begin
            state_q <= ST_HALTED;
          end
        end
        ST_HALTED: begin
          if (clear_cmd) begin
            state_q <= ST_IDLE;
            stopping <= 1'b0;
            stop_age <= '0;
            cause <= WT_DMA_CAUSE_NONE;
          end
        end
      endcase
    end
  end

  assign state = state_q;
  assign stop = stopping;
  assign active = (state_q == ST_RUNNING) && run;
  assign graceful = (state_q == ST_DRAINING) && !stopping;

  // INDEXES AND PREFETCH QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      fetch_index <= '0;
      consume_index <= '0;
      count <= '0;
      reserved <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
    end else begin
      if (state_q == ST_IDLE && head_we) begin
        head <= head_wdata;
      end else if (desc_done) begin
        head <= head_next;
      end

      if (state_q == ST_IDLE || flush) begin
        fetch_index <= (state_q == ST_IDLE && head_we) ? (head_wdata & mask)
            : (desc_done ? head_next : (head & mask));
        consume_index <= (state_q == ST_IDLE && head_we) ? (head_wdata & mask)
            : (desc_done ? head_next : (head & mask));
        count <= '0;
        reserved <= '0;
        write_ptr <= '0;
        read_ptr <= '0;
      end else begin
        if (fetch_take) begin
          fetch_index <= (fetch_index + 16'(fetch_count)) & mask;
        end
        if (desc_pop) begin
          consume_index <= (consume_index + 16'd1) & mask;
          read_ptr <= read_ptr + 1'b1;
        end
        write_ptr <= write_ptr + DESC_PTR_W'(push_count);
        count <= count + DESC_CNT_W'(push_count) - DESC_CNT_W'(desc_pop);
        reserved <= reserved + (fetch_take ? DESC_CNT_W'(fetch_count) : '0) - DESC_CNT_W'(push_count);
      end
    end
  end

  // ASSERTIONS
  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && state_q != ST_IDLE |-> DESC_CNT_W'(push_count) <= reserved)
  else $error("wt_dma_ring: descriptor beyond the reserved room");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) desc_pop |-> desc_valid)
  else $error("wt_dma_ring: pop of an empty descriptor queue");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> fetch_valid)
  else $error("wt_dma_ring: fetch taken while none offered");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(reserved) <= DESC_DEPTH)
  else $error("wt_dma_ring: prefetch queue overflow");

  a_fetch_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> (fetch_count != '0) && (32'(fetch_count) <= FETCH_MAX))
  else $error("wt_dma_ring: fetch size out of range");

  a_idle_clean :
  assert property (@(posedge clk) disable iff (!rst_n) to_idle |-> !fail)
  else $error("wt_dma_ring: return to idle in the cycle of an error");

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ST_HALTED |-> stopping)
  else $error("wt_dma_ring: halted without stop");

  a_done_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_done |-> state_q == ST_RUNNING || state_q == ST_DRAINING)
  else $error("wt_dma_ring: descriptor done outside a run");

endmodule
