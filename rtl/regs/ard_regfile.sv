// ard_regfile: register file of the controller domain.
// Function: decodes each APB access that arrives from the request crossing, applies the
// access rules (PSLVERR and no effect on an unmapped or unaligned address, on a write to a
// read-only register and on an unprivileged write), updates the configuration struct, the
// control, interrupt-status (W1C, set by events with priority) and interrupt-enable registers,
// and returns read data and error as one response pulse. Timing values above their legal
// maximum are stored as the maximum, the read-queue reservations within their limits
// (ard_regs_map_pkg::cfg_write): every unit reads them so, and a read returns them so.
// Registers owned by a unit (status, commands, logs) are read from the unit's read multiplexer
// through o_ureg_addr / i_ureg_rdata and written by the unit from the write stream: every
// accepted write is sent on o_reg_wr_*. With more than one channel, CTRL.UNIT_CH names the
// channel whose unit registers (command monitor, refresh manager, scrub unit) an access
// reaches: o_ureg_ch selects the read data and o_reg_wr_ch_valid carries a write of such a
// register to that channel only (every other write goes to every channel). The server-ddr5
// configuration registers exist at PROTO_DDR5 only.
// Latency: request pulse to response pulse 2 cycles (decode register, then access and
// response register). o_irq is registered.
// Handshakes: one request at a time (the APB slave waits for the response); no backpressure.
module ard_regfile
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_regs_map_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // Access from the request crossing
  input  logic                          i_req_valid,
  input  reg_addr_t                     i_req_addr,
  input  logic                          i_req_write,
  input  reg_data_t                     i_req_wdata,
  input  reg_strb_t                     i_req_strb,
  input  logic                          i_req_priv,
  // Response to the response crossing
  output logic                          o_rsp_valid,
  output reg_data_t                     o_rsp_rdata,
  output logic                          o_rsp_slverr,
  // Configuration and register write stream
  output csr_cfg_t                      o_cfg,
  output logic                          o_reg_wr_valid,
  output reg_addr_t                     o_reg_wr_addr,
  output reg_data_t                     o_reg_wr_data,
  output reg_strb_t                     o_reg_wr_strb,
  // Unit-owned registers: address of the access in progress, read data (OR of the units)
  output reg_addr_t                     o_ureg_addr,
  input  reg_data_t                     i_ureg_rdata,
  // Channel of the unit registers (CTRL.UNIT_CH) and the write pulse of each channel
  output logic      [UNIT_CH_W-1:0]     o_ureg_ch,
  output logic      [CFG.NUM_CH-1:0]    o_reg_wr_ch_valid,
  // Performance counters
  output logic                          o_perf_freeze,
  output logic                          o_perf_clear,
  output logic                          o_perf_snap,
  input  logic      [NUM_PERF-1:0][31:0] i_perf_snapshot,
  // Interrupt
  input  logic      [NUM_EVENT_IRQ-1:0] i_irq_event,      // registered event pulses
  input  logic      [NUM_UNIT_IRQ-1:0]  i_unit_irq,       // interrupt pulses of the units
  output logic                          o_irq
);

  localparam int unsigned NCH = CFG.NUM_CH;
  // [15:14] channels - 1 and [13:12] protocol: 0 in the DDR4 configurations.
  localparam reg_data_t HWCFG0 = (reg_data_t'(CFG.AXI_DATA_W / 8) << 24) |
      (reg_data_t'(CFG.NUM_DQ) << 16) |
      (reg_data_t'(NCH - 1) << HWCFG0_CH_LSB) |
      (reg_data_t'(CFG.PROTO) << HWCFG0_PROTO_LSB) |
      (reg_data_t'(CFG.DEV_W) << 8) |
      (reg_data_t'(CFG.NUM_RANKS) << 4) |
      reg_data_t'(CFG.NUM_PORTS);
  localparam bit HAS_D5 = (CFG.PROTO == PROTO_DDR5);
  localparam reg_data_t HWCFG1 = {
    8'(CFG.MAX_RD_TXN), 8'(CFG.ROB_SLOTS), 8'(CFG.WRQ_DEPTH), 8'(CFG.RDQ_DEPTH)
  };
  localparam csr_cfg_t CFG_RESET = csr_cfg_default(CFG);

  // -----------------------------------------------------------------------------------------
  // Stage 1: decode (registered)
  // -----------------------------------------------------------------------------------------
  logic        dec_valid_r;
  reg_addr_t   dec_addr_r;
  logic        dec_write_r;
  reg_data_t   dec_wdata_r;
  reg_strb_t   dec_strb_r;
  reg_access_e dec_acc_r;
  logic        dec_err_r;
  logic        dec_cfg_r;   // a configuration register
  logic        dec_unit_r;  // a register owned by a unit
  logic        dec_ch_unit_r;  // a unit register of a channel's units
  reg_access_e req_acc;
  logic        req_err;

  always_comb begin
    req_acc = cfg_reg_access(CFG, i_req_addr);
    req_err = (req_acc == ACC_NONE) || (i_req_write && (req_acc == ACC_RO)) ||
        (i_req_write && !i_req_priv);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      dec_addr_r  <= i_req_addr;
      dec_write_r <= i_req_write;
      dec_wdata_r <= i_req_wdata;
      dec_strb_r  <= i_req_strb;
      dec_acc_r   <= req_acc;
      dec_err_r   <= req_err;
      dec_cfg_r   <= is_cfg_reg(i_req_addr) || (HAS_D5 && is_d5_cfg_reg(i_req_addr));
      dec_unit_r  <= is_unit_reg(i_req_addr);
      dec_ch_unit_r <= is_ch_unit_reg(i_req_addr);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 2: access
  // -----------------------------------------------------------------------------------------
  logic      wr_ok;  // accepted write
  logic [NUM_IRQ-1:0] wmask;  // bits written of the low bytes: byte strobes expanded
  logic [NUM_IRQ-1:0] wbits;  // strobed write data of the low bytes (command and status bits)

  assign wr_ok = dec_valid_r && dec_write_r && !dec_err_r;

  always_comb begin
    for (int b = 0; b < NUM_IRQ; b++) begin
      wmask[b] = dec_strb_r[b/8];
    end
    wbits = dec_wdata_r[NUM_IRQ-1:0] & wmask;
  end

  // Configuration struct.
  csr_cfg_t cfg_r;
  csr_cfg_t cfg_nxt;

  always_comb begin
    cfg_nxt = cfg_r;
    if (wr_ok && dec_cfg_r) begin
      cfg_nxt = cfg_write(CFG, cfg_r, dec_addr_r, dec_wdata_r, dec_strb_r);
    end
    // The server-ddr5 fields are constants of the DDR4 configurations (no flops).
    if (!HAS_D5) begin
      cfg_nxt.d5_tim  = CFG_RESET.d5_tim;
      cfg_nxt.d5_amap = CFG_RESET.d5_amap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

  // Control register: freeze is stored, clear and snapshot are command pulses.
  logic freeze_r;
  logic freeze_nxt;
  logic perf_clear_r;
  logic perf_snap_r;
  logic ctrl_wr;

  assign ctrl_wr = wr_ok && (dec_addr_r == REG_CTRL);

  always_comb begin
    freeze_nxt = freeze_r;
    if (ctrl_wr && dec_strb_r[0]) begin
      freeze_nxt = dec_wdata_r[CTRL_PERF_FREEZE_BIT];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r     <= 1'b0;
      perf_clear_r <= 1'b0;
      perf_snap_r  <= 1'b0;
    end else begin
      freeze_r     <= freeze_nxt;
      perf_clear_r <= ctrl_wr && wbits[CTRL_PERF_CLEAR_BIT];
      // A clear in the same write wins: the snapshot is zeroed with the counters.
      perf_snap_r  <= ctrl_wr && wbits[CTRL_PERF_SNAP_BIT] && !wbits[CTRL_PERF_CLEAR_BIT];
    end
  end

  // CTRL.UNIT_CH: a flop with more than one channel, 0 otherwise. A value past the last
  // channel is not stored.
  logic [UNIT_CH_W-1:0] unit_ch_r;

  if (NCH > 1) begin : g_unit_ch
    logic [UNIT_CH_W-1:0] unit_ch_nxt;
    logic [UNIT_CH_W-1:0] unit_ch_wr;

    assign unit_ch_wr = dec_wdata_r[CTRL_UNIT_CH_LSB+:UNIT_CH_W];

    always_comb begin
      unit_ch_nxt = unit_ch_r;
      if (ctrl_wr && dec_strb_r[CTRL_UNIT_CH_LSB/8] && (int'(unit_ch_wr) < NCH)) begin
        unit_ch_nxt = unit_ch_wr;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unit_ch_r <= '0;
      end else begin
        unit_ch_r <= unit_ch_nxt;
      end
    end
  end else begin : g_one_ch
    assign unit_ch_r = '0;
  end

  assign o_ureg_ch = unit_ch_r;

  assign o_perf_freeze = freeze_r;
  assign o_perf_clear  = perf_clear_r;
  assign o_perf_snap   = perf_snap_r;

  // Interrupt status (W1C; an event in the cycle of the clear sets the bit again), enable and
  // test set.
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_enable_nxt;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_test;
  logic               irq_r;

  always_comb begin
    irq_clear = '0;
    irq_test  = '0;
    if (wr_ok && (dec_addr_r == REG_IRQ_STATUS)) begin
      irq_clear = wbits;
    end
    if (wr_ok && (dec_addr_r == REG_IRQ_TEST)) begin
      irq_test = wbits;
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | {i_unit_irq, i_irq_event} | irq_test;
  end

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (wr_ok && (dec_addr_r == REG_IRQ_ENABLE)) begin
      irq_enable_nxt = (irq_enable_r & ~wmask) | wbits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Read data.
  reg_data_t rdata;

  always_comb begin
    rdata = '0;
    if (dec_cfg_r) begin
      rdata = cfg_read(cfg_r, dec_addr_r);
    end else if (dec_unit_r) begin
      rdata = (dec_acc_r == ACC_WO) ? '0 : i_ureg_rdata;
    end else if (in_range(dec_addr_r, REG_PERF_BASE, REG_PERF_LAST)) begin
      rdata = i_perf_snapshot[word_of(dec_addr_r, REG_PERF_BASE)];
    end else begin
      unique case (dec_addr_r)
        REG_ID:         rdata = ARD_ID;
        REG_VERSION:    rdata = ARD_VERSION;
        REG_HWCFG0:     rdata = HWCFG0;
        REG_HWCFG1:     rdata = HWCFG1;
        REG_CTRL: begin
          rdata[CTRL_PERF_FREEZE_BIT]             = freeze_r;
          rdata[CTRL_UNIT_CH_LSB+:UNIT_CH_W]      = unit_ch_r;
        end
        REG_IRQ_STATUS: rdata[NUM_IRQ-1:0] = irq_status_r;
        REG_IRQ_ENABLE: rdata[NUM_IRQ-1:0] = irq_enable_r;
        default:        rdata = '0;
      endcase
    end
  end

  // Response and write stream (registered).
  logic      rsp_valid_r;
  reg_data_t rsp_rdata_r;
  logic      rsp_slverr_r;
  logic      reg_wr_valid_r;
  logic [NCH-1:0] reg_wr_ch_valid_r;
  logic      wr_ch_unit_r;  // the write is of a channel's unit register
  reg_addr_t reg_wr_addr_r;
  reg_data_t reg_wr_data_r;
  reg_strb_t reg_wr_strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r       <= 1'b0;
      reg_wr_valid_r    <= 1'b0;
      reg_wr_ch_valid_r <= '0;
    end else begin
      rsp_valid_r    <= dec_valid_r;
      reg_wr_valid_r <= wr_ok;
      for (int c = 0; c < NCH; c++) begin
        reg_wr_ch_valid_r[c] <= wr_ok && (!dec_ch_unit_r || (int'(unit_ch_r) == c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_r) begin
      rsp_rdata_r  <= (dec_write_r || dec_err_r) ? '0 : rdata;
      rsp_slverr_r <= dec_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_ok) begin
      reg_wr_addr_r <= dec_addr_r;
      wr_ch_unit_r  <= dec_ch_unit_r;
      reg_wr_data_r <= dec_wdata_r;
      reg_wr_strb_r <= dec_strb_r;
    end
  end

  assign o_rsp_valid    = rsp_valid_r;
  assign o_rsp_rdata    = rsp_rdata_r;
  assign o_rsp_slverr   = rsp_slverr_r;
  assign o_reg_wr_valid = reg_wr_valid_r;
  assign o_reg_wr_ch_valid = reg_wr_ch_valid_r;
  assign o_reg_wr_addr  = reg_wr_addr_r;
  assign o_reg_wr_data  = reg_wr_data_r;
  assign o_reg_wr_strb  = reg_wr_strb_r;
  assign o_ureg_addr    = dec_addr_r;

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_regfile: unsupported configuration");
  end

  // The reset values keep the limits that cfg_write applies to every write.
  if (!cfg_limits_ok(CFG, CFG_RESET)) begin : g_reset_limits_check
    $error("ard_regfile: a reset value outside the limits of its register");
  end

  // Every register address is owned by at most one unit, and no unit claims a register of the
  // register file itself.
  function automatic bit unit_map_ok();
    bit ok;
    ok = 1'b1;
    for (int w = 0; w < (1 << APB_ADDR_W) / 4; w++) begin
      reg_addr_t a;
      a = reg_addr_t'(4 * w);
      ok &= unit_reg_owners(a) <= 1;
      ok &= !(is_unit_reg(a) && is_cfg_reg(a));
      ok &= !(is_unit_reg(a) && is_d5_cfg_reg(a)) && !(is_cfg_reg(a) && is_d5_cfg_reg(a));
    end
    return ok;
  endfunction
  if (!unit_map_ok()) begin : g_unit_map_check
    $error("ard_regfile: a register address is claimed twice");
  end

`ifndef SYNTHESIS
  // One access at a time: a new request never arrives while one is being processed.
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> !dec_valid_r && !rsp_valid_r)
  else $error("ard_regfile: request while the previous one is in progress");
  // Every request gets exactly one response, two cycles later.
  a_rsp_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |=> ##1 o_rsp_valid)
  else $error("ard_regfile: response missing");
  a_no_write_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid_r && dec_err_r |=> !o_reg_wr_valid && $stable(
      cfg_r
  ))
  else $error("ard_regfile: a refused access changed the configuration");
  // A channel's write pulse is a subset of the write stream, and a write reaches at least one
  // channel.
  a_wr_ch_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_reg_wr_ch_valid != '0) == o_reg_wr_valid))
  else $error("ard_regfile: channel write pulse without the write stream");
  a_wr_ch_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_reg_wr_valid && wr_ch_unit_r) |-> $onehot(
      o_reg_wr_ch_valid
  ))
  else $error("ard_regfile: a unit-register write of a channel reached more than one channel");
  // The stored copy that every unit reads keeps the limits of cfg_write.
  a_cfg_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_limits_ok(CFG, cfg_r))
  else $error("ard_regfile: a stored value outside the limits of its register");
  a_irq_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq |-> $past(
      |(irq_status_r & irq_enable_r)
  ))
  else $error("ard_regfile: interrupt without an enabled status bit");
`endif

endmodule
