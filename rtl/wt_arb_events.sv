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

  if (DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("wt_arb_events: DEPTH must be a power of two");
  end

  event_t              queue[DEPTH];
  logic   [ PTR_W-1:0] head;
  logic   [FILL_W-1:0] fill;

  // PUSH AND POP
  // Sources are taken in order while there is room, each at the tail plus its rank.
  function automatic logic [SOURCES-1:0] taken(input logic [SOURCES-1:0] valid,
                                               input logic [FILL_W-1:0] space);
    logic [FILL_W-1:0] used;
    taken = '0;
    used  = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (valid[s] && used < space) begin
        taken[s] = 1'b1;
        used = used + FILL_W'(1);
      end
    end
  endfunction

  logic [SOURCES-1:0]            valid;
  logic [SOURCES-1:0]            accept;
  logic [SOURCES-1:0][PTR_W-1:0] slot;
  logic                          pop;
  logic [ FILL_W-1:0]            room;
  logic [ FILL_W-1:0]            pushed;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      valid[s] = push[s].valid;
    end
    pop = fill != '0;
    room = FILL_W'(DEPTH) - fill + FILL_W'(pop);
    accept = taken(valid, room);
    overflow = (valid & ~accept) != '0;
    pushed = '0;
    for (int s = 0; s < SOURCES; s++) begin
      slot[s] = head + PTR_W'(fill) + PTR_W'(pushed);
      pushed  = pushed + FILL_W'(accept[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= '0;
      fill      <= '0;
      event_out <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        queue[k] <= '0;
      end
    end else begin
      event_out <= pop ? queue[head] : '0;
      head      <= head + PTR_W'(pop);
      fill      <= fill - FILL_W'(pop) + pushed;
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

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= DEPTH)
  else $error("wt_arb_events: fill count out of range");

endmodule
