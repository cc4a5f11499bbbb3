// dpath5_if: the signals of the DDR5 data-path stages under test (ard_wrpath_wdata_ddr5 and
// ard_rdret_dec_ddr5 with its capture stage), driven and sampled by the unit testbench classes
// (dpath5_tb_pkg). Inputs are driven after the falling edge, outputs sampled a quarter cycle
// later.
interface dpath5_if (
  input logic clk
);
  import ard_pkg::*;
  import ard_csr_pkg::*;
  import ard_ddr5_cmd_pkg::*;

  logic                          rst_n;
  logic                          subch;        // the stages' subchannel index
  // Configuration
  logic [15:0]                   tphy_wrlat;
  logic [15:0]                   trddata_en;
  logic [15:0]                   tphy_rdlat;
  logic                          fold_en;
  logic                          ecc_en;
  inject_cfg_t                   inject;
  logic                          inject_half;
  dev_mark_t                     dev_mark;
  // Column commands of the subchannel with the write-buffer line and the read's tag
  d5_col_cmd_t                   col_cmd;
  logic [4:0]                    col_wq_idx;
  logic [4:0]                    col_rq_idx;
  rd_kind_e                      col_kind;
  logic [31:0]                   col_addr;
  // Write-buffer read port
  logic                          rd_req;
  logic [4:0]                    rd_idx;
  logic [511:0]                  rd_data;
  logic [63:0]                   rd_par;
  logic [31:0]                   rd_addr;
  logic [3:0]                    rd_addr_par;
  logic                          rd_poison;
  logic                          poison_set_valid;
  logic [4:0]                    poison_set_idx;
  // DFI write data
  logic [319:0]                  dfi_wrdata;
  logic [3:0]                    dfi_wrdata_en;
  logic [3:0][1:0]               dfi_wrdata_cs_n;
  logic                          enc_par_err;
  logic                          subch_err;
  logic [3:0]                    wr_beats;
  // DFI read data
  logic [319:0]                  dfi_rddata;
  logic [3:0]                    dfi_rddata_valid;
  // Capture stage output (inside ard_rdret_dec_ddr5)
  logic                          cap_valid;
  // Decoded lines
  logic                          o_valid;
  logic                          i_ready;
  logic [511:0]                  o_data;
  err_class_e                    o_class;
  logic                          o_worse_half;
  err_class_e [1:0]              o_cw_class;
  logic [1:0][31:0]              o_addr_rx;
  logic [1:0][MAX_CODE_LEN-1:0]  o_err_pos;
  logic [1:0][3:0]               o_err_num;
  logic [1:0][DEV_IDX_W-1:0]     o_err_dev;
  logic [1:0][MAX_MARKS-1:0]     o_mark_used;
  logic [1:0][63:0]              o_syndrome;
  logic                          o_verr;
  logic [4:0]                    o_rq_idx;
  rd_kind_e                      o_kind;
  logic [31:0]                   o_addr;
  logic                          credit_return;
  logic                          rd_valid_err;
  logic [3:0]                    rd_beats;
endinterface
