// Single-port RAM wrapper, read data registered one cycle after the address.
module wt_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,     // access this cycle
    input  logic              we,     // write when en, else read
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // valid in the cycle after a read
);

  // Arrays over 4,096 bits go to macros, because the layout flow refuses larger flop arrays.
  localparam int unsigned MACRO_MIN_BITS = 4097;

`ifdef WT_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  if (!USE_MACRO) begin : g_model

    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // MACRO TILING
    // Tiles by depth class: 64x256 up to 64 words, 128x64 up to 128, else 256x32 in rows.
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : ((DEPTH <= 128) ? 128 : 256);
    localparam int unsigned MACRO_WIDTH = (DEPTH <= 64) ? 256 : ((DEPTH <= 128) ? 64 : 32);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

    logic [FULL_ADDR_W-1:0] full_addr;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    assign full_addr = FULL_ADDR_W'(addr);
    assign macro_addr = full_addr[MACRO_ADDR_W-1:0];
    assign row = (ROWS > 1) ? full_addr[FULL_ADDR_W-1:MACRO_ADDR_W] : '0;
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row <= '0;
      end else if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
