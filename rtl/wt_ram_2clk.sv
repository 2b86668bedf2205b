// Two-clock RAM wrapper for asynchronous FIFOs, one write port and one read port.
module wt_ram_2clk #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              wclk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              rclk,
    input  logic              rrst_n,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata    // valid in the rclk cycle after a read
);

  // Arrays over 4,096 bits go to macros, because the layout flow refuses larger flop arrays.
  localparam int unsigned MACRO_MIN_BITS = 4097;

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

  if (!USE_MACRO) begin : g_model

    // BEHAVIOURAL MODEL
    // A read of a word while it is being written returns undefined data, which the FIFO
    // pointers rule out.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge wclk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge rclk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    // MACRO TILING
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] full_waddr;
    logic [FULL_ADDR_W-1:0] full_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    assign full_waddr = FULL_ADDR_W'(waddr);
    assign full_raddr = FULL_ADDR_W'(raddr);
    assign write_row  = (ROWS > 1) ? full_waddr[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign read_row   = (ROWS > 1) ? full_raddr[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    // OUTPUT SELECT
    // A single row is wired straight through, because a row index of one bit could name a
    // row that does not exist.
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge rclk or negedge rrst_n) begin
        if (!rrst_n) begin
          read_row_q <= '0;
        end else if (re) begin
          read_row_q <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_select;
      logic read_select;

      assign write_select = we && (write_row == ROW_W'(r));
      assign read_select  = re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk(wclk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(rclk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk(wclk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(rclk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk(wclk),
              .wen_in(write_select),
              .waddr_in(full_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(rclk),
              .ren_in(read_select),
              .raddr_in(full_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ASSERTIONS
  a_read_addr_range :
  assert property (@(posedge rclk) disable iff (!rrst_n) re |-> 32'(raddr) < DEPTH)
  else $error("wt_ram_2clk: read address out of range");

endmodule
