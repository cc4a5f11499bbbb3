// ard_port_map: address map of one line for the protocol of the configuration (combinational).
// Function: at DDR4 the map of ard_port_amap (controller line address = the DDR4 line
// address). At DDR5 the map of ard_port_amap_ddr5 (settings i_d5_amap), its mapped line
// (fold layout, ddr5_line_addr_t) converted to the controller line address with d5_ctrl_addr
// (channel-select bit 31, global bank index in 30:25, row, column; doc/units/ddr5.rst), and the
// even byte parity of the line address generated after the conversion, so that the parity the
// arbiter, the queues and the write buffer carry is that of the address they carry. The
// mapped window is checked per transaction by the burst decode in both protocols (ax_decode),
// so the DDR5 map's own window compare is not used.
// Latency: combinational (the map's multiplexers and XOR trees, a byte parity); the callers
// register the result with their request.
// Handshakes: none.
module ard_port_map
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  // Map registers: DDR4 map, DDR5 map (each read only in its protocol)
  // verilator lint_off UNUSEDSIGNAL
  // (a configuration reads the settings of its own protocol only)
  input  amap_cfg_t                  i_amap,
  input  ddr5_amap_cfg_t             i_d5_amap,
  // verilator lint_on UNUSEDSIGNAL
  // AXI address inside the line
  input  logic [AXI_ADDR_W-1:0]      i_addr,
  // Controller line address and its byte parity
  output line_addr_t                 o_line,
  output logic [LINE_ADDR_PAR_W-1:0] o_line_par
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_port_map: unsupported configuration");
  end

  if (CFG.PROTO == PROTO_DDR5) begin : g_ddr5
    ddr5_line_addr_t            d5_line;
    line_addr_t                 ctrl_line;
    // verilator lint_off UNUSEDSIGNAL
    // (the map's parity is that of the fold layout, and its window is checked per transaction
    // by the burst decode)
    logic [LINE_ADDR_PAR_W-1:0] d5_par;
    logic                       d5_unmapped;
    // verilator lint_on UNUSEDSIGNAL

    ard_port_amap_ddr5 #(
      .CFG(ddr5_cfg_of(CFG))
    ) u_amap_ddr5 (
      .i_amap     (i_d5_amap),
      .i_addr     (i_addr),
      .o_line     (d5_line),
      .o_line_par (d5_par),
      .o_unmapped (d5_unmapped)
    );

    assign ctrl_line  = d5_ctrl_addr(d5_line);
    assign o_line     = ctrl_line;
    assign o_line_par = line_addr_par(ctrl_line);
  end else begin : g_ddr4
    ard_port_amap #(
      .CFG(CFG)
    ) u_amap (
      .i_amap     (i_amap),
      .i_addr     (i_addr),
      .o_line     (o_line),
      .o_line_par (o_line_par)
    );
  end

endmodule
