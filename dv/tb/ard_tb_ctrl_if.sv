// ard_tb_ctrl_if: testbench control of the clocks and resets of tb_top: the reset of every
// domain (driven by the environment), the clock periods in picoseconds (set by tb_top from the
// plusargs), the controller-cycle watchdog limit (set by the test) and the controller's
// interrupt and fault outputs.
interface ard_tb_ctrl_if #(
  parameter int unsigned NUM_PORTS = ard_tb_cfg_pkg::TB_NUM_PORTS
) (
  input logic                 clk,
  input logic                 pclk,
  input logic [NUM_PORTS-1:0] aclk
);
  logic [NUM_PORTS-1:0] aresetn;
  logic                 rst_n;
  logic                 presetn;
  logic                 dram_rst_n;   // ANDed into the DRAM's RESET_n (external DRAM reset)
  int unsigned          clk_ps;
  int unsigned          pclk_ps;
  int unsigned          aclk_ps[NUM_PORTS];
  longint unsigned      watchdog_cycles;
  longint unsigned      cycle;
  // Interrupt and fault outputs of the controller (observed by the tests)
  logic                 irq;
  logic                 fault_ce;
  logic                 fault_ue;
  logic                 fault_fatal;
endinterface
