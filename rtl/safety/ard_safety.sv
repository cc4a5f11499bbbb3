// ard_safety: safety supervisor: fault collector, handshake timeouts and watchdogs
// (ard_safety_tmo), port watchdog report and the supervisor's registers.
// Function: every field of fault_src_t is one fault source n (n = 0 for the first field). An
// event of an enabled source (FAULT_SRC_ENABLE) sets its sticky FAULT_SRC_STATUS bit and the
// sticky FAULT_STATUS bit of the source's severity (FAULT_SEV0/1: CE, UE or fatal); both are
// cleared by writing 1. o_fault_ce/ue/fatal are FAULT_STATUS under FAULT_ENABLE. FAULT_TEST
// sets FAULT_STATUS bits directly (output self-test). IRQ_FAULT pulses when an enabled source
// fires or a self-test is written. With FAULT_CTRL.halt set, a fatal status holds queue issue.
// The first port watchdog report since its status bit was cleared is kept in WDOG_PORT_INFO.
// The fail-safe state after a fatal fault (stop, drain, SLVERR answers, soft reset, release)
// is ard_safety_failsafe's. With more than one channel (CFG.NUM_CH) the update timeouts run on
// each channel's handshake and the refresh-overdue and forward-progress watchdogs watch each
// channel's commands (ard_safety_tmo); their events are ORed into one fault source each.
// Latency: source pulse to status and outputs 2 cycles (input register, status register);
// outputs are registered.
// Handshakes: register write stream and read multiplexer; fault sources are pulses.
module ard_safety
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_safety_regs_pkg::*;
#(
  parameter cfg_t CFG = CFG_SERVER_RDIMM
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  // Configuration (tREFI, populated ranks)
  // verilator lint_off UNUSEDSIGNAL
  // (the supervisor reads only tREFI and rank_en)
  input  tim_cfg_t                                i_tim,
  input  dfi_cfg_t                                i_dfi,
  // verilator lint_on UNUSEDSIGNAL
  // Register write stream and read multiplexer
  input  logic                                    i_reg_wr_valid,
  input  reg_addr_t                               i_reg_wr_addr,
  input  reg_data_t                               i_reg_wr_data,
  input  reg_strb_t                               i_reg_wr_strb,
  input  reg_addr_t                               i_ureg_addr,
  output reg_data_t                               o_reg_rdata,
  // Fault sources (pulses), including the supervisor's own events below
  input  fault_src_t                              i_fault_src,
  // DFI handshake pins (initialization: one; updates: one per channel)
  input  logic                                    i_dfi_init_start,
  input  logic                                    i_dfi_init_complete,
  input  logic [CFG.NUM_CH-1:0]                   i_dfi_ctrlupd_req,
  input  logic [CFG.NUM_CH-1:0]                   i_dfi_ctrlupd_ack,
  input  logic [CFG.NUM_CH-1:0]                   i_dfi_phyupd_req,
  input  logic [CFG.NUM_CH-1:0][1:0]              i_dfi_phyupd_type,
  input  logic [CFG.NUM_CH-1:0]                   i_dfi_phyupd_ack,
  // Command streams and queue state of each channel
  input  row_cmd_t [CFG.NUM_CH-1:0]               i_row_cmd,
  input  logic [CFG.NUM_CH-1:0]                   i_col_valid,
  input  logic                                    i_queued,      // any channel, or a port busy
  input  logic [CFG.NUM_CH-1:0]                   i_ch_queued,   // a request queued in channel
  input  logic [CFG.NUM_CH-1:0]                   i_seq_hold,    // the sequencer holds issue
  input  logic                                    i_init_done,
  // Port watchdogs
  output logic                                    o_port_tick,
  input  logic [CFG.NUM_PORTS-1:0]                i_port_fire,
  input  logic [CFG.NUM_PORTS-1:0]                i_port_fire_wr,
  input  logic [CFG.NUM_PORTS-1:0][AXI_ID_W-1:0]  i_port_fire_id,
  // The supervisor's own events (to fault_src_t in the top level)
  output logic                                    o_tmo_init,
  output logic                                    o_tmo_ctrlupd,
  output logic                                    o_tmo_phyupd,
  output logic                                    o_wdog_port,
  output logic                                    o_wdog_refresh,
  output logic                                    o_wdog_progress,
  // Fault outputs, interrupt, halt
  output logic                                    o_fault_ce,
  output logic                                    o_fault_ue,
  output logic                                    o_fault_fatal,
  output logic                                    o_irq_fault,
  output logic                                    o_halt,
  // Fail-safe state (ard_safety_failsafe)
  input  logic                                    i_ports_idle,
  input  logic [2*CFG.NUM_PORTS-1:0]              i_fs_answered,
  output logic                                    o_fs_stop,
  output logic                                    o_fs_active,
  output logic                                    o_fs_soft_rst,
  output logic                                    o_irq_failsafe
);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_safety: unsupported configuration");
  end
  if (NUM_FAULT_SRC > 32) begin : g_src_check
    $error("ard_safety: more than 32 fault sources");
  end

  localparam int unsigned NS = NUM_FAULT_SRC;
  localparam int unsigned LIM_W = 24;
  localparam int unsigned SEV_CE_BIT = 0;
  localparam int unsigned SEV_UE_BIT = 1;
  localparam int unsigned SEV_FATAL_BIT = 2;
  localparam int unsigned SRC_WDOG_PORT = 23;  // fault source index of wdog_port

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic [2:0]              out_en_r;
  logic [NS-1:0]           src_en_r;
  logic [NS-1:0][1:0]      sev_r;
  logic                    halt_en_r;
  logic [LIM_W-1:0]        tmo_init_r;
  logic [LIM_W-1:0]        tmo_ctrlupd_r;
  logic [3:0][LIM_W-1:0]   tmo_phyupd_r;
  logic [LIM_W-1:0]        tmo_resp_r;
  logic [LIM_W-1:0]        wdog_port_r;
  logic [LIM_W-1:0]        wdog_ref_r;
  logic [LIM_W-1:0]        wdog_prog_r;
  logic                    wr;
  reg_data_t               wdata;
  reg_data_t               wbits;  // data under the byte strobes (W1C and command bits)

  function automatic reg_data_t merge(input reg_data_t old, input reg_data_t d,
                                      input reg_strb_t strb);
    reg_data_t v;
    for (int b = 0; b < 4; b++) begin
      v[b*8+:8] = strb[b] ? d[b*8+:8] : old[b*8+:8];
    end
    return v;
  endfunction

  function automatic logic [NS-1:0][1:0] sev_unpack(input reg_data_t s0, input reg_data_t s1);
    logic [NS-1:0][1:0] s;
    for (int n = 0; n < NS; n++) begin
      s[n] = (n < 16) ? s0[2*n+:2] : s1[2*(n-16)+:2];
    end
    return s;
  endfunction

  function automatic reg_data_t sev_pack(input logic [NS-1:0][1:0] s, input int unsigned half);
    reg_data_t v;
    v = '0;
    for (int n = 0; n < NS; n++) begin
      if ((n / 16) == half) begin
        v[2*(n%16)+:2] = s[n];
      end
    end
    return v;
  endfunction

  assign wr = i_reg_wr_valid;
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wbits[b*8+:8] = i_reg_wr_strb[b] ? i_reg_wr_data[b*8+:8] : 8'h00;
    end
  end
  assign wdata = i_reg_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_en_r        <= 3'(safety_reg_reset(REG_FAULT_ENABLE));
      src_en_r        <= NS'(safety_reg_reset(REG_FAULT_SRC_ENABLE));
      sev_r           <= sev_unpack(FAULT_SEV0_RESET, FAULT_SEV1_RESET);
      halt_en_r       <= 1'b0;
      tmo_init_r      <= LIM_W'(safety_reg_reset(REG_TMO_INIT));
      tmo_ctrlupd_r   <= LIM_W'(safety_reg_reset(REG_TMO_CTRLUPD));
      tmo_phyupd_r[0] <= LIM_W'(safety_reg_reset(REG_TMO_PHYUPD));
      tmo_phyupd_r[1] <= LIM_W'(safety_reg_reset(REG_TMO_PHYUPD1));
      tmo_phyupd_r[2] <= LIM_W'(safety_reg_reset(REG_TMO_PHYUPD2));
      tmo_phyupd_r[3] <= LIM_W'(safety_reg_reset(REG_TMO_PHYUPD3));
      tmo_resp_r      <= LIM_W'(safety_reg_reset(REG_TMO_PHYUPD_RESP));
      wdog_port_r     <= LIM_W'(safety_reg_reset(REG_WDOG_PORT));
      wdog_ref_r      <= LIM_W'(safety_reg_reset(REG_WDOG_REFRESH));
      wdog_prog_r     <= LIM_W'(safety_reg_reset(REG_WDOG_PROGRESS));
    end else if (wr) begin
      unique case (i_reg_wr_addr)
        REG_FAULT_ENABLE: out_en_r <= 3'(merge(32'(out_en_r), wdata, i_reg_wr_strb));
        REG_FAULT_SRC_ENABLE: src_en_r <= NS'(merge(32'(src_en_r), wdata, i_reg_wr_strb));
        REG_FAULT_SEV0: begin
          sev_r <= sev_unpack(merge(sev_pack(sev_r, 0), wdata, i_reg_wr_strb), sev_pack(sev_r, 1));
        end
        REG_FAULT_SEV1: begin
          sev_r <= sev_unpack(sev_pack(sev_r, 0), merge(sev_pack(sev_r, 1), wdata, i_reg_wr_strb));
        end
        REG_FAULT_CTRL:      halt_en_r <= i_reg_wr_strb[0] ? wdata[0] : halt_en_r;
        REG_TMO_INIT:        tmo_init_r <= LIM_W'(merge(32'(tmo_init_r), wdata, i_reg_wr_strb));
        REG_TMO_CTRLUPD: begin
          tmo_ctrlupd_r <= LIM_W'(merge(32'(tmo_ctrlupd_r), wdata, i_reg_wr_strb));
        end
        REG_TMO_PHYUPD: begin
          tmo_phyupd_r[0] <= LIM_W'(merge(32'(tmo_phyupd_r[0]), wdata, i_reg_wr_strb));
        end
        REG_TMO_PHYUPD1: begin
          tmo_phyupd_r[1] <= LIM_W'(merge(32'(tmo_phyupd_r[1]), wdata, i_reg_wr_strb));
        end
        REG_TMO_PHYUPD2: begin
          tmo_phyupd_r[2] <= LIM_W'(merge(32'(tmo_phyupd_r[2]), wdata, i_reg_wr_strb));
        end
        REG_TMO_PHYUPD3: begin
          tmo_phyupd_r[3] <= LIM_W'(merge(32'(tmo_phyupd_r[3]), wdata, i_reg_wr_strb));
        end
        REG_TMO_PHYUPD_RESP: tmo_resp_r <= LIM_W'(merge(32'(tmo_resp_r), wdata, i_reg_wr_strb));
        REG_WDOG_PORT:       wdog_port_r <= LIM_W'(merge(32'(wdog_port_r), wdata, i_reg_wr_strb));
        REG_WDOG_REFRESH:    wdog_ref_r <= LIM_W'(merge(32'(wdog_ref_r), wdata, i_reg_wr_strb));
        REG_WDOG_PROGRESS:   wdog_prog_r <= LIM_W'(merge(32'(wdog_prog_r), wdata, i_reg_wr_strb));
        default:             ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Timeouts and watchdogs
  // ---------------------------------------------------------------------------------------------
  ard_safety_tmo #(
    .CFG(CFG)
  ) u_tmo (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_tmo_init          (tmo_init_r),
    .i_tmo_ctrlupd       (tmo_ctrlupd_r),
    .i_tmo_phyupd        (tmo_phyupd_r),
    .i_tmo_phyupd_resp   (tmo_resp_r),
    .i_wdog_port         (wdog_port_r),
    .i_wdog_refresh      (wdog_ref_r),
    .i_wdog_progress     (wdog_prog_r),
    .i_refi              (i_tim.refi),
    .i_rank_en           (i_dfi.rank_en[CFG.NUM_RANKS-1:0]),
    .i_dfi_init_start    (i_dfi_init_start),
    .i_dfi_init_complete (i_dfi_init_complete),
    .i_dfi_ctrlupd_req   (i_dfi_ctrlupd_req),
    .i_dfi_ctrlupd_ack   (i_dfi_ctrlupd_ack),
    .i_dfi_phyupd_req    (i_dfi_phyupd_req),
    .i_dfi_phyupd_type   (i_dfi_phyupd_type),
    .i_dfi_phyupd_ack    (i_dfi_phyupd_ack),
    .i_row_cmd           (i_row_cmd),
    .i_col_valid         (i_col_valid),
    .i_queued            (i_queued),
    .i_ch_queued         (i_ch_queued),
    // Issue held on purpose by the fail-safe is not a lack of forward progress.
    .i_seq_hold          (i_seq_hold | {CFG.NUM_CH{o_fs_stop}}),
    .i_init_done         (i_init_done),
    .o_tmo_init          (o_tmo_init),
    .o_tmo_ctrlupd       (o_tmo_ctrlupd),
    .o_tmo_phyupd        (o_tmo_phyupd),
    .o_wdog_refresh      (o_wdog_refresh),
    .o_wdog_progress     (o_wdog_progress),
    .o_port_tick         (o_port_tick)
  );

  // Port watchdog reports: the lowest reporting port this cycle (registered).
  logic                    pw_fire_r;
  logic [1:0]              pw_port_r;
  logic                    pw_wr_r;
  logic [AXI_ID_W-1:0]     pw_id_r;
  logic                    info_valid_r;
  logic [1:0]              info_port_r;
  logic                    info_wr_r;
  logic [AXI_ID_W-1:0]     info_id_r;
  logic                    info_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_fire_r <= 1'b0;
    end else begin
      pw_fire_r <= |i_port_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = CFG.NUM_PORTS - 1; p >= 0; p--) begin
      if (i_port_fire[p]) begin
        pw_port_r <= 2'(p);
        pw_wr_r   <= i_port_fire_wr[p];
        pw_id_r   <= i_port_fire_id[p];
      end
    end
  end

  assign o_wdog_port = pw_fire_r;
  assign info_clear = wr && (i_reg_wr_addr == REG_FAULT_SRC_STATUS) && wbits[SRC_WDOG_PORT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r <= 1'b0;
    end else if (pw_fire_r && !info_valid_r) begin
      info_valid_r <= 1'b1;
    end else if (info_clear) begin
      info_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pw_fire_r && !info_valid_r) begin
      info_port_r <= pw_port_r;
      info_wr_r   <= pw_wr_r;
      info_id_r   <= pw_id_r;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fault collector
  // ---------------------------------------------------------------------------------------------
  logic [NS-1:0] src_r;
  logic [NS-1:0] src_set;
  logic [NS-1:0] src_status_r;
  logic [NS-1:0] src_status_nxt;
  logic [2:0]    sev_set;
  logic [2:0]    test_set;
  logic [2:0]    status_r;
  logic [2:0]    status_nxt;
  logic [2:0]    out_r;
  logic          irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_r <= '0;
    end else begin
      src_r <= NS'(fault_src_bits(i_fault_src));
    end
  end

  assign src_set  = src_r & src_en_r;
  assign test_set = (wr && (i_reg_wr_addr == REG_FAULT_TEST)) ? wbits[2:0] : 3'b000;

  always_comb begin
    sev_set = '0;
    for (int n = 0; n < NS; n++) begin
      if (src_set[n]) begin
        unique case (fault_sev_e'(sev_r[n]))
          SEV_CE:  sev_set[SEV_CE_BIT] = 1'b1;
          SEV_UE:  sev_set[SEV_UE_BIT] = 1'b1;
          default: sev_set[SEV_FATAL_BIT] = 1'b1;
        endcase
      end
    end
  end

  // A source event in the cycle of its clearing write stays set (the event is newer).
  always_comb begin
    src_status_nxt = src_status_r;
    status_nxt     = status_r;
    if (wr && (i_reg_wr_addr == REG_FAULT_SRC_STATUS)) begin
      src_status_nxt = src_status_r & ~wbits[NS-1:0];
    end
    if (wr && (i_reg_wr_addr == REG_FAULT_STATUS)) begin
      status_nxt = status_r & ~wbits[2:0];
    end
    src_status_nxt = src_status_nxt | src_set;
    status_nxt     = status_nxt | sev_set | test_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_status_r <= '0;
      status_r     <= '0;
      out_r        <= '0;
      irq_r        <= 1'b0;
    end else begin
      src_status_r <= src_status_nxt;
      status_r     <= status_nxt;
      out_r        <= status_nxt & out_en_r;
      irq_r        <= (src_set != '0) || (test_set != '0);
    end
  end

  assign o_fault_ce    = out_r[SEV_CE_BIT];
  assign o_fault_ue    = out_r[SEV_UE_BIT];
  assign o_fault_fatal = out_r[SEV_FATAL_BIT];
  assign o_irq_fault   = irq_r;
  assign o_halt        = halt_en_r && status_r[SEV_FATAL_BIT];

  // ---------------------------------------------------------------------------------------------
  // Fail-safe state: entered on an enabled source event of fatal severity (not on FAULT_TEST,
  // which tests the outputs and the interrupt only)
  // ---------------------------------------------------------------------------------------------
  logic [NS-1:0] fatal_src;
  reg_data_t     fs_reg_rdata;

  always_comb begin : c_fatal_src
    for (int n = 0; n < NS; n++) begin
      fatal_src[n] = src_set[n] && (sev_r[n] inside {SEV_FATAL, SEV_FATAL3});
    end
  end

  ard_safety_failsafe #(
    .NS    (NS),
    .NPULS (2 * CFG.NUM_PORTS)
  ) u_failsafe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reg_wr_valid (i_reg_wr_valid),
    .i_reg_wr_addr  (i_reg_wr_addr),
    .i_reg_wr_data  (i_reg_wr_data),
    .i_reg_wr_strb  (i_reg_wr_strb),
    .i_ureg_addr    (i_ureg_addr),
    .o_reg_rdata    (fs_reg_rdata),
    .i_fatal_src    (fatal_src),
    .i_ports_idle   (i_ports_idle),
    .i_init_done    (i_init_done),
    .i_answered     (i_fs_answered),
    .o_stop         (o_fs_stop),
    .o_active       (o_fs_active),
    .o_soft_rst     (o_fs_soft_rst),
    .o_irq          (o_irq_failsafe)
  );

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer (zero outside this unit's addresses)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    o_reg_rdata = fs_reg_rdata;
    unique case (i_ureg_addr)
      REG_FAULT_STATUS:     o_reg_rdata = 32'(status_r);
      REG_FAULT_ENABLE:     o_reg_rdata = 32'(out_en_r);
      REG_FAULT_SRC_STATUS: o_reg_rdata = 32'(src_status_r);
      REG_FAULT_SRC_ENABLE: o_reg_rdata = 32'(src_en_r);
      REG_FAULT_SEV0:       o_reg_rdata = sev_pack(sev_r, 0);
      REG_FAULT_SEV1:       o_reg_rdata = sev_pack(sev_r, 1);
      REG_FAULT_CTRL:       o_reg_rdata = 32'(halt_en_r);
      REG_TMO_INIT:         o_reg_rdata = 32'(tmo_init_r);
      REG_TMO_CTRLUPD:      o_reg_rdata = 32'(tmo_ctrlupd_r);
      REG_TMO_PHYUPD:       o_reg_rdata = 32'(tmo_phyupd_r[0]);
      REG_TMO_PHYUPD1:      o_reg_rdata = 32'(tmo_phyupd_r[1]);
      REG_TMO_PHYUPD2:      o_reg_rdata = 32'(tmo_phyupd_r[2]);
      REG_TMO_PHYUPD3:      o_reg_rdata = 32'(tmo_phyupd_r[3]);
      REG_TMO_PHYUPD_RESP:  o_reg_rdata = 32'(tmo_resp_r);
      REG_WDOG_PORT:        o_reg_rdata = 32'(wdog_port_r);
      REG_WDOG_REFRESH:     o_reg_rdata = 32'(wdog_ref_r);
      REG_WDOG_PROGRESS:    o_reg_rdata = 32'(wdog_prog_r);
      REG_WDOG_PORT_INFO: begin
        o_reg_rdata[WDOG_INFO_ID_LSB+:AXI_ID_W] = info_valid_r ? info_id_r : '0;
        o_reg_rdata[WDOG_INFO_PORT_LSB+:2]      = info_valid_r ? info_port_r : '0;
        o_reg_rdata[WDOG_INFO_WR_BIT]           = info_valid_r && info_wr_r;
        o_reg_rdata[WDOG_INFO_VALID_BIT]        = info_valid_r;
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // The outputs follow the sticky status under the enables.
  a_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_r == ($past(
      status_nxt
  ) & $past(
      out_en_r
  )));
  // An enabled source event always reaches its status bit.
  a_src_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (src_set != '0) |=> ((src_status_r & $past(
      src_set
  )) == $past(
      src_set
  )));
`endif

endmodule
