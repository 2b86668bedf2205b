// Result buffers of all engines, written per position and gathered per buffer on read.
module wt_scan_result
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type res_read_t = wt_res_read_t,
    parameter type res_data_t = wt_res_data_t,
    localparam int unsigned READ_PORTS = 2,
    localparam int unsigned BUFFER_W = 2,
    localparam int unsigned POSITION_W = $clog2(WT_WIN_SYMS)
) (
    input logic clk,
    input logic rst_n,

    // result writes, one per engine
    input logic [CFG.engines-1:0] write_valid,
    input logic [CFG.engines-1:0][BUFFER_W-1:0] write_buffer,
    input logic [CFG.engines-1:0][POSITION_W-1:0] write_position,
    input wt_out_list_t [CFG.engines-1:0] write_outs,

    // buffer clears from context loads
    input logic [WT_LANES-1:0] clear_valid,
    input logic [WT_LANES-1:0][WT_RBUF_W-1:0] clear_rbuf,

    // gather reads
    input  res_read_t [WT_LANES-1:0][READ_PORTS-1:0] res_read,
    output res_data_t [WT_LANES-1:0][READ_PORTS-1:0] res_data
);

  localparam int unsigned BUFFERS = CFG.engines * CFG.result_buffers;
  localparam int unsigned INDEX_W = $clog2(BUFFERS);

  // BUFFERS
  logic [WT_WIN_SYMS-1:0] written[BUFFERS];
  wt_out_list_t [WT_WIN_SYMS-1:0] outs[BUFFERS];
  logic [BUFFERS-1:0] clear;

  always_comb begin
    clear = '0;
    for (int unsigned lane = 0; lane < WT_LANES; lane++) begin
      for (int unsigned r = 0; r < BUFFERS; r++) begin
        if (clear_valid[lane] && (clear_rbuf[lane] == WT_RBUF_W'(r))) begin
          clear[r] = 1'b1;
        end
      end
    end
  end

  // a clear wins over a write in the same cycle; the assertions rule the case out
  for (genvar e = 0; e < CFG.engines; e++) begin : g_engine
    for (genvar b = 0; b < CFG.result_buffers; b++) begin : g_buffer
      localparam int unsigned R = e * CFG.result_buffers + b;
      localparam logic [BUFFER_W-1:0] BUFFER = BUFFER_W'(b);

      logic hit;

      assign hit = write_valid[e] && (write_buffer[e] == BUFFER);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written[R] <= '0;
        end else if (clear[R]) begin
          written[R] <= '0;
        end else if (hit) begin
          written[R][write_position[e]] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (hit) begin
          outs[R][write_position[e]] <= write_outs[e];
        end
      end
    end
  end

  // GATHER READS
  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane
    for (genvar k = 0; k < READ_PORTS; k++) begin : g_port
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          res_data[lane][k] <= '0;
        end else if (res_read[lane][k].valid) begin
          res_data[lane][k] <= '0;
          if (32'(res_read[lane][k].rbuf) < BUFFERS) begin
            res_data[lane][k].written <= written[res_read[lane][k].rbuf[INDEX_W-1:0]];
            res_data[lane][k].outs <= outs[res_read[lane][k].rbuf[INDEX_W-1:0]];
          end
        end
      end
    end
  end

  // ASSERTIONS
  for (genvar e = 0; e < CFG.engines; e++) begin : g_checks
    localparam int unsigned BASE = e * CFG.result_buffers;

    // a buffer is reloaded only after its window was released, so no position is written twice
    a_written_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[e] |-> !written[BASE+32'(write_buffer[e])][write_position[e]])
    else $error("wt_scan_result: position written twice since its buffer was loaded");

    a_no_clear_on_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[e] |-> !clear[BASE+32'(write_buffer[e])])
    else $error("wt_scan_result: buffer cleared while its window writes");
  end

  for (genvar lane = 0; lane < WT_LANES; lane++) begin : g_lane_checks
    for (genvar k = 0; k < READ_PORTS; k++) begin : g_port_checks
      a_read_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          res_read[lane][k].valid |-> 32'(res_read[lane][k].rbuf) < BUFFERS)
      else $error("wt_scan_result: read of a buffer outside the array");
    end

    a_clear_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_valid[lane] |-> 32'(clear_rbuf[lane]) < BUFFERS)
    else $error("wt_scan_result: load names a buffer outside the array");
  end

  a_distinct_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      &clear_valid |-> clear_rbuf[0] != clear_rbuf[1])
  else $error("wt_scan_result: both lanes load one buffer");

endmodule
