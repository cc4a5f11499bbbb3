// ard_channel: the back end of one DRAM channel.
// Function: read and write queues, scheduler, timing engine, refresh and power manager, command
// integrity monitor (CA parity, ALERT_n recovery), DFI command stage, write path, read return
// path with the codec, and the scrub walker of one channel, wired as one unit. The shared units
// of the top level (ports, arbiter, registers, error log, DFI sequencer, supervisor) reach it
// through the interfaces below, one set per channel (doc/units/channel.rst). Structural: no
// logic beyond the maintenance enables, the MPR-read slot select and the write-data mask. CFG.PROTO
// selects the DDR4 or the DDR5 timing engine and DFI command stage (ard_channel_ddr5_tim,
// ard_channel_ddr5_dfi), the DDR5 form of the maintenance requests and the DDR5 refresh settings.
// Latency: adds no register on any path; each unit's latency is its own (doc/architecture.rst,
// idle row-hit read budget).
// Handshakes: the arbiter inserts into an entry the queue offered (alloc ok, index) and sees the
// queues' CAM view in the same cycle; write-buffer operations and forwarding copies end with a
// done pulse; maintenance writes valid/ready with drop; reorder-buffer writes are always
// accepted; maintenance requests are held until their acknowledge; DFI read data is never
// backpressured (the scheduler's read-return credits).
module ard_channel
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_pkg::*;
  import ard_ddr5_cmd_pkg::*;
