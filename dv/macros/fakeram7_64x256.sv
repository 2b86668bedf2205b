// Simulation model of the platform's single-port 64x256 RAM macro, read data one cycle after.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // STORAGE
  // No write mask, and a write leaves the read data as it was.
  logic [255:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

  // ASSERTIONS
  a_controls_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown(we_in)))
  else $error("fakeram7_64x256: unknown chip or write enable");

  a_address_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown(addr_in))
  else $error("fakeram7_64x256: unknown address on an access");

endmodule
