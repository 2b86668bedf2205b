// Window write alignment, table write registers and status of the scan array.
module wt_scan_feed
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type ctx_load_t = wt_ctx_load_t,
    parameter type win_write_t = wt_win_write_t,
    parameter type twr_t = wt_twr_t,
    localparam int unsigned WRITE_PORTS = 3,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned WRITERS = WT_LANES * WRITE_PORTS,
    localparam int unsigned WAY_W = $clog2(WT_WAYS),
    localparam int unsigned BUCKET_ADDR_W = 1 + WT_BANK_BUCKET_W + WAY_W,
    localparam int unsigned DATA_W = $bits(wt_out_list_t)  // widest record of the tables held here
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

    // engine status
    input logic [ENGINES-1:0][1:0] context_idle,
    input logic [ENGINES-1:0][1:0] image_busy,

    // window writes
    output wt_win_sym_t [WRITERS-1:0][WT_WIN_BUF-1:0] spread,

    // table writes
    output logic                          sweep,
    output wt_state_t                     sweep_index,
    output logic                          write_root,
    output logic                          write_bucket,
    output logic                          write_output,
    output logic                          write_image,
    output logic      [BUCKET_ADDR_W-1:0] write_addr,
    output logic      [       DATA_W-1:0] write_data,

    output wt_busy_t busy
);

  localparam int unsigned CONTEXTS = 2 * ENGINES;
  localparam int unsigned WRITE_SYMS = 8;
  localparam int unsigned SLOT_W = $clog2(WRITE_SYMS);
  localparam int unsigned OFFSET_W = $clog2(WT_WIN_BUF);

  // TABLE WRITES
  // Every write goes to the shadow image named when the record arrives.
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
    write_addr  <= twr.addr[BUCKET_ADDR_W-1:0];
    write_data  <= twr.data[DATA_W-1:0];
  end

  // RESET SWEEP
  // The RAMs hold no reset, so both images are cleared after reset while busy holds the loader off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep <= 1'b1;
      sweep_index <= '0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == '1) begin
        sweep <= 1'b0;
      end
    end
  end

  // WINDOW WRITE ALIGNMENT
  logic [WRITERS-1:0][WT_CTX_W-1:0] writer_ctx;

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

  // STATUS
  logic [2**WT_CTX_W-1:0] idle;
  logic [2**WT_CTX_W-1:0] loading;
  logic [1:0] image_in_use;
  logic [1:0] image_loading;

  always_comb begin
    idle = '0;
    idle[CONTEXTS-1:0] = context_idle;
    image_in_use = '0;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      image_in_use = image_in_use | image_busy[e];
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
      busy.image <= image_in_use | image_loading | {2{sweep}};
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
    else $error("wt_scan_feed: load of a context outside the array");
  end

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_to_busy == '0)
  else $error("wt_scan_feed: load to a context that is not idle");

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n) write_to_idle == '0)
  else $error("wt_scan_feed: window write to an idle context");

  a_write_offset :
  assert property (@(posedge clk) disable iff (!rst_n) write_past_end == '0)
  else $error("wt_scan_feed: window write past the window buffer");

  a_distinct_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_load[0].valid && ctx_load[1].valid |-> ctx_load[0].ctx != ctx_load[1].ctx)
  else $error("wt_scan_feed: both lanes load one context");

  a_write_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_root || write_bucket || write_output |-> !image_in_use[write_image])
  else $error("wt_scan_feed: table write to an image in use");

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
      else $error("wt_scan_feed: two window writes to one entry");
    end
  end

endmodule
