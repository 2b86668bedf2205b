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
  localparam int unsigned SPAN = 16;  // symbols per stored partial count
  localparam int unsigned SPANS = WT_SYMS / SPAN;
  localparam int unsigned SPAN_W = $clog2(SPAN);

  // COUNTS
  function automatic logic [COUNT_W-1:0] count_below(input logic [WT_SYMS-1:0] row,
                                                     input wt_sym_t limit);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < WT_SYMS - 1; i++) begin
      total = total + COUNT_W'(row[i] && (wt_sym_t'(i) < limit));
    end
    return total;
  endfunction

  function automatic logic [SPAN_W-1:0] count_span(input logic [SPAN-1:0] part,
                                                   input logic [SPAN_W-1:0] limit);
    logic [SPAN_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < SPAN - 1; i++) begin
      total = total + SPAN_W'(part[i] && (SPAN_W'(i) < limit));
    end
    return total;
  endfunction

  // STORAGE
  // Each row also keeps its base plus the count of mask bits below every 16th symbol, so a
  // lookup adds a count of at most 15 bits. The partial counts follow a write one cycle
  // later, and the commit guard keeps lookups off the written image for longer than that.
  logic [IMAGES-1:0][WT_SYMS-1:0][WT_SYMS-1:0] mask;
  wt_state_t [IMAGES-1:0][WT_SYMS-1:0] base;
  wt_state_t [IMAGES-1:0][WT_SYMS-1:0][SPANS-1:0] span_base;
  logic refresh;
  logic refresh_image;
  wt_sym_t refresh_symbol;
  logic [WT_SYMS-1:0] refresh_mask;  // the written row after the write
  wt_state_t refresh_base;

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

  // The row and base are taken with the write, so the refresh counts from registers of its own
  // and no row select comes before the counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh <= 1'b0;
      refresh_image <= 1'b0;
      refresh_symbol <= '0;
      refresh_mask <= '0;
      refresh_base <= '0;
      span_base <= '0;
    end else begin
      refresh <= write;
      refresh_image <= write_image;
      refresh_symbol <= write_symbol;
      if (write) begin
        refresh_mask <= twr.addr[0] ? mask[write_image][write_symbol] : twr.data[WT_SYMS-1:0];
        refresh_base <= twr.addr[0] ? twr.data[WT_STATE_W-1:0] : base[write_image][write_symbol];
      end
      if (refresh) begin
        for (int unsigned k = 0; k < SPANS; k++) begin
          span_base[refresh_image][refresh_symbol][k] <= refresh_base +
              WT_STATE_W'(count_below(refresh_mask, wt_sym_t'(k * SPAN)));
        end
      end
    end
  end

  // LOOKUPS

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    for (genvar i = 0; i < LOOKUPS; i++) begin : g_lookup
      logic [WT_SYMS-1:0] row;
      logic [SPAN-1:0] part;
      wt_state_t part_base;
      logic [SPAN_W-1:0] span_index;

      assign span_index = symbol[lane][i][SPAN_W-1:0];
      assign row = mask[image[lane]][prev[lane][i]];
      assign part = row[symbol[lane][i][WT_SYM_W-1:SPAN_W]*SPAN+:SPAN];
      assign part_base = span_base[image[lane]][prev[lane][i]][symbol[lane][i][WT_SYM_W-1:SPAN_W]];
      assign hit[lane][i] = prev_valid[lane][i] && row[symbol[lane][i]];
      assign state[lane][i] = part_base + WT_STATE_W'(count_span(part, span_index));

      // The partial counts give the same state as a count over the whole row
      a_span_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          hit[lane][i] && !refresh && !write
          |-> state[lane][i] == base[image[lane]][prev[lane][i]] +
              WT_STATE_W'(count_below(
          row, symbol[lane][i]
      )))
      else $error("wt_disp_d2: partial count of symbol %0d out of date", prev[lane][i]);
    end
  end

  // ASSERTIONS
  a_refresh_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh |-> refresh_mask == mask[refresh_image][refresh_symbol]
          && refresh_base == base[refresh_image][refresh_symbol])
  else $error("wt_disp_d2: refresh row differs from the stored row");

  // A record past the end of the table is ignored, so it changes no row of either image
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      twr.valid && (twr.table_id == WT_TBL_D2) && (32'(twr.addr) >= TABLE_WORDS) |=>
      !refresh && $stable(
      mask
  ) && $stable(
      base
  ))
  else $error("wt_disp_d2: depth-2 write outside the table");

endmodule
