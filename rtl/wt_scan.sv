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
    input logic rst_n,

    input ctx_load_t  [WT_LANES-1:0]                  ctx_load,
    input win_write_t [WT_LANES-1:0][WRITE_PORTS-1:0] win_write,

    input twr_t    twr,
    input wt_ver_t ver,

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
  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned POSITION_W = $clog2(WT_WIN_SYMS);
  localparam int unsigned WAY_W = $clog2(WT_WAYS);
  localparam int unsigned BUCKET_ADDR_W = 1 + WT_BANK_BUCKET_W + WAY_W;
  localparam int unsigned WAY_BITS = $bits(wt_way_t);
  localparam int unsigned LIST_BITS = $bits(wt_out_list_t);
  localparam int unsigned DATA_W = LIST_BITS;

  if ((ENGINES != ENGINES_PER_COPY * COPIES) || (CONTEXTS > 2 ** WT_CTX_W) ||
      (CFG.result_buffers != 2 ** BUFFER_W)) begin : g_config_error
    $error("wt_scan: configuration needs two engines per copy and four result buffers");
  end

  logic [WRITERS-1:0][WT_CTX_W-1:0] writer_ctx;
  wt_win_sym_t [WRITERS-1:0][WT_WIN_BUF-1:0] spread;
  logic sweep;
  wt_state_t sweep_index;
  logic write_root;
  logic write_bucket;
  logic write_output;
  logic write_image;
  logic [BUCKET_ADDR_W-1:0] write_addr;
  logic [DATA_W-1:0] write_data;

  logic [ENGINES-1:0] result_valid;
  logic [ENGINES-1:0][BUFFER_W-1:0] result_buffer;
  logic [ENGINES-1:0][POSITION_W-1:0] result_position;
  wt_out_list_t [ENGINES-1:0] result_outs;
  logic [ENGINES-1:0][1:0] context_idle;
  logic [ENGINES-1:0][1:0] context_free;
  logic [ENGINES-1:0][1:0] engine_image_busy;

  logic [WT_LANES-1:0] clear_valid;
  logic [WT_LANES-1:0][WT_RBUF_W-1:0] clear_rbuf;

  // TABLE WRITES, WINDOW WRITES AND STATUS
  wt_scan_feed #(
      .CFG(CFG),
      .ctx_load_t(ctx_load_t),
      .win_write_t(win_write_t),
      .twr_t(twr_t)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_load(ctx_load),
      .win_write(win_write),
      .twr(twr),
      .ver(ver),
      .context_idle(context_idle),
      .image_busy(engine_image_busy),
      .spread(spread),
      .sweep(sweep),
      .sweep_index(sweep_index),
      .write_root(write_root),
      .write_bucket(write_bucket),
      .write_output(write_output),
      .write_image(write_image),
      .write_addr(write_addr),
      .write_data(write_data),
      .busy(busy)
  );

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_writer_lane
    for (genvar p = 0; p < WRITE_PORTS; p++) begin : g_writer
      assign writer_ctx[lane*WRITE_PORTS+p] = win_write[lane][p].ctx;
    end
  end

  // SLICES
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
        .sweep(sweep),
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

  assign ctx_free = (2 ** WT_CTX_W)'(context_free);

endmodule