#(
  parameter cfg_t        CFG    = CFG_SERVER_RDIMM,
  parameter int unsigned CH_IDX = 0  // channel index (subchannel at server-ddr5)
) (
  // Clock and the back-end reset (the controller reset or the supervisor's soft reset)
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  // Registers: settings, the unit register bus, register read data, events and interrupts
  input  csr_cfg_t                                 i_cfg,
  input  logic                                     i_reg_wr_valid,
  input  logic [APB_ADDR_W-1:0]                    i_reg_wr_addr,
  input  logic [APB_DATA_W-1:0]                    i_reg_wr_data,
  input  logic [APB_DATA_W/8-1:0]                  i_reg_wr_strb,
  input  reg_addr_t                                i_ureg_addr,
  // monitor, refresh and scrub registers
  output reg_data_t                                o_reg_rdata,
  // the channel's events (fwd, port_par_err zero)
  output csr_event_t                               o_event,
  output logic                                     o_irq_alert,  // ALERT_n recovery done
  output logic                                     o_irq_cim,  // monitor violation
  output logic                                     o_irq_scrub_done,  // patrol pass done
  output logic                                     o_irq_ecc_init_done,  // ECC initialization done
  // Arbiter to read queue: CAM view, allocation, insert, retire
  output logic [CFG.RDQ_DEPTH-1:0]                 o_rq_valid,
  output line_addr_t [CFG.RDQ_DEPTH-1:0]           o_rq_addr,
  output logic                                     o_rq_alloc_ok,
  output logic [CFG.RQ_IDX_W-1:0]                  o_rq_alloc_idx,
  output logic                                     o_admit_hold,  // scheduler's admission throttle
  input  logic                                     i_rq_ins_valid,
  input  line_addr_t                               i_rq_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]               i_rq_ins_addr_par,
  input  logic [CFG.PORT_W-1:0]                    i_rq_ins_port,
  input  logic [CFG.SLOT_W-1:0]                    i_rq_ins_slot,
  input  logic [AXI_QOS_W-1:0]                     i_rq_ins_qos,
  output logic                                     o_rq_retire_valid,
  output logic [CFG.RQ_IDX_W-1:0]                  o_rq_retire_idx,
  // Arbiter to write queue: CAM view, allocation, insert with hazards, merge, retire
  output logic [CFG.WRQ_DEPTH-1:0]                 o_wq_valid,
  output line_addr_t [CFG.WRQ_DEPTH-1:0]           o_wq_addr,
  output logic [CFG.WRQ_DEPTH-1:0]                 o_wq_issued,
  output logic [CFG.WRQ_DEPTH-1:0]                 o_wq_youngest,
  output logic [CFG.WRQ_DEPTH-1:0]                 o_wq_whole,
  output logic                                     o_wq_alloc_ok,
  output logic [CFG.WQ_IDX_W-1:0]                  o_wq_alloc_idx,
  input  logic                                     i_wq_ins_valid,
  input  line_addr_t                               i_wq_ins_addr,
  input  logic [LINE_ADDR_PAR_W-1:0]               i_wq_ins_addr_par,
  input  logic [CFG.PORT_W-1:0]                    i_wq_ins_port,
  input  logic [AXI_QOS_W-1:0]                     i_wq_ins_qos,
  input  logic                                     i_wq_ins_whole,
  input  logic [CFG.RDQ_DEPTH-1:0]                 i_wq_ins_rd_wait,
  input  logic [CFG.WRQ_DEPTH-1:0]                 i_wq_ins_wr_wait,
  input  logic                                     i_wq_ins_supersede_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                  i_wq_ins_supersede_idx,
  input  logic                                     i_wq_merge_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                  i_wq_merge_idx,
  input  logic [CFG.WRQ_DEPTH-1:0]                 i_wq_hold,
  input  logic [CFG.WRQ_DEPTH-1:0]                 i_wq_fwd_pending,
  output logic                                     o_wq_retire_valid,
  output logic [CFG.WQ_IDX_W-1:0]                  o_wq_retire_idx,
  // Arbiter to write buffer: line writes and merges, forwarding copies
  input  logic                                     i_wb_op_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                  i_wb_op_idx,
  input  logic                                     i_wb_op_merge,
  input  logic [CFG.LINE_W-1:0]                    i_wb_op_data,
  input  logic [CFG.LINE_BYTES-1:0]                i_wb_op_mask,
  input  logic [CFG.LINE_BYTES-1:0]                i_wb_op_par,
  input  logic [LINE_ADDR_PAR_W-1:0]               i_wb_op_addr_par,
  input  logic                                     i_wb_op_poison,
  output logic                                     o_wb_op_done,
  input  logic                                     i_fwd_valid,
  input  logic [CFG.WQ_IDX_W-1:0]                  i_fwd_idx,
  input  logic [CFG.PORT_W-1:0]                    i_fwd_port,
  input  logic [CFG.SLOT_W-1:0]                    i_fwd_slot,
  output logic                                     o_fwd_done,
  // Scrub unit to arbiter: maintenance writes, port hold, write snoop
  output logic                                     o_mw_valid,
  input  logic                                     i_mw_ready,
  output line_addr_t                               o_mw_addr,
  output logic [LINE_ADDR_PAR_W-1:0]               o_mw_addr_par,
  output logic [CFG.LINE_W-1:0]                    o_mw_data,
  output logic [CFG.LINE_BYTES-1:0]                o_mw_par,
  output logic                                     o_mw_poison,
  output logic                                     o_mw_weak,
  // ECC initialization holds the ports
  output logic                                     o_port_hold,
  input  logic                                     i_mw_drop,
  input  logic                                     i_wr_done,  // a granted write left the arbiter
  input  logic                                     i_port_wr_grant,  // a port write granted
  input  logic                                     i_wr_snoop_valid,
  input  line_addr_t                               i_wr_snoop_addr,
  // Channel to ports: reorder-buffer writes; quiesce gate and port state
  output logic [CFG.NUM_PORTS-1:0]                 o_rob_wr_valid,
  output logic [CFG.SLOT_W-1:0]                    o_rob_wr_slot,
  output logic [CFG.LINE_W-1:0]                    o_rob_wr_data,
  output logic                                     o_rob_wr_err,
  input  logic [CFG.NUM_PORTS-1:0]                 i_port_busy,
  input  logic [CFG.NUM_PORTS-1:0]                 i_port_quiet,
  output logic                                     o_port_gate,  // quiesce: the ports stop
  // Error log and fault reports
  output dec_report_t                              o_dec_report,  // one report per decoded line
  input  dev_mark_t                                i_dev_mark,  // devices marked failed
  output fault_src_t                               o_fault_src,  // the channel's fault sources
  // Supervisor: halt, fail-safe stop, fatal state; the scheduler's commands and queue state
  // fatal fault with FAULT_CTRL.halt
  input  logic                                     i_halt_fault,
  input  logic                                     i_fs_stop,  // fail-safe: queue issue stops
  input  logic                                     i_fault_fatal,  // fatal fault output
  output row_cmd_t                                 o_row_cmd,
  output col_cmd_t                                 o_col_cmd,
  output logic                                     o_queued,  // a read or write queue entry pending
  // DFI sequencer: halt and levels, its maintenance requester, MPR read
  // initialization or update owns the bus
  input  logic                                     i_seq_halt,
  input  logic                                     i_seq_refresh_hold,  // MPR mode or an update
  input  logic                                     i_seq_init_done,
  input  logic                                     i_seq_reset_n,
  input  logic [CFG.NUM_RANKS-1:0]                 i_seq_cke,
  input  logic                                     i_seq_mnt_valid,
  input  row_cmd_t                                 i_seq_mnt_cmd,
  input  logic                                     i_seq_mnt_urgent,
  output logic                                     o_seq_mnt_ack,
  input  logic                                     i_seq_mpr_rd_valid,
  input  col_cmd_t                                 i_seq_mpr_rd_cmd,
  output logic                                     o_seq_mpr_rd_ack,
  input  logic                                     i_seq_mpr_rd_window,  // MPR read data expected
  // refresh manager: ranks in power-down or self-refresh
  output logic [CFG.NUM_RANKS-1:0]                 o_rank_pd_sr,
  // DFI command interface of the channel, per phase (DDR4: address to ODT; DDR5: CA, CS_n)
  output logic [DFI_PHASES-1:0][DFI_ADDR_W-1:0]    o_dfi_address,
  output logic [DFI_PHASES-1:0][D5_CA_W-1:0]       o_dfi_ca,  // DDR5 CA word (zero at DDR4)
  output logic [DFI_PHASES-1:0][BA_W-1:0]          o_dfi_bank,
  output logic [DFI_PHASES-1:0][BG_W-1:0]          o_dfi_bg,
  output logic [DFI_PHASES-1:0]                    o_dfi_act_n,
  output logic [DFI_PHASES-1:0]                    o_dfi_ras_n,
  output logic [DFI_PHASES-1:0]                    o_dfi_cas_n,
  output logic [DFI_PHASES-1:0]                    o_dfi_we_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cs_n,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_cke,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_odt,
  output logic [DFI_PHASES-1:0]                    o_dfi_reset_n,
  output logic [DFI_PHASES-1:0]                    o_dfi_parity_in,
  input  logic [DFI_PHASES-1:0]                    i_dfi_alert_n,
  // DFI write data
  output logic [CFG.DFI_DATA_W-1:0]                o_dfi_wrdata,
  output logic [DFI_PHASES-1:0]                    o_dfi_wrdata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_wrdata_cs_n,
  // DFI read data
  output logic [DFI_PHASES-1:0]                    o_dfi_rddata_en,
  output logic [DFI_PHASES-1:0][CFG.NUM_RANKS-1:0] o_dfi_rddata_cs_n,
  input  logic [CFG.DFI_DATA_W-1:0]                i_dfi_rddata,
  input  logic [DFI_PHASES-1:0]                    i_dfi_rddata_valid,
  // DFI low-power handshake and the quiesce handshake
  output logic                                     o_dfi_lp_ctrl_req,
  output logic                                     o_dfi_lp_data_req,
  output logic [3:0]                               o_dfi_lp_wakeup,
  input  logic                                     i_dfi_lp_ack,
  output logic                                     o_dfi_dram_clk_disable,
  input  logic                                     i_quiesce_req,
  output logic                                     o_quiesce_ack
);

  localparam int unsigned P = CFG.NUM_PORTS;
  localparam int unsigned RD = CFG.RDQ_DEPTH;
  localparam int unsigned WD = CFG.WRQ_DEPTH;
  localparam int unsigned NB = CFG.NUM_GBANKS;
  localparam int unsigned NR = CFG.NUM_RANKS;

  // ---------------------------------------------------------------------------------------------
  // Signals of the channel interfaces, under the names that the units' connections use
  // ---------------------------------------------------------------------------------------------
  logic                    be_rst_n;           // the back-end reset
  // verilator lint_off UNUSEDSIGNAL
  // (the address map and the QoS settings are the ports' and the arbiter's)
  csr_cfg_t                cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                    reg_wr_valid;
  logic [APB_ADDR_W-1:0]   reg_wr_addr;
  logic [APB_DATA_W-1:0]   reg_wr_data;
  logic [APB_DATA_W/8-1:0] reg_wr_strb;
  reg_addr_t               ureg_addr;
  reg_data_t               cim_reg_rdata;
  reg_data_t               refresh_reg_rdata;
  logic [P-1:0]            rob_wr_valid;
  logic [CFG.SLOT_W-1:0]   rob_wr_slot;
  logic [CFG.LINE_W-1:0]   rob_wr_data;
  logic                    rob_wr_err;
  logic [P-1:0]            port_busy;
  logic [P-1:0]            port_quiet;
  logic                    refresh_port_gate;  // quiesce: ports stop
  logic                    fs_stop;            // fatal fault: queue issue stops
  logic                    fault_fatal;        // the fault collector's fatal output

  // ---------------------------------------------------------------------------------------------
  // Read queue, write queue
  // ---------------------------------------------------------------------------------------------
  logic [RD-1:0]                 rq_valid;
  line_addr_t [RD-1:0]           rq_addr;
  logic                          rq_alloc_ok;
  logic [CFG.RQ_IDX_W-1:0]       rq_alloc_idx;
  logic                          rq_ins_valid;
  line_addr_t                    rq_ins_addr;
  logic [LINE_ADDR_PAR_W-1:0]    rq_ins_addr_par;
  logic [CFG.PORT_W-1:0]         rq_ins_port;
  logic [CFG.SLOT_W-1:0]         rq_ins_slot;
  logic [AXI_QOS_W-1:0]          rq_ins_qos;
  logic                          rq_ins_hit;
  logic                          rq_retire_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_retire_idx;
  logic                          rq_retry_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_retry_idx;
  logic                          rq_mnt_rmw_ok;
  logic                          rq_mnt_scrub_ok;
  logic [RD-1:0]                 rq_pending;
  logic [RD-1:0]                 rq_retry;
  logic [RD-1:0]                 rq_row_hit;
  logic [RD-1:0][AXI_QOS_W-1:0]  rq_qos;
  logic [RD-1:0][RD-1:0]         rq_older;
  logic [RD-1:0]                 rq_starved;
  logic [CFG.RQ_IDX_W:0]         rq_count;
  logic [CFG.RQ_IDX_W-1:0]       rq_lookup_idx;
  rd_kind_e                      rq_lookup_kind;
  logic [CFG.PORT_W-1:0]         rq_lookup_port;
  logic [CFG.SLOT_W-1:0]         rq_lookup_slot;
  logic [CFG.WQ_IDX_W-1:0]       rq_lookup_wq_idx;
  logic [LINE_ADDR_PAR_W-1:0]    rq_lookup_addr_par;

  logic [WD-1:0]                 wq_valid;
  line_addr_t [WD-1:0]           wq_addr;
  logic [WD-1:0]                 wq_issued;
  logic [WD-1:0]                 wq_youngest;
  logic [WD-1:0]                 wq_whole;
  logic                          wq_alloc_ok;
  logic [CFG.WQ_IDX_W-1:0]       wq_alloc_idx;
  logic                          wq_ins_valid;
  line_addr_t                    wq_ins_addr;
  logic [LINE_ADDR_PAR_W-1:0]    wq_ins_addr_par;
  logic [CFG.PORT_W-1:0]         wq_ins_port;
  logic [AXI_QOS_W-1:0]          wq_ins_qos;
  logic                          wq_ins_whole;
  logic [RD-1:0]                 wq_ins_rd_wait;
  logic [WD-1:0]                 wq_ins_wr_wait;
  logic                          wq_ins_supersede_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_ins_supersede_idx;
  logic                          wq_merge_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_merge_idx;
  logic [WD-1:0]                 wq_hold;
  logic [WD-1:0]                 wq_fwd_pending;
  logic                          wq_retire_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_retire_idx;
  logic [WD-1:0]                 wq_pending;
  logic [WD-1:0]                 wq_row_hit;
  logic [WD-1:0][AXI_QOS_W-1:0]  wq_qos;
  logic [WD-1:0][WD-1:0]         wq_older;
  logic [WD-1:0]                 wq_starved;
  logic [CFG.WQ_IDX_W:0]         wq_count;
  logic                          wq_rmw_valid;
  logic                          wq_rmw_done_valid;  // the write path merged an RMW old line
  logic [CFG.WQ_IDX_W-1:0]       wq_rmw_done_idx;
  logic [CFG.WQ_IDX_W-1:0]       wq_rmw_idx;
  line_addr_t                    wq_rmw_addr;
  logic [LINE_ADDR_PAR_W-1:0]    wq_rmw_addr_par;
  logic                          wq_whole_set_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_whole_set_idx;

  logic                          wb_op_valid;
  logic [CFG.WQ_IDX_W-1:0]       wb_op_idx;
  logic                          wb_op_merge;
  logic [CFG.LINE_W-1:0]         wb_op_data;
  logic [CFG.LINE_BYTES-1:0]     wb_op_mask;
  logic [CFG.LINE_BYTES-1:0]     wb_op_par;
  logic [LINE_ADDR_PAR_W-1:0]    wb_op_addr_par;
  logic                          wb_op_poison;
  logic                          wb_op_done;
  logic                          fwd_valid;
  logic [CFG.WQ_IDX_W-1:0]       fwd_idx;
  logic [CFG.PORT_W-1:0]         fwd_port;
  logic [CFG.SLOT_W-1:0]         fwd_slot;
  logic                          fwd_done;
  logic                          admit_hold;  // scheduler's admission throttle
  // Maintenance writes (scrub write-back, ECC initialization) and the arbiter's write snoop
  logic                          mw_valid;
  logic                          mw_ready;
  line_addr_t                    mw_addr;
  logic [LINE_ADDR_PAR_W-1:0]    mw_addr_par;
  logic [CFG.LINE_W-1:0]         mw_data;
  logic [CFG.LINE_BYTES-1:0]     mw_par;
  logic                          mw_poison;
  logic                          mw_weak;
  logic                          mw_drop;
  logic                          wr_done;
  logic                          port_hold;
  logic                          wr_snoop_valid;
  line_addr_t                    wr_snoop_addr;
  // Patrol-scrub read insert; RMW reads go first (they hold up a queued partial write)
  logic                          scrub_rd_valid;
  logic                          scrub_rd_ready;
  line_addr_t                    scrub_rd_addr;
  logic [LINE_ADDR_PAR_W-1:0]    scrub_rd_addr_par;
  logic                          mnt_rmw_ins;

  assign mnt_rmw_ins    = wq_rmw_valid && rq_mnt_rmw_ok;
  // Patrol-scrub reads stop while a quiesce holds the ports (ard_scrub, i_quiesce).
  assign scrub_rd_ready = rq_mnt_scrub_ok && !mnt_rmw_ins;

  // Scheduler outputs used by the queues
  logic                          rq_issue_valid;
  logic [CFG.RQ_IDX_W-1:0]       rq_issue_idx;
  logic                          wq_issue_valid;
  logic [CFG.WQ_IDX_W-1:0]       wq_issue_idx;
  logic                          row_open_valid;
  logic [GBANK_W-1:0]            row_open_bank;
  logic [ROW_W-1:0]              row_open_row;
  logic                          row_close_valid;
  logic [GBANK_W-1:0]            row_close_bank;
  logic                          row_close_all_valid;
  logic [MAX_RANKS-1:0]          row_close_all_rank;
  // Alert recovery of the command integrity monitor to the write queue
  logic                          cim_wq_repend_valid;
  logic [CFG.WQ_IDX_W-1:0]       cim_wq_repend_idx;
  logic                          cim_wq_retire_hold;
  // Scheduler to the queues: wait counters of a rank in refresh hold
  logic [NR-1:0]                 wait_pause;
  // Queues to the scheduler: bank-open tags, one-hot banks, same-bank age relations
  logic [CFG.RDQ_DEPTH-1:0]                     rq_open;
  logic [CFG.RDQ_DEPTH-1:0][NB-1:0]             rq_bank_oh;
  logic [CFG.RDQ_DEPTH-1:0][CFG.RDQ_DEPTH-1:0]  rq_same_older;
  logic [CFG.WRQ_DEPTH-1:0]                     wq_open;
  logic [CFG.WRQ_DEPTH-1:0][NB-1:0]             wq_bank_oh;
  logic [CFG.WRQ_DEPTH-1:0][CFG.WRQ_DEPTH-1:0]  wq_same_older;

  ard_rdq #(
    .CFG(CFG)
  ) u_rdq (
    .i_clk                 (i_clk),
    .i_rst_n               (be_rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (rq_alloc_ok),
    .o_alloc_idx           (rq_alloc_idx),
    .i_ins_valid           (rq_ins_valid),
    .i_ins_addr            (rq_ins_addr),
    .i_ins_addr_par        (rq_ins_addr_par),
    .i_ins_port            (rq_ins_port),
    .i_ins_slot            (rq_ins_slot),
    .i_ins_qos             (rq_ins_qos),
    .o_ins_hit             (rq_ins_hit),
    .o_mnt_rmw_ok          (rq_mnt_rmw_ok),
    .o_mnt_scrub_ok        (rq_mnt_scrub_ok),
    .i_mnt_ins_valid       (mnt_rmw_ins || (scrub_rd_valid && scrub_rd_ready)),
    .i_mnt_ins_kind        (mnt_rmw_ins ? RD_KIND_RMW : RD_KIND_SCRUB),
    .i_mnt_ins_addr        (mnt_rmw_ins ? wq_rmw_addr : scrub_rd_addr),
    .i_mnt_ins_addr_par    (mnt_rmw_ins ? wq_rmw_addr_par : scrub_rd_addr_par),
    .i_mnt_ins_wq_idx      (wq_rmw_idx),
    .o_valid               (rq_valid),
    .o_addr                (rq_addr),
    .o_pending             (rq_pending),
    .o_retry               (rq_retry),
    .o_row_hit             (rq_row_hit),
    .o_open                (rq_open),
    .o_bank_oh             (rq_bank_oh),
    .o_qos                 (rq_qos),
    .o_older               (rq_older),
    .o_same_older          (rq_same_older),
    .o_starved             (rq_starved),
    .o_count               (rq_count),
    .i_issue_valid         (rq_issue_valid),
    .i_issue_idx           (rq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .i_lookup_idx          (rq_lookup_idx),
    .o_lookup_kind         (rq_lookup_kind),
    .o_lookup_port         (rq_lookup_port),
    .o_lookup_slot         (rq_lookup_slot),
    .o_lookup_wq_idx       (rq_lookup_wq_idx),
    .o_lookup_addr_par     (rq_lookup_addr_par),
    .i_retire_valid        (rq_retire_valid),
    .i_retire_idx          (rq_retire_idx),
    .i_retry_valid         (rq_retry_valid),
    .i_retry_idx           (rq_retry_idx),
    .i_wait_pause          (wait_pause)
  );

  ard_wrq #(
    .CFG(CFG)
  ) u_wrq (
    .i_clk                 (i_clk),
    .i_rst_n               (be_rst_n),
    .i_sched               (cfg.sched),
    .o_alloc_ok            (wq_alloc_ok),
    .o_alloc_idx           (wq_alloc_idx),
    .i_ins_valid           (wq_ins_valid),
    .i_ins_addr            (wq_ins_addr),
    .i_ins_addr_par        (wq_ins_addr_par),
    .i_ins_port            (wq_ins_port),
    .i_ins_qos             (wq_ins_qos),
    .i_ins_whole           (wq_ins_whole),
    .i_ins_rd_wait         (wq_ins_rd_wait),
    .i_ins_wr_wait         (wq_ins_wr_wait),
    .i_ins_supersede_valid (wq_ins_supersede_valid),
    .i_ins_supersede_idx   (wq_ins_supersede_idx),
    .i_merge_valid         (wq_merge_valid),
    .i_merge_idx           (wq_merge_idx),
    .i_hold                (wq_hold),
    .i_fwd_pending         (wq_fwd_pending),
    .i_whole_set_valid     (wq_whole_set_valid),
    .i_whole_set_idx       (wq_whole_set_idx),
    .i_rmw_done_valid      (wq_rmw_done_valid),
    .i_rmw_done_idx        (wq_rmw_done_idx),
    .o_valid               (wq_valid),
    .o_addr                (wq_addr),
    .o_issued              (wq_issued),
    .o_youngest            (wq_youngest),
    .o_whole               (wq_whole),
    .o_pending             (wq_pending),
    .o_row_hit             (wq_row_hit),
    .o_open                (wq_open),
    .o_bank_oh             (wq_bank_oh),
    .o_qos                 (wq_qos),
    .o_older               (wq_older),
    .o_same_older          (wq_same_older),
    .o_starved             (wq_starved),
    .o_count               (wq_count),
    .i_issue_valid         (wq_issue_valid),
    .i_issue_idx           (wq_issue_idx),
    .i_row_open_valid      (row_open_valid),
    .i_row_open_bank       (row_open_bank),
    .i_row_open_row        (row_open_row),
    .i_row_close_valid     (row_close_valid),
    .i_row_close_bank      (row_close_bank),
    .i_row_close_all_valid (row_close_all_valid),
    .i_row_close_all_rank  (row_close_all_rank),
    .o_rmw_valid           (wq_rmw_valid),
    .i_rmw_ready           (rq_mnt_rmw_ok),
    .o_rmw_idx             (wq_rmw_idx),
    .o_rmw_addr            (wq_rmw_addr),
    .o_rmw_addr_par        (wq_rmw_addr_par),
    .i_rd_retire_valid     (rq_retire_valid),
    .i_rd_retire_idx       (rq_retire_idx),
    .o_retire_valid        (wq_retire_valid),
    .o_retire_idx          (wq_retire_idx),
    .i_repend_valid        (cim_wq_repend_valid),
    .i_repend_idx          (cim_wq_repend_idx),
    .i_retire_hold         (cim_wq_retire_hold),
    .i_wait_pause          (wait_pause)
  );

  // ---------------------------------------------------------------------------------------------
  // Scheduler, timing engine, DFI command stage
  // ---------------------------------------------------------------------------------------------
  phase_ok_t [NB-1:0]                    tm_act_ok;
  phase_ok_t [NB-1:0]                    tm_pre_ok;
  phase_ok_t [NB-1:0]                    tm_rd_ok;
  phase_ok_t [NB-1:0]                    tm_wr_ok;
  phase_ok_t [NR-1:0][NUM_RANK_CMDS-1:0] tm_rank_ok;
  row_cmd_t                              row_cmd;
  col_cmd_t                              col_cmd;
  logic [NUM_MNT-1:0]                    mnt_valid;
  row_cmd_t [NUM_MNT-1:0]                mnt_cmd;
  logic [NUM_MNT-1:0]                    mnt_urgent;
  logic [NUM_MNT-1:0]                    mnt_ack;
  logic                                  rd_credit_return;
  logic                                  row_hit_event;
  // DDR5 command stage to the scheduler: phase 0 of the next cycle's commands is taken
  logic                                  ph0_busy;

  // Maintenance requesters: the refresh and power manager, the DFI sequencer and the alert
  // recovery of the command integrity monitor.
  logic     refresh_mnt_valid;
  row_cmd_t refresh_mnt_cmd;
  logic     refresh_mnt_urgent;
  logic     seq_init_done;      // the DFI sequencer's initialization list is done
  logic     seq_mnt_valid;
  row_cmd_t seq_mnt_cmd;
  logic     seq_mnt_urgent;
  logic     seq_refresh_hold;   // DFI sequencer: MPR mode or an update in progress
  logic     cim_halt;
  logic     cim_mnt_valid;
  row_cmd_t cim_mnt_cmd;
  logic     cim_mnt_urgent;
  // The monitor's recovery re-issued a REF of the rank's alert window: its REF count since the
  // last SRX or mode change is uncertain (pulse, to the refresh manager; DDR4 and DDR5 alike,
  // at DDR5 without self-refresh it has no effect)
  logic [NR-1:0] cim_ref_unsure;

  // A rank command (REF, PREA, MRS, ZQ, power-down, self-refresh) names bank 0 of its rank by
  // the global bank index across {rank, bg, ba} (doc/units/ddr5.rst, "Controller line address
  // and commands at server-ddr5"; rank_gb). The refresh manager does so. The alert recovery
  // asks for its own PREA of each rank with the rank in the rank field and re-issues history
  // entries, which are the scheduler's commands and already in that form; a DFI sequencer may
  // name the rank either way. At DDR5 (at most two ranks) the two forms of a rank command
  // differ: bank fields zero in both, the rank in rank[0] (rank field) or rank[1] (global bank
  // index bit 5), so rank_cmd_of brings a rank command of either form to bank 0 of its rank.
  // ACT and PRE, and every command at DDR4, pass unchanged.
  function automatic row_cmd_t rank_cmd_of(input row_cmd_t c);
    row_cmd_t d;
    d = c;
    if ((CFG.PROTO == PROTO_DDR5) && (c.cmd != CMD_ACT) && (c.cmd != CMD_PRE)) begin
      {d.rank, d.bg, d.ba} = rank_gb(CFG, RANK_W'(c.rank[1] | c.rank[0]));
    end
    return d;
  endfunction

  // A DDR5 channel drops the DFI sequencer's requests that have no DDR5 form (ZQCL, ZQCS of a
  // DDR4 initialization list, and any power-down or self-refresh kind): they are acknowledged
  // at once and never reach the scheduler. The sequencer holds its request until the
  // acknowledge and moves on after it, so its list and its update PREA are not held up.
  logic        seq_mnt_drop;
  // verilator lint_off UNUSEDSIGNAL
  // (of the DDR5 form only its valid bit: the request has one)
  d5_row_cmd_t seq_mnt_d5;  // the DDR5 form of the sequencer's request
  // verilator lint_on UNUSEDSIGNAL

  assign seq_mnt_d5   = d5_row_of(rank_cmd_of(seq_mnt_cmd));
  assign seq_mnt_drop = (CFG.PROTO == PROTO_DDR5) && seq_mnt_valid && !seq_mnt_d5.valid;

  always_comb begin
    mnt_valid               = '0;
    mnt_cmd                 = '0;
    mnt_urgent              = '0;
    mnt_valid[MNT_REFRESH]  = refresh_mnt_valid;
    mnt_cmd[MNT_REFRESH]    = refresh_mnt_cmd;
    mnt_urgent[MNT_REFRESH] = refresh_mnt_urgent;
    mnt_valid[MNT_DFI_SEQ]  = seq_mnt_valid && !seq_mnt_drop;
    mnt_cmd[MNT_DFI_SEQ]    = rank_cmd_of(seq_mnt_cmd);
    mnt_urgent[MNT_DFI_SEQ] = seq_mnt_urgent;
    mnt_valid[MNT_RECOVERY]  = cim_mnt_valid;
    mnt_cmd[MNT_RECOVERY]    = rank_cmd_of(cim_mnt_cmd);
    mnt_urgent[MNT_RECOVERY] = cim_mnt_urgent;
  end

  // Halt requests of queue issue: the DFI sequencer (initialization, PHY and controller
  // updates), the fault collector (fatal fault with FAULT_CTRL.halt) and the command integrity
  // monitor's recovery.
  logic          halt_seq;
  logic          halt_fault;
  logic          halt_cim;
  logic          seq_reset_n;  // DFI sequencer levels to the DFI command stage
  logic [NR-1:0] seq_cke;
  assign halt_cim = cim_halt;

  // Maintenance enables (doc/units/refresh.rst, "Maintenance enables"). While the DFI
  // sequencer holds (initialization, PHY or controller update) it owns the bus: only its own
  // requester (MRS, ZQCL, the update's PREA) may issue. While a recovery runs, the DRAM may
  // ignore commands until ALERT_n rises and the recovery replays the window's REF and MRS
  // itself: only MNT_RECOVERY issues, the sequencer's software MRS and the refresh manager
  // wait (their held requests stay). A recovery that ends in its fatal state keeps its halt;
  // once the fault collector signals a fatal fault (or the fail-safe has stopped issue) the
  // refresh manager runs again, so that the DRAM keeps its contents and its banks are closed by
  // the REFs' precharge. The fatal halt of the fault collector and the fail-safe stop queue
  // commands only.
  // While the DFI sequencer holds a rank in MPR mode (power-down, self-refresh and ZQ are not
  // allowed there) or runs a PHY or controller update from its drain to its end
  // (seq_refresh_hold), the refresh manager's requests wait too.
  logic [NUM_MNT-1:0] mnt_en;
  logic [NR-1:0]      refresh_rank_block;  // refresh manager: rank after SRX, before its ZQ
  logic [NR-1:0]      refresh_rank_pd_sr;  // refresh manager: rank in power-down or self-refresh

  always_comb begin
    mnt_en               = '0;
    mnt_en[MNT_DFI_SEQ]  = halt_seq || !halt_cim;
    mnt_en[MNT_RECOVERY] = !halt_seq;
    mnt_en[MNT_REFRESH]  = !halt_seq && !seq_refresh_hold && (!halt_cim || fault_fatal ||
                                                              fs_stop);
  end

  // ---------------------------------------------------------------------------------------------
  // Refresh and power manager
  // ---------------------------------------------------------------------------------------------
  logic [NR-1:0]    refresh_cke;
  logic [NR-1:0]    cke;
  logic [TIM_W-1:0] refresh_rfc;
  tim_cfg_t         tim_ref;
  logic             refresh_fault_tmo_lp;
  logic             refresh_fault_tmo_quiesce;
  // The monitor's final row command (declared here: the refresh manager takes its power-down
  // and self-refresh entries and exits, see the monitor below)
  row_cmd_t         cim_row_cmd;
  // The quiesce drain waits for the ports and for the scrub unit's write-backs in flight.
  logic             scrub_busy;
  logic [P-1:0]     quiesce_busy;

  assign quiesce_busy = port_busy | {P{scrub_busy}};

  // Settings of the refresh manager. DDR4: the registers as they are. DDR5 (this release):
  // all-bank refresh (REF becomes REFab) at the DDR5 tREFI and tRFC1 of the timing registers,
  // in 1x mode; ZQ calibration, power-down, self-refresh (idle, quiesce and the DRAM clock
  // stop) and the DFI low-power handshake are off, whatever the registers hold. The postponement
  // and pull-in limits and the high-temperature rate are the registers'.
  ref_cfg_t refr_cfg;
  tim_cfg_t refr_tim;

  always_comb begin
    refr_cfg = cfg.refr;
    refr_tim = cfg.tim;
    if (CFG.PROTO == PROTO_DDR5) begin
      refr_cfg.fgr_mode    = FGR_1X;
      refr_cfg.zq_en       = 1'b0;
      refr_cfg.zq_srx_long = 1'b0;
      refr_cfg.sr_clk_dis  = 1'b0;
      refr_cfg.lp_pd_en    = 1'b0;
      refr_cfg.lp_sr_en    = 1'b0;
      refr_cfg.quiesce_sr  = 1'b0;
      refr_cfg.pd_idle     = '0;
      refr_cfg.sr_idle     = '0;
      refr_tim.refi        = TIM_W'(cfg.d5_tim.refi);
      refr_tim.rfc         = TIM_W'(cfg.d5_tim.rfc);
    end
  end

  ard_refresh #(
    .CFG(CFG)
  ) u_refresh (
    .i_clk                  (i_clk),
    .i_rst_n                (be_rst_n),
    .i_cfg                  (refr_cfg),
    .i_tim                  (refr_tim),
    .i_rank_en              (cfg.dfi.rank_en[NR-1:0]),
    // DRAM initialized: the DFI sequencer's list done, or skipped (init_skip) and settled
    .i_dram_ready           (seq_init_done),
    .i_rq_valid             (rq_valid),
    .i_rq_addr              (rq_addr),
    .i_wq_valid             (wq_valid),
    .i_wq_addr              (wq_addr),
    .i_port_busy            (quiesce_busy),
    .i_port_quiet           (port_quiet),
    .o_port_gate            (refresh_port_gate),
    .o_mnt_valid            (refresh_mnt_valid),
    .o_mnt_cmd              (refresh_mnt_cmd),
    .o_mnt_urgent           (refresh_mnt_urgent),
    .i_mnt_ack              (mnt_ack[MNT_REFRESH]),
    .o_cke                  (refresh_cke),
    .o_rfc                  (refresh_rfc),
    .o_rank_block            (refresh_rank_block),
    .o_rank_pd_sr           (refresh_rank_pd_sr),
    .i_ref_unsure           (cim_ref_unsure),
    .i_rec_busy             (cim_halt),
    .i_dfi_row_cmd          (cim_row_cmd),
    .o_dfi_lp_ctrl_req      (o_dfi_lp_ctrl_req),
    .o_dfi_lp_data_req      (o_dfi_lp_data_req),
    .o_dfi_lp_wakeup        (o_dfi_lp_wakeup),
    .i_dfi_lp_ack           (i_dfi_lp_ack),
    .o_dfi_dram_clk_disable (o_dfi_dram_clk_disable),
    .i_quiesce_req          (i_quiesce_req),
    .o_quiesce_ack          (o_quiesce_ack),
    .o_fault_tmo_lp         (refresh_fault_tmo_lp),
    .o_fault_tmo_quiesce    (refresh_fault_tmo_quiesce),
    .i_reg_wr_valid         (reg_wr_valid),
    .i_reg_wr_addr          (reg_wr_addr),
    .i_reg_wr_data          (reg_wr_data),
    .i_reg_wr_strb          (reg_wr_strb),
    .i_ureg_addr            (ureg_addr),
    .o_reg_rdata            (refresh_reg_rdata)
  );

  // CKE: low while the initialization list holds it low, else the level of the monitor's final
  // PDE, PDX, SRE and SRX (the DFI command stage's command state). The refresh manager's level
  // is not applied: it falls after its entry is acknowledged, so it would take the DRAM into
  // power-down after an entry that the monitor blocked (and after a blocked SRE into power-down
  // instead of self-refresh); the recovery re-issues a blocked entry or exit instead.
  assign cke = seq_cke;

  // verilator lint_off UNUSEDSIGNAL
  // (the refresh manager's CKE level, see above; it shows in REF_STATUS)
  logic unused_refresh_cke;
  assign unused_refresh_cke = ^refresh_cke;
  // verilator lint_on UNUSEDSIGNAL

  // The timing engine takes tRFC of the programmed fine-granularity refresh mode (at DDR5 the
  // DDR5 engine and the scheduler read the DDR5 timing registers themselves).
  always_comb begin
    tim_ref     = cfg.tim;
    tim_ref.rfc = refresh_rfc;
  end

  ard_sched #(
    .CFG(CFG)
  ) u_sched (
    .i_clk                 (i_clk),
    .i_rst_n               (be_rst_n),
    .i_sched               (cfg.sched),
    .i_tim                 (tim_ref),
    .i_dfi                 (cfg.dfi),
    .i_rq_pending          (rq_pending),
    .i_rq_retry            (rq_retry),
    .i_rq_row_hit          (rq_row_hit),
    .i_rq_open             (rq_open),
    .i_rq_bank_oh          (rq_bank_oh),
    .i_rq_addr             (rq_addr),
    .i_rq_qos              (rq_qos),
    .i_rq_older            (rq_older),
    .i_rq_same_older       (rq_same_older),
    .i_rq_starved          (rq_starved),
    .i_rq_count            (rq_count),
    .i_rq_ins_valid        (rq_ins_valid),
    .i_rq_ins_idx          (rq_alloc_idx),
    .i_rq_ins_addr         (rq_ins_addr),
    .i_rq_ins_hit          (rq_ins_hit),
    .i_wq_pending          (wq_pending),
    .i_wq_row_hit          (wq_row_hit),
    .i_wq_open             (wq_open),
    .i_wq_bank_oh          (wq_bank_oh),
    .i_wq_addr             (wq_addr),
    .i_wq_qos              (wq_qos),
    .i_wq_older            (wq_older),
    .i_wq_same_older       (wq_same_older),
    .i_wq_starved          (wq_starved),
    .i_wq_count            (wq_count),
    .i_act_ok              (tm_act_ok),
    .i_pre_ok              (tm_pre_ok),
    .i_rd_ok               (tm_rd_ok),
    .i_wr_ok               (tm_wr_ok),
    .i_rank_ok             (tm_rank_ok),
    .i_mnt_valid           (mnt_valid),
    .i_mnt_cmd             (mnt_cmd),
    .i_mnt_urgent          (mnt_urgent),
    .i_mnt_en              (mnt_en),
    .o_mnt_ack             (mnt_ack),
    .i_halt                (halt_seq || halt_fault || halt_cim || fs_stop),
    .i_rank_block          (refresh_rank_block),
    .i_rd_credit_return    (rd_credit_return),
    .i_ph0_busy            (ph0_busy),
    .i_d5_tim              (cfg.d5_tim),
    .o_row_cmd             (row_cmd),
    .o_col_cmd             (col_cmd),
    .o_rq_issue_valid      (rq_issue_valid),
    .o_rq_issue_idx        (rq_issue_idx),
    .o_wq_issue_valid      (wq_issue_valid),
    .o_wq_issue_idx        (wq_issue_idx),
    .o_row_open_valid      (row_open_valid),
    .o_row_open_bank       (row_open_bank),
    .o_row_open_row        (row_open_row),
    .o_row_close_valid     (row_close_valid),
    .o_row_close_bank      (row_close_bank),
    .o_row_close_all_valid (row_close_all_valid),
    .o_row_close_all_rank  (row_close_all_rank),
    .o_row_hit_event       (row_hit_event),
    .o_admit_hold          (admit_hold),
    .o_wait_pause          (wait_pause)
  );

  // Timing engine: the DDR4 one, or at DDR5 the DDR5 engine on the DDR5 form of the same
  // issued commands, with its answers mapped onto the scheduler's (ard_channel_ddr5_tim).
  if (CFG.PROTO == PROTO_DDR5) begin : g_tim_ddr5
    ard_channel_ddr5_tim #(
      .CFG(CFG)
    ) u_timing (
      .i_clk     (i_clk),
      .i_rst_n   (be_rst_n),
      .i_tim     (cfg.d5_tim),
      .i_rank_en (cfg.dfi.rank_en[NR-1:0]),
      .i_row_cmd (row_cmd),
      .i_col_cmd (col_cmd),
      .o_act_ok  (tm_act_ok),
      .o_pre_ok  (tm_pre_ok),
      .o_rd_ok   (tm_rd_ok),
      .o_wr_ok   (tm_wr_ok),
      .o_rank_ok (tm_rank_ok)
    );
  end else begin : g_tim_ddr4
    ard_timing #(
      .CFG(CFG)
    ) u_timing (
      .i_clk     (i_clk),
      .i_rst_n   (be_rst_n),
      .i_tim     (tim_ref),
      .i_dfi     (cfg.dfi),
      .i_row_cmd (row_cmd),
      .i_col_cmd (col_cmd),
      .o_act_ok  (tm_act_ok),
      .o_pre_ok  (tm_pre_ok),
      .o_rd_ok   (tm_rd_ok),
      .o_wr_ok   (tm_wr_ok),
      .o_rank_ok (tm_rank_ok)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Command integrity monitor: between the scheduler's registered commands and the DFI command
  // stage (the timing engine, the write path and the read return path follow the scheduler's
  // commands: a blocked read is retried by the read return path's missing-valid rule)
  // ---------------------------------------------------------------------------------------------
  col_cmd_t                cim_col_cmd;
  logic [DFI_PHASES-1:0]   cim_par_inv;
  logic [DFI_PHASES-1:0]   cim_wrdata_mask;
  logic [DFI_PHASES-1:0]   wp_wrdata_en;
  logic [DFI_PHASES-1:0][NR-1:0] wp_wrdata_cs_n;
  logic                    cim_irq_alert;
  logic                    cim_irq_cim;
  // Fault pulses of the monitor and the alert recovery, named after their fault_src_t fields,
  // for the fault collector
  logic                    cim_fault_ca_alert;
  logic                    cim_fault_crc_alert;
  logic                    cim_fault_cim_viol;
  logic                    cim_fault_replay_gap;
  logic                    cim_fault_alert_limit;
  logic                    cim_fault_alert_tmo;
  logic                    cim_fault_tim_copy_par;

  // The DFI sequencer's MPR read RD joins the column slot in front of the monitor, which checks
  // it against its MPR mode (the rank entered it with the sequencer's MRS to MR3). It takes a
  // cycle in which the scheduler has no command in either slot (queue issue is held for the
  // whole MPR read, so the column slot is free; the row slot is checked so that the RD, on
  // phase 0, never shares a phase with a row command). The select uses the scheduler's
  // registered outputs only, not the monitor's, so that no loop closes through the checks.
  // The timing engine, the write path and the read return path follow the scheduler's
  // commands and never see the MPR read (its data is the sequencer's, never a codeword).
  col_cmd_t                seq_mpr_rd_cmd;
  logic                    seq_mpr_rd_valid;
  logic                    seq_mpr_rd_ack;
  logic                    seq_mpr_rd_window;
  col_cmd_t                cim_in_col_cmd;
  assign seq_mpr_rd_ack = seq_mpr_rd_valid && !row_cmd.valid && !col_cmd.valid;
  assign cim_in_col_cmd = seq_mpr_rd_ack ? seq_mpr_rd_cmd : col_cmd;

  ard_cim #(
    .CFG(CFG)
  ) u_cim (
    .i_clk                (i_clk),
    .i_rst_n              (be_rst_n),
    .i_reg_wr_valid       (reg_wr_valid),
    .i_reg_wr_addr        (reg_wr_addr),
    .i_reg_wr_data        (reg_wr_data),
    .i_reg_wr_strb        (reg_wr_strb),
    .i_ureg_addr          (ureg_addr),
    .o_reg_rdata          (cim_reg_rdata),
    .i_cfg                (cfg),
    .i_inject             (cfg.inject),
    .i_row_cmd            (row_cmd),
    .i_col_cmd            (cim_in_col_cmd),
    .i_col_seq            (seq_mpr_rd_ack),
    .i_seq_hold           (halt_seq),
    .o_row_cmd            (cim_row_cmd),
    .o_col_cmd            (cim_col_cmd),
    .o_par_inv            (cim_par_inv),
    .i_dfi_alert_n        (i_dfi_alert_n),
    .o_halt               (cim_halt),
    .o_mnt_valid          (cim_mnt_valid),
    .o_mnt_cmd            (cim_mnt_cmd),
    .o_mnt_urgent         (cim_mnt_urgent),
    .i_mnt_ack            (mnt_ack[MNT_RECOVERY]),
    .o_wq_repend_valid    (cim_wq_repend_valid),
    .o_wq_repend_idx      (cim_wq_repend_idx),
    .o_wq_retire_hold     (cim_wq_retire_hold),
    .o_ref_unsure         (cim_ref_unsure),
    .o_irq_alert          (cim_irq_alert),
    .o_irq_cim            (cim_irq_cim),
    .o_fault_ca_alert     (cim_fault_ca_alert),
    .o_fault_crc_alert    (cim_fault_crc_alert),
    .o_fault_cim_viol     (cim_fault_cim_viol),
    .o_fault_replay_gap   (cim_fault_replay_gap),
    .o_fault_alert_limit  (cim_fault_alert_limit),
    .o_fault_alert_tmo    (cim_fault_alert_tmo),
    .o_fault_tim_copy_par (cim_fault_tim_copy_par)
  );

  // DFI command stage: the DDR4 one, or at DDR5 the DDR5 stage with the BL16 read data enable
  // and the blocked-WR mask (ard_channel_ddr5_dfi). At DDR5 the DDR4-only command outputs are
  // held at their inactive levels: address, bank and bank group low, ACT_n, RAS_n, CAS_n and
  // WE_n high, CKE and ODT low (DDR5 has no CKE pin, and its ODT is set by mode registers).
  // o_dfi_ca is zero at DDR4. ph0_busy: phase 0 of the scheduler's next commands is taken by
  // the second CA word of a phase-3 two-cycle command (always low at DDR4).
  logic cim_wr_drop;  // a WR of the scheduler that the monitor blocked

  assign cim_wr_drop = col_cmd.valid && is_wr_cmd(col_cmd.cmd) && !cim_col_cmd.valid;

  if (CFG.PROTO == PROTO_DDR5) begin : g_dfi_ddr5
    ard_channel_ddr5_dfi #(
      .CFG(CFG)
    ) u_dfi_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (be_rst_n),
      .i_dfi             (cfg.dfi),
      .i_row_cmd         (cim_row_cmd),
      .i_col_cmd         (cim_col_cmd),
      .i_par_inv         (cim_par_inv),
      .i_wr_drop         (cim_wr_drop),
      .i_wr_drop_phase   (col_cmd.phase),
      .i_reset_n         (seq_reset_n),
      .o_ph0_busy        (ph0_busy),
      .o_dfi_ca          (o_dfi_ca),
      .o_dfi_cs_n        (o_dfi_cs_n),
      .o_dfi_parity_in   (o_dfi_parity_in),
      .o_dfi_reset_n     (o_dfi_reset_n),
      .o_dfi_rddata_en   (o_dfi_rddata_en),
      .o_dfi_rddata_cs_n (o_dfi_rddata_cs_n),
      .o_wrdata_mask     (cim_wrdata_mask)
    );

    assign o_dfi_address = '0;
    assign o_dfi_bank    = '0;
    assign o_dfi_bg      = '0;
    assign o_dfi_act_n   = '1;
    assign o_dfi_ras_n   = '1;
    assign o_dfi_cas_n   = '1;
    assign o_dfi_we_n    = '1;
    assign o_dfi_cke     = '0;
    assign o_dfi_odt     = '0;

    // verilator lint_off UNUSEDSIGNAL
    // (DDR5 has no CKE: the refresh manager's and the DFI sequencer's levels are not used)
    logic unused_cke;
    assign unused_cke = ^cke;
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_dfi_ddr4
    ard_dfi_cmd #(
      .CFG(CFG)
    ) u_dfi_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (be_rst_n),
      .i_dfi             (cfg.dfi),
      .i_tim             (cfg.tim),
      .i_row_cmd         (cim_row_cmd),
      .i_col_cmd         (cim_col_cmd),
      .i_par_inv         (cim_par_inv),
      .i_wr_drop         (cim_wr_drop),
      .i_wr_drop_phase   (col_cmd.phase),
      .i_cke             (cke),          // initialization list and refresh/power manager
      .i_reset_n         (seq_reset_n),
      .o_dfi_address     (o_dfi_address),
      .o_dfi_bank        (o_dfi_bank),
      .o_dfi_bg          (o_dfi_bg),
      .o_dfi_act_n       (o_dfi_act_n),
      .o_dfi_ras_n       (o_dfi_ras_n),
      .o_dfi_cas_n       (o_dfi_cas_n),
      .o_dfi_we_n        (o_dfi_we_n),
      .o_dfi_cs_n        (o_dfi_cs_n),
      .o_dfi_cke         (o_dfi_cke),
      .o_dfi_odt         (o_dfi_odt),
      .o_dfi_reset_n     (o_dfi_reset_n),
      .o_dfi_parity_in   (o_dfi_parity_in),
      .o_dfi_rddata_en   (o_dfi_rddata_en),
      .o_dfi_rddata_cs_n (o_dfi_rddata_cs_n),
      .o_wrdata_mask     (cim_wrdata_mask)
    );

    assign o_dfi_ca = '0;
    assign ph0_busy = 1'b0;
  end

  // The write data of a WR that the monitor blocked stays off the DFI (the write path sends
  // the data of every WR of the scheduler).
  always_comb begin
    for (int q = 0; q < DFI_PHASES; q++) begin
      o_dfi_wrdata_en[q]   = wp_wrdata_en[q] && !cim_wrdata_mask[q];
      o_dfi_wrdata_cs_n[q] = wp_wrdata_cs_n[q] | {NR{cim_wrdata_mask[q]}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write path and read return path
  // ---------------------------------------------------------------------------------------------
  logic                          fwd_line_valid;
  logic                          fwd_line_ready;
  logic [CFG.PORT_W-1:0]         fwd_line_port;
  logic [CFG.SLOT_W-1:0]         fwd_line_slot;
  logic [CFG.LINE_W-1:0]         fwd_line_data;
  logic                          fwd_line_err;
  logic                          rmw_valid;
  logic                          rmw_ready;
  logic [CFG.WQ_IDX_W-1:0]       rmw_idx;
  logic [CFG.LINE_W-1:0]         rmw_data;
  logic                          rmw_ue;
  logic                          wbuf_ce;
  logic                          wbuf_ue;
  logic                          enc_par_err;
  logic                          wr_subch_err;   // DDR5: a line of the other subchannel
  logic [3:0]                    wr_beats;
  logic                          ecc_ce;
  logic                          ecc_ue;
  logic                          ecc_addr;
  logic                          rd_valid_err;
  logic [3:0]                    rd_beats;
  dec_report_t                   dec_report;    // one report per decoded line
  dev_mark_t                     dev_mark;      // devices marked failed, to the decoder
  logic [CFG.LINE_W-1:0]         dec_data;      // corrected line of the report

  ard_wrpath #(
    .CFG(CFG)
  ) u_wrpath (
    .i_clk             (i_clk),
    .i_rst_n           (be_rst_n),
    .i_dfi             (cfg.dfi),
    .i_ecc             (cfg.ecc),
    .i_subch           (1'(CH_IDX)),
    .i_inject          (cfg.inject),
    .i_op_valid        (wb_op_valid),
    .i_op_idx          (wb_op_idx),
    .i_op_merge        (wb_op_merge),
    .i_op_data         (wb_op_data),
    .i_op_mask         (wb_op_mask),
    .i_op_par          (wb_op_par),
    .i_op_addr_par     (wb_op_addr_par),
    .i_op_poison       (wb_op_poison),
    .o_op_done         (wb_op_done),
    .i_fwd_valid       (fwd_valid),
    .i_fwd_idx         (fwd_idx),
    .i_fwd_port        (fwd_port),
    .i_fwd_slot        (fwd_slot),
    .o_fwd_done        (fwd_done),
    .o_fwd_line_valid  (fwd_line_valid),
    .i_fwd_line_ready  (fwd_line_ready),
    .o_fwd_line_port   (fwd_line_port),
    .o_fwd_line_slot   (fwd_line_slot),
    .o_fwd_line_data   (fwd_line_data),
    .o_fwd_line_err    (fwd_line_err),
    .i_rmw_valid       (rmw_valid),
    .o_rmw_ready       (rmw_ready),
    .i_rmw_idx         (rmw_idx),
    .i_rmw_data        (rmw_data),
    .i_rmw_ue          (rmw_ue),
    .o_whole_set_valid (wq_whole_set_valid),
    .o_whole_set_idx   (wq_whole_set_idx),
    .o_rmw_done_valid  (wq_rmw_done_valid),
    .o_rmw_done_idx    (wq_rmw_done_idx),
    .i_col_cmd         (col_cmd),
    .i_retire_valid    (wq_retire_valid),
    .i_retire_idx      (wq_retire_idx),
    .o_dfi_wrdata      (o_dfi_wrdata),
    .o_dfi_wrdata_en   (wp_wrdata_en),
    .o_dfi_wrdata_cs_n (wp_wrdata_cs_n),
    .o_wbuf_ce         (wbuf_ce),
    .o_wbuf_ue         (wbuf_ue),
    .o_enc_par_err     (enc_par_err),
    .o_subch_err       (wr_subch_err),
    .o_wr_beats        (wr_beats)
  );

  ard_rdret #(
    .CFG(CFG)
  ) u_rdret (
    .i_clk              (i_clk),
    .i_rst_n            (be_rst_n),
    .i_dfi              (cfg.dfi),
    .i_ecc              (cfg.ecc),
    .i_inject           (cfg.inject),
    .i_subch            (1'(CH_IDX)),
    .i_dev_mark         (dev_mark),
    .i_col_cmd          (col_cmd),
    .o_lookup_idx       (rq_lookup_idx),
    .i_lookup_kind      (rq_lookup_kind),
    .i_lookup_port      (rq_lookup_port),
    .i_lookup_slot      (rq_lookup_slot),
    .i_lookup_wq_idx    (rq_lookup_wq_idx),
    .i_lookup_addr_par  (rq_lookup_addr_par),
    .i_dfi_rddata       (i_dfi_rddata),
    // The MPR read's data is the DFI sequencer's, never a codeword of the data path.
    .i_dfi_rddata_valid (i_dfi_rddata_valid & {DFI_PHASES{!seq_mpr_rd_window}}),
    .i_fwd_valid        (fwd_line_valid),
    .o_fwd_ready        (fwd_line_ready),
    .i_fwd_port         (fwd_line_port),
    .i_fwd_slot         (fwd_line_slot),
    .i_fwd_data         (fwd_line_data),
    .i_fwd_err          (fwd_line_err),
    .o_rob_wr_valid     (rob_wr_valid),
    .o_rob_wr_slot      (rob_wr_slot),
    .o_rob_wr_data      (rob_wr_data),
    .o_rob_wr_err       (rob_wr_err),
    .o_rmw_valid        (rmw_valid),
    .i_rmw_ready        (rmw_ready),
    .o_rmw_idx          (rmw_idx),
    .o_rmw_data         (rmw_data),
    .o_rmw_ue           (rmw_ue),
    .o_rq_retire_valid  (rq_retire_valid),
    .o_rq_retire_idx    (rq_retire_idx),
    .o_rq_retry_valid   (rq_retry_valid),
    .o_rq_retry_idx     (rq_retry_idx),
    .o_rd_credit_return (rd_credit_return),
    .o_ecc_ce           (ecc_ce),
    .o_ecc_ue           (ecc_ue),
    .o_ecc_addr         (ecc_addr),
    .o_rd_valid_err     (rd_valid_err),
    .o_rd_beats         (rd_beats),
    .o_dec_report       (dec_report),
    .o_dec_data         (dec_data)
  );


  // ---------------------------------------------------------------------------------------------
  // Patrol and demand scrub, ECC initialization
  // ---------------------------------------------------------------------------------------------
  reg_data_t                     scrub_unit_rdata;
  logic                          scrub_irq_done;
  logic                          scrub_irq_ecc_init_done;
  logic                          scrub_fault_ue;
  logic                          port_wr_grant;  // a port write granted by the arbiter

  ard_scrub #(
    .CFG   (CFG),
    .CH_IDX(CH_IDX)
  ) u_scrub (
    .i_clk               (i_clk),
    .i_rst_n             (be_rst_n),
    .i_demand_scrub_en   (cfg.ecc.demand_scrub_en),
    .i_rank_en           (cfg.dfi.rank_en),
    .i_quiesce           (refresh_port_gate),
    .o_busy              (scrub_busy),
    .i_reg_wr_valid      (reg_wr_valid),
    .i_reg_wr_addr       (reg_wr_addr),
    .i_reg_wr_data       (reg_wr_data),
    .i_reg_wr_strb       (reg_wr_strb),
    .i_ureg_addr         (ureg_addr),
    .o_reg_rdata         (scrub_unit_rdata),
    .i_dec_report        (dec_report),
    .i_dec_data          (dec_data),
    .o_rd_valid          (scrub_rd_valid),
    .i_rd_ready          (scrub_rd_ready),
    .o_rd_addr           (scrub_rd_addr),
    .o_rd_addr_par       (scrub_rd_addr_par),
    .o_mw_valid          (mw_valid),
    .i_mw_ready          (mw_ready),
    .o_mw_addr           (mw_addr),
    .o_mw_addr_par       (mw_addr_par),
    .o_mw_data           (mw_data),
    .o_mw_par            (mw_par),
    .o_mw_poison         (mw_poison),
    .o_mw_weak           (mw_weak),
    .o_port_hold         (port_hold),
    .i_mw_drop           (mw_drop),
    .i_wr_done           (wr_done),
    .i_port_wr_grant     (port_wr_grant),
    .i_wq_valid          (wq_valid),
    .i_wq_addr           (wq_addr),
    .i_snoop_valid       (wr_snoop_valid),
    .i_snoop_addr        (wr_snoop_addr),
    .o_irq_scrub_done    (scrub_irq_done),
    .o_irq_ecc_init_done (scrub_irq_ecc_init_done),
    .o_fault_scrub_ue    (scrub_fault_ue)
  );

  // ---------------------------------------------------------------------------------------------
  // Channel interfaces under the names that the units' connections use; events, fault sources,
  // register read data and queue state
  // ---------------------------------------------------------------------------------------------
  assign be_rst_n = i_rst_n;
  assign cfg = i_cfg;
  assign reg_wr_valid = i_reg_wr_valid;
  assign reg_wr_addr = i_reg_wr_addr;
  assign reg_wr_data = i_reg_wr_data;
  assign reg_wr_strb = i_reg_wr_strb;
  assign ureg_addr = i_ureg_addr;
  assign rq_ins_valid = i_rq_ins_valid;
  assign rq_ins_addr = i_rq_ins_addr;
  assign rq_ins_addr_par = i_rq_ins_addr_par;
  assign rq_ins_port = i_rq_ins_port;
  assign rq_ins_slot = i_rq_ins_slot;
  assign rq_ins_qos = i_rq_ins_qos;
  assign wq_ins_valid = i_wq_ins_valid;
  assign wq_ins_addr = i_wq_ins_addr;
  assign wq_ins_addr_par = i_wq_ins_addr_par;
  assign wq_ins_port = i_wq_ins_port;
  assign wq_ins_qos = i_wq_ins_qos;
  assign wq_ins_whole = i_wq_ins_whole;
  assign wq_ins_rd_wait = i_wq_ins_rd_wait;
  assign wq_ins_wr_wait = i_wq_ins_wr_wait;
  assign wq_ins_supersede_valid = i_wq_ins_supersede_valid;
  assign wq_ins_supersede_idx = i_wq_ins_supersede_idx;
  assign wq_merge_valid = i_wq_merge_valid;
  assign wq_merge_idx = i_wq_merge_idx;
  assign wq_hold = i_wq_hold;
  assign wq_fwd_pending = i_wq_fwd_pending;
  assign wb_op_valid = i_wb_op_valid;
  assign wb_op_idx = i_wb_op_idx;
  assign wb_op_merge = i_wb_op_merge;
  assign wb_op_data = i_wb_op_data;
  assign wb_op_mask = i_wb_op_mask;
  assign wb_op_par = i_wb_op_par;
  assign wb_op_addr_par = i_wb_op_addr_par;
  assign wb_op_poison = i_wb_op_poison;
  assign fwd_valid = i_fwd_valid;
  assign fwd_idx = i_fwd_idx;
  assign fwd_port = i_fwd_port;
  assign fwd_slot = i_fwd_slot;
  assign mw_ready = i_mw_ready;
  assign mw_drop = i_mw_drop;
  assign wr_done = i_wr_done;
  assign port_wr_grant = i_port_wr_grant;
  assign wr_snoop_valid = i_wr_snoop_valid;
  assign wr_snoop_addr = i_wr_snoop_addr;
  assign port_busy = i_port_busy;
  assign port_quiet = i_port_quiet;
  assign dev_mark = i_dev_mark;
  assign halt_fault = i_halt_fault;
  assign fs_stop = i_fs_stop;
  assign fault_fatal = i_fault_fatal;
  assign halt_seq = i_seq_halt;
  assign seq_refresh_hold = i_seq_refresh_hold;
  assign seq_init_done = i_seq_init_done;
  assign seq_reset_n = i_seq_reset_n;
  assign seq_cke = i_seq_cke;
  assign seq_mnt_valid = i_seq_mnt_valid;
  assign seq_mnt_cmd = i_seq_mnt_cmd;
  assign seq_mnt_urgent = i_seq_mnt_urgent;
  assign seq_mpr_rd_valid = i_seq_mpr_rd_valid;
  assign seq_mpr_rd_cmd = i_seq_mpr_rd_cmd;
  assign seq_mpr_rd_window = i_seq_mpr_rd_window;

  assign o_irq_alert = cim_irq_alert;
  assign o_irq_cim = cim_irq_cim;
  assign o_irq_scrub_done = scrub_irq_done;
  assign o_irq_ecc_init_done = scrub_irq_ecc_init_done;
  assign o_rq_valid = rq_valid;
  assign o_rq_addr = rq_addr;
  assign o_rq_alloc_ok = rq_alloc_ok;
  assign o_rq_alloc_idx = rq_alloc_idx;
  assign o_admit_hold = admit_hold;
  assign o_rq_retire_valid = rq_retire_valid;
  assign o_rq_retire_idx = rq_retire_idx;
  assign o_wq_valid = wq_valid;
  assign o_wq_addr = wq_addr;
  assign o_wq_issued = wq_issued;
  assign o_wq_youngest = wq_youngest;
  assign o_wq_whole = wq_whole;
  assign o_wq_alloc_ok = wq_alloc_ok;
  assign o_wq_alloc_idx = wq_alloc_idx;
  assign o_wq_retire_valid = wq_retire_valid;
  assign o_wq_retire_idx = wq_retire_idx;
  assign o_wb_op_done = wb_op_done;
  assign o_fwd_done = fwd_done;
  assign o_mw_valid = mw_valid;
  assign o_mw_addr = mw_addr;
  assign o_mw_addr_par = mw_addr_par;
  assign o_mw_data = mw_data;
  assign o_mw_par = mw_par;
  assign o_mw_poison = mw_poison;
  assign o_mw_weak = mw_weak;
  assign o_port_hold = port_hold;
  assign o_rob_wr_valid = rob_wr_valid;
  assign o_rob_wr_slot = rob_wr_slot;
  assign o_rob_wr_data = rob_wr_data;
  assign o_rob_wr_err = rob_wr_err;
  assign o_port_gate = refresh_port_gate;
  assign o_rank_pd_sr = refresh_rank_pd_sr;
  assign o_dec_report = dec_report;
  assign o_row_cmd = row_cmd;
  assign o_col_cmd = col_cmd;
  assign o_seq_mpr_rd_ack = seq_mpr_rd_ack;
  assign o_seq_mnt_ack = mnt_ack[MNT_DFI_SEQ] || seq_mnt_drop;

  // Unit-owned registers of the channel: each unit returns zero outside its own addresses.
  assign o_reg_rdata = cim_reg_rdata | refresh_reg_rdata | scrub_unit_rdata;

  // Forward-progress watchdog: an entry waits in a queue (the ports add their own state).
  assign o_queued = (|rq_pending) || (|wq_pending);

  // Events of the channel to the register file; forwarding (arbiter) and port parity errors
  // are added at the top level.
  always_comb begin
    o_event              = '0;
    o_event.rd_beats     = rd_beats;
    o_event.wr_beats     = wr_beats;
    o_event.act          = row_cmd.valid && (row_cmd.cmd == CMD_ACT);
    o_event.pre          =
        (row_cmd.valid && ((row_cmd.cmd == CMD_PRE) || (row_cmd.cmd == CMD_PREA))) ||
        (col_cmd.valid && ((col_cmd.cmd == CMD_RDA) || (col_cmd.cmd == CMD_WRA)));
    o_event.rd           = col_cmd.valid && is_rd_cmd(col_cmd.cmd);
    o_event.wr           = col_cmd.valid && is_wr_cmd(col_cmd.cmd);
    o_event.row_hit      = row_hit_event;
    o_event.ecc_ce       = ecc_ce;
    o_event.ecc_ue       = ecc_ue;
    o_event.ecc_addr     = ecc_addr;
    o_event.wbuf_ce      = wbuf_ce;
    o_event.wbuf_ue      = wbuf_ue;
    o_event.enc_par_err  = enc_par_err;
    o_event.rd_valid_err = rd_valid_err;
  end

  // Fault sources of the channel's units; the shared units' sources are added at the top level.
  always_comb begin
    o_fault_src              = '0;
    o_fault_src.ecc_ce       = ecc_ce;
    o_fault_src.ecc_ue       = ecc_ue;
    o_fault_src.ecc_addr     = ecc_addr;
    o_fault_src.ecc_poison   = dec_report.valid && (dec_report.cls == ERR_POISON);
    o_fault_src.wbuf_ce      = wbuf_ce;
    o_fault_src.wbuf_ue      = wbuf_ue;
    o_fault_src.enc_par      = enc_par_err;
    o_fault_src.rd_valid     = rd_valid_err;
    o_fault_src.scrub_ue     = scrub_fault_ue;
    o_fault_src.ca_alert     = cim_fault_ca_alert;
    o_fault_src.crc_alert    = cim_fault_crc_alert;
    o_fault_src.cim_viol     = cim_fault_cim_viol;
    o_fault_src.replay_gap   = cim_fault_replay_gap;
    o_fault_src.alert_limit  = cim_fault_alert_limit;
    o_fault_src.alert_tmo    = cim_fault_alert_tmo;
    o_fault_src.tim_copy_par = cim_fault_tim_copy_par;
    o_fault_src.tmo_lp       = refresh_fault_tmo_lp;
    o_fault_src.tmo_quiesce  = refresh_fault_tmo_quiesce;
    o_fault_src.wr_subch     = wr_subch_err;
  end

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_channel: unsupported configuration");
  end
  if (CH_IDX >= CFG.NUM_CH) begin : g_ch_idx_check
    $error("ard_channel: CH_IDX outside the configuration's channels");
  end

