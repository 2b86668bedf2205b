// Gathers the 8-byte record beats of C2H0 and C2H1 into 32-byte beats.
module wt_dma_gather
  import wt_pkg::*;
#(
    parameter type stream_t = wt_stream_t
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // RECORD PORT
    input  stream_t rec,
    output logic    rec_ready,

    // CHANNEL
    input  logic [  1:0] in_count,    // beats in the channel's skid
    input  logic         active,
    input  logic         graceful,
    output logic         push,
    output logic [255:0] data,
    output logic [  5:0] bytes,
    output logic         last,
    output logic         user,
    output logic         mid_record,  // a record is taken in part
    output logic         busy         // beats gathered and not yet pushed
);

  logic take;
  logic skip;
  logic [1:0] count;  // 8-byte beats gathered
  logic [255:0] gathered;
  logic [3:0] rec_bytes;

  // While RUN is cleared a record already begun is taken to its end, so no record is cut. A beat
  // that may complete a 32-byte beat waits for an empty skid, so a record is never taken whole
  // ahead of the buffer that must hold it.
  assign rec_ready = ((in_count == 2'd0) || ((in_count == 2'd1) && (count != 2'd3)))
      && (active || (graceful && mid_record));
  assign take = rec.valid && rec_ready;
  assign push = take && !skip && (rec.last || (count == 2'd3));
  assign busy = (count != '0);

  always_comb begin
    rec_bytes = 4'd0;
    for (int i = 0; i < 8; i++) begin
      if (rec.keep[i]) begin
        rec_bytes = 4'(i + 1);
      end
    end
    data = gathered;
    data[{count, 6'd0}+:64] = rec.data;
  end

  assign bytes = {count, 3'b000} + 6'(rec_bytes);
  assign last  = rec.last;
  assign user  = rec.user;

  // A halt can leave a record half taken, so its rest is dropped when the channel runs again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      gathered <= '0;
      mid_record <= 1'b0;
      skip <= 1'b0;
    end else if (flush) begin
      count <= '0;
      gathered <= '0;
      mid_record <= 1'b0;
      skip <= mid_record;
    end else if (take) begin
      mid_record <= !rec.last;
      if (rec.last) begin
        skip <= 1'b0;
      end
      if (push) begin
        count <= '0;
        gathered <= '0;
      end else if (!skip) begin
        count <= count + 2'd1;
        gathered <= data;
      end
    end
  end

  // ASSERTIONS
  a_record_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (rec.keep == 8'hff) || (rec.last && rec.keep != 8'h00
          && ((rec.keep & (rec.keep + 8'd1)) == 8'h00)))
  else $error("wt_dma_gather: record beat with gaps in keep or a partial beat before last");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> in_count != 2'd2)
  else $error("wt_dma_gather: 32-byte beat pushed into a full skid");

endmodule
