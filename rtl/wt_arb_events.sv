// Event queue of the arbiter, several pushes and one pop a cycle.
module wt_arb_events
  import wt_pkg::*;
#(
    parameter int unsigned SOURCES = 5,
    parameter int unsigned DEPTH = 8,
    parameter type event_t = wt_event_req_t
) (
    input  logic   clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  event_t push     [SOURCES],
    output event_t event_out,
    output logic   overflow
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(SOURCES + 1);
  localparam int unsigned AHEAD_W = (COUNT_W > FILL_W + 1) ? COUNT_W : FILL_W + 1;

  if (DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("wt_arb_events: DEPTH must be a power of two");
  end

  event_t                          queue                                  [DEPTH];
  logic   [  PTR_W-1:0]            head;
  logic   [  PTR_W-1:0]            tail;  // head plus fill
  logic   [ FILL_W-1:0]            fill;
  logic   [ FILL_W-1:0]            space;  // DEPTH minus fill

  // PUSH AND POP
  // Sources are taken in order while there is room, each at the tail plus the count of valid
  // sources ahead of it. The tail and the free space are registers, so neither the room compares
  // nor the slots wait on an add of the fill.
  logic   [SOURCES-1:0]            valid;
  logic   [SOURCES-1:0]            accept;
  logic   [SOURCES-1:0][PTR_W-1:0] slot;
  logic                            pop;
  logic   [ FILL_W-1:0]            room;
  logic   [ FILL_W-1:0]            pushed;
  logic   [AHEAD_W-1:0]            ahead;  // wide enough for every source

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      valid[s] = push[s].valid;
    end
    pop   = fill != '0;
    room  = space + FILL_W'(pop);
    ahead = '0;
    for (int s = 0; s < SOURCES; s++) begin
      accept[s] = valid[s] && (ahead < AHEAD_W'(room));
      slot[s] = tail + PTR_W'(ahead);
      ahead = ahead + AHEAD_W'(valid[s]);
    end
    pushed   = (ahead < AHEAD_W'(room)) ? FILL_W'(ahead) : room;
    overflow = (valid & ~accept) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= '0;
      tail      <= '0;
      fill      <= '0;
      space     <= FILL_W'(DEPTH);
      event_out <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        queue[k] <= '0;
      end
    end else begin
      event_out <= pop ? queue[head] : '0;
      head      <= head + PTR_W'(pop);
      tail      <= tail + PTR_W'(pushed);
      fill      <= fill - FILL_W'(pop) + pushed;
      space     <= space + FILL_W'(pop) - pushed;
      for (int s = 0; s < SOURCES; s++) begin
        if (accept[s]) begin
          queue[slot[s]] <= push[s];
        end
      end
    end
  end

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else $error("wt_arb_events: event queue overflow, events lost");

  a_tail_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail == head + PTR_W'(fill) && 32'(space) + 32'(fill) == DEPTH)
  else $error("wt_arb_events: tail or free space differs from the fill count");

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= DEPTH)
  else $error("wt_arb_events: fill count out of range");

endmodule
