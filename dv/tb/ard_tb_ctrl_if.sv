// ard_tb_ctrl_if: testbench control of the clocks and resets of tb_top: the reset of every
// domain (driven by the environment), the clock periods in picoseconds (set by tb_top from the
// plusargs), the controller-cycle watchdog limit (set by the test), the controller's
// interrupt and fault outputs, the quiesce handshake, the quiesce state skew of the
// quiesce_skew test and probes of the DUT's queue inserts (per subchannel at server-ddr5).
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
  // Quiesce handshake of the controller (driven by the tests)
  logic                 quiesce_req;
  logic                 quiesce_ack;
  // Skew of the quiesce state register (quiesce_skew test; tb_top): when q_skew_en is set,
  // every change of the register in more than one bit passes through the intermediate codes,
  // one bit at a time in a random order, each held q_skew_ps after the clock edge (unequal
  // clock-to-Q delays). q_skew_n counts such changes, q_skew_edges the port clock edges that
  // fell inside one.
  bit                   q_skew_en;
  int unsigned          q_skew_ps;
  int unsigned          q_skew_n;
  int unsigned          q_skew_edges;
  bit                   q_skew_active;
  // Queue inserts of the DUT (probed by tb_top for the performance monitor)
  logic                 rq_ins_valid;
  logic [31:0]          rq_ins_addr;
  logic                 rmw_ins_valid;
  logic [31:0]          rmw_ins_addr;
  logic                 wq_ins_valid;
  logic [31:0]          wq_ins_addr;
  // server-ddr5: the same probes per subchannel (index = channel of the controller and DFI
  // channel interface); 0 in the DDR4 configurations
  logic [1:0]           sc_rq_ins_valid;
  logic [1:0][31:0]     sc_rq_ins_addr;
  logic [1:0]           sc_rmw_ins_valid;
  logic [1:0][31:0]     sc_rmw_ins_addr;
  logic [1:0]           sc_wq_ins_valid;
  logic [1:0][31:0]     sc_wq_ins_addr;
endinterface