`ifndef SYNTHESIS
  // A maintenance acknowledge comes with its command in the scheduler's row slot, the cycle
  // that the requesters (refresh manager, DFI sequencer, alert recovery) drop their request.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|mnt_ack) |-> row_cmd.valid);
  if (CFG.PROTO == PROTO_DDR5) begin : g_ddr5_assert
    // A rank command of the alert recovery or the DFI sequencer names an existing rank with zero
    // bank fields, in either form (rank_cmd_of).
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (cim_mnt_valid && (cim_mnt_cmd.cmd != CMD_ACT) && (cim_mnt_cmd.cmd != CMD_PRE))
                     |-> ((cim_mnt_cmd.bg == '0) && (cim_mnt_cmd.ba == '0) &&
                          (cim_mnt_cmd.rank != '1) && ((NR > 1) || (cim_mnt_cmd.rank == '0))));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     seq_mnt_valid |-> ((seq_mnt_cmd.bg == '0) && (seq_mnt_cmd.ba == '0) &&
                                        (seq_mnt_cmd.rank != '1) &&
                                        ((NR > 1) || (seq_mnt_cmd.rank == '0))));
  end
  // DDR5: while phase 0 is taken by a held second CA word, the scheduler sends no command on
  // phase 0 (its phase-0 input). The monitor's injection may move a command there; the monitor
  // flags it, so the check is on the scheduler's commands, before the injection.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ph0_busy |-> !(row_cmd.valid && (row_cmd.phase == '0)) &&
                                !(col_cmd.valid && (col_cmd.phase == '0)));
`endif

endmodule
