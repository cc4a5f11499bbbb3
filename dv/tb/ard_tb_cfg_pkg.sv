// ard_tb_cfg_pkg: the configuration that the testbench is built for, picked by the define
// ARD_CFG_AUTOMOTIVE_X8 (automotive-x8), ARD_CFG_SERVER_DDR5 (server-ddr5) or
// ARD_CFG_SERVER_RDIMM (server-rdimm, the default), and the widths that the agents, the
// scoreboard and the tests derive from it. At server-ddr5 the pin, device and DFI figures are
// those of one subchannel (TB_NUM_SUBCH of them) and the line is one BL16 burst of 64 bytes.
package ard_tb_cfg_pkg;

  import ard_pkg::*;

`ifdef ARD_CFG_AUTOMOTIVE_X8
  localparam cfg_t TB_CFG = CFG_AUTOMOTIVE_X8;
  localparam string TB_CFG_NAME = "automotive_x8";
  localparam bit TB_IS_AUTOMOTIVE = 1'b1;
  localparam bit TB_IS_DDR5 = 1'b0;
`elsif ARD_CFG_SERVER_DDR5
  localparam cfg_t TB_CFG = ard_ddr5_pkg::CFG_SERVER_DDR5_CTRL;
  localparam string TB_CFG_NAME = "server_ddr5";
  localparam bit TB_IS_AUTOMOTIVE = 1'b0;
  localparam bit TB_IS_DDR5 = 1'b1;
`else
  localparam cfg_t TB_CFG = CFG_SERVER_RDIMM;
  localparam string TB_CFG_NAME = "server_rdimm";
  localparam bit TB_IS_AUTOMOTIVE = 1'b0;
  localparam bit TB_IS_DDR5 = 1'b0;
`endif

  localparam int unsigned TB_NUM_PORTS = TB_CFG.NUM_PORTS;
  localparam int unsigned TB_DATA_W = TB_CFG.AXI_DATA_W;
  localparam int unsigned TB_STRB_W = TB_CFG.AXI_STRB_W;
  localparam int unsigned TB_NUM_RANKS = TB_CFG.NUM_RANKS;
  localparam int unsigned TB_NUM_PINS = TB_CFG.NUM_PINS;
  localparam int unsigned TB_NUM_DQ = TB_CFG.NUM_DQ;
  localparam int unsigned TB_DEV_W = TB_CFG.DEV_W;
  localparam int unsigned TB_LINE_BYTES = TB_CFG.LINE_BYTES;
  localparam int unsigned TB_DFI_DATA_W = TB_CFG.DFI_DATA_W;
  localparam int unsigned TB_MAX_RD = TB_CFG.MAX_RD_TXN;
  localparam int unsigned TB_MAX_WR = TB_CFG.MAX_WR_TXN;
  localparam int unsigned TB_EXCL_ENTRIES = TB_CFG.EXCL_ENTRIES;
  localparam int unsigned TB_SEC_REGIONS = TB_CFG.SEC_REGIONS;
  // Back-end channels: 1, or the 2 subchannels of server-ddr5.
  localparam int unsigned TB_NUM_SUBCH = TB_IS_DDR5 ? 2 : 1;
  // Widest line and burst of any configuration, as passed over DPI.
  localparam int unsigned TB_MAX_LINE_W = 512;
  localparam int unsigned TB_MAX_BURST_W = 576;

endpackage
