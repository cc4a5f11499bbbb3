// ard_scrub: patrol scrub, demand-scrub write-back and ECC initialization fill.
// Function: the patrol walks the programmed range (SCRUB_START, SCRUB_END, SCRUB_RANKS; see
// ard_scrub_walk) one line every SCRUB_INTERVAL cycles, inserting each read into the read
// queue's reserved scrub entries (RD_KIND_SCRUB) after any RMW read of the same cycle. The
// decoder's report of the line decides: CE lines are written back corrected; UE lines are left,
// or written back poisoned when SCRUB_CTRL selects it. With ecc.demand_scrub_en, a corrected
// port read schedules a write-back of the corrected line. Write-backs are weak writes through
// the arbiter's maintenance-write port and yield to any newer write (ard_scrub_wb). A pass
// ends when its last line is read and its write-backs are done: the pass counter counts, and
// IRQ_SCRUB_DONE pulses. ECC_INIT_CTRL starts a fill of the same range with zero lines (the
// encoder folds the address) at one line per arbiter grant, while the arbiter grants no port
// request; done sets SCRUB_INFO[3] and pulses IRQ_ECC_INIT_DONE.
// Quiesce (i_quiesce, the ports' gate): no patrol read is inserted and no fill starts (an
// ECC_INIT_CTRL start waits for the release); write-backs already scheduled are written, and
// o_busy holds the quiesce drain until they and a running fill have reached the write queue:
// every granted maintenance write is counted in flight until the arbiter's decide stage
// reports it inserted, merged or dropped (write completions are in grant order, so the count
// follows the port writes granted ahead of it).
// Latency: report to write-back request 2 cycles (report and entry registers).
// Handshakes: read insert o_rd_valid/i_rd_ready (ready = reserved scrub entry free and no RMW
// insert); maintenance write o_mw_valid/i_mw_ready; reports and snoops are taken every cycle.
module ard_scrub
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_scrub_regs_pkg::*;
#(
  parameter cfg_t        CFG    = CFG_SERVER_RDIMM,
  parameter int unsigned WB_N   = 4,
  parameter int unsigned CH_IDX = 0  // channel (subchannel at DDR5) of the walked lines
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_demand_scrub_en,  // ecc.demand_scrub_en
  input  logic [MAX_RANKS-1:0]           i_rank_en,          // dfi.rank_en
  // Quiesce
  input  logic                           i_quiesce,          // level: the ports are gated
  output logic                           o_busy,             // write-back or fill in flight
  // Register write stream and read multiplexer
  input  logic                           i_reg_wr_valid,
  input  reg_addr_t                      i_reg_wr_addr,
  input  reg_data_t                      i_reg_wr_data,
  input  reg_strb_t                      i_reg_wr_strb,
  input  reg_addr_t                      i_ureg_addr,
  output reg_data_t                      o_reg_rdata,
  // Decoder report and corrected line
  // verilator lint_off UNUSEDSIGNAL
  // (the scrub unit uses the class, kind, last flag and address of the report)
  input  dec_report_t                    i_dec_report,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CFG.LINE_W-1:0]          i_dec_data,
  // Patrol read insert into the read queue
  output logic                           o_rd_valid,
  input  logic                           i_rd_ready,
  output line_addr_t                     o_rd_addr,
  output logic [LINE_ADDR_PAR_W-1:0]     o_rd_addr_par,
  // Maintenance writes to the arbiter
  output logic                           o_mw_valid,
  input  logic                           i_mw_ready,
  output line_addr_t                     o_mw_addr,
  output logic [LINE_ADDR_PAR_W-1:0]     o_mw_addr_par,
  output logic [CFG.LINE_W-1:0]          o_mw_data,
  output logic [CFG.LINE_BYTES-1:0]      o_mw_par,
  output logic                           o_mw_poison,
  output logic                           o_mw_weak,
  output logic                           o_port_hold,
  input  logic                           i_mw_drop,          // the arbiter dropped a weak write
  input  logic                           i_wr_done,          // a granted write left the arbiter
  input  logic                           i_port_wr_grant,    // the arbiter granted a port write
  // Write queue and arbiter snoop
  input  logic [CFG.WRQ_DEPTH-1:0]       i_wq_valid,
  input  line_addr_t [CFG.WRQ_DEPTH-1:0] i_wq_addr,
  input  logic                           i_snoop_valid,
  input  line_addr_t                     i_snoop_addr,
  // Interrupts and faults
  output logic                           o_irq_scrub_done,
  output logic                           o_irq_ecc_init_done,
  output logic                           o_fault_scrub_ue
);

  localparam int unsigned CNT_W = 16;
  // Writes in the arbiter's pipeline between grant and decide (at most one per stage; the
  // width leaves room, an assertion checks it).
  localparam int unsigned FLIGHT_W = 4;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("ard_scrub: unsupported configuration");
  end

  function automatic reg_data_t strb_merge(input reg_data_t old, input reg_data_t wdata,
                                           input reg_strb_t strb);
    reg_data_t v;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      v[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return v;
  endfunction

  function automatic logic [CNT_W-1:0] sat_inc(input logic [CNT_W-1:0] v, input logic inc);
    return (inc && (v != '1)) ? v + CNT_W'(1) : v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic [3:0]  ctrl_r;
  logic [31:0] interval_r;
  logic [31:0] pass_time_r;
  line_addr_t  start_r;
  line_addr_t  end_r;
  logic [3:0]  ranks_r;
  // Reset value of SCRUB_END: every bank, row and column of the protocol's controller line
  // address (DDR4: the register map's; DDR5: bank [29:25], row [23:7] and column [6:0] all ones,
  // rank bit 30 and the fixed-zero bit 24 zero).
  localparam reg_data_t SCRUB_END_DDR4 = scrub_reg_reset(REG_SCRUB_END);
  localparam reg_data_t SCRUB_END_DDR5 = 32'h3EFF_FFFF;
  localparam reg_data_t SCRUB_END_RESET = (CFG.PROTO == PROTO_DDR5) ? SCRUB_END_DDR5 :
      SCRUB_END_DDR4;
  logic        wr_ctrl;
  logic        init_start;
  logic        pass_done;
  logic        patrol_en;

  assign wr_ctrl    = i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_CTRL);
  assign patrol_en  = ctrl_r[SCRUB_CTRL_EN_BIT];

  always_ff @(posedge i_clk) begin : p_cfg_regs
    if (!i_rst_n) begin
      ctrl_r     <= '0;
      interval_r <= scrub_reg_reset(REG_SCRUB_INTERVAL);
      pass_time_r <= scrub_reg_reset(REG_SCRUB_PASS_TIME);
      start_r    <= scrub_reg_reset(REG_SCRUB_START);
      end_r      <= line_addr_t'(SCRUB_END_RESET);
      ranks_r    <= 4'(scrub_reg_reset(REG_SCRUB_RANKS));
    end else begin
      if (wr_ctrl) begin
        ctrl_r <= 4'(strb_merge(32'(ctrl_r), i_reg_wr_data, i_reg_wr_strb));
      end else if (pass_done && ctrl_r[SCRUB_CTRL_ONCE_BIT]) begin
        ctrl_r[SCRUB_CTRL_EN_BIT] <= 1'b0;
      end
      if (i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_INTERVAL)) begin
        interval_r <= strb_merge(interval_r, i_reg_wr_data, i_reg_wr_strb);
      end
      if (i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_PASS_TIME)) begin
        pass_time_r <= strb_merge(pass_time_r, i_reg_wr_data, i_reg_wr_strb);
      end
      if (i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_START)) begin
        start_r <= line_addr_t'(strb_merge(start_r, i_reg_wr_data, i_reg_wr_strb) & 32'h7FFF_FFFF);
      end
      if (i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_END)) begin
        end_r <= line_addr_t'(strb_merge(end_r, i_reg_wr_data, i_reg_wr_strb) & 32'h7FFF_FFFF);
      end
      if (i_reg_wr_valid && (i_reg_wr_addr == REG_SCRUB_RANKS)) begin
        ranks_r <= 4'(strb_merge(32'(ranks_r), i_reg_wr_data, i_reg_wr_strb));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reports (registered): final reports of scrub reads, corrected port reads
  // ---------------------------------------------------------------------------------------------
  logic                  rep_scrub_r;     // final report of a scrub read
  logic                  rep_demand_r;    // corrected port read, demand scrub on
  err_class_e            rep_cls_r;
  line_addr_t            rep_addr_r;
  logic [CFG.LINE_W-1:0] rep_data_r;
  logic                  rep_scrub_nxt;
  logic                  rep_demand_nxt;

  assign rep_scrub_nxt  = i_dec_report.valid && (i_dec_report.kind == RD_KIND_SCRUB)
                       && i_dec_report.last;
  assign rep_demand_nxt = i_dec_report.valid && (i_dec_report.kind == RD_KIND_PORT)
                       && (i_dec_report.cls == ERR_CE) && i_demand_scrub_en;

  always_ff @(posedge i_clk) begin : p_rep_ctrl_regs
    if (!i_rst_n) begin
      rep_scrub_r  <= 1'b0;
      rep_demand_r <= 1'b0;
    end else begin
      rep_scrub_r  <= rep_scrub_nxt;
      rep_demand_r <= rep_demand_nxt;
    end
  end

  always_ff @(posedge i_clk) begin : p_rep_data_regs
    if (rep_scrub_nxt || rep_demand_nxt) begin
      rep_cls_r  <= i_dec_report.cls;
      rep_addr_r <= i_dec_report.addr;
      rep_data_r <= i_dec_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Walker, rate, patrol and initialization state
  // ---------------------------------------------------------------------------------------------
  line_addr_t  walk_addr;
  logic        walk_last;
  logic        walk_load;
  logic        walk_next;
  logic        init_busy_r;
  logic        init_run_r;
  logic        init_done_r;
  logic        init_fill;        // a fill line granted
  logic        patrol_loaded_r;  // the walker holds the patrol position
  logic        patrol_run;
  logic        pass_end_r;       // the pass's last read is inserted
  logic        credit;           // the rate allows one more read
  logic        rd_ins;
  logic        patrol_busy;
  logic [MAX_RANKS-1:0] walk_ranks;

  // Ranks walked: the programmed ones that are populated, rank 0 when none is left.
  logic [MAX_RANKS-1:0] ranks_pop;
  assign ranks_pop  = MAX_RANKS'(ranks_r) & i_rank_en & MAX_RANKS'((1 << CFG.NUM_RANKS) - 1);
  assign walk_ranks = (ranks_pop == '0) ? MAX_RANKS'(1) : ranks_pop;

  // A start written during a quiesce waits in init_pend_r for the release.
  logic init_req;
  logic init_pend_r;
  assign init_req   = i_reg_wr_valid && (i_reg_wr_addr == REG_ECC_INIT_CTRL)
                   && i_reg_wr_strb[0] && i_reg_wr_data[0] && !init_busy_r;
  assign init_start = (init_req || init_pend_r) && !i_quiesce;
  assign patrol_run = patrol_en && !init_busy_r && patrol_loaded_r;
  assign init_fill  = init_run_r && i_mw_ready;
  assign walk_load  = init_start || (patrol_en && !init_busy_r && !patrol_loaded_r);
  assign walk_next  = !walk_load && (init_fill || rd_ins);

  assign pass_done  = pass_end_r && !patrol_busy;

  ard_scrub_walk #(
    .CFG   (CFG),
    .CH_IDX(CH_IDX)
  ) u_walk (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_start (start_r),
    .i_end   (end_r),
    .i_ranks (walk_ranks),
    .i_load  (walk_load),
    .i_next  (walk_next),
    .o_addr  (walk_addr),
    .o_last  (walk_last)
  );

  always_ff @(posedge i_clk) begin : p_init_regs
    if (!i_rst_n) begin
      init_busy_r <= 1'b0;
      init_run_r  <= 1'b0;
      init_done_r <= 1'b0;
      init_pend_r <= 1'b0;
    end else begin
      init_pend_r <= (init_req || init_pend_r) && i_quiesce;
      if (init_start) begin
        init_busy_r <= 1'b1;
        init_done_r <= 1'b0;
      end else if (init_fill && walk_last) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
      // The fill runs from the cycle after the walker was loaded.
      init_run_r <= init_start || (init_run_r && !(init_fill && walk_last));
    end
  end

  always_ff @(posedge i_clk) begin : p_patrol_regs
    if (!i_rst_n) begin
      patrol_loaded_r <= 1'b0;
      pass_end_r      <= 1'b0;
    end else begin
      if (init_start || !patrol_en) begin
        patrol_loaded_r <= 1'b0;
      end else if (walk_load) begin
        patrol_loaded_r <= 1'b1;
      end
      if (rd_ins && walk_last) begin
        pass_end_r <= 1'b1;
      end else if (pass_done) begin
        pass_end_r <= 1'b0;
      end
    end
  end

  ard_scrub_rate #(
    .CFG(CFG)
  ) u_rate (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_run       (patrol_run),
    .i_mode_time (ctrl_r[SCRUB_CTRL_PASS_TIME_BIT]),
    .i_interval  (interval_r),
    .i_pass_time (pass_time_r),
    .i_start     (start_r),
    .i_end       (end_r),
    .i_ranks     (walk_ranks),
    .o_credit    (credit),
    .i_take      (rd_ins)
  );

  // ---------------------------------------------------------------------------------------------
  // Write-back entries; allocation: a demand write-back first, else the patrol read's insert
  // ---------------------------------------------------------------------------------------------
  logic                  wb_free_ok;
  logic                  wb_probe_hit;
  logic                  wb_alloc;
  logic                  demand_alloc;
  logic                  demand_skip;
  logic                  wb_mw_valid;
  line_addr_t            wb_mw_addr;
  logic [CFG.LINE_W-1:0] wb_mw_data;
  logic                  wb_mw_poison;
  logic                  wb_sent;
  logic                  wb_dropped;
  logic                  rep_write;
  logic                  wb_busy;

  assign demand_alloc = rep_demand_r && wb_free_ok;
  assign demand_skip  = rep_demand_r && !wb_free_ok;
  assign o_rd_valid   = patrol_run && credit && !pass_end_r && wb_free_ok && !wb_probe_hit
                     && !rep_demand_r && !i_quiesce;
  assign o_rd_addr     = walk_addr;
  assign o_rd_addr_par = line_addr_par(walk_addr);
  assign rd_ins        = o_rd_valid && i_rd_ready;
  assign wb_alloc      = demand_alloc || rd_ins;
  assign rep_write     = (rep_cls_r == ERR_CE)
                      || ((rep_cls_r == ERR_UE) && ctrl_r[SCRUB_CTRL_POISON_BIT]);

  ard_scrub_wb #(
    .CFG  (CFG),
    .WB_N (WB_N)
  ) u_wb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_free_ok      (wb_free_ok),
    .i_alloc_valid  (wb_alloc),
    .i_alloc_patrol (!demand_alloc),
    .i_alloc_addr   (demand_alloc ? rep_addr_r : walk_addr),
    .i_alloc_data   (rep_data_r),
    .i_probe_addr   (walk_addr),
    .o_probe_hit    (wb_probe_hit),
    .o_patrol_busy  (patrol_busy),
    .o_busy         (wb_busy),
    .i_rep_valid    (rep_scrub_r),
    .i_rep_addr     (rep_addr_r),
    .i_rep_write    (rep_write),
    .i_rep_poison   (rep_cls_r == ERR_UE),
    .i_rep_data     (rep_data_r),
    .i_wq_valid     (i_wq_valid),
    .i_wq_addr      (i_wq_addr),
    .i_snoop_valid  (i_snoop_valid),
    .i_snoop_addr   (i_snoop_addr),
    .o_mw_valid     (wb_mw_valid),
    .i_mw_ready     (i_mw_ready && !init_run_r),
    .o_mw_addr      (wb_mw_addr),
    .o_mw_data      (wb_mw_data),
    .o_mw_poison    (wb_mw_poison),
    .o_sent         (wb_sent),
    .o_dropped      (wb_dropped)
  );

  // Maintenance-write port: the fill while it runs, else the write-backs.
  always_comb begin : p_mw
    o_mw_valid  = init_run_r || wb_mw_valid;
    o_mw_addr   = init_run_r ? walk_addr : wb_mw_addr;
    o_mw_data   = init_run_r ? '0 : wb_mw_data;
    o_mw_poison = !init_run_r && wb_mw_poison;
    o_mw_weak   = !init_run_r;
    o_port_hold = init_busy_r;
    o_mw_addr_par = line_addr_par(o_mw_addr);
    for (int b = 0; b < CFG.LINE_BYTES; b++) begin
      o_mw_par[b] = ^o_mw_data[8*b+:8];
    end
  end

  // Busy for the quiesce drain: an entry in use, a running fill, or a maintenance write granted
  // and not yet through the arbiter's decide stage, where it is inserted into or merged with
  // the write queue (the drain then sees the queue entry) or dropped. i_wr_done is the
  // arbiter's one completion of a granted write, whatever its fate, so a new drop reason in
  // the arbiter cannot leave a write counted here.
  // The arbiter completes writes in grant order, one per cycle at most, so wr_flight_r counts
  // every write granted and not yet completed, port writes included, and mw_pos_r the position
  // of the youngest maintenance write in that order (0: none in flight): it is through the
  // decide stage when the completions have reached it, and the older ones are through with it.
  // Registered, and held for the cycle after the completion, in which the queue entry appears.
  logic                wr_grant;
  logic                wr_done;
  logic [FLIGHT_W-1:0] wr_flight_r;
  logic [FLIGHT_W-1:0] wr_flight_nxt;
  logic [FLIGHT_W-1:0] mw_pos_r;
  logic [FLIGHT_W-1:0] mw_pos_nxt;
  logic                busy_r;

  assign wr_grant = (o_mw_valid && i_mw_ready) || i_port_wr_grant;
  assign wr_done  = i_wr_done;

  always_comb begin : c_flight
    wr_flight_nxt = wr_flight_r + FLIGHT_W'(wr_grant) - FLIGHT_W'(wr_done);
    if (o_mw_valid && i_mw_ready) begin
      mw_pos_nxt = wr_flight_nxt;
    end else if ((mw_pos_r != '0) && wr_done) begin
      mw_pos_nxt = mw_pos_r - 1'b1;
    end else begin
      mw_pos_nxt = mw_pos_r;
    end
  end

  always_ff @(posedge i_clk) begin : p_busy_regs
    if (!i_rst_n) begin
      wr_flight_r <= '0;
      mw_pos_r    <= '0;
      busy_r      <= 1'b0;
    end else begin
      wr_flight_r <= wr_flight_nxt;
      mw_pos_r    <= mw_pos_nxt;
      busy_r      <= wb_busy || init_busy_r || (mw_pos_r != '0) || (mw_pos_nxt != '0);
    end
  end

  assign o_busy = busy_r;

  // ---------------------------------------------------------------------------------------------
  // Counters, interrupts, faults
  // ---------------------------------------------------------------------------------------------
  logic [31:0]      passes_r;
  logic [CNT_W-1:0] wb_sent_r;
  logic [CNT_W-1:0] wb_drop_r;
  logic [CNT_W-1:0] ce_cnt_r;
  logic [CNT_W-1:0] ue_cnt_r;
  logic [CNT_W-1:0] dem_cnt_r;
  logic [CNT_W-1:0] dem_skip_r;
  logic             irq_pass_r;
  logic             irq_init_r;
  logic             fault_ue_r;

  always_ff @(posedge i_clk) begin : p_cnt_regs
    if (!i_rst_n) begin
      passes_r   <= '0;
      wb_sent_r  <= '0;
      wb_drop_r  <= '0;
      ce_cnt_r   <= '0;
      ue_cnt_r   <= '0;
      dem_cnt_r  <= '0;
      dem_skip_r <= '0;
      irq_pass_r <= 1'b0;
      irq_init_r <= 1'b0;
      fault_ue_r <= 1'b0;
    end else begin
      passes_r   <= passes_r + 32'(pass_done);
      wb_sent_r  <= sat_inc(wb_sent_r, wb_sent);
      wb_drop_r  <= sat_inc(wb_drop_r, wb_dropped || i_mw_drop);
      ce_cnt_r   <= sat_inc(ce_cnt_r, rep_scrub_r && (rep_cls_r == ERR_CE));
      ue_cnt_r   <= sat_inc(ue_cnt_r, rep_scrub_r && (rep_cls_r == ERR_UE));
      dem_cnt_r  <= sat_inc(dem_cnt_r, demand_alloc);
      dem_skip_r <= sat_inc(dem_skip_r, demand_skip);
      irq_pass_r <= pass_done;
      irq_init_r <= init_fill && walk_last;
      fault_ue_r <= rep_scrub_r && (rep_cls_r == ERR_UE);
    end
  end

  assign o_irq_scrub_done    = irq_pass_r;
  assign o_irq_ecc_init_done = irq_init_r;
  assign o_fault_scrub_ue    = fault_ue_r;

  // ---------------------------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_rdata
    o_reg_rdata = '0;
    case (i_ureg_addr)
      REG_SCRUB_CTRL:     o_reg_rdata = 32'(ctrl_r);
      REG_SCRUB_INTERVAL: o_reg_rdata = interval_r;
      REG_SCRUB_PASS_TIME: o_reg_rdata = pass_time_r;
      REG_SCRUB_STATUS:   o_reg_rdata = passes_r;
      REG_SCRUB_START:    o_reg_rdata = start_r;
      REG_SCRUB_END:      o_reg_rdata = end_r;
      REG_SCRUB_RANKS:    o_reg_rdata = 32'(ranks_r);
      REG_SCRUB_INFO: begin
        o_reg_rdata[0] = patrol_run;
        o_reg_rdata[1] = pass_end_r;
        o_reg_rdata[2] = init_busy_r;
        o_reg_rdata[3] = init_done_r;
        o_reg_rdata[4] = patrol_busy;
        o_reg_rdata[5] = !wb_free_ok;
      end
      REG_SCRUB_CUR:        o_reg_rdata = walk_addr;
      REG_SCRUB_WB_CNT:     o_reg_rdata = {wb_drop_r, wb_sent_r};
      REG_SCRUB_ERR_CNT:    o_reg_rdata = {ue_cnt_r, ce_cnt_r};
      REG_SCRUB_DEMAND_CNT: o_reg_rdata = {dem_skip_r, dem_cnt_r};
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && !i_rd_ready && !init_start) |=> $stable(
      o_rd_addr
  ));
  a_fill_strong :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   init_run_r |-> (o_mw_valid && !o_mw_weak));
  a_hold_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_run_r |-> o_port_hold);
  // Under a quiesce no patrol read enters the read queue and no fill starts.
  a_quiesce_no_patrol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |-> !o_rd_valid);
  a_quiesce_no_fill_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |-> !init_start);
  // The in-flight count never underflows or overflows (a completion without a grant, or more
  // writes in flight than the arbiter has stages, means a port is missing from the count).
  a_flight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done |-> (wr_flight_r != '0));
  a_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_flight_r <= FLIGHT_W'(8));
  a_one_write_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_mw_valid && i_mw_ready && i_port_wr_grant));
  a_mw_pos_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mw_pos_r <= wr_flight_r);
  // A write-back is never granted while the scrub unit reports idle to the drain.
  a_busy_covers_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mw_valid && i_mw_ready) |=> o_busy);
`endif

endmodule
