// Scan array of engine pairs on shared automaton table copies.
module wt_scan
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type ctx_load_t = wt_ctx_load_t,
    parameter type win_write_t = wt_win_write_t,
    parameter type twr_t = wt_twr_t,
    parameter type res_read_t = wt_res_read_t,
    parameter type res_data_t = wt_res_data_t,
    localparam int unsigned WRITE_PORTS = 3,
    localparam int unsigned READ_PORTS = 2
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input ctx_load_t  [WT_LANES-1:0]                  ctx_load,
    input win_write_t [WT_LANES-1:0][WRITE_PORTS-1:0] win_write,

    input twr_t twr,
    /* verilator lint_off UNUSEDSIGNAL */
    input wt_ver_t ver,  // only the image version is used here
    /* verilator lint_on UNUSEDSIGNAL */

    input  res_read_t [WT_LANES-1:0][READ_PORTS-1:0] res_read,
    output res_data_t [WT_LANES-1:0][READ_PORTS-1:0] res_data,

    output logic     [2**WT_CTX_W-1:0] ctx_free,
    output wt_busy_t                   busy
);

  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned COPIES = CFG.copies;
  localparam int unsigned ENGINES_PER_COPY = 2;
  localparam int unsigned CONTEXTS = 2 * ENGINES;
  localparam int unsigned WRITERS = WT_LANES * WRITE_PORTS;
  localparam int unsigned WRITE_SYMS = 8;
  localparam int unsigned SLOT_W = $clog2(WRITE_SYMS);
  localparam int unsigned OFFSET_W = $clog2(WT_WIN_BUF);
  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned POSITION_W = $clog2(WT_WIN_SYMS);
  localparam int unsigned WAY_W = $clog2(WT_WAYS);
  localparam int unsigned BUCKET_ADDR_W = 1 + WT_BANK_BUCKET_W + WAY_W;
  localparam int unsigned WAY_BITS = $bits(wt_way_t);
  localparam int unsigned LIST_BITS = $bits(wt_out_list_t);
  localparam int unsigned DATA_W = LIST_BITS;  // widest record of the tables held here

  if ((ENGINES != ENGINES_PER_COPY * COPIES) || (CONTEXTS > 2 ** WT_CTX_W) ||
      (CFG.result_buffers != 2 ** BUFFER_W)) begin : g_config_error
    $error("wt_scan: configuration needs two engines per copy and four result buffers");
  end

  // TABLE WRITES
  // Every write goes to the shadow image named when the record arrives.
  logic write_root;
  logic write_bucket;
  logic write_output;
  logic write_image;
  logic [15:0] write_addr;
  logic [DATA_W-1:0] write_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_root   <= 1'b0;
      write_bucket <= 1'b0;
      write_output <= 1'b0;
    end else begin
      write_root <= twr.valid && (twr.table_id == WT_TBL_ROOT) && (32'(twr.addr) < WT_SYMS);
      write_bucket <= twr.valid && (twr.table_id == WT_TBL_BUCKET) &&
          (32'(twr.addr) < 2 ** BUCKET_ADDR_W);
      write_output <= twr.valid && (twr.table_id == WT_TBL_OUTPUT) &&
          (32'(twr.addr) < 2 ** WT_STATE_W);
    end
  end

  always_ff @(posedge clk) begin
    write_image <= !ver.image;
    write_addr  <= twr.addr;
    write_data  <= twr.data[DATA_W-1:0];
  end

  // RESET SWEEP
  // The RAMs hold no reset, so both images are cleared after reset while busy holds the loader off.
  logic sweeping;
  wt_state_t sweep_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_index <= '0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == '1) begin
        sweeping <= 1'b0;
      end
    end
  end

  // WINDOW WRITE ALIGNMENT
  logic [WRITERS-1:0][WT_CTX_W-1:0] writer_ctx;
  wt_win_sym_t [WRITERS-1:0][WT_WIN_BUF-1:0] spread;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_writer_lane
    for (genvar p = 0; p < WRITE_PORTS; p++) begin : g_writer
      localparam int unsigned W = lane * WRITE_PORTS + p;

      assign writer_ctx[W] = win_write[lane][p].ctx;

      for (genvar i = 0; i < WT_WIN_BUF; i++) begin : g_entry
        localparam logic [OFFSET_W-1:0] ENTRY = OFFSET_W'(i);

        logic [OFFSET_W-1:0] slot;
        logic in_range;

        assign slot = ENTRY - win_write[lane][p].first;
        assign in_range = (ENTRY >= win_write[lane][p].first) && (32'(slot) < WRITE_SYMS);

        always_comb begin
          spread[W][i] = win_write[lane][p].sym[slot[SLOT_W-1:0]];
          spread[W][i].valid = win_write[lane][p].valid && in_range &&
              win_write[lane][p].sym[slot[SLOT_W-1:0]].valid;
        end
      end
    end
  end

  // SLICES
  logic [ENGINES-1:0] result_valid;
  logic [ENGINES-1:0][BUFFER_W-1:0] result_buffer;
  logic [ENGINES-1:0][POSITION_W-1:0] result_position;
  wt_out_list_t [ENGINES-1:0] result_outs;
  logic [ENGINES-1:0][1:0] context_idle;
  logic [ENGINES-1:0][1:0] context_free;
  logic [ENGINES-1:0][1:0] engine_image_busy;

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    localparam int unsigned E = ENGINES_PER_COPY * k;

    wt_scan_slice #(
        .INDEX(k),
        .WRITERS(WRITERS),
        .ctx_load_t(ctx_load_t)
    ) u_slice (
        .clk(clk),
        .rst_n(rst_n),
        .ctx_load(ctx_load),
        .writer_ctx(writer_ctx),
        .spread(spread),
        .sweep(sweeping),
        .sweep_index(sweep_index),
        .write_root(write_root),
        .write_bucket(write_bucket),
        .write_output(write_output),
        .write_image(write_image),
        .write_bank(write_addr[BUCKET_ADDR_W-1]),
        .write_bucket_index(write_addr[WAY_W+:WT_BANK_BUCKET_W]),
        .write_way(write_addr[WAY_W-1:0]),
        .write_state(write_addr[WT_STATE_W-1:0]),
        .write_symbol(write_addr[WT_SYM_W-1:0]),
        .write_way_data(write_data[WAY_BITS-1:0]),
        .write_out_data(write_data[LIST_BITS-1:0]),
        .write_root_data(write_data[WT_STATE_W-1:0]),
        .result_valid(result_valid[E+:ENGINES_PER_COPY]),
        .result_buffer(result_buffer[E+:ENGINES_PER_COPY]),
        .result_position(result_position[E+:ENGINES_PER_COPY]),
        .result_outs(result_outs[E+:ENGINES_PER_COPY]),
        .context_idle(context_idle[E+:ENGINES_PER_COPY]),
        .context_free(context_free[E+:ENGINES_PER_COPY]),
        .image_busy(engine_image_busy[E+:ENGINES_PER_COPY])
    );
  end

  // RESULT BUFFERS
  logic [WT_LANES-1:0] clear_valid;
  logic [WT_LANES-1:0][WT_RBUF_W-1:0] clear_rbuf;

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_clear
    assign clear_valid[lane] = ctx_load[lane].valid;
    assign clear_rbuf[lane]  = {ctx_load[lane].ctx[WT_CTX_W-1:1], ctx_load[lane].rbuf};
  end

  wt_scan_result #(
      .CFG(CFG),
      .res_read_t(res_read_t),
      .res_data_t(res_data_t)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(result_valid),
      .write_buffer(result_buffer),
      .write_position(result_position),
      .write_outs(result_outs),
      .clear_valid(clear_valid),
      .clear_rbuf(clear_rbuf),
      .res_read(res_read),
      .res_data(res_data)
  );

  // STATUS
  logic [2**WT_CTX_W-1:0] idle;
  logic [2**WT_CTX_W-1:0] loading;
  logic [1:0] image_in_use;
  logic [1:0] image_loading;

  always_comb begin
    ctx_free = '0;
    ctx_free[CONTEXTS-1:0] = context_free;
    idle = '0;
    idle[CONTEXTS-1:0] = context_idle;
    image_in_use = '0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      image_in_use = image_in_use | engine_image_busy[e];
    end
    loading = '0;
    image_loading = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      if (ctx_load[lane].valid) begin
        loading[ctx_load[lane].ctx] = 1'b1;
        image_loading[ctx_load[lane].image] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      busy.image <= '1;
    end else begin
      busy <= '0;
      busy.image <= image_in_use | image_loading | {2{sweeping}};
    end
  end

  // ASSERTIONS
  logic [WT_LANES-1:0] load_to_busy;
  logic [WT_LANES-1:0][WRITE_PORTS-1:0] write_to_idle;
  logic [WT_LANES-1:0][WRITE_PORTS-1:0] write_past_end;

  always_comb begin
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      load_to_busy[lane] = ctx_load[lane].valid && !idle[ctx_load[lane].ctx];
      for (int unsigned p = 0; p < WRITE_PORTS; p++) begin
        write_to_idle[lane][p] = win_write[lane][p].valid && idle[win_write[lane][p].ctx] &&
            !loading[win_write[lane][p].ctx];
        write_past_end[lane][p] = 1'b0;
        for (int unsigned s = 0; s < WRITE_SYMS; s++) begin
          if (win_write[lane][p].valid && win_write[lane][p].sym[s].valid &&
              (32'(win_write[lane][p].first) + s >= WT_WIN_BUF)) begin
            write_past_end[lane][p] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_load_checks
    a_load_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_load[lane].valid |-> 32'(ctx_load[lane].ctx) < CONTEXTS)
    else $error("wt_scan: load of a context outside the array");
  end

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_to_busy == '0)
  else $error("wt_scan: load to a context that is not idle");

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n) write_to_idle == '0)
  else $error("wt_scan: window write to an idle context");

  a_write_offset :
  assert property (@(posedge clk) disable iff (!rst_n) write_past_end == '0)
  else $error("wt_scan: window write past the window buffer");

  a_distinct_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load[0].valid && ctx_load[1].valid |-> ctx_load[0].ctx != ctx_load[1].ctx)
  else $error("wt_scan: both lanes load one context");

  a_write_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_root || write_bucket || write_output |-> !image_in_use[write_image])
  else $error("wt_scan: table write to an image in use");

  logic [WRITERS-1:0][WT_WIN_BUF-1:0] spread_valid;

  always_comb begin
    for (int unsigned w = 0; w < WRITERS; w++) begin
      for (int unsigned i = 0; i < WT_WIN_BUF; i++) begin
        spread_valid[w][i] = spread[w][i].valid;
      end
    end
  end

  for (genvar a = 0; a < WRITERS; a++) begin : g_writer_pair
    for (genvar b = a + 1; b < WRITERS; b++) begin : g_other
      a_writers_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          writer_ctx[a] == writer_ctx[b] |-> ~|(spread_valid[a] & spread_valid[b]))
      else $error("wt_scan: two window writes to one entry");
    end
  end

endmodule
