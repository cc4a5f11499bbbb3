// ard_ram_1rw: synchronous one-port RAM wrapper (no write mask).
// Function: arrays of at most 4,096 bits (WIDTH x DEPTH) are flops; larger arrays map to the
// ASAP7 fakeram7 one-port macros, by depth: fakeram7_64x256 (DEPTH <= 64), fakeram7_128x64
// (<= 128), fakeram7_256x256 (<= 256), fakeram7_2048x39 (deeper, rows of 2048 stacked), as many
// side by side as WIDTH needs (the last one zero-padded; the macros have no write mask, so a
// write stores the whole word), with the row of a read selected by a register of the address's
// upper bits. The macros' simulation models are in rtl/common/macros; in synthesis their
// Liberty views replace them. See doc/units/common.rst.
// Latency: read data is registered: o_rdata is valid in the cycle after i_en & !i_we, and
// holds until the next read. A write does not change o_rdata.
// Storage is not reset: a read of a location never written returns an unknown value.
module ard_ram_1rw #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64
) (
  input  logic                     i_clk,
  input  logic                     i_en,     // access enable
  input  logic                     i_we,     // 1: write, 0: read
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [        WIDTH-1:0] i_wdata,
  output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned MAX_FLOP_BITS = 4096;
  // Macro kind by depth: 0 = 64x256, 1 = 128x64, 2 = 256x256, 3 = 2048x39
  localparam int unsigned KIND = (DEPTH <= 64) ? 0 : (DEPTH <= 128) ? 1 : (DEPTH <= 256) ? 2 : 3;
  localparam int unsigned MD = (KIND == 0) ? 64 : (KIND == 1) ? 128 : (KIND == 2) ? 256 : 2048;
  localparam int unsigned MW = (KIND == 1) ? 64 : (KIND == 3) ? 39 : 256;
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned NCOL = (WIDTH + MW - 1) / MW;
  localparam int unsigned NROW = (DEPTH + MD - 1) / MD;
  localparam int unsigned RSW = (NROW > 1) ? $clog2(NROW) : 1;

  if (BITS <= MAX_FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    logic [MAW-1:0]                   addr_m;
    logic [RSW-1:0]                   row;
    logic [RSW-1:0]                   row_r;  // row of the last read
    logic [NCOL*MW-1:0]               wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // (the padding bits of the last macro column are never read)
    logic [NROW-1:0][NCOL*MW-1:0]     rdata_row;
    // verilator lint_on UNUSEDSIGNAL

    if (NROW > 1) begin : g_rows
      assign addr_m = i_addr[MAW-1:0];
      assign row    = RSW'(i_addr >> MAW);
    end else begin : g_one_row
      assign addr_m = MAW'(i_addr);
      assign row    = '0;
    end

    assign wdata_pad = (NCOL * MW)'(i_wdata);

    for (genvar r = 0; r < NROW; r++) begin : g_row
      logic ce;
      assign ce = i_en && (row == RSW'(r));
      for (genvar c = 0; c < NCOL; c++) begin : g_col
        if (KIND == 0) begin : g_m64x256
          fakeram7_64x256 u_macro (
            .clk     (i_clk),
            .rd_out  (rdata_row[r][c*MW+:MW]),
            .we_in   (i_we),
            .ce_in   (ce),
            .addr_in (addr_m),
            .wd_in   (wdata_pad[c*MW+:MW])
          );
        end else if (KIND == 1) begin : g_m128x64
          fakeram7_128x64 u_macro (
            .clk     (i_clk),
            .rd_out  (rdata_row[r][c*MW+:MW]),
            .we_in   (i_we),
            .ce_in   (ce),
            .addr_in (addr_m),
            .wd_in   (wdata_pad[c*MW+:MW])
          );
        end else if (KIND == 2) begin : g_m256x256
          fakeram7_256x256 u_macro (
            .clk     (i_clk),
            .rd_out  (rdata_row[r][c*MW+:MW]),
            .we_in   (i_we),
            .ce_in   (ce),
            .addr_in (addr_m),
            .wd_in   (wdata_pad[c*MW+:MW])
          );
        end else begin : g_m2048x39
          fakeram7_2048x39 u_macro (
            .clk     (i_clk),
            .rd_out  (rdata_row[r][c*MW+:MW]),
            .we_in   (i_we),
            .ce_in   (ce),
            .addr_in (addr_m),
            .wd_in   (wdata_pad[c*MW+:MW])
          );
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_row[row_r][WIDTH-1:0];
  end

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if ((DEPTH < 2) || (WIDTH < 1)) begin : g_size_check
    $error("ard_ram_1rw: DEPTH must be at least 2 and WIDTH at least 1");
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("ard_ram_1rw: address out of range");
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("ard_ram_1rw: unknown address or write enable");
`endif

endmodule
