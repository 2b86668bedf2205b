// MSI-X table, pending bits, interrupt coalescing and message writes.
module wt_dma_msix
  import wt_pkg::*;
#(
    localparam int unsigned VECTORS = WT_DMA_VECTORS,
    localparam int unsigned ENTRY_W = $clog2(VECTORS)
) (
    input logic clk,
    input logic rst_n,

    input  wt_link_t       link,
    input  logic     [9:0] tick_cycles,  // host cycles per microsecond
    output logic           tick,

    // COALESCING
    input logic [VECTORS-1:0][ 1:0] events,           // events of the cycle, up to two
    input logic [VECTORS-1:0]       irq_enable,
    input logic [VECTORS-1:0][15:0] count_threshold,
    input logic [VECTORS-1:0][15:0] time_threshold,

    // TABLE ACCESS
    input  logic               table_write,
    input  logic [ENTRY_W-1:0] table_entry,
    input  logic               table_word,   // 0 message address, 1 data and control
    input  logic [        7:0] table_be,
    input  logic [       63:0] table_wdata,
    output logic [       63:0] table_rdata,
    output logic [VECTORS-1:0] pba,

    // MESSAGE WRITES
    output wt_dma_wr_req_t  wr_req,
    input  logic            wr_grant,
    output wt_dma_wr_beat_t wr_beat,
    input  logic            wr_pop
);

  localparam logic [15:0] COUNT_MAX = 16'hffff;

  // TABLE
  logic [VECTORS-1:0][31:2] addr_low;
  logic [VECTORS-1:0][31:0] addr_high;
  logic [VECTORS-1:0][31:0] message;
  logic [VECTORS-1:0] masked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_low <= '0;
      addr_high <= '0;
      message <= '0;
      masked <= '1;
    end else begin
      for (int v = 0; v < VECTORS; v++) begin
        if (table_write && (table_entry == ENTRY_W'(v))) begin
          if (!table_word) begin
            if (table_be[0]) begin
              addr_low[v] <= table_wdata[31:2];
            end
            if (table_be[4]) begin
              addr_high[v] <= table_wdata[63:32];
            end
          end else begin
            if (table_be[0]) begin
              message[v] <= table_wdata[31:0];
            end
            if (table_be[4]) begin
              masked[v] <= table_wdata[32];
            end
          end
        end
      end
    end
  end

  // Entries are picked by compare, because 9 entries leave 4-bit indexes out of range.
  always_comb begin
    table_rdata = '0;
    for (int v = 0; v < VECTORS; v++) begin
      if (table_entry == ENTRY_W'(v)) begin
        table_rdata = table_word ? {31'd0, masked[v], message[v]}
            : {addr_high[v], addr_low[v], 2'b00};
      end
    end
  end

  // MICROSECOND TICK
  logic [9:0] tick_count;

  assign tick = (tick_count == 10'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else if (tick) begin
      tick_count <= (tick_cycles == 10'd0) ? 10'd0 : (tick_cycles - 10'd1);
    end else begin
      tick_count <= tick_count - 10'd1;
    end
  end

  // COALESCING
  logic [VECTORS-1:0][15:0] count;
  logic [VECTORS-1:0][15:0] age;
  logic [VECTORS-1:0] pending;
  logic [VECTORS-1:0] due;
  logic [VECTORS-1:0] sendable;
  logic [VECTORS-1:0] sent;
  logic [ENTRY_W-1:0] pick;
  logic pick_valid;
  logic busy;
  logic send;

  always_comb begin
    for (int v = 0; v < VECTORS; v++) begin
      due[v] = irq_enable[v] && (count[v] != 16'd0) && (
          (count[v] >= ((count_threshold[v] == 16'd0) ? 16'd1 : count_threshold[v]))
          || ((time_threshold[v] != 16'd0) && (age[v] >= time_threshold[v])));
      sendable[v] = pending[v] && !masked[v];
    end
  end

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int v = VECTORS - 1; v >= 0; v--) begin
      if (sendable[v]) begin
        pick = ENTRY_W'(v);
        pick_valid = 1'b1;
      end
    end
  end

  assign send = pick_valid && link.msix_enable && !link.msix_mask && !busy;

  always_comb begin
    for (int v = 0; v < VECTORS; v++) begin
      sent[v] = send && (pick == ENTRY_W'(v));
    end
  end

  // A send clears its count, age and pending bit. An event in the same cycle starts the next
  // count, so none is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      age <= '0;
      pending <= '0;
    end else begin
      for (int v = 0; v < VECTORS; v++) begin
        if (sent[v]) begin
          count[v] <= 16'(events[v]);
          age[v] <= '0;
          pending[v] <= 1'b0;
        end else begin
          if (events[v] != 2'd0) begin
            count[v] <= (count[v] > COUNT_MAX - 16'(events[v])) ? COUNT_MAX
                : (count[v] + 16'(events[v]));
          end
          if (count[v] == 16'd0) begin
            age[v] <= '0;
          end else if (tick && (age[v] != COUNT_MAX)) begin
            age[v] <= age[v] + 16'd1;
          end
          if (due[v]) begin
            pending[v] <= 1'b1;
          end
        end
      end
    end
  end

  assign pba = pending;

  // MESSAGE WRITE
  logic [31:0] send_data;
  logic active;
  logic [63:0] pick_addr;
  logic [31:0] pick_message;

  always_comb begin
    pick_addr = '0;
    pick_message = '0;
    for (int v = 0; v < VECTORS; v++) begin
      if (sent[v]) begin
        pick_addr = {addr_high[v], addr_low[v], 2'b00};
        pick_message = message[v];
      end
    end
  end

  assign busy = wr_req.valid || active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req <= '0;
      send_data <= '0;
      active <= 1'b0;
    end else begin
      if (wr_req.valid && wr_grant) begin
        wr_req.valid <= 1'b0;
        active <= !wr_pop;
      end else if (active && wr_pop) begin
        active <= 1'b0;
      end else if (send) begin
        wr_req.valid <= 1'b1;
        wr_req.addr <= pick_addr;
        wr_req.dwords <= 11'd1;
        wr_req.first_be <= 4'hf;
        wr_req.last_be <= 4'h0;
        send_data <= pick_message;
      end
    end
  end

  assign wr_beat.dw_keep = 8'b0000_0001;
  assign wr_beat.data = {224'd0, send_data};

  // ASSERTIONS
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req.valid && !wr_grant |=> wr_req.valid && $stable(
      wr_req
  ))
  else $error("wt_dma_msix: write request changed before its grant");

  a_wr_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> wr_req.valid)
  else $error("wt_dma_msix: grant without a write request");

  a_wr_pop_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_pop |-> active || (wr_req.valid && wr_grant))
  else $error("wt_dma_msix: message beat popped outside a granted write");

  a_send_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |-> ((sent & pending & ~masked) != '0) && link.msix_enable && !link.msix_mask)
  else $error("wt_dma_msix: message sent while masked or not pending");

  a_send_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sent))
  else $error("wt_dma_msix: two messages in one cycle");

endmodule
