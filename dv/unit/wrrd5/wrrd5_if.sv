// wrrd5_if: the signals of ard_wrpath and ard_rdret at server-ddr5 that the unit testbench
// (wrrd5_tb_pkg) drives and samples, and the internal connections between the two units
// (forwarded lines, RMW old lines) that it observes. Inputs are driven after the falling edge,
// outputs sampled a quarter cycle later.
interface wrrd5_if (
  input logic clk
);
  import ard_pkg::*;
  import ard_csr_pkg::*;

  logic                      rst_n;
  // Settings
  dfi_cfg_t                  dfi;
  ecc_cfg_t                  ecc;
  inject_cfg_t               inject;
  dev_mark_t                 dev_mark;
  // Write-buffer operations and forwarding requests (ard_arb's side)
  logic                      op_valid;
  logic [4:0]                op_idx;
  logic                      op_merge;
  logic [511:0]              op_data;
  logic [63:0]               op_mask;
  logic [63:0]               op_par;
  logic [3:0]                op_addr_par;
  logic                      op_poison;
  logic                      op_done;
  logic                      fwd_valid;
  logic [4:0]                fwd_idx;
  logic [1:0]                fwd_port;
  logic [5:0]                fwd_slot;
  logic                      fwd_done;
  // Between the units
  logic                      fwd_line_valid;
  logic                      fwd_line_ready;
  logic [1:0]                fwd_line_port;
  logic [5:0]                fwd_line_slot;
  logic [511:0]              fwd_line_data;
  logic                      fwd_line_err;
  logic                      rmw_valid;
  logic                      rmw_ready;
  logic [4:0]                rmw_idx;
  logic [511:0]              rmw_data;
  logic                      rmw_ue;
  // Write-queue side
  logic                      whole_set_valid;
  logic [4:0]                whole_set_idx;
  logic                      rmw_done_valid;
  logic [4:0]                rmw_done_idx;
  logic                      retire_valid;
  logic [4:0]                retire_idx;
  // Column commands and the read-queue lookup
  col_cmd_t                  col_cmd;
  logic [4:0]                lookup_idx;
  rd_kind_e                  lookup_kind;
  logic [1:0]                lookup_port;
  logic [5:0]                lookup_slot;
  logic [4:0]                lookup_wq_idx;
  logic [3:0]                lookup_addr_par;
  // DFI data
  logic [319:0]              dfi_wrdata;
  logic [3:0]                dfi_wrdata_en;
  logic [3:0][1:0]           dfi_wrdata_cs_n;
  logic [319:0]              dfi_rddata;
  logic [3:0]                dfi_rddata_valid;
  logic [3:0]                dfi_rddata_en;
  logic [3:0][1:0]           dfi_rddata_cs_n;
  // Read return outputs
  logic [3:0]                rob_wr_valid;
  logic [5:0]                rob_wr_slot;
  logic [511:0]              rob_wr_data;
  logic                      rob_wr_err;
  logic                      rq_retire_valid;
  logic [4:0]                rq_retire_idx;
  logic                      rq_retry_valid;
  logic [4:0]                rq_retry_idx;
  logic                      rd_credit_return;
  logic                      ecc_ce;
  logic                      ecc_ue;
  logic                      ecc_addr;
  logic                      rd_valid_err;
  logic [3:0]                rd_beats;
  dec_report_t               dec_report;
  logic [511:0]              dec_data;
  // Write path events
  logic                      wbuf_ce;
  logic                      wbuf_ue;
  logic                      enc_par_err;
  logic                      subch_err;    // a line of the other subchannel (never here)
  logic                      subch;        // the subchannel index of the pair under test
  logic [3:0]                wr_beats;
endinterface
