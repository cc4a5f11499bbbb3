// ard_errlog_dev: per-rank, per-device correctable-error counters and the device marks.
// Function: one saturating 8-bit counter per (rank, device), incremented by each CE line whose
// corrected symbols lie in that device (devices already marked are not counted), decremented
// by one every DEV_CE_LEAK x 1024 cycles (0: no decrement) and cleared by DEV_CE_CTRL. A
// counter that reaches ecc.ce_threshold (0: off) requests a mark of its device; the mark is
// applied while fewer than MAX marks (two at x4, one at x8) are set, and pulses o_mark_valid.
// Software sets and clears marks through DEV_MARK (a bitmap of the devices); a write with more
// bits set than the configuration's marks is refused (DEV_MARK_STATUS[16]). o_dev_mark gives
// the lowest set bits of the bitmap as device indices, registered.
// Latency: CE in i_ce_* (registered by the parent) to counter in 1 cycle; a crossing to a mark
// in o_dev_mark 2 cycles later (mark request register, bitmap register, o_dev_mark register).
// Handshakes: none (pulses). Register writes come from the register write stream.
module ard_errlog_dev
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_scrub_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [7:0]           i_ce_threshold,
  // Correctable error of one line (registered decoder report)
  input  logic                 i_ce_valid,
  input  logic [RANK_W-1:0]    i_ce_rank,
  input  logic [DEV_IDX_W-1:0] i_ce_dev,
  // Register write stream and read multiplexer
  input  logic                 i_reg_wr_valid,
  input  reg_addr_t            i_reg_wr_addr,
  input  reg_data_t            i_reg_wr_data,
  input  reg_strb_t            i_reg_wr_strb,
  input  reg_addr_t            i_ureg_addr,
  output reg_data_t            o_reg_rdata,
  // Marks
  output dev_mark_t            o_dev_mark,
  output logic                 o_mark_valid,    // a threshold crossing marked a device
  output logic [DEV_IDX_W-1:0] o_mark_dev
);

  localparam int unsigned ND = CFG.NUM_DEV;
  localparam int unsigned NR = CFG.NUM_RANKS;
  localparam int unsigned MAXM = (CFG.DEV_W == 4) ? MAX_MARKS : 1;
  localparam int unsigned CNT_W = 8;
  localparam int unsigned PRE_W = 10;  // leak prescaler: 1024 cycles
  localparam int unsigned MARK_CNT_W = $clog2(ND + 1);

  if (!cfg_ok(CFG) || (ND > 18) || (ND > (1 << DEV_IDX_W))) begin : g_cfg_check
    $error("ard_errlog_dev: unsupported configuration");
  end

  function automatic reg_data_t strb_merge(input reg_data_t old, input reg_data_t wdata,
                                           input reg_strb_t strb);
    reg_data_t v;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      v[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return v;
  endfunction

  function automatic logic [ND-1:0] dev_onehot(input logic [DEV_IDX_W-1:0] dev);
    logic [ND-1:0] v;
    for (int d = 0; d < ND; d++) begin
      v[d] = (int'(dev) == d);
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Software registers: DEV_MARK, DEV_CE_SEL, DEV_CE_LEAK, DEV_CE_CTRL
  // ---------------------------------------------------------------------------------------------
  logic [ND-1:0]     mark_bits_r;
  logic [ND-1:0]     mark_bits_nxt;
  logic [1:0]        ce_sel_r;
  logic [31:0]       leak_ivl_r;
  logic              mark_rej_r;       // a DEV_MARK write was refused (sticky)
  logic              mark_nofree_r;    // a crossing found no free mark (sticky)
  logic              mark_rej_nxt;
  logic              mark_nofree_nxt;
  logic              wr_mark;
  logic              wr_sel;
  logic              wr_leak;
  logic              wr_ctrl;
  logic              cnt_clear;
  logic [ND-1:0]     sw_mark_val;
  logic              sw_mark_ok;

  assign wr_mark = i_reg_wr_valid && (i_reg_wr_addr == REG_DEV_MARK);
  assign wr_sel  = i_reg_wr_valid && (i_reg_wr_addr == REG_DEV_CE_SEL);
  assign wr_leak = i_reg_wr_valid && (i_reg_wr_addr == REG_DEV_CE_LEAK);
  assign wr_ctrl = i_reg_wr_valid && (i_reg_wr_addr == REG_DEV_CE_CTRL);
  assign cnt_clear = wr_ctrl && i_reg_wr_strb[0] && i_reg_wr_data[0];

  always_comb begin : p_sw_mark
    for (int i = 0; i < ND; i++) begin
      sw_mark_val[i] = i_reg_wr_strb[i/8] ? i_reg_wr_data[i] : mark_bits_r[i];
    end
    sw_mark_ok = ($countones(sw_mark_val) <= MAXM);
  end

  always_ff @(posedge i_clk) begin : p_sw_regs
    if (!i_rst_n) begin
      ce_sel_r   <= '0;
      leak_ivl_r <= '0;
    end else begin
      if (wr_sel) begin
        ce_sel_r <= 2'(strb_merge(32'(ce_sel_r), i_reg_wr_data, i_reg_wr_strb));
      end
      if (wr_leak) begin
        leak_ivl_r <= strb_merge(leak_ivl_r, i_reg_wr_data, i_reg_wr_strb);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Leak tick: one every leak_ivl_r x 1024 cycles
  // ---------------------------------------------------------------------------------------------
  logic [PRE_W-1:0] leak_pre_r;
  logic [31:0]      leak_cnt_r;
  logic             leak_pre_tick;
  logic             leak_tick_r;

  assign leak_pre_tick = (leak_pre_r == '1);

  always_ff @(posedge i_clk) begin : p_leak_regs
    if (!i_rst_n || (leak_ivl_r == '0)) begin
      leak_pre_r  <= '0;
      leak_cnt_r  <= '0;
      leak_tick_r <= 1'b0;
    end else begin
      leak_pre_r  <= leak_pre_r + PRE_W'(1);
      leak_tick_r <= 1'b0;
      if (leak_pre_tick) begin
        if (leak_cnt_r >= leak_ivl_r - 32'd1) begin
          leak_cnt_r  <= '0;
          leak_tick_r <= 1'b1;
        end else begin
          leak_cnt_r <= leak_cnt_r + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0][ND-1:0][CNT_W-1:0] cnt_r;
  logic [NR-1:0][ND-1:0][CNT_W-1:0] cnt_nxt;
  logic [NR-1:0][ND-1:0]            cnt_cross;

  always_comb begin : p_cnt_nxt
    logic inc;
    logic dec;
    for (int r = 0; r < NR; r++) begin
      for (int d = 0; d < ND; d++) begin
        inc = i_ce_valid && (int'(i_ce_rank) == r) && (int'(i_ce_dev) == d) && !mark_bits_r[d];
        dec = leak_tick_r && (cnt_r[r][d] != '0);
        cnt_nxt[r][d] = cnt_r[r][d];
        if (inc && !dec && (cnt_r[r][d] != '1)) begin
          cnt_nxt[r][d] = cnt_r[r][d] + CNT_W'(1);
        end else if (dec && !inc) begin
          cnt_nxt[r][d] = cnt_r[r][d] - CNT_W'(1);
        end
        cnt_cross[r][d] = inc && !dec && (i_ce_threshold != '0)
                   && (cnt_r[r][d] == i_ce_threshold - CNT_W'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_cnt_regs
    if (!i_rst_n || cnt_clear) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Threshold marking: the crossing device (one CE per cycle, so at most one crossing) waits in
  // mark_req_r until a cycle without a software DEV_MARK write applies or refuses it.
  // ---------------------------------------------------------------------------------------------
  logic                 mark_req_r;
  logic [DEV_IDX_W-1:0] mark_req_dev_r;
  logic                 mark_apply;
  logic                 mark_free;
  logic                 mark_valid_r;
  logic [DEV_IDX_W-1:0] mark_dev_r;

  assign mark_free  = (MARK_CNT_W'($countones(mark_bits_r)) < MARK_CNT_W'(MAXM));
  assign mark_apply = mark_req_r && !wr_mark && ((mark_bits_r & dev_onehot(mark_req_dev_r)) == '0)
                   && mark_free;

  always_comb begin : p_mark_bits_nxt
    mark_bits_nxt   = mark_bits_r;
    mark_rej_nxt    = mark_rej_r;
    mark_nofree_nxt = mark_nofree_r;
    if (wr_mark) begin
      mark_rej_nxt    = !sw_mark_ok;
      mark_nofree_nxt = 1'b0;
      if (sw_mark_ok) begin
        mark_bits_nxt = sw_mark_val;
      end
    end else if (mark_req_r) begin
      if (mark_apply) begin
        mark_bits_nxt = mark_bits_r | dev_onehot(mark_req_dev_r);
      end else if ((mark_bits_r & dev_onehot(mark_req_dev_r)) == '0) begin
        mark_nofree_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_mark_regs
    if (!i_rst_n) begin
      mark_bits_r    <= '0;
      mark_rej_r     <= 1'b0;
      mark_nofree_r  <= 1'b0;
      mark_req_r     <= 1'b0;
      mark_req_dev_r <= '0;
      mark_valid_r   <= 1'b0;
      mark_dev_r     <= '0;
    end else begin
      mark_bits_r   <= mark_bits_nxt;
      mark_rej_r    <= mark_rej_nxt;
      mark_nofree_r <= mark_nofree_nxt;
      mark_valid_r  <= mark_apply;
      if (mark_apply) begin
        mark_dev_r <= mark_req_dev_r;
      end
      if (|cnt_cross) begin
        mark_req_r     <= 1'b1;
        mark_req_dev_r <= i_ce_dev;
      end else if (!wr_mark) begin
        mark_req_r <= 1'b0;
      end
    end
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark_dev   = mark_dev_r;

  // Marks as device indices: the lowest set bit, then the next one.
  dev_mark_t dev_mark_nxt;
  dev_mark_t dev_mark_r;

  always_comb begin : p_dev_mark_nxt
    logic [ND-1:0] rest;
    dev_mark_nxt = '0;
    rest         = mark_bits_r;
    for (int k = 0; k < MAXM; k++) begin
      for (int d = ND - 1; d >= 0; d--) begin
        if (rest[d]) begin
          dev_mark_nxt.valid[k] = 1'b1;
          dev_mark_nxt.dev[k]   = DEV_IDX_W'(d);
        end
      end
      if (dev_mark_nxt.valid[k]) begin
        rest = rest & ~dev_onehot(dev_mark_nxt.dev[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin : p_dev_mark_reg
    if (!i_rst_n) begin
      dev_mark_r <= '0;
    end else begin
      dev_mark_r <= dev_mark_nxt;
    end
  end

  assign o_dev_mark = dev_mark_r;

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_rdata
    o_reg_rdata = '0;
    if ((i_ureg_addr >= REG_DEV_CE_BASE) && (i_ureg_addr <= REG_DEV_CE_LAST)) begin
      for (int k = 0; k < DEV_CE_REGS; k++) begin
        if (i_ureg_addr == REG_DEV_CE_BASE + reg_addr_t'(4 * k)) begin
          for (int j = 0; j < 4; j++) begin
            for (int r = 0; r < NR; r++) begin
              if ((4 * k + j < ND) && (int'(ce_sel_r) == r)) begin
                o_reg_rdata[8*j+:8] = cnt_r[r][(4*k+j)%ND];
              end
            end
          end
        end
      end
    end
    case (i_ureg_addr)
      REG_DEV_CE_SEL:  o_reg_rdata = 32'(ce_sel_r);
      REG_DEV_CE_LEAK: o_reg_rdata = leak_ivl_r;
      REG_DEV_MARK:    o_reg_rdata = 32'(mark_bits_r);
      REG_DEV_MARK_STATUS: begin
        o_reg_rdata[4:0]   = dev_mark_r.dev[0];
        o_reg_rdata[7]     = dev_mark_r.valid[0];
        o_reg_rdata[12:8]  = dev_mark_r.dev[MAXM-1];
        o_reg_rdata[15]    = (MAXM > 1) && dev_mark_r.valid[MAXM-1];
        o_reg_rdata[16]    = mark_rej_r;
        o_reg_rdata[17]    = mark_nofree_r;
        o_reg_rdata[27:24] = 4'(MAXM);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_marks_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(mark_bits_r) <= MAXM);
  a_ce_dev_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ce_valid |-> (int'(i_ce_dev) < ND));
  a_one_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cnt_cross));
  a_mark_dev_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
    o_mark_valid |-> ((mark_bits_r & dev_onehot(
      o_mark_dev
  )) != '0));
`endif

endmodule
