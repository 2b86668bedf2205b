// Scan array with flat ports for the C++ harness, plus step coverage counters.
module tb_scan
  import wt_pkg::*;
#(
    parameter bit FULL = 1'b0,
    localparam wt_cfg_t CFG = FULL ? WT_CFG_FULL : WT_CFG_SMALL,
    localparam int unsigned WRITERS = 6,
    localparam int unsigned READERS = 4,
    localparam int unsigned WRITE_SYMS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic       load_valid[WT_LANES],
    input logic [5:0] load_ctx  [WT_LANES],
    input logic       load_image[WT_LANES],
    input logic [1:0] load_rbuf [WT_LANES],
    input logic       load_warm [WT_LANES],

    input logic       write_valid    [WRITERS],
    input logic [5:0] write_ctx      [WRITERS],
    input logic [4:0] write_first    [WRITERS],
    input logic [7:0] write_sym_valid[WRITERS],
    input logic [5:0] write_symbol   [WRITERS][WRITE_SYMS],
    input logic [7:0] write_d2_valid [WRITERS],
    input logic [9:0] write_d2_state [WRITERS][WRITE_SYMS],
    input logic [7:0] write_last     [WRITERS],

    input logic        twr_valid,
    input logic [ 3:0] twr_table,
    input logic [15:0] twr_addr,
    input logic [63:0] twr_data,
    input logic        ver_image,

    input logic        read_valid    [READERS],
    input logic [ 6:0] read_rbuf     [READERS],
    input logic [15:0] read_positions[READERS],

    output logic [63:0] ctx_free,
    output logic [15:0] data_written[READERS],
    output logic [35:0] data_outs[READERS][WT_WIN_SYMS],
    output logic [7:0] busy_bits,

    output logic [31:0] pair_steps[16],  // cycles both engines of a copy issued a step
    output logic [31:0] pair_run  [16],  // longest run of such cycles
    output logic [31:0] all_steps        // cycles every engine issued a step
);

  wt_ctx_load_t [WT_LANES-1:0] ctx_load;
  wt_win_write_t [WT_LANES-1:0][2:0] win_write;
  wt_twr_t twr;
  wt_ver_t ver;
  wt_res_read_t [WT_LANES-1:0][1:0] res_read;
  wt_res_data_t [WT_LANES-1:0][1:0] res_data;
  wt_busy_t busy;

  always_comb begin
    for (int lane = 0; lane < WT_LANES; lane++) begin
      ctx_load[lane].valid = load_valid[lane];
      ctx_load[lane].ctx   = load_ctx[lane];
      ctx_load[lane].image = load_image[lane];
      ctx_load[lane].rbuf  = load_rbuf[lane];
      ctx_load[lane].warm  = load_warm[lane];
      for (int p = 0; p < 3; p++) begin
        win_write[lane][p].valid = write_valid[lane*3+p];
        win_write[lane][p].ctx   = write_ctx[lane*3+p];
        win_write[lane][p].first = write_first[lane*3+p];
        for (int s = 0; s < WRITE_SYMS; s++) begin
          win_write[lane][p].sym[s].valid = write_sym_valid[lane*3+p][s];
          win_write[lane][p].sym[s].symbol = write_symbol[lane*3+p][s];
          win_write[lane][p].sym[s].d2_valid = write_d2_valid[lane*3+p][s];
          win_write[lane][p].sym[s].d2_state = write_d2_state[lane*3+p][s];
          win_write[lane][p].sym[s].last = write_last[lane*3+p][s];
        end
      end
      for (int k = 0; k < 2; k++) begin
        res_read[lane][k].valid = read_valid[lane*2+k];
        res_read[lane][k].rbuf = read_rbuf[lane*2+k];
        res_read[lane][k].positions = read_positions[lane*2+k];
        data_written[lane*2+k] = res_data[lane][k].written;
        for (int pos = 0; pos < WT_WIN_SYMS; pos++) begin
          data_outs[lane*2+k][pos] = res_data[lane][k].outs[pos];
        end
      end
    end
    twr.valid = twr_valid;
    twr.table_id = wt_table_e'(twr_table);
    twr.addr = twr_addr;
    twr.data = twr_data;
    ver = '0;
    ver.image = ver_image;
    busy_bits = busy;
  end

  wt_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_load(ctx_load),
      .win_write(win_write),
      .twr(twr),
      .ver(ver),
      .res_read(res_read),
      .res_data(res_data),
      .ctx_free(ctx_free),
      .busy(busy)
  );

  // STEP COVERAGE
  logic [CFG.engines-1:0] stepping;
  logic [31:0] run[16];

  for (genvar k = 0; k < CFG.copies; k++) begin : g_stepping
    assign stepping[2*k+:2] = u_scan.g_copy[k].u_slice.lookup_valid;
  end

  initial begin
    all_steps = 0;
    for (int k = 0; k < 16; k++) begin
      pair_steps[k] = 0;
      pair_run[k] = 0;
      run[k] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (&stepping) begin
        all_steps <= all_steps + 1;
      end
      for (int k = 0; k < CFG.copies; k++) begin
        if (stepping[2*k] && stepping[2*k+1]) begin
          pair_steps[k] <= pair_steps[k] + 1;
          run[k] <= run[k] + 1;
          if (run[k] + 1 > pair_run[k]) begin
            pair_run[k] <= run[k] + 1;
          end
        end else begin
          run[k] <= 0;
        end
      end
    end
  end

endmodule
