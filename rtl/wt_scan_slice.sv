// One table copy with the two engines that read it, the repeated slice of the scan array.
module wt_scan_slice
  import wt_pkg::*;
#(
    parameter int unsigned INDEX = 0,  // copy number, engines 2 * INDEX and 2 * INDEX + 1
    parameter int unsigned WRITERS = 6,
    parameter type ctx_load_t = wt_ctx_load_t,
    localparam int unsigned ENGINES = 2,
    localparam int unsigned BANKS = 2,
    localparam int unsigned BUFFER_W = 2,
    localparam int unsigned POSITION_W = $clog2(WT_WIN_SYMS),
    localparam int unsigned WAY_W = $clog2(WT_WAYS)
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // context loads and window writes
    input ctx_load_t [WT_LANES-1:0] ctx_load,
    input logic [WRITERS-1:0][WT_CTX_W-1:0] writer_ctx,
    input wt_win_sym_t [WRITERS-1:0][WT_WIN_BUF-1:0] spread,

    // table writes
    input logic sweep,
    input wt_state_t sweep_index,
    input logic write_root,
    input logic write_bucket,
    input logic write_output,
    input logic write_image,
    input logic write_bank,
    input logic [WT_BANK_BUCKET_W-1:0] write_bucket_index,
    input logic [WAY_W-1:0] write_way,
    input wt_state_t write_state,
    input wt_sym_t write_symbol,
    input wt_way_t write_way_data,
    input wt_out_list_t write_out_data,
    input wt_state_t write_root_data,

    // result buffer writes
    output logic [ENGINES-1:0] result_valid,
    output logic [ENGINES-1:0][BUFFER_W-1:0] result_buffer,
    output logic [ENGINES-1:0][POSITION_W-1:0] result_position,
    output wt_out_list_t [ENGINES-1:0] result_outs,

    // context status
    output logic [ENGINES-1:0][1:0] context_idle,
    output logic [ENGINES-1:0][1:0] context_free,
    output logic [ENGINES-1:0][1:0] image_busy
);

  // LOOKUPS BETWEEN ENGINES AND COPY
  logic [ENGINES-1:0] lookup_valid;
  logic [ENGINES-1:0] lookup_image;
  logic [ENGINES-1:0][BANKS-1:0][WT_BANK_BUCKET_W-1:0] lookup_bucket;
  wt_sym_t [ENGINES-1:0] lookup_symbol;
  wt_way_t [ENGINES-1:0][BANKS*WT_WAYS-1:0] lookup_ways;
  wt_state_t [ENGINES-1:0] lookup_root;
  logic [ENGINES-1:0] list_valid;
  logic [ENGINES-1:0] list_image;
  wt_state_t [ENGINES-1:0] list_state;
  wt_out_list_t [ENGINES-1:0] list_outs;

  // ENGINES
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    wt_scan_engine #(
        .INDEX(ENGINES * INDEX + e),
        .WRITERS(WRITERS),
        .ctx_load_t(ctx_load_t)
    ) u_engine (
        .clk(clk),
        .rst_n(rst_n),
        .ctx_load(ctx_load),
        .writer_ctx(writer_ctx),
        .spread(spread),
        .lookup_valid(lookup_valid[e]),
        .lookup_image(lookup_image[e]),
        .lookup_bucket(lookup_bucket[e]),
        .lookup_symbol(lookup_symbol[e]),
        .lookup_ways(lookup_ways[e]),
        .lookup_root(lookup_root[e]),
        .list_valid(list_valid[e]),
        .list_image(list_image[e]),
        .list_state(list_state[e]),
        .list_outs(list_outs[e]),
        .result_valid(result_valid[e]),
        .result_buffer(result_buffer[e]),
        .result_position(result_position[e]),
        .result_outs(result_outs[e]),
        .context_idle(context_idle[e]),
        .context_free(context_free[e]),
        .image_busy(image_busy[e])
    );
  end

  // TABLE COPY
  wt_scan_copy u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .sweep_index(sweep_index),
      .write_root(write_root),
      .write_bucket(write_bucket),
      .write_output(write_output),
      .write_image(write_image),
      .write_bank(write_bank),
      .write_bucket_index(write_bucket_index),
      .write_way(write_way),
      .write_state(write_state),
      .write_symbol(write_symbol),
      .write_way_data(write_way_data),
      .write_out_data(write_out_data),
      .write_root_data(write_root_data),
      .lookup_valid(lookup_valid),
      .lookup_image(lookup_image),
      .lookup_bucket(lookup_bucket),
      .lookup_symbol(lookup_symbol),
      .lookup_ways(lookup_ways),
      .lookup_root(lookup_root),
      .list_valid(list_valid),
      .list_image(list_image),
      .list_state(list_state),
      .list_outs(list_outs)
  );

  // ASSERTIONS
  logic table_write;

  assign table_write = write_root || write_bucket || write_output;

  for (genvar e = 0; e < ENGINES; e++) begin : g_checks
    a_write_shadow_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_write |-> !image_busy[e][write_image])
    else $error("wt_scan_slice: table write to an image that engine %0d reads", e);
  end

endmodule
