// fakeregfile_64x64: simulation model of the ASAP7 fakeregfile_64x64 register-file macro (64 words of
// 64 bits, one read and one write port), with the macro's pin names.
// Function: a write (wen_in at the rising edge of wclk) stores wdata_in under the bit mask
// wmask_in; a read (ren_in at the rising edge of rclk) loads rdata_out, which holds until the
// next read. A read and a write of one address at the same edge return the old word.
// Latency: rdata_out one clock after the read. In synthesis the macro's Liberty view replaces
// this model (the flow blackboxes every cell of its additional libraries).
module fakeregfile_64x64 (
  input  logic          rclk,
  input  logic          wclk,
  output logic [63:0] rdata_out,
  input  logic          wen_in,
  input  logic          ren_in,
  input  logic [5:0]  raddr_in,
  input  logic [5:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
