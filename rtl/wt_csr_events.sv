// Host event FIFO, read through the BAR0 event window or sent as records on channel C2H0.
module wt_csr_events
  import wt_pkg::*;
#(
    parameter type event_t = wt_event_t,
    parameter type stream_t = wt_stream_t,
    parameter int unsigned EVENT_DEPTH = 256,
    localparam int unsigned EVENT_LEVEL_W = $clog2(EVENT_DEPTH) + 1
) (
    input logic clk_host,
    input logic rst_host_n,
    input logic event_dma,    // CONTROL.EVENT_DMA
    input logic line_came_up, // the line domain left reset

    // EVENTS FROM THE CROSSING
    input  logic   event_valid,
    input  event_t event_data,
    output logic   event_take,

    // EVENT WINDOW
    input  logic [              2:0] window_index,  // EVENT_DATA word
    output logic [             63:0] window_word,
    input  logic                     window_pop,
    output logic [EVENT_LEVEL_W-1:0] level,

    // CHANNEL C2H0
    output stream_t c2h,
    input  logic    c2h_ready,

    // MSI-X VECTOR 8
    output logic err_event
);

  localparam int unsigned EVENT_ADDR_W = $clog2(EVENT_DEPTH);
  localparam int unsigned RECORD_WORDS = 8;  // host layout
  localparam int unsigned EVENT_WORDS = 6;  // words holding the record's fields
  localparam int unsigned NUMBER_WORD = 6;
  localparam int unsigned BEAT_W = $clog2(RECORD_WORDS);

  typedef struct packed {
    logic [31:0] number;
    event_t record;
  } event_entry_t;

  typedef logic [RECORD_WORDS-1:0][63:0] words_t;

  // Event fields run from the record's top bits down, then the record number
  function automatic words_t host_layout(input event_entry_t entry);
    words_t words;
    words = '0;
    for (int unsigned k = 0; k < EVENT_WORDS; k++) begin
      words[k] = entry.record[(EVENT_WORDS-1-k)*64+:64];
    end
    words[NUMBER_WORD] = 64'(entry.number);
    return words;
  endfunction

  function automatic logic counted_kind(input wt_event_e kind);
    case (kind)
      WT_EV_GAP, WT_EV_REVERT, WT_EV_TRUNC, WT_EV_QUEUE_FULL, WT_EV_LATE_HIT, WT_EV_NO_CONTEXT,
          WT_EV_LINE_RESET:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // FIFO
  // Only a host reset empties this FIFO, so records survive a line reset until they are read.
  logic event_write;
  logic event_line_reset;
  logic event_ram_read;
  logic event_out_valid;
  logic event_out_fresh;
  logic event_pop;
  logic dma_take;
  logic [EVENT_ADDR_W:0] event_write_ptr;
  logic [EVENT_ADDR_W:0] event_read_ptr;
  logic [EVENT_ADDR_W:0] event_stored;
  logic [31:0] event_number;
  logic line_reset_log;
  event_t line_reset_record;
  event_entry_t event_wentry;
  event_entry_t event_ram_rdata;
  event_entry_t event_hold;
  event_entry_t event_head;

  always_comb begin
    line_reset_record = '0;
    line_reset_record.kind = WT_EV_LINE_RESET;
  end

  assign event_stored = event_write_ptr - event_read_ptr;
  assign level = event_stored + EVENT_LEVEL_W'(event_out_valid);
  assign event_line_reset = line_reset_log && level < EVENT_LEVEL_W'(EVENT_DEPTH);
  assign event_take = event_valid && !event_line_reset && level < EVENT_LEVEL_W'(EVENT_DEPTH);
  assign event_write = event_line_reset || event_take;
  assign event_wentry = '{
          number: event_number,
          record: event_line_reset ? line_reset_record : event_data
      };
  assign event_pop = (window_pop && !event_dma && event_out_valid) || dma_take;
  assign event_ram_read = event_stored != '0 && (!event_out_valid || event_pop);
  assign event_head = event_out_fresh ? event_ram_rdata : event_hold;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      event_write_ptr <= '0;
      event_read_ptr <= '0;
      event_out_valid <= 1'b0;
      event_out_fresh <= 1'b0;
      event_number <= '0;
      line_reset_log <= 1'b0;
      err_event <= 1'b0;
    end else begin
      if (event_write) begin
        event_write_ptr <= event_write_ptr + 1'b1;
        event_number <= event_number + 32'd1;
      end
      if (event_ram_read) begin
        event_read_ptr <= event_read_ptr + 1'b1;
      end
      event_out_valid <= event_ram_read || (event_out_valid && !event_pop);
      event_out_fresh <= event_ram_read;
      if (line_came_up) begin
        line_reset_log <= 1'b1;
      end else if (event_line_reset) begin
        line_reset_log <= 1'b0;
      end
      err_event <= event_write && counted_kind(event_wentry.record.kind);
    end
  end

  always_ff @(posedge clk_host) begin
    if (event_out_fresh) begin
      event_hold <= event_ram_rdata;
    end
  end

  wt_ram_1r1w #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(event_entry_t))
  ) u_event_ram (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .we(event_write),
      .waddr(event_write_ptr[EVENT_ADDR_W-1:0]),
      .wdata(event_wentry),
      .re(event_ram_read),
      .raddr(event_read_ptr[EVENT_ADDR_W-1:0]),
      .rdata(event_ram_rdata)
  );

  // EVENT WINDOW
  // The window reads zero while the records go to C2H0, so the two readers never share one.
  words_t head_words;

  assign head_words  = host_layout(event_head);
  assign window_word = (event_out_valid && !event_dma) ? head_words[window_index] : '0;

  // CHANNEL C2H0
  // The head record is taken whole into a shift register, and the next one loads with the
  // last beat. A record leaves the FIFO only in a cycle in which C2H0 is ready, so records
  // wait in the FIFO, counted and readable through the window, while the channel takes no beat.
  logic emit_busy;
  logic [BEAT_W-1:0] emit_beat;
  words_t emit_words;
  logic emit_last;
  logic emit_accept;

  assign emit_last = emit_beat == BEAT_W'(RECORD_WORDS - 1);
  assign emit_accept = emit_busy && c2h_ready;
  assign dma_take = event_dma && event_out_valid && c2h_ready && (!emit_busy || emit_last);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      emit_busy  <= 1'b0;
      emit_beat  <= '0;
      emit_words <= '0;
    end else begin
      if (dma_take) begin
        emit_busy  <= 1'b1;
        emit_beat  <= '0;
        emit_words <= head_words;
      end else if (emit_accept) begin
        emit_busy  <= !emit_last;
        emit_beat  <= emit_beat + 1'b1;
        emit_words <= {64'd0, emit_words[RECORD_WORDS-1:1]};
      end
    end
  end

  always_comb begin
    c2h = '0;
    c2h.valid = emit_busy;
    c2h.data = emit_words[0];
    c2h.keep = '1;
    c2h.last = emit_last;
    c2h.user = 1'b0;
  end

  // ASSERTIONS
  if (EVENT_DEPTH != (1 << EVENT_ADDR_W)) begin : g_event_depth_check
    $error("wt_csr_events: EVENT_DEPTH must be a power of two");
  end

  if (int'($bits(event_t)) != int'(EVENT_WORDS * 64)) begin : g_event_width_check
    $error("wt_csr_events: an event record fills six words");
  end

  a_event_no_overflow :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) event_write |-> event_stored <
                                                                                   (EVENT_ADDR_W + 1)'(
      EVENT_DEPTH
  ))
  else $error("wt_csr_events: event FIFO overflow");

  a_event_no_underflow :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) event_pop |-> event_out_valid)
  else $error("wt_csr_events: event FIFO underflow");

  a_emit_idle :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) !emit_busy |-> emit_beat == '0)
  else $error("wt_csr_events: C2H0 beat count left over");

  a_c2h_stable :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) c2h.valid && !c2h_ready |=>
                   c2h.valid && $stable(
      c2h.data
  ) && $stable(
      c2h.last
  ))
  else $error("wt_csr_events: C2H0 beat changed under backpressure");

  a_c2h_eight_beats :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) c2h.valid && c2h_ready &&
                   c2h.last |-> emit_beat == BEAT_W'(RECORD_WORDS - 1))
  else $error("wt_csr_events: C2H0 record not eight beats");

endmodule
