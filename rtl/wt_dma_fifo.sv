// Word FIFO of a DMA channel on two RAM banks, up to two words in and two out a cycle.
module wt_dma_fifo #(
    parameter int unsigned DEPTH = 128,  // words, a power of two
    parameter int unsigned WIDTH = 256,
    parameter int unsigned HEAD_OUT = 2,  // head words shown, 1 or 2
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // WRITE SIDE
    input logic [1:0]            push,      // words, 0 to 2
    input logic [1:0][WIDTH-1:0] push_data, // push_data[0] first

    // READ SIDE
    input  logic [         1:0]            pop,         // words taken from the head, 0 to 2
    output logic [HEAD_OUT-1:0][WIDTH-1:0] head,        // the oldest words
    output logic [         2:0]            head_count,  // words in the head registers
    output logic [         2:0]            head_next,   // and those arriving there next cycle
    output logic [   CNT_W-1:0]            count        // every word held
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned ROW_W = PTR_W - 1;
  localparam int unsigned HEAD_WORDS = 4;

  logic [PTR_W-1:0] wptr;
  logic [PTR_W-1:0] rptr;
  logic [CNT_W-1:0] stored;  // in the banks
  logic [1:0] reading;
  logic [1:0] inflight;
  logic inflight_bank;  // bank of the older word in flight
  logic [HEAD_WORDS-1:0][WIDTH-1:0] window;
  logic [2:0] window_count;
  logic [2:0] after_pop;
  logic [2:0] space;

  // BANKS
  logic [ROW_W-1:0] wrow_next;  // row of the word after wptr
  logic [ROW_W-1:0] rrow_next;
  logic [1:0] bank_we;
  logic [1:0][ROW_W-1:0] bank_waddr;
  logic [1:0][WIDTH-1:0] bank_wdata;
  logic [1:0] bank_re;
  logic [1:0][ROW_W-1:0] bank_raddr;
  logic [1:0][WIDTH-1:0] bank_rdata;

  assign wrow_next = ROW_W'((wptr + PTR_W'(1)) >> 1);
  assign rrow_next = ROW_W'((rptr + PTR_W'(1)) >> 1);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (wptr[0] == 1'(b)) begin
        bank_we[b] = (push != 2'd0);
        bank_waddr[b] = wptr[PTR_W-1:1];
        bank_wdata[b] = push_data[0];
      end else begin
        bank_we[b] = (push == 2'd2);
        bank_waddr[b] = wrow_next;
        bank_wdata[b] = push_data[1];
      end
      if (rptr[0] == 1'(b)) begin
        bank_re[b] = (reading != 2'd0);
        bank_raddr[b] = rptr[PTR_W-1:1];
      end else begin
        bank_re[b] = (reading == 2'd2);
        bank_raddr[b] = rrow_next;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    wt_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .we(bank_we[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b]),
        .re(bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_rdata[b])
    );
  end

  // READ DECISION
  // Taken from registers alone, so the consumer's pop never reaches the bank ports.
  assign space = 3'(HEAD_WORDS) - window_count - 3'(inflight);

  always_comb begin
    reading = 2'd2;
    if (space < 3'd2) begin
      reading = 2'(space);
    end
    if (stored < CNT_W'(reading)) begin
      reading = 2'(stored);
    end
    if (flush) begin
      reading = 2'd0;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr <= '0;
      rptr <= '0;
      stored <= '0;
      inflight <= '0;
      inflight_bank <= 1'b0;
      window_count <= '0;
    end else if (flush) begin
      wptr <= '0;
      rptr <= '0;
      stored <= '0;
      inflight <= '0;
      inflight_bank <= 1'b0;
      window_count <= '0;
    end else begin
      wptr <= wptr + PTR_W'(push);
      rptr <= rptr + PTR_W'(reading);
      stored <= stored + CNT_W'(push) - CNT_W'(reading);
      inflight <= reading;
      inflight_bank <= rptr[0];
      window_count <= after_pop + 3'(inflight);
    end
  end

  // HEAD REGISTERS
  logic [1:0][WIDTH-1:0] arriving;

  assign after_pop   = window_count - 3'(pop);
  assign arriving[0] = bank_rdata[inflight_bank];
  assign arriving[1] = bank_rdata[!inflight_bank];

  always_ff @(posedge clk) begin
    for (int i = 0; i < HEAD_WORDS; i++) begin
      if (3'(i) < after_pop) begin
        if (pop == 2'd1) begin
          window[i] <= window[(i+1)%HEAD_WORDS];
        end else if (pop == 2'd2) begin
          window[i] <= window[(i+2)%HEAD_WORDS];
        end
      end else if (3'(i) == after_pop) begin
        window[i] <= arriving[0];
      end else if (3'(i) == after_pop + 3'd1) begin
        window[i] <= arriving[1];
      end
    end
  end

  assign head = window[HEAD_OUT-1:0];
  assign head_count = window_count;
  assign head_next = window_count + 3'(inflight);
  assign count = stored + CNT_W'(inflight) + CNT_W'(window_count);

  // ASSERTIONS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> 32'(count) + 32'(push) <= DEPTH)
  else $error("wt_dma_fifo: push into a full FIFO");

  a_push_count :
  assert property (@(posedge clk) disable iff (!rst_n) push != 2'd3)
  else $error("wt_dma_fifo: more than two words pushed");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> 3'(pop) <= window_count)
  else $error("wt_dma_fifo: pop beyond the head words");

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(window_count) + 32'(inflight) <= HEAD_WORDS)
  else $error("wt_dma_fifo: head registers overflow");

endmodule
