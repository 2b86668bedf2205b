// Scan engine stepping two contexts through the two-cycle lookup loop.
module wt_scan_engine
  import wt_pkg::*;
#(
    parameter int unsigned INDEX = 0,
    parameter int unsigned WRITERS = 6,
    parameter type ctx_load_t = wt_ctx_load_t,
    localparam int unsigned CONTEXTS = 2,
    localparam int unsigned BANKS = 2,
    localparam int unsigned BUFFER_W = 2,
    localparam int unsigned POSITION_W = $clog2(WT_WIN_SYMS)
) (
    input logic clk,
    input logic rst_n,

    // context loads and window writes
    input ctx_load_t [WT_LANES-1:0] ctx_load,
    input logic [WRITERS-1:0][WT_CTX_W-1:0] writer_ctx,
    input wt_win_sym_t [WRITERS-1:0][WT_WIN_BUF-1:0] spread,  // valid marks an entry written

    // bucket lookup, answered by the copy one cycle later
    output logic lookup_valid,
    output logic lookup_image,
    output logic [BANKS-1:0][WT_BANK_BUCKET_W-1:0] lookup_bucket,
    output wt_sym_t lookup_symbol,
    input wt_way_t [BANKS*WT_WAYS-1:0] lookup_ways,
    input wt_state_t lookup_root,

    // output list read, answered by the copy one cycle later
    output logic list_valid,
    output logic list_image,
    output wt_state_t list_state,
    input wt_out_list_t list_outs,

    // result buffer write
    output logic result_valid,
    output logic [BUFFER_W-1:0] result_buffer,
    output logic [POSITION_W-1:0] result_position,
    output wt_out_list_t result_outs,

    // context status
    output logic [CONTEXTS-1:0] context_idle,
    output logic [CONTEXTS-1:0] context_free,
    output logic [1:0] image_busy
);

  localparam int unsigned KEY_W = WT_STATE_W + WT_SYM_W;
  localparam int unsigned OFFSET_W = $clog2(WT_WIN_BUF);
  localparam int unsigned WAY_COUNT = BANKS * WT_WAYS;
  localparam logic [OFFSET_W-1:0] LAST_WARM_OFFSET = OFFSET_W'(WT_WIN_BUF - 1);
  localparam logic [OFFSET_W-1:0] LAST_COLD_OFFSET = OFFSET_W'(WT_WIN_SYMS - 1);
  localparam logic [OFFSET_W-1:0] FIRST_REPORTED = OFFSET_W'(WT_WARM_SYMS);
  localparam wt_state_t ROOT_STATE = '0;

  typedef enum logic [1:0] {
    CTX_IDLE = 2'd0,
    CTX_RUN  = 2'd1,
    CTX_LAST = 2'd2   // final step issued, waiting for its compare
  } context_e;

  typedef struct packed {
    wt_sym_t   symbol;
    logic      d2_valid;
    wt_state_t d2_state;
    logic      last;
  } window_entry_t;

  typedef logic [WT_BANK_BUCKET_W-1:0][KEY_W-1:0] bank_masks_t;

  function automatic bank_masks_t hash_masks(input logic bank);
    bank_masks_t masks;
    for (int unsigned i = 0; i < WT_BANK_BUCKET_W; i++) begin
      masks[i] = wt_hash_mask(bank, i);
    end
    return masks;
  endfunction

  localparam bank_masks_t [BANKS-1:0] HASH_MASKS = {hash_masks(1'b1), hash_masks(1'b0)};

  // CONTEXT LOADS
  logic [CONTEXTS-1:0] load;
  logic [CONTEXTS-1:0] load_image;
  logic [CONTEXTS-1:0][BUFFER_W-1:0] load_buffer;
  logic [CONTEXTS-1:0] load_warm;
  logic [CONTEXTS-1:0][WT_LANES-1:0] load_hit;

  always_comb begin
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      load[x] = 1'b0;
      load_image[x] = 1'b0;
      load_buffer[x] = '0;
      load_warm[x] = 1'b0;
      for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
        load_hit[x][lane] = ctx_load[lane].valid &&
            (ctx_load[lane].ctx == WT_CTX_W'(CONTEXTS * INDEX + x));
        if (load_hit[x][lane]) begin
          load[x] = 1'b1;
          load_image[x] = ctx_load[lane].image;
          load_buffer[x] = ctx_load[lane].rbuf;
          load_warm[x] = ctx_load[lane].warm;
        end
      end
    end
  end

  // WINDOW BUFFERS
  logic [CONTEXTS-1:0][WT_WIN_BUF-1:0] written;
  window_entry_t window[CONTEXTS][WT_WIN_BUF];
  logic [CONTEXTS-1:0][WRITERS-1:0] writer_hit;
  logic [CONTEXTS-1:0][WT_WIN_BUF-1:0] entry_write;
  window_entry_t entry_data[CONTEXTS][WT_WIN_BUF];

  always_comb begin
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      for (int unsigned w = 0; w < WRITERS; w++) begin
        writer_hit[x][w] = writer_ctx[w] == WT_CTX_W'(CONTEXTS * INDEX + x);
      end
    end
  end

  // writers never overlap on an entry, so their data is ORed
  always_comb begin
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      for (int unsigned i = 0; i < WT_WIN_BUF; i++) begin
        entry_write[x][i] = 1'b0;
        entry_data[x][i]  = '0;
        for (int unsigned w = 0; w < WRITERS; w++) begin
          if (writer_hit[x][w] && spread[w][i].valid) begin
            entry_write[x][i] = 1'b1;
            entry_data[x][i] = entry_data[x][i] | window_entry_t'({
              spread[w][i].symbol, spread[w][i].d2_valid, spread[w][i].d2_state, spread[w][i].last
            });
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int unsigned x = 0; x < CONTEXTS; x++) begin
        for (int unsigned i = 0; i < WT_WIN_BUF; i++) begin
          if (entry_write[x][i]) begin
            written[x][i] <= 1'b1;
          end else if (load[x]) begin
            written[x][i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      for (int unsigned i = 0; i < WT_WIN_BUF; i++) begin
        if (entry_write[x][i]) begin
          window[x][i] <= entry_data[x][i];
        end
      end
    end
  end

  // CONTEXT REGISTERS
  logic phase;  // context that issues a step this cycle
  context_e [CONTEXTS-1:0] context_state;
  logic [CONTEXTS-1:0][OFFSET_W-1:0] offset;
  wt_state_t [CONTEXTS-1:0] state;
  logic [CONTEXTS-1:0] image;
  logic [CONTEXTS-1:0][BUFFER_W-1:0] buffer;
  logic [CONTEXTS-1:0] warm;

  // STEP ISSUE
  window_entry_t entry;
  logic entry_written;
  logic [OFFSET_W-1:0] issue_offset;
  logic issue;
  logic issue_final;
  logic issue_report;
  logic [POSITION_W-1:0] issue_position;
  logic [KEY_W-1:0] key;

  assign issue_offset = offset[phase];

  always_comb begin
    entry = '0;
    entry_written = 1'b0;
    if (issue_offset < OFFSET_W'(WT_WIN_BUF)) begin
      entry = window[phase][issue_offset];
      entry_written = written[phase][issue_offset];
    end
  end

  assign issue = (context_state[phase] == CTX_RUN) && entry_written;
  assign issue_final = entry.last ||
      (issue_offset == (warm[phase] ? LAST_WARM_OFFSET : LAST_COLD_OFFSET));
  assign issue_report = !warm[phase] || (issue_offset >= FIRST_REPORTED);
  assign issue_position = warm[phase] ? POSITION_W'(issue_offset - FIRST_REPORTED) :
      POSITION_W'(issue_offset);
  assign key = {state[phase], entry.symbol};

  // bucket hash
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned i = 0; i < WT_BANK_BUCKET_W; i++) begin
        lookup_bucket[b][i] = ^(key & HASH_MASKS[b][i]);
      end
    end
  end

  assign lookup_valid  = issue;
  assign lookup_image  = image[phase];
  assign lookup_symbol = entry.symbol;

  // COMPARE STAGE
  logic compare_valid;
  logic compare_context;
  wt_state_t compare_state;
  wt_sym_t compare_symbol;
  logic compare_d2_valid;
  wt_state_t compare_d2_state;
  logic compare_final;
  logic compare_report;
  logic [POSITION_W-1:0] compare_position;
  logic [BUFFER_W-1:0] compare_buffer;
  logic compare_image;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid   <= 1'b0;
      compare_context <= 1'b0;
      compare_final   <= 1'b0;
      compare_report  <= 1'b0;
    end else begin
      compare_valid   <= issue;
      compare_context <= phase;
      compare_final   <= issue_final;
      compare_report  <= issue_report;
    end
  end

  // the first step of a window starts from the root, where the depth-2 result does not apply
  always_ff @(posedge clk) begin
    compare_state <= state[phase];
    compare_symbol <= entry.symbol;
    compare_d2_valid <= entry.d2_valid && (issue_offset != '0);
    compare_d2_state <= entry.d2_state;
    compare_position <= issue_position;
    compare_buffer <= buffer[phase];
    compare_image <= image[phase];
  end

  // way compare and next state
  logic [WAY_COUNT-1:0] hit;
  logic [WAY_COUNT-1:0] first_hit;  // bank 0 before bank 1, lower way first
  wt_state_t hit_next;
  wt_state_t next_state;

  always_comb begin
    for (int unsigned w = 0; w < WAY_COUNT; w++) begin
      hit[w] = lookup_ways[w].valid && (lookup_ways[w].state == compare_state) &&
          (lookup_ways[w].symbol == compare_symbol);
    end
  end

  assign first_hit = hit & ~(hit - 1'b1);

  always_comb begin
    hit_next = '0;
    for (int unsigned w = 0; w < WAY_COUNT; w++) begin
      hit_next = hit_next | (lookup_ways[w].next & {WT_STATE_W{first_hit[w]}});
    end
  end

  always_comb begin
    if (|hit) begin
      next_state = hit_next;
    end else if (compare_d2_valid) begin
      next_state = compare_d2_state;
    end else begin
      next_state = lookup_root;
    end
  end

  // CONTEXT STATE MACHINES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
      for (int unsigned x = 0; x < CONTEXTS; x++) begin
        context_state[x] <= CTX_IDLE;
      end
      offset <= '0;
      state <= '0;
      image <= '0;
      buffer <= '0;
      warm <= '0;
      context_free <= '0;
    end else begin
      phase <= !phase;
      for (int unsigned x = 0; x < CONTEXTS; x++) begin
        context_free[x] <= compare_valid && compare_final && (compare_context == 1'(x));
        if (load[x]) begin
          context_state[x] <= CTX_RUN;
          offset[x] <= '0;
          state[x] <= ROOT_STATE;
          image[x] <= load_image[x];
          buffer[x] <= load_buffer[x];
          warm[x] <= load_warm[x];
        end else begin
          if (issue && (phase == 1'(x))) begin
            offset[x] <= offset[x] + 1'b1;
            if (issue_final) begin
              context_state[x] <= CTX_LAST;
            end
          end
          if (compare_valid && (compare_context == 1'(x))) begin
            state[x] <= next_state;
            if (compare_final) begin
              context_state[x] <= CTX_IDLE;
            end
          end
        end
      end
    end
  end

  // OUTPUT LIST READ
  logic [  BUFFER_W-1:0] list_buffer;
  logic [POSITION_W-1:0] list_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else begin
      list_valid <= compare_valid && compare_report;
    end
  end

  always_ff @(posedge clk) begin
    list_state <= next_state;
    list_image <= compare_image;
    list_buffer <= compare_buffer;
    list_position <= compare_position;
  end

  // RESULT WRITE
  logic result_image;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= list_valid;
    end
  end

  always_ff @(posedge clk) begin
    result_buffer <= list_buffer;
    result_position <= list_position;
    result_image <= list_image;
  end

  assign result_outs = list_outs;

  // STATUS
  always_comb begin
    image_busy = '0;
    for (int unsigned x = 0; x < CONTEXTS; x++) begin
      context_idle[x] = context_state[x] == CTX_IDLE;
      if (context_state[x] != CTX_IDLE) begin
        image_busy[image[x]] = 1'b1;
      end
    end
    if (list_valid) begin
      image_busy[list_image] = 1'b1;
    end
    if (result_valid) begin
      image_busy[result_image] = 1'b1;
    end
  end

  // ASSERTIONS
  for (genvar x = 0; x < CONTEXTS; x++) begin : g_context_checks
    localparam bit CONTEXT = 1'(x);

    a_load_idle :
    assert property (@(posedge clk) disable iff (!rst_n) load[x] |-> context_state[x] == CTX_IDLE)
    else $error("wt_scan_engine: load to a busy context");

    a_single_load :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load_hit[x]))
    else $error("wt_scan_engine: both lanes load one context");

    a_idle_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        context_state[x] == CTX_IDLE && !load[x] |=> context_state[x] == CTX_IDLE)
    else $error("wt_scan_engine: idle context left without a load");

    a_run_to_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        context_state[x] == CTX_RUN |=> context_state[x] != CTX_IDLE)
    else $error("wt_scan_engine: running context dropped to idle");

    a_last_to_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        context_state[x] == CTX_LAST |=> context_state[x] == CTX_IDLE && context_free[x])
    else $error("wt_scan_engine: final step did not complete in one cycle");

    a_free_on_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        context_free[x] |-> context_state[x] == CTX_IDLE)
    else $error("wt_scan_engine: free pulse on a busy context");

    a_no_stall_when_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phase == CONTEXT) && (context_state[x] == CTX_RUN) && entry_written |-> issue)
    else $error("wt_scan_engine: context stalled with its symbol written");

    a_step_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && (phase == CONTEXT) |=> compare_valid && (compare_context == CONTEXT))
    else $error("wt_scan_engine: step did not reach its compare in the next cycle");

    a_state_update :
    assert property (@(posedge clk) disable iff (!rst_n)
        compare_valid && (compare_context == CONTEXT) |=> state[x] == list_state)
    else $error("wt_scan_engine: next state not taken at the compare");

    a_one_step_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && (phase == CONTEXT) |-> !(compare_valid && (compare_context == CONTEXT)))
    else $error("wt_scan_engine: two steps of one context in flight");
  end

  a_phase_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) compare_valid |-> compare_context != phase)
  else $error("wt_scan_engine: compare out of phase");

  a_result_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_valid && compare_report |=> list_valid ##1 result_valid)
  else $error("wt_scan_engine: result write not two cycles after the step");

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_offset < OFFSET_W'(WT_WIN_BUF))
  else $error("wt_scan_engine: step past the window buffer");

endmodule
