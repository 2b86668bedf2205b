// Toggle handshake carrying one word across clocks, the word held until the far side has taken it.
module wt_cdc_handshake #(
    parameter type data_t = logic [63:0],
    parameter int unsigned SYNC_STAGES = 2
) (
    // SOURCE SIDE
    input  logic  src_clk,
    input  logic  src_rst_n,
    input  logic  src_clear,  // clear the request toggle, source half in reset
    input  logic  src_valid,
    output logic  src_ready,
    input  data_t src_data,

    // DESTINATION SIDE
    input  logic  dst_clk,
    input  logic  dst_rst_n,
    input  logic  dst_clear,  // clear the acknowledge toggle, destination half in reset
    output logic  dst_valid,  // one-cycle pulse
    output data_t dst_data
);

  // SOURCE
  logic  src_up;
  logic  loaded;
  logic  request;
  logic  acknowledge_src;
  logic  acknowledge;
  data_t hold;
  logic  pending;

  assign pending   = loaded || (request != acknowledge_src);
  assign src_ready = src_up && !pending;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_up <= 1'b0;
      loaded <= 1'b0;
    end else begin
      src_up <= 1'b1;
      loaded <= src_valid && src_ready;
    end
  end

  // The word and the toggle that the destination samples have no reset, so a reset of the
  // source half never changes them between destination clock edges. The toggle follows the
  // word by a cycle, because a reset that meets the load can spoil the word, and the reset
  // handshake clears the toggle while the destination half is held in reset.
  always_ff @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      hold <= src_data;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      request <= 1'b0;
    end else if (loaded) begin
      request <= !request;
    end
  end

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk(src_clk),
      .rst_n(src_rst_n),
      .d(acknowledge),
      .q(acknowledge_src)
  );

  // DESTINATION
  logic request_dst;

  wt_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk(dst_clk),
      .rst_n(dst_rst_n),
      .d(request),
      .q(request_dst)
  );

  // The word in hold has been stable since the toggle was launched, so it is sampled directly.
  logic dst_up;
  logic take;

  assign take = dst_up && (request_dst != acknowledge);

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_up    <= 1'b0;
      dst_valid <= 1'b0;
      dst_data  <= '0;
    end else begin
      dst_up    <= 1'b1;
      dst_valid <= take;
      if (take) begin
        dst_data <= hold;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_clear) begin
      acknowledge <= 1'b0;
    end else if (take) begin
      acknowledge <= request_dst;
    end
  end

  // ASSERTIONS
  a_hold_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $past(
      pending
  ) && pending |-> $stable(
      hold
  ))
  else $error("wt_cdc_handshake: data changed while a transfer was pending");

  a_no_send_while_pending :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) pending |-> !src_ready)
  else $error("wt_cdc_handshake: ready while a transfer was pending");

  a_clear_src_held :
  assert property (@(posedge src_clk) src_clear |-> !src_rst_n)
  else $error("wt_cdc_handshake: request cleared with the source half running");

  a_clear_dst_held :
  assert property (@(posedge dst_clk) dst_clear |-> !dst_rst_n)
  else $error("wt_cdc_handshake: acknowledge cleared with the destination half running");

  a_single_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid)
  else $error("wt_cdc_handshake: destination pulse longer than one cycle");

endmodule
