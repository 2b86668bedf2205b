// Asynchronous FIFO with gray-coded pointers and a first-word-fall-through read port.
module wt_cdc_fifo #(
    parameter type data_t = logic [63:0],
    parameter int unsigned DEPTH = 16,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1,
    localparam int unsigned LEVEL_W = ADDR_W + 1
) (
    // WRITE SIDE
    input  logic                wclk,
    input  logic                wrst_n,
    input  logic                wclear,  // clear the write pointer, write half in reset
    input  logic                push,
    input  data_t               wdata,
    output logic  [LEVEL_W-1:0] wfree,   // zero while not ready

    // READ SIDE
    input  logic  rclk,
    input  logic  rrst_n,
    input  logic  rclear,  // clear the read pointer, read half in reset
    output logic  rvalid,
    output data_t rdata,
    input  logic  pop
);

  localparam int unsigned WIDTH = $bits(data_t);
  localparam logic [LEVEL_W-1:0] DEPTH_LEVEL = LEVEL_W'(DEPTH);

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] value);
    logic [PTR_W-1:0] result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // WRITE POINTER
  logic [PTR_W-1:0] read_gray;
  logic [PTR_W-1:0] write_bin;
  logic [PTR_W-1:0] write_gray;
  logic [PTR_W-1:0] read_gray_wclk;
  logic [PTR_W-1:0] read_bin_wclk;
  logic [PTR_W-1:0] write_used;
  logic write_enable;
  logic write_up;
  logic written;

  assign read_bin_wclk = from_gray(read_gray_wclk);
  assign write_used = write_bin - read_bin_wclk;
  assign wfree = write_up ? (DEPTH_LEVEL - write_used) : '0;
  assign write_enable = push && (wfree != '0);

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      write_up  <= 1'b0;
      write_bin <= '0;
      written   <= 1'b0;
    end else begin
      write_up <= 1'b1;
      written  <= write_enable;
      if (write_enable) begin
        write_bin <= write_bin + 1'b1;
      end
    end
  end

  // The pointer that the read half samples has no reset, so a reset of the write half never
  // moves it between read clock edges. It takes a word one cycle after the word was written,
  // because a reset that meets a write can spoil that word, and the reset handshake clears it
  // while the read half is held in reset.
  always_ff @(posedge wclk) begin
    if (wclear) begin
      write_gray <= '0;
    end else if (written) begin
      write_gray <= to_gray(write_bin);
    end
  end

  wt_sync #(
      .WIDTH(PTR_W),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_read_ptr_sync (
      .clk(wclk),
      .rst_n(wrst_n),
      .d(read_gray),
      .q(read_gray_wclk)
  );

  // STORAGE
  logic read_enable;
  logic [PTR_W-1:0] read_bin;
  logic [WIDTH-1:0] ram_rdata;

  wt_ram_2clk #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wclk(wclk),
      .we(write_enable),
      .waddr(write_bin[ADDR_W-1:0]),
      .wdata(wdata),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .re(read_enable),
      .raddr(read_bin[ADDR_W-1:0]),
      .rdata(ram_rdata)
  );

  // READ POINTER
  logic [PTR_W-1:0] write_gray_rclk;
  logic [PTR_W-1:0] write_bin_rclk;
  logic [PTR_W-1:0] read_avail;
  logic out_valid;
  logic out_fresh;
  logic [WIDTH-1:0] out_hold;

  wt_sync #(
      .WIDTH(PTR_W),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_write_ptr_sync (
      .clk(rclk),
      .rst_n(rrst_n),
      .d(write_gray),
      .q(write_gray_rclk)
  );

  assign write_bin_rclk = from_gray(write_gray_rclk);
  assign read_avail = write_bin_rclk - read_bin;
  assign read_enable = (read_avail != '0) && (!out_valid || pop);

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      read_bin  <= '0;
      out_valid <= 1'b0;
      out_fresh <= 1'b0;
    end else begin
      out_fresh <= read_enable;
      out_valid <= read_enable || (out_valid && !pop);
      if (read_enable) begin
        read_bin <= read_bin + 1'b1;
      end
    end
  end

  // Like the write pointer, the read pointer holds through a reset of its half and is cleared
  // by the handshake.
  always_ff @(posedge rclk) begin
    if (rclear) begin
      read_gray <= '0;
    end else if (read_enable) begin
      read_gray <= to_gray(read_bin + 1'b1);
    end
  end

  // The RAM output is only promised for the cycle after a read, so it is held here.
  always_ff @(posedge rclk) begin
    if (out_fresh) begin
      out_hold <= ram_rdata;
    end
  end

  assign rvalid = out_valid;
  assign rdata  = data_t'(out_fresh ? ram_rdata : out_hold);

  // ASSERTIONS
  if (DEPTH != (1 << ADDR_W) || DEPTH < 2) begin : g_depth_check
    $error("wt_cdc_fifo: DEPTH must be a power of two, at least 2");
  end

  a_no_overflow :
  assert property (@(posedge wclk) disable iff (!wrst_n) push |-> wfree != '0)
  else $error("wt_cdc_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> out_valid)
  else $error("wt_cdc_fifo: pop while empty");

  a_write_level :
  assert property (@(posedge wclk) disable iff (!wrst_n) write_used <= PTR_W'(DEPTH))
  else $error("wt_cdc_fifo: write side holds more than DEPTH entries");

  a_read_level :
  assert property (@(posedge rclk) disable iff (!rrst_n) read_avail <= PTR_W'(DEPTH))
  else $error("wt_cdc_fifo: read side sees more than DEPTH entries");

  // The pointers are cleared while their half is in reset, so a step is checked from the second
  // cycle out of reset on.
  a_write_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) write_up |-> $countones(
      write_gray ^ $past(write_gray)
  ) <= 1)
  else $error("wt_cdc_fifo: write pointer changed more than one bit");

  a_read_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $past(
      rrst_n
  ) |-> $countones(
      read_gray ^ $past(read_gray)
  ) <= 1)
  else $error("wt_cdc_fifo: read pointer changed more than one bit");

  a_write_gray_code :
  assert property (@(posedge wclk) disable iff (!wrst_n) write_gray == to_gray(
      write_bin - PTR_W'(written)
  ))
  else $error("wt_cdc_fifo: write pointer copies disagree");

  a_read_gray_code :
  assert property (@(posedge rclk) disable iff (!rrst_n) read_gray == to_gray(read_bin))
  else $error("wt_cdc_fifo: read pointer copies disagree");

  a_clear_write_held :
  assert property (@(posedge wclk) wclear |-> !wrst_n)
  else $error("wt_cdc_fifo: write pointer cleared with the write half running");

  a_clear_read_held :
  assert property (@(posedge rclk) rclear |-> !rrst_n)
  else $error("wt_cdc_fifo: read pointer cleared with the read half running");

endmodule
