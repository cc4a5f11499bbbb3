// fakeram7_2048x39: simulation model of the ASAP7 fakeram7_2048x39 one-port RAM macro (2048 words of
// 39 bits, no write mask), with the macro's pin names.
// Function: at the rising edge of clk with ce_in, a write (we_in) stores wd_in, a read loads
// rd_out, which holds until the next read (a write leaves it unchanged).
// Latency: rd_out one clock after the read. In synthesis the macro's Liberty view replaces this
// model (the flow blackboxes every cell of its additional libraries).
module fakeram7_2048x39 (
  input  logic          clk,
  output logic [38:0] rd_out,
  input  logic          we_in,
  input  logic          ce_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in
);

  logic [38:0] mem_r[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule
