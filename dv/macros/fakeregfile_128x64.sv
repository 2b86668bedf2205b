// Simulation model of the platform's 128x64 register file, one write and one read port.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  // STORAGE
  // A read of the word written at the same edge returns the old word.
  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
  a_write_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (!wen_in || !$isunknown(waddr_in)))
  else $error("fakeregfile_128x64: unknown write enable or address");

  a_read_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("fakeregfile_128x64: unknown read enable or address");

endmodule
