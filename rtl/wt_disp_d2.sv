// Depth-2 map of both images in flops, with eight lookups per lane each cycle.
module wt_disp_d2
  import wt_pkg::*;
#(
    parameter type twr_t = wt_twr_t,
    localparam int unsigned LOOKUPS = 8
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which lint reads as a synchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input twr_t twr,
    input logic shadow_image,

    input  logic      [WT_LANES-1:0]              image,
    input  wt_sym_t   [WT_LANES-1:0][LOOKUPS-1:0] prev,
    input  logic      [WT_LANES-1:0][LOOKUPS-1:0] prev_valid,
    input  wt_sym_t   [WT_LANES-1:0][LOOKUPS-1:0] symbol,
    output logic      [WT_LANES-1:0][LOOKUPS-1:0] hit,
    output wt_state_t [WT_LANES-1:0][LOOKUPS-1:0] state
);

  localparam int unsigned IMAGES = 2;
  localparam int unsigned TABLE_WORDS = 2 * WT_SYMS;
  localparam int unsigned COUNT_W = $clog2(WT_SYMS);

  // STORAGE
  logic [IMAGES-1:0][WT_SYMS-1:0][WT_SYMS-1:0] mask;
  wt_state_t [IMAGES-1:0][WT_SYMS-1:0] base;

  logic write;
  logic write_image;
  wt_sym_t write_symbol;

  assign write = twr.valid && (twr.table_id == WT_TBL_D2) && (32'(twr.addr) < TABLE_WORDS);
  assign write_image = shadow_image;
  assign write_symbol = twr.addr[WT_SYM_W:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '0;
      base <= '0;
    end else if (write) begin
      if (twr.addr[0]) begin
        base[write_image][write_symbol] <= twr.data[WT_STATE_W-1:0];
      end else begin
        mask[write_image][write_symbol] <= twr.data[WT_SYMS-1:0];
      end
    end
  end

  // LOOKUPS
  function automatic logic [COUNT_W-1:0] count_below(input logic [WT_SYMS-1:0] row,
                                                     input wt_sym_t limit);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < WT_SYMS - 1; i++) begin
      total = total + COUNT_W'(row[i] && (wt_sym_t'(i) < limit));
    end
    return total;
  endfunction

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    for (genvar i = 0; i < LOOKUPS; i++) begin : g_lookup
      logic [WT_SYMS-1:0] row;
      wt_state_t row_base;

      assign row = mask[image[lane]][prev[lane][i]];
      assign row_base = base[image[lane]][prev[lane][i]];
      assign hit[lane][i] = prev_valid[lane][i] && row[symbol[lane][i]];
      assign state[lane][i] = row_base + WT_STATE_W'(count_below(row, symbol[lane][i]));
    end
  end

  // ASSERTIONS
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      twr.valid && (twr.table_id == WT_TBL_D2) |-> 32'(twr.addr) < TABLE_WORDS)
  else $error("wt_disp_d2: depth-2 write outside the table");

endmodule
