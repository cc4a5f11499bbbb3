// tb_xcheck_ard_arb: start-from-X check of the automotive-x8 ard_arb netlist (the routed netlist
// of make pnr UNIT=ard_arb, or its synthesized netlist through XCHECK_NETLIST) in Icarus Verilog,
// the unit-level step of tb_xcheck.
// Function: every flop of the netlist (ASAP7 cell models) starts at X. The bench holds i_rst_n
// low for RESET_CYCLES cycles of i_clk with every valid, done and retire input at 0 (no port
// request, empty queues, no maintenance write), both queues able to allocate, and every data
// input (addresses, parity, slots, QoS, exclusive fields, write data, retire indices) at X as
// the unreset storage feeding them is at the top level (+XCHECK_DATA_ZERO: at 0). It releases
// the reset and checks at each falling edge of i_clk, from the first cycle after the release
// for +CYCLES=<n> cycles (default 2000), that every control output is 0 or 1: the request
// readies, the exclusive monitor's answer valids and events, the maintenance-write ready and
// drop, the write-done and snoop valids, the queue insert and merge valids, the supersede
// valid, the write-queue hold and forward-pending vectors, the write-buffer operation and
// forwarding valids and the forwarding event. The exclusive answer (OKAY or EXOKAY) and the
// insert, operation and forwarding fields, meaningful only with their valid bits, are counted
// and printed, not checked.
// +XCHECK_NO_RESET keeps i_rst_n high from time 0: the control run, which must report X.
// Result: one line 'TEST PASSED' or 'TEST FAILED'.
`timescale 1ps / 1ps

module tb_xcheck_ard_arb;

  // Port widths of ard_arb at automotive-x8 (flattened structures of the netlist)
  localparam integer NP = 2;  // AXI ports
  localparam integer QOS_CFG_W = 105;  // qos_cfg_t
  localparam integer LA_W = 32;  // line_addr_t
  localparam integer LA_PAR_W = 4;
  localparam integer SLOT_W = 4;
  localparam integer QOS_W = 4;
  localparam integer EXCL_W = 33;  // excl_req_t
  localparam integer LINE_W = 256;
  localparam integer LINE_BYTES = LINE_W / 8;
  localparam integer RQD = 8;  // read queue entries
  localparam integer WQD = 8;  // write queue entries
  localparam integer IDX_W = 3;
  localparam integer CLK_HALF_PS = 1250;  // 400 MHz
  localparam integer RESET_CYCLES = 16;
  localparam integer NUM_CTRL = 19;
  localparam integer NUM_DATA = 1;
  localparam integer XBITS_W = LINE_W;
  localparam integer SETTLE_CYCLES = 0;

  reg rst_n;
  reg dx;  // value of the data inputs: X (default) or 0 (+XCHECK_DATA_ZERO)

  `include "tb_xcheck_loop.svh"

  // Control outputs
  wire [         NP-1:0] rd_ready;
  wire [         NP-1:0] wr_ready;
  wire [         NP-1:0] excl_resp_valid;
  wire                   excl_pass;
  wire                   excl_fail;
  wire                   mw_ready;
  wire                   mw_drop;
  wire                   wr_done;
  wire                   wr_snoop_valid;
  wire                   rq_ins_valid;
  wire                   wq_ins_valid;
  wire                   wq_ins_supersede_valid;
  wire                   wq_merge_valid;
  wire [        WQD-1:0] wq_hold;
  wire [        WQD-1:0] wq_fwd_pending;
  wire                   wb_op_valid;
  wire                   fwd_valid;
  wire                   fwd_event;
  // Data outputs (qualified by the valids above)
  wire                     excl_resp_ok;
  wire [         LA_W-1:0] wr_snoop_addr;
  wire [         LA_W-1:0] rq_ins_addr;
  wire [     LA_PAR_W-1:0] rq_ins_addr_par;
  wire                     rq_ins_port;
  wire [       SLOT_W-1:0] rq_ins_slot;
  wire [        QOS_W-1:0] rq_ins_qos;
  wire [         LA_W-1:0] wq_ins_addr;
  wire [     LA_PAR_W-1:0] wq_ins_addr_par;
  wire                     wq_ins_port;
  wire [        QOS_W-1:0] wq_ins_qos;
  wire                     wq_ins_whole;
  wire [          RQD-1:0] wq_ins_rd_wait;
  wire [          WQD-1:0] wq_ins_wr_wait;
  wire [        IDX_W-1:0] wq_ins_supersede_idx;
  wire [        IDX_W-1:0] wq_merge_idx;
  wire [        IDX_W-1:0] wb_op_idx;
  wire                     wb_op_merge;
  wire [       LINE_W-1:0] wb_op_data;
  wire [   LINE_BYTES-1:0] wb_op_mask;
  wire [   LINE_BYTES-1:0] wb_op_par;
  wire [     LA_PAR_W-1:0] wb_op_addr_par;
  wire                     wb_op_poison;
  wire [        IDX_W-1:0] fwd_idx;
  wire                     fwd_port;
  wire [       SLOT_W-1:0] fwd_slot;

  ard_arb u_dut (
    .i_clk                   (clk),
    .i_rst_n                 (rst_n),
    .i_qos                   ({QOS_CFG_W{1'b0}}),
    // Read line requests
    .i_rd_valid              ({NP{1'b0}}),
    .o_rd_ready              (rd_ready),
    .i_rd_addr               ({NP * LA_W{dx}}),
    .i_rd_addr_par           ({NP * LA_PAR_W{dx}}),
    .i_rd_slot               ({NP * SLOT_W{dx}}),
    .i_rd_qos                ({NP * QOS_W{dx}}),
    .i_rd_excl               ({NP * EXCL_W{dx}}),
    // Write line requests
    .i_wr_valid              ({NP{1'b0}}),
    .o_wr_ready              (wr_ready),
    .i_wr_addr               ({NP * LA_W{dx}}),
    .i_wr_addr_par           ({NP * LA_PAR_W{dx}}),
    .i_wr_qos                ({NP * QOS_W{dx}}),
    .i_wr_data               ({NP * LINE_W{dx}}),
    .i_wr_mask               ({NP * LINE_BYTES{dx}}),
    .i_wr_par                ({NP * LINE_BYTES{dx}}),
    .i_wr_poison             ({NP{dx}}),
    .i_wr_excl               ({NP * EXCL_W{dx}}),
    // Exclusive monitor
    .o_excl_resp_valid       (excl_resp_valid),
    .o_excl_resp_ok          (excl_resp_ok),
    .o_excl_pass             (excl_pass),
    .o_excl_fail             (excl_fail),
    // Maintenance writes
    .i_mw_valid              (1'b0),
    .o_mw_ready              (mw_ready),
    .i_mw_addr               ({LA_W{dx}}),
    .i_mw_addr_par           ({LA_PAR_W{dx}}),
    .i_mw_data               ({LINE_W{dx}}),
    .i_mw_par                ({LINE_BYTES{dx}}),
    .i_mw_poison             (dx),
    .i_mw_weak               (dx),
    .i_port_hold             (1'b0),
    .o_mw_drop               (mw_drop),
    .o_wr_done               (wr_done),
    .o_wr_snoop_valid        (wr_snoop_valid),
    .o_wr_snoop_addr         (wr_snoop_addr),
    // Read queue
    .i_rq_valid              ({RQD{1'b0}}),
    .i_rq_addr               ({RQD * LA_W{dx}}),
    .i_rq_alloc_ok           (1'b1),
    .i_rq_alloc_idx          ({IDX_W{1'b0}}),
    .o_rq_ins_valid          (rq_ins_valid),
    .o_rq_ins_addr           (rq_ins_addr),
    .o_rq_ins_addr_par       (rq_ins_addr_par),
    .o_rq_ins_port           (rq_ins_port),
    .o_rq_ins_slot           (rq_ins_slot),
    .o_rq_ins_qos            (rq_ins_qos),
    .i_rq_retire_valid       (1'b0),
    .i_rq_retire_idx         ({IDX_W{dx}}),
    // Write queue
    .i_wq_valid              ({WQD{1'b0}}),
    .i_wq_addr               ({WQD * LA_W{dx}}),
    .i_wq_issued             ({WQD{1'b0}}),
    .i_wq_youngest           ({WQD{1'b0}}),
    .i_wq_whole              ({WQD{1'b0}}),
    .i_wq_alloc_ok           (1'b1),
    .i_wq_alloc_idx          ({IDX_W{1'b0}}),
    .o_wq_ins_valid          (wq_ins_valid),
    .o_wq_ins_addr           (wq_ins_addr),
    .o_wq_ins_addr_par       (wq_ins_addr_par),
    .o_wq_ins_port           (wq_ins_port),
    .o_wq_ins_qos            (wq_ins_qos),
    .o_wq_ins_whole          (wq_ins_whole),
    .o_wq_ins_rd_wait        (wq_ins_rd_wait),
    .o_wq_ins_wr_wait        (wq_ins_wr_wait),
    .o_wq_ins_supersede_valid(wq_ins_supersede_valid),
    .o_wq_ins_supersede_idx  (wq_ins_supersede_idx),
    .o_wq_merge_valid        (wq_merge_valid),
    .o_wq_merge_idx          (wq_merge_idx),
    .o_wq_hold               (wq_hold),
    .o_wq_fwd_pending        (wq_fwd_pending),
    .i_wq_retire_valid       (1'b0),
    .i_wq_retire_idx         ({IDX_W{dx}}),
    // Write-buffer operations
    .o_wb_op_valid           (wb_op_valid),
    .o_wb_op_idx             (wb_op_idx),
    .o_wb_op_merge           (wb_op_merge),
    .o_wb_op_data            (wb_op_data),
    .o_wb_op_mask            (wb_op_mask),
    .o_wb_op_par             (wb_op_par),
    .o_wb_op_addr_par        (wb_op_addr_par),
    .o_wb_op_poison          (wb_op_poison),
    .i_wb_op_done            (1'b0),
    // Forwarding requests
    .o_fwd_valid             (fwd_valid),
    .o_fwd_idx               (fwd_idx),
    .o_fwd_port              (fwd_port),
    .o_fwd_slot              (fwd_slot),
    .i_fwd_done              (1'b0),
    .o_fwd_event             (fwd_event)
  );

  // -------------------------------------------------------------------------------------------
  // Hooks of the shared reset sequence and check loop (tb_xcheck_loop.svh)
  // -------------------------------------------------------------------------------------------
  task automatic set_resets(input reg level);
    begin
      rst_n = level;
    end
  endtask

  task automatic bench_setup;
    begin
      ctrl_name[0] = "o_rd_ready[0]";
      ctrl_name[1] = "o_rd_ready[1]";
      ctrl_name[2] = "o_wr_ready";
      ctrl_name[3] = "o_excl_resp_valid";
      ctrl_name[4] = "o_excl_pass";
      ctrl_name[5] = "o_excl_fail";
      ctrl_name[6] = "o_mw_ready";
      ctrl_name[7] = "o_mw_drop";
      ctrl_name[8] = "o_wr_done";
      ctrl_name[9] = "o_wr_snoop_valid";
      ctrl_name[10] = "o_rq_ins_valid";
      ctrl_name[11] = "o_wq_ins_valid";
      ctrl_name[12] = "o_wq_ins_supersede_valid";
      ctrl_name[13] = "o_wq_merge_valid";
      ctrl_name[14] = "o_wq_hold";
      ctrl_name[15] = "o_wq_fwd_pending";
      ctrl_name[16] = "o_wb_op_valid";
      ctrl_name[17] = "o_fwd_valid";
      ctrl_name[18] = "o_fwd_event";
      data_name[0] = "data fields";
      dx = $test$plusargs("XCHECK_DATA_ZERO") ? 1'b0 : 1'bx;
    end
  endtask

  task automatic bench_sample;
    begin
      note_ctrl(0, xbits(rd_ready[0], 1));
      note_ctrl(1, xbits(rd_ready[1], 1));
      note_ctrl(2, xbits(wr_ready, NP));
      note_ctrl(3, xbits(excl_resp_valid, NP));
      note_ctrl(4, xbits(excl_pass, 1));
      note_ctrl(5, xbits(excl_fail, 1));
      note_ctrl(6, xbits(mw_ready, 1));
      note_ctrl(7, xbits(mw_drop, 1));
      note_ctrl(8, xbits(wr_done, 1));
      note_ctrl(9, xbits(wr_snoop_valid, 1));
      note_ctrl(10, xbits(rq_ins_valid, 1));
      note_ctrl(11, xbits(wq_ins_valid, 1));
      note_ctrl(12, xbits(wq_ins_supersede_valid, 1));
      note_ctrl(13, xbits(wq_merge_valid, 1));
      note_ctrl(14, xbits(wq_hold, WQD));
      note_ctrl(15, xbits(wq_fwd_pending, WQD));
      note_ctrl(16, xbits(wb_op_valid, 1));
      note_ctrl(17, xbits(fwd_valid, 1));
      note_ctrl(18, xbits(fwd_event, 1));
      note_data(0, xbits(rq_ins_addr, LA_W) + xbits(wq_ins_addr, LA_W) + xbits(wb_op_data, LINE_W
                ) + xbits(wb_op_mask, LINE_BYTES) + xbits(wq_ins_rd_wait, RQD) + xbits(
                wq_ins_wr_wait, WQD) + xbits(fwd_idx, IDX_W) + xbits(wb_op_idx, IDX_W) + xbits(
                excl_resp_ok, 1));
    end
  endtask

  task automatic bench_cycle(input integer n);
    begin
    end
  endtask

  task automatic bench_report;
    begin
    end
  endtask

endmodule
