// ard_ram_1r1w: synchronous one-read one-write RAM wrapper (no write mask).
// Function: arrays of at most 4,096 bits (WIDTH x DEPTH) are flops; larger arrays map to the
// ASAP7 fakeregfile 1R1W macros: fakeregfile_64x64 for DEPTH <= 64, fakeregfile_128x64
// otherwise, ceil(WIDTH / 64) macros side by side (the last one zero-padded, write mask all
// ones) and ceil(DEPTH / 128) rows of them stacked, with the row of a read selected by a
// register of the read address's upper bits. The macros' simulation models are in
// rtl/common/macros; in synthesis their Liberty views replace them. See doc/units/common.rst.
// Latency: read data is registered: o_rdata is valid in the cycle after i_ren and holds until
// the next read. A read and a write of the same address in one cycle return the old data.
// Storage is not reset: a read of a location never written returns an unknown value.
module ard_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64
) (
  input  logic                     i_clk,
  // write port
  input  logic                     i_wen,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [        WIDTH-1:0] i_wdata,
  // read port
  input  logic                     i_ren,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned MW = 64;  // macro word
  localparam int unsigned MD = (DEPTH <= 64) ? 64 : 128;  // macro depth
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned NCOL = (WIDTH + MW - 1) / MW;
  localparam int unsigned NROW = (DEPTH + MD - 1) / MD;
  localparam int unsigned RSW = (NROW > 1) ? $clog2(NROW) : 1;

  if (BITS <= MAX_FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read before write: the read samples the array as it was before this cycle's write.
    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    logic [MAW-1:0]                   waddr_m;
    logic [MAW-1:0]                   raddr_m;
    logic [RSW-1:0]                   wrow;
    logic [RSW-1:0]                   rrow;
    logic [RSW-1:0]                   rrow_r;  // row of the last read
    logic [NCOL*MW-1:0]               wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // (the padding bits of the last macro column are never read)
    logic [NROW-1:0][NCOL*MW-1:0]     rdata_row;
    // verilator lint_on UNUSEDSIGNAL

    if (NROW > 1) begin : g_rows
      assign waddr_m = i_waddr[MAW-1:0];
      assign raddr_m = i_raddr[MAW-1:0];
      assign wrow    = RSW'(i_waddr >> MAW);
      assign rrow    = RSW'(i_raddr >> MAW);
    end else begin : g_one_row
      assign waddr_m = MAW'(i_waddr);
      assign raddr_m = MAW'(i_raddr);
      assign wrow    = '0;
      assign rrow    = '0;
    end

    assign wdata_pad = (NCOL * MW)'(i_wdata);

    for (genvar r = 0; r < NROW; r++) begin : g_row
      for (genvar c = 0; c < NCOL; c++) begin : g_col
        if (MD == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
            .rclk      (i_clk),
            .wclk      (i_clk),
            .rdata_out (rdata_row[r][c*MW+:MW]),
            .wen_in    (i_wen && (wrow == RSW'(r))),
            .ren_in    (i_ren && (rrow == RSW'(r))),
            .raddr_in  (raddr_m),
            .waddr_in  (waddr_m),
            .wdata_in  (wdata_pad[c*MW+:MW]),
            .wmask_in  ({MW{1'b1}})
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
            .rclk      (i_clk),
            .wclk      (i_clk),
            .rdata_out (rdata_row[r][c*MW+:MW]),
            .wen_in    (i_wen && (wrow == RSW'(r))),
            .ren_in    (i_ren && (rrow == RSW'(r))),
            .raddr_in  (raddr_m),
            .waddr_in  (waddr_m),
            .wdata_in  (wdata_pad[c*MW+:MW]),
            .wmask_in  ({MW{1'b1}})
          );
        end
      end
    end

    // The macros hold their read data; the row register holds the row of the last read.
    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rrow_r <= rrow;
      end
    end

    assign o_rdata = rdata_row[rrow_r][WIDTH-1:0];
  end

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if ((DEPTH < 2) || (WIDTH < 1)) begin : g_size_check
    $error("ard_ram_1r1w: DEPTH must be at least 2 and WIDTH at least 1");
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> (int'(i_waddr) < DEPTH) && !$isunknown(i_waddr))
  else $error("ard_ram_1r1w: write address out of range or unknown");
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> (int'(i_raddr) < DEPTH) && !$isunknown(i_raddr))
  else $error("ard_ram_1r1w: read address out of range or unknown");
`endif

endmodule
