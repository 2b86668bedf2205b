// Single-port RAM wrapper, read data registered one or two cycles after the address.
module wt_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,  // 2 registers the inputs
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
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
  // The platform's macros with their areas in 0.001 um2. The first three are single-port
  // RAMs, the last three 1R1W register files that serve one port here.
  localparam int unsigned KINDS = 6;
  localparam int unsigned KIND_DEPTH[KINDS] = '{64, 128, 256, 32, 64, 128};
  localparam int unsigned KIND_WIDTH[KINDS] = '{256, 64, 32, 46, 64, 64};
  localparam int unsigned KIND_AREA[KINDS] = '{1517411, 343985, 343985, 82413, 229324, 275188};

  function automatic int unsigned tiles(input logic [2:0] kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
    cols = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
    return rows * cols;
  endfunction

  function automatic longint unsigned tiles_area(input logic [2:0] kind);
    return 64'(tiles(kind)) * 64'(KIND_AREA[kind]);
  endfunction

  // least area, then fewest macros
  function automatic int unsigned best_kind();
    logic [2:0] best;
    logic [2:0] kind;
    longint unsigned best_area;
    longint unsigned area;
    best = '0;
    best_area = tiles_area(best);
    for (int unsigned k = 1; k < KINDS; k++) begin
      kind = 3'(k);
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
    $error("wt_ram_sp: READ_LATENCY must be 1 or 2");
  end

  // INPUT STAGE
  // With a read latency of 2 the inputs are registered once per group of rows, so that no
  // register drives more than about 16 macro pins. The copies carry keep, because synthesis
  // joins equal registers and would leave one register driving every macro again.
  logic [GROUPS-1:0]             in_en;
  logic [GROUPS-1:0]             in_we;
  logic [GROUPS-1:0][ADDR_W-1:0] in_addr;
  logic [GROUPS-1:0][ WIDTH-1:0] in_wdata;

  if (READ_LATENCY > 1) begin : g_input_reg
    (* keep *) logic [GROUPS-1:0]             en_q;
    (* keep *) logic [GROUPS-1:0]             we_q;
    (* keep *) logic [GROUPS-1:0][ADDR_W-1:0] addr_q;
    (* keep *) logic [GROUPS-1:0][ WIDTH-1:0] wdata_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        en_q <= '0;
        we_q <= '0;
      end else begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          en_q[g] <= en;
          we_q[g] <= we;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        addr_q[g]  <= addr;
        wdata_q[g] <= wdata;
      end
    end

    assign in_en    = en_q;
    assign in_we    = we_q;
    assign in_addr  = addr_q;
    assign in_wdata = wdata_q;
  end else begin : g_input_direct
    assign in_en    = en;
    assign in_we    = we;
    assign in_addr  = addr;
    assign in_wdata = wdata;
  end

  if (!USE_MACRO) begin : g_model

    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (in_en[0] && in_we[0]) begin
        mem[in_addr[0]] <= in_wdata[0];
      end
      if (in_en[0] && !in_we[0]) begin
        rdata <= mem[in_addr[0]];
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
        end else if (in_en[0] && !in_we[0]) begin
          read_row <= ROW_W'(FULL_ADDR_W'(in_addr[0]) >> MACRO_ADDR_W);
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_one_row
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int unsigned G = (GROUPS > 1) ? r / GROUP_ROWS : 0;

      logic [FULL_ADDR_W-1:0] full_addr;
      logic [MACRO_ADDR_W-1:0] macro_addr;
      logic select;
      logic [COLS*MACRO_WIDTH-1:0] wide_wdata;

      assign full_addr = FULL_ADDR_W'(in_addr[G]);
      assign macro_addr = full_addr[MACRO_ADDR_W-1:0];
      assign select = in_en[G] && ((ROWS == 1) || (full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(r)));
      assign wide_wdata = (COLS * MACRO_WIDTH)'(in_wdata[G]);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(in_we[G]),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(in_we[G]),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(in_we[G]),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 3) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .wclk(clk),
              .wen_in(select && in_we[G]),
              .waddr_in(macro_addr),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(select && !in_we[G]),
              .raddr_in(macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 4) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .wclk(clk),
              .wen_in(select && in_we[G]),
              .waddr_in(macro_addr),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(select && !in_we[G]),
              .raddr_in(macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .wclk(clk),
              .wen_in(select && in_we[G]),
              .waddr_in(macro_addr),
              .wdata_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rclk(clk),
              .ren_in(select && !in_we[G]),
              .raddr_in(macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ASSERTIONS
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH)
  else $error("wt_ram_sp: address out of range");

endmodule
