// Interrupt events of one DMA channel, held back behind the head write-back that covers them.
module wt_dma_irq #(
    parameter int unsigned EVENT_W = 8
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       flush,
    input  logic       done,        // a descriptor with IRQ set is done
    input  logic       wb_en,
    input  logic       wb_load,     // a head write-back request is loaded
    input  logic       wb_grant,    // the head write-back is granted
    input  logic       halt_event,
    output logic [1:0] irq_events
);

  // With WB_EN an event waits until the head write-back that follows its descriptor is granted,
  // so the message can never overtake it on RQ. The grant is registered first, to keep the
  // engine's arbitration off this path, and events then leave one a cycle.
  logic [EVENT_W-1:0] owed;
  logic [EVENT_W-1:0] covered;
  logic [EVENT_W-1:0] release_count;
  logic granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
      covered <= '0;
      release_count <= '0;
      granted <= 1'b0;
    end else if (flush) begin
      granted <= 1'b0;
      owed <= '0;
      covered <= '0;
      release_count <= release_count + owed + covered - EVENT_W'(release_count != '0);
    end else begin
      granted <= wb_grant;
      if (wb_load) begin
        covered <= owed;
        owed <= EVENT_W'(done && wb_en);
      end else begin
        owed <= owed + EVENT_W'(done && wb_en);
        if (granted) begin
          covered <= '0;
        end
      end
      release_count <= release_count + EVENT_W'(done && !wb_en) + (granted ? covered : '0)
          - EVENT_W'(release_count != '0);
    end
  end

  assign irq_events = 2'(release_count != '0) + 2'(halt_event);

  // ASSERTIONS
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(release_count) + 32'(owed) + 32'(covered) + 2 < (1 << EVENT_W))
  else $error("wt_dma_irq: event count overflow");

  // Every event is held once and leaves once, whichever of the grant and the flush releases it
  logic [EVENT_W+1:0] held_events;

  assign held_events = (EVENT_W + 2)'(release_count) + (EVENT_W + 2)'(owed) + (EVENT_W + 2)'(covered);

  a_event_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_events == $past(
      held_events + (EVENT_W + 2)'(done && !flush) - (EVENT_W + 2)'(release_count != '0)
  ))
  else $error("wt_dma_irq: event released twice or lost");

  a_load_released :
  assert property (@(posedge clk) disable iff (!rst_n) wb_load |-> granted || (covered == '0))
  else $error("wt_dma_irq: head write-back loaded over events not yet released");

  a_flush_done :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !done)
  else $error("wt_dma_irq: descriptor done in the cycle of a flush, its event lost");

endmodule
