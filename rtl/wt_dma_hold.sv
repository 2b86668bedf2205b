// Hold rule of an H2C port across a channel stop, with the closing beat of an open packet.
module wt_dma_hold
  import wt_pkg::*;
#(
    parameter type port_t = wt_fifo_t  // wt_stream_t for the table loader
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  stop,        // the channel stopped
    input  logic  held,        // the presented beat stays on the port
    input  logic  taken,       // the port takes the presented beat
    input  port_t port,
    input  logic  port_ready,
    output logic  port_stop,   // stopped, or the held or closing beat not yet taken
    output logic  close_load,  // present the closing beat next
    output logic  open         // the latest beat taken had no last
);

  // HALT SEQUENCE
  // The sequence outlasts the stop when CLEAR comes first, so a held beat is never withdrawn.
  logic halting;
  logic open_next;

  assign port_stop  = stop || halting;
  assign open_next  = taken ? !port.last : open;
  assign close_load = port_stop && open_next && !held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open    <= 1'b0;
      halting <= 1'b0;
    end else begin
      open    <= open_next;
      halting <= stop || (halting && (held || close_load));
    end
  end

  // ASSERTIONS
  // Every H2C port, in every state: a beat holds until it is taken.
  a_port_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      port.valid && !port_ready |=> port.valid && $stable(
      port
  ))
  else $error("wt_dma_hold: port beat changed or withdrawn before it was taken");

  a_halt_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_stop && !held |=> !port.valid || port.user)
  else $error("wt_dma_hold: beat other than the closing beat after the channel stopped");

  a_halt_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_stop && open && !port.valid |=> port.valid && port.user && port.last)
  else $error("wt_dma_hold: open packet not closed after the channel stopped");

  a_close_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      port.valid && port.user |-> port.last && (port.keep == '1) && (port.data == '0))
  else $error("wt_dma_hold: user set on a beat other than the closing beat");

endmodule
