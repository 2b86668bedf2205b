// Splits 32-byte H2C0 beats into the 8-byte beats of the table loader.
module wt_dma_narrow
  import wt_pkg::*;
#(
    parameter type wide_t   = wt_fifo_t,
    parameter type stream_t = wt_stream_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    flush,
    input  logic    stop,          // the channel stopped
    input  wide_t   wide,
    output logic    wide_ready,
    output stream_t narrow,
    input  logic    narrow_ready,
    output logic    busy
);

  localparam int unsigned PIECES = 4;

  logic held;
  logic [255:0] hold_data;
  logic [31:0] hold_keep;
  logic hold_last;
  logic hold_user;
  logic [1:0] piece;
  logic [5:0] bytes;  // bytes of the held beat
  logic [5:0] piece_end;
  logic final_piece;
  logic advance;
  logic [3:0] piece_bytes;

  // HALT SEQUENCE
  // Once the channel stops, the pieces not yet shown are dropped, the beat on the port stays
  // until it is taken and an open packet is closed with one error beat, as on the wide ports.
  logic port_stop;
  logic shown;  // the presented beat stays on the port
  logic taken;
  logic close_load;

  assign shown = narrow.valid && !narrow_ready;
  assign taken = narrow.valid && narrow_ready;

  wt_dma_hold #(
      .port_t(stream_t)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .stop(stop),
      .held(shown),
      .taken(taken),
      .port(narrow),
      .port_ready(narrow_ready),
      .port_stop(port_stop),
      .close_load(close_load),
      /* verilator lint_off PINCONNECTEMPTY */
      .open()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign piece_end = {piece, 3'b000} + 6'd8;
  assign final_piece = (piece_end >= bytes);
  assign piece_bytes = final_piece ? 4'(bytes - {piece, 3'b000}) : 4'd8;
  assign advance = held && (!narrow.valid || narrow_ready) && !port_stop;
  assign wide_ready = (!held || (advance && final_piece)) && !port_stop;

  always_comb begin
    bytes = 6'd0;
    for (int i = 0; i < 32; i++) begin
      if (hold_keep[i]) begin
        bytes = 6'(i + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held  <= 1'b0;
      piece <= '0;
    end else if (flush || port_stop) begin
      held <= 1'b0;
    end else begin
      if (wide.valid && wide_ready) begin
        held  <= 1'b1;
        piece <= '0;
      end else if (advance && final_piece) begin
        held <= 1'b0;
      end else if (advance) begin
        piece <= piece + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wide.valid && wide_ready) begin
      hold_data <= wide.data;
      hold_keep <= wide.keep;
      hold_last <= wide.last;
      hold_user <= wide.user;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow <= '0;
    end else if (advance) begin
      narrow.valid <= 1'b1;
      narrow.data  <= hold_data[{piece, 6'd0}+:64];
      narrow.keep  <= 8'((9'd1 << piece_bytes) - 9'd1);
      narrow.last  <= final_piece && hold_last;
      narrow.user  <= hold_user;
    end else if (close_load) begin
      narrow.valid <= 1'b1;
      narrow.data  <= '0;
      narrow.keep  <= '1;
      narrow.last  <= 1'b1;
      narrow.user  <= 1'b1;
    end else if (narrow_ready) begin
      narrow.valid <= 1'b0;
    end
  end

  assign busy = held || narrow.valid;

  // ASSERTIONS
  a_wide_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      wide.valid && wide_ready |-> (wide.keep != '0) && ((wide.keep & (wide.keep + 32'd1)) == '0))
  else $error("wt_dma_narrow: beat keep not contiguous from byte 0");

  a_pieces :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> 32'(piece) < PIECES)
  else $error("wt_dma_narrow: piece beyond the beat");

endmodule
