// Two-port RAM wrapper, one write and one read port on one clock.
module wt_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned READ_LATENCY = 1,  // 2 registers the inputs
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata   // valid READ_LATENCY cycles after a read
);

  // Arrays over 4,096 bits go to macros, because the layout flow refuses larger flop arrays.
  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam int unsigned PINS_PER_NET = 16;  // macro inputs one input register may drive

`ifdef WT_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  // MACRO CHOICE
  // The platform's register files with their areas in 0.001 um2
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{32, 64, 128};
  localparam int unsigned KIND_WIDTH[KINDS] = '{46, 64, 64};
  localparam int unsigned KIND_AREA[KINDS] = '{82413, 229324, 275188};

  function automatic int unsigned tiles(input logic [1:0] kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
    cols = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
    return rows * cols;
  endfunction

  function automatic longint unsigned tiles_area(input logic [1:0] kind);
    return 64'(tiles(kind)) * 64'(KIND_AREA[kind]);
  endfunction

  // least area, then fewest macros
  function automatic int unsigned best_kind();
    logic [1:0] best;
    logic [1:0] kind;
    longint unsigned best_area;
    longint unsigned area;
    best = '0;
    best_area = tiles_area(best);
    for (int unsigned k = 1; k < KINDS; k++) begin
      kind = 2'(k);
      area = tiles_area(kind);
      if ((area < best_area) || ((area == best_area) && (tiles(kind) < tiles(best)))) begin
        best = kind;
        best_area = area;
      end
    end
    return 32'(best);
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  // Rows that share one copy of the registered inputs
  localparam int unsigned GROUP_ROWS = (COLS >= PINS_PER_NET) ? 1 : PINS_PER_NET / COLS;
  localparam int unsigned GROUPS =
      (USE_MACRO && READ_LATENCY > 1) ? (ROWS + GROUP_ROWS - 1) / GROUP_ROWS : 1;

  if (READ_LATENCY < 1 || READ_LATENCY > 2) begin : g_latency_check
    $error("wt_ram_1r1w: READ_LATENCY must be 1 or 2");
  end

  // INPUT STAGE
  // With a read latency of 2 both ports are registered once per group of rows, so that no
  // register drives more than about 16 macro pins. Writes are delayed with the reads, which
  // keeps their order. The copies carry keep, because synthesis joins equal registers and
  // would leave one register driving every macro again.
  logic [GROUPS-1:0]             in_we;
  logic [GROUPS-1:0][ADDR_W-1:0] in_waddr;
  logic [GROUPS-1:0][ WIDTH-1:0] in_wdata;
  logic [GROUPS-1:0]             in_re;
  logic [GROUPS-1:0][ADDR_W-1:0] in_raddr;

  if (READ_LATENCY > 1) begin : g_input_reg
    (* keep *) logic [GROUPS-1:0]             we_q;
    (* keep *) logic [GROUPS-1:0][ADDR_W-1:0] waddr_q;
    (* keep *) logic [GROUPS-1:0][ WIDTH-1:0] wdata_q;
    (* keep *) logic [GROUPS-1:0]             re_q;
    (* keep *) logic [GROUPS-1:0][ADDR_W-1:0] raddr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        we_q <= '0;
        re_q <= '0;
      end else begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          we_q[g] <= we;
          re_q[g] <= re;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        waddr_q[g] <= waddr;
        wdata_q[g] <= wdata;
        raddr_q[g] <= raddr;
      end
    end

    assign in_we    = we_q;
    assign in_waddr = waddr_q;
    assign in_wdata = wdata_q;
    assign in_re    = re_q;
    assign in_raddr = raddr_q;
  end else begin : g_input_direct
    assign in_we    = we;
    assign in_waddr = waddr;
    assign in_wdata = wdata;
    assign in_re    = re;
    assign in_raddr = raddr;
  end

  if (!USE_MACRO) begin : g_model

    // BEHAVIOURAL MODEL
    // A read of the word written in the same cycle returns the old word, as the register
    // files do, so callers must not depend on a bypass.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (in_we[0]) begin
        mem[in_waddr[0]] <= in_wdata[0];
      end
    end

    always_ff @(posedge clk) begin
      if (in_re[0]) begin
        rdata <= mem[in_raddr[0]];
      end
    end

  end else begin : g_macro

    // MACRO TILING
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    // OUTPUT SELECT
    // A single row is wired straight through, because a row index of one bit could name a
    // row that does not exist.
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row <= '0;
        end else if (in_re[0]) begin
          read_row <= ROW_W'(FULL_ADDR_W'(in_raddr[0]) >> MACRO_ADDR_W);
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int unsigned G = (GROUPS > 1) ? r / GROUP_ROWS : 0;

      logic [FULL_ADDR_W-1:0] full_waddr;
      logic [FULL_ADDR_W-1:0] full_raddr;
      logic write_select;
      logic read_select;
      logic [COLS*MACRO_WIDTH-1:0] wide_wdata;

      assign full_waddr = FULL_ADDR_W'(in_waddr[G]);
      assign full_raddr = FULL_ADDR_W'(in_raddr[G]);
      assign write_select = in_we[G] &&
          ((ROWS == 1) || (full_waddr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(r)));
      assign read_select = in_re[G] &&
          ((ROWS == 1) || (full_raddr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(r)));
      assign wide_wdata = (COLS * MACRO_WIDTH)'(in_wdata[G]);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk(clk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk(clk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk(clk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ASSERTIONS
  a_write_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> 32'(waddr) < DEPTH)
  else $error("wt_ram_1r1w: write address out of range");

  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> 32'(raddr) < DEPTH)
  else $error("wt_ram_1r1w: read address out of range");

endmodule
