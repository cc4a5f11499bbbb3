// ard_ddr5_pkg: the DDR5 configuration server-ddr5 (one channel of two subchannels), its line
// address and the codec shape of its codewords.
// Function: types, constants and constant functions only; no logic. The DDR4 configurations
// keep cfg_t of ard_pkg unchanged; a DDR5 unit takes one parameter of type ddr5_cfg_t
// (primary fields set by make_ddr5_cfg, derived fields filled by it, checked by ddr5_cfg_ok at
// elaboration). Command encodings and other protocol types of DDR5 live in their own packages.
// A line is one BL16 burst of one subchannel: 64 bytes, two codewords (beats 0-7 and 8-15) of
// the 32-data-pin code shape, each 32 data and 8 check symbols with the line address folded in
// together with the subchannel and the half index (layout: ard_ecc_pkg, DDR5_CW_*).
package ard_ddr5_pkg;
  import ard_pkg::*;
  import ard_ecc_pkg::*;
  import ard_ddr5_cmd_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DDR5_MAX_SUBCH = 2;
  localparam int unsigned DDR5_MAX_RANKS = 2;  // rank field of the line address: one bit
  localparam int unsigned DDR5_BURST_BEATS = 16;  // BL16

  typedef struct packed {
    // primary
    int unsigned NUM_PORTS;       // AXI ports
    int unsigned AXI_DATA_W;      // AXI data width in bits
    int unsigned NUM_SUBCH;       // subchannels of the channel
    int unsigned SUBCH_DQ;        // data pins of one subchannel
    int unsigned SUBCH_CB;        // check pins of one subchannel
    int unsigned DEV_W;           // device width: 4 (x4)
    int unsigned NUM_RANKS;       // ranks
    int unsigned NUM_BG;          // bank groups per rank
    int unsigned BANKS_PER_BG;    // banks per bank group
    int unsigned BURST_BEATS;     // beats of one burst (BL16)
    int unsigned RDQ_DEPTH;       // read queue entries per subchannel
    int unsigned WRQ_DEPTH;       // write queue entries per subchannel
    int unsigned MAX_RD_TXN;      // AXI read transactions outstanding per port
    int unsigned MAX_WR_TXN;      // AXI write transactions outstanding per port
    // derived by make_ddr5_cfg
    int unsigned SUBCH_PINS;      // SUBCH_DQ + SUBCH_CB
    int unsigned NUM_DEV;         // devices of one subchannel (one rank)
    int unsigned BANKS_PER_RANK;  // NUM_BG x BANKS_PER_BG
    int unsigned CW_PER_BURST;    // codewords of one burst: BURST_BEATS / 8
    int unsigned LINE_BYTES;      // bytes of one line: BURST_BEATS x SUBCH_DQ / 8
    int unsigned LINE_W;          // data bits of one line
    int unsigned CW_DATA_W;       // data bits of one codeword (8 beats x SUBCH_DQ)
    int unsigned CW_CODE_N;       // RS code length of one codeword: pins + 4 address symbols
    int unsigned DFI_DATA_W;      // DFI read/write data of one subchannel per controller cycle
    int unsigned PORT_W;          // port index width (at least 1)
    int unsigned RQ_IDX_W;
    int unsigned WQ_IDX_W;
  } ddr5_cfg_t;

  function automatic ddr5_cfg_t make_ddr5_cfg(
      input int unsigned num_ports, input int unsigned axi_data_w, input int unsigned num_subch,
      input int unsigned subch_dq, input int unsigned subch_cb, input int unsigned dev_w,
      input int unsigned num_ranks, input int unsigned num_bg, input int unsigned banks_per_bg,
      input int unsigned burst_beats, input int unsigned rdq_depth, input int unsigned wrq_depth,
      input int unsigned max_rd_txn, input int unsigned max_wr_txn);
    ddr5_cfg_t cfg;
    cfg.NUM_PORTS      = num_ports;
    cfg.AXI_DATA_W     = axi_data_w;
    cfg.NUM_SUBCH      = num_subch;
    cfg.SUBCH_DQ       = subch_dq;
    cfg.SUBCH_CB       = subch_cb;
    cfg.DEV_W          = dev_w;
    cfg.NUM_RANKS      = num_ranks;
    cfg.NUM_BG         = num_bg;
    cfg.BANKS_PER_BG   = banks_per_bg;
    cfg.BURST_BEATS    = burst_beats;
    cfg.RDQ_DEPTH      = rdq_depth;
    cfg.WRQ_DEPTH      = wrq_depth;
    cfg.MAX_RD_TXN     = max_rd_txn;
    cfg.MAX_WR_TXN     = max_wr_txn;
    cfg.SUBCH_PINS     = subch_dq + subch_cb;
    cfg.NUM_DEV        = (dev_w == 0) ? 0 : (subch_dq + subch_cb) / dev_w;
    cfg.BANKS_PER_RANK = num_bg * banks_per_bg;
    cfg.CW_PER_BURST   = burst_beats / BURST_BEATS;
    cfg.LINE_BYTES     = burst_beats * subch_dq / 8;
    cfg.LINE_W         = burst_beats * subch_dq;
    cfg.CW_DATA_W      = BURST_BEATS * subch_dq;
    cfg.CW_CODE_N      = subch_dq + subch_cb + NUM_ADDR_SYM;
    cfg.DFI_DATA_W     = DFI_PHASES * BEATS_PER_PHASE * (subch_dq + subch_cb);
    cfg.PORT_W         = clog2_min1(num_ports);
    cfg.RQ_IDX_W       = clog2_min1(rdq_depth);
    cfg.WQ_IDX_W       = clog2_min1(wrq_depth);
    return cfg;
  endfunction

  // server-ddr5: four 256-bit ports; two 40-bit subchannels (32 data + 8 check pins) of x4
  // devices; two ranks of 32 banks in 8 bank groups; BL16; 32-entry read and write queues per
  // subchannel; 64 reads and 32 writes outstanding per port.
  localparam ddr5_cfg_t CFG_SERVER_DDR5 = make_ddr5_cfg(
      4, 256, 2, 32, 8, 4, 2, 8, 4, DDR5_BURST_BEATS, 32, 32, 64, 32
  );

  // The codeword shape that the codec cells (ard_ecc_enc, ard_ecc_syn, ard_ecc_dec) take as a
  // cfg_t: a channel of the subchannel's 32 data pins and x4 devices, so that LINE_W is one
  // codeword (8 beats x 32 pins) and CODE_N is 44. Only the data-pin and device fields describe
  // the code; the others copy the configuration's figures so that cfg_ok accepts it (the
  // reorder-buffer and exclusive-monitor figures are those of server-rdimm).
  // verilator lint_off UNUSEDSIGNAL
  // (the codec shape reads only the primary fields of the configuration)
  function automatic cfg_t ddr5_cw_cfg(input ddr5_cfg_t cfg);
    return with_port_cfg(
        make_cfg(
            cfg.NUM_PORTS,
            cfg.AXI_DATA_W,
            cfg.SUBCH_DQ,
            cfg.DEV_W,
            cfg.NUM_RANKS,
            cfg.RDQ_DEPTH,
            cfg.WRQ_DEPTH,
            cfg.MAX_RD_TXN,
            cfg.MAX_WR_TXN,
            64
        ),
        16,
        8
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // (the two conversions read the primary fields of the configuration they convert)
  // The cfg_t of server-ddr5's top level, channel modules and shared units (ard_pkg,
  // with_ddr5_cfg): a 64-byte line, the ranks and queue depths of one subchannel, the port
  // figures, the pin, device and DFI data fields of one subchannel, the DDR5 bank organization
  // and one channel per subchannel. The DDR5 units of a channel take ddr5_cfg_t (ddr5_cfg_of).
  function automatic cfg_t ddr5_shared_cfg(input ddr5_cfg_t cfg);
    return with_ch_cfg(
        with_ddr5_cfg(
            with_port_cfg(
                make_cfg(
                    cfg.NUM_PORTS,
                    cfg.AXI_DATA_W,
                    cfg.LINE_BYTES,
                    cfg.DEV_W,
                    cfg.NUM_RANKS,
                    cfg.RDQ_DEPTH,
                    cfg.WRQ_DEPTH,
                    cfg.MAX_RD_TXN,
                    cfg.MAX_WR_TXN,
                    64
                ),
                16,
                8)
        ),
        cfg.NUM_SUBCH
    );
  endfunction

  // The ddr5_cfg_t of the DDR5 units of a channel, from the cfg_t of a DDR5 configuration.
  function automatic ddr5_cfg_t ddr5_cfg_of(input cfg_t cfg);
    return make_ddr5_cfg(
        cfg.NUM_PORTS,
        cfg.AXI_DATA_W,
        cfg.NUM_CH,
        cfg.NUM_DQ,
        NUM_CB,
        cfg.DEV_W,
        cfg.NUM_RANKS,
        cfg.NUM_BG,
        cfg.BANKS_PER_RANK / cfg.NUM_BG,
        DDR5_BURST_BEATS,
        cfg.RDQ_DEPTH,
        cfg.WRQ_DEPTH,
        cfg.MAX_RD_TXN,
        cfg.MAX_WR_TXN
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Checked by every DDR5 unit at elaboration: the configuration is one this design supports.
  function automatic bit ddr5_cfg_ok(input ddr5_cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= (cfg.NUM_PORTS >= 1) && (cfg.NUM_PORTS <= MAX_PORTS);
    ok &= (cfg.AXI_DATA_W == 128) || (cfg.AXI_DATA_W == 256);
    ok &= (cfg.NUM_SUBCH >= 1) && (cfg.NUM_SUBCH <= DDR5_MAX_SUBCH);
    ok &= cfg.SUBCH_DQ == DDR5_CW_NUM_DQ;
    ok &= cfg.SUBCH_CB == NUM_CB;
    ok &= cfg.DEV_W == 4;
    ok &= (cfg.NUM_RANKS == 1) || (cfg.NUM_RANKS == 2);
    ok &= (cfg.NUM_RANKS <= DDR5_MAX_RANKS) && (cfg.NUM_RANKS <= (1 << DDR5_CW_RANK_W));
    ok &= cfg.NUM_BG == (1 << DDR5_CW_BG_W);
    ok &= cfg.BANKS_PER_BG == (1 << DDR5_CW_BA_W);
    ok &= cfg.BURST_BEATS == DDR5_BURST_BEATS;
    ok &= cfg.BURST_BEATS == DDR5_CW_HALVES * BURST_BEATS;
    ok &= (cfg.RDQ_DEPTH >= 4) && (cfg.RDQ_DEPTH <= 64)
        && ((cfg.RDQ_DEPTH & (cfg.RDQ_DEPTH - 1)) == 0);
    ok &= (cfg.WRQ_DEPTH >= 4) && (cfg.WRQ_DEPTH <= 64)
        && ((cfg.WRQ_DEPTH & (cfg.WRQ_DEPTH - 1)) == 0);
    ok &= (cfg.MAX_RD_TXN >= 1) && (cfg.MAX_RD_TXN <= 64);
    ok &= (cfg.MAX_WR_TXN >= 1) && (cfg.MAX_WR_TXN <= 64);
    ok &= (cfg.LINE_W % cfg.AXI_DATA_W) == 0;
    ok &= (cfg.SUBCH_PINS % cfg.DEV_W) == 0;
    ok &= cfg.NUM_DEV <= (1 << DEV_IDX_W);
    ok &= cfg.CW_CODE_N <= MAX_CODE_LEN;
    ok &= ddr5_fold_layout_ok();
    ok &= cfg_ok(ddr5_cw_cfg(cfg));
    ok &= cfg == make_ddr5_cfg(
        cfg.NUM_PORTS,
        cfg.AXI_DATA_W,
        cfg.NUM_SUBCH,
        cfg.SUBCH_DQ,
        cfg.SUBCH_CB,
        cfg.DEV_W,
        cfg.NUM_RANKS,
        cfg.NUM_BG,
        cfg.BANKS_PER_BG,
        cfg.BURST_BEATS,
        cfg.RDQ_DEPTH,
        cfg.WRQ_DEPTH,
        cfg.MAX_RD_TXN,
        cfg.MAX_WR_TXN
    );
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Line address (32 bits), the layout folded into both codewords (ard_ecc_pkg, DDR5_CW_*)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                      half;   // [31] 0 in a line address; codeword index when folded
    logic                      subch;  // [30] subchannel
    logic [DDR5_CW_RANK_W-1:0] rank;   // [29]
    logic [DDR5_CW_BG_W-1:0]   bg;     // [28:26]
    logic [DDR5_CW_BA_W-1:0]   ba;     // [25:24]
    logic [DDR5_CW_ROW_W-1:0]  row;    // [23:7] R16..R0
    logic [DDR5_CW_COL_W-1:0]  col;    // [6:0] C10..C4
  } ddr5_line_addr_t;

  // The struct places every field where the fold layout of ard_ecc_pkg says.
  function automatic bit ddr5_line_addr_ok();
    ddr5_line_addr_t a;
    logic [LINE_ADDR_W-1:0] bits;
    bit ok;
    ok    = $bits(ddr5_line_addr_t) == LINE_ADDR_W;
    a     = '0;
    a.col = '1;
    bits  = a;
    ok &= bits == (((LINE_ADDR_W'(1) << DDR5_CW_COL_W) - 1) << DDR5_CW_COL_LSB);
    a     = '0;
    a.row = '1;
    bits  = a;
    ok &= bits == (((LINE_ADDR_W'(1) << DDR5_CW_ROW_W) - 1) << DDR5_CW_ROW_LSB);
    a     = '0;
    a.ba  = '1;
    bits  = a;
    ok &= bits == (((LINE_ADDR_W'(1) << DDR5_CW_BA_W) - 1) << DDR5_CW_BA_LSB);
    a     = '0;
    a.bg  = '1;
    bits  = a;
    ok &= bits == (((LINE_ADDR_W'(1) << DDR5_CW_BG_W) - 1) << DDR5_CW_BG_LSB);
    a      = '0;
    a.rank = '1;
    bits   = a;
    ok &= bits == (((LINE_ADDR_W'(1) << DDR5_CW_RANK_W) - 1) << DDR5_CW_RANK_LSB);
    a       = '0;
    a.subch = 1'b1;
    bits    = a;
    ok &= bits == (LINE_ADDR_W'(1) << DDR5_CW_SUBCH_BIT);
    a      = '0;
    a.half = 1'b1;
    bits   = a;
    ok &= bits == (LINE_ADDR_W'(1) << DDR5_CW_HALF_BIT);
    return ok;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address map of server-ddr5 (ard_port_amap_ddr5)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DDR5_AMAP_SEL_BITS = 30;  // line-address bits [29:0] by selector
  localparam int unsigned DDR5_AMAP_SEL_W = 6;  // selector: AXI address bit; 40 or more gives 0
  localparam int unsigned DDR5_AMAP_HASH_W = 32;  // line-index bits of the subchannel hash
  localparam int unsigned DDR5_AMAP_WIN_W = 20;  // window bounds: AXI address bits [39:20]
  localparam logic [DDR5_AMAP_SEL_W-1:0] DDR5_AMAP_SEL_ZERO = DDR5_AMAP_SEL_W'(63);

  // Register fields of the map. Line-address bit i (0..29: column, row, bank, bank group,
  // rank) takes AXI address bit sel[i]. The subchannel bit [30] takes AXI address bit
  // subch_sel, XOR the parity of (line index AND subch_xor_mask), the line index being the AXI
  // address divided by the line size. Then bg[b] ^= ^(row & bg_xor_mask[b]), ba and rank
  // likewise, with row the selected row field. Bit 31 (half) is 0. Mapped window:
  // win_base <= AXI address[39:20] <= win_limit; outside it the line is unmapped (DECERR).
  typedef struct packed {
    logic [DDR5_AMAP_SEL_BITS-1:0][DDR5_AMAP_SEL_W-1:0] sel;
    logic [DDR5_AMAP_SEL_W-1:0]                         subch_sel;
    logic [DDR5_AMAP_HASH_W-1:0]                        subch_xor_mask;
    logic [DDR5_CW_BG_W-1:0][DDR5_CW_ROW_W-1:0]         bg_xor_mask;
    logic [DDR5_CW_BA_W-1:0][DDR5_CW_ROW_W-1:0]         ba_xor_mask;
    logic [DDR5_CW_RANK_W-1:0][DDR5_CW_ROW_W-1:0]       rank_xor_mask;
    logic [DDR5_AMAP_WIN_W-1:0]                         win_base;
    logic [DDR5_AMAP_WIN_W-1:0]                         win_limit;
  } ddr5_amap_cfg_t;

  // Row-bit masks of the default bank hashing: the odd row bits, the even row bits, and the
  // row bits R0, R1, R4, R5, .. (bit pairs two apart). Linearly independent, so that the row
  // offsets of different streams reach all eight bank groups.
  localparam logic [DDR5_CW_ROW_W-1:0] DDR5_AMAP_ROW_ODD = 17'h0AAAA;
  localparam logic [DDR5_CW_ROW_W-1:0] DDR5_AMAP_ROW_EVEN = 17'h15555;
  localparam logic [DDR5_CW_ROW_W-1:0] DDR5_AMAP_ROW_PAIRS = 17'h13333;

  // Reset value of the map: the subchannel is line-index bit 0 (sequential lines alternate
  // subchannels, no subchannel hashing), then from line-index bit 1 upward bank group, column
  // C10..C4, bank, rank and row R16..R0; BG0 ^= odd row bits, BG1 ^= even row bits, BG2 ^=
  // row bits R0, R1, R4, R5, ..; BA0 ^= even row bits, BA1 ^= odd row bits; no rank hashing.
  // Consecutive lines of a subchannel visit the bank groups in turn, and streams whose
  // addresses differ in row bits only use different banks and bank groups at the same offset.
  // The window covers the mapped bits from address 0. With one rank the rank bit selects
  // nothing (0) and the row follows the bank.
  // verilator lint_off UNUSEDSIGNAL
  // (the default depends on the line size and the ranks of the configuration only)
  function automatic ddr5_amap_cfg_t ddr5_amap_default(input ddr5_cfg_t cfg);
    ddr5_amap_cfg_t c;
    int unsigned bit_pos;
    c         = '0;
    bit_pos   = $clog2(cfg.LINE_BYTES);
    for (int i = 0; i < DDR5_AMAP_SEL_BITS; i++) begin
      c.sel[i] = DDR5_AMAP_SEL_ZERO;
    end
    c.subch_sel = DDR5_AMAP_SEL_W'(bit_pos);
    bit_pos++;
    for (int i = 0; i < DDR5_CW_BG_W; i++) begin
      c.sel[DDR5_CW_BG_LSB+i] = DDR5_AMAP_SEL_W'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < DDR5_CW_COL_W; i++) begin
      c.sel[DDR5_CW_COL_LSB+i] = DDR5_AMAP_SEL_W'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < DDR5_CW_BA_W; i++) begin
      c.sel[DDR5_CW_BA_LSB+i] = DDR5_AMAP_SEL_W'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < $clog2(cfg.NUM_RANKS); i++) begin
      c.sel[DDR5_CW_RANK_LSB+i] = DDR5_AMAP_SEL_W'(bit_pos);
      bit_pos++;
    end
    for (int i = 0; i < DDR5_CW_ROW_W; i++) begin
      c.sel[DDR5_CW_ROW_LSB+i] = DDR5_AMAP_SEL_W'(bit_pos);
      bit_pos++;
    end
    c.bg_xor_mask[0] = DDR5_AMAP_ROW_ODD;
    c.bg_xor_mask[1] = DDR5_AMAP_ROW_EVEN;
    c.bg_xor_mask[2] = DDR5_AMAP_ROW_PAIRS;
    c.ba_xor_mask[0] = DDR5_AMAP_ROW_EVEN;
    c.ba_xor_mask[1] = DDR5_AMAP_ROW_ODD;
    c.win_base  = '0;
    c.win_limit = DDR5_AMAP_WIN_W'((64'd1 << (bit_pos - 20)) - 1);
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // server-ddr5 as one cfg_t: the parameter of ard_ddrc_server_ddr5, ard_ddrc and ard_channel.
  localparam cfg_t CFG_SERVER_DDR5_CTRL = ddr5_shared_cfg(CFG_SERVER_DDR5);

  // ---------------------------------------------------------------------------------------------
  // Controller line address of server-ddr5 and its conversions
  // ---------------------------------------------------------------------------------------------
  // The ports convert the mapped DDR5 line address (ddr5_line_addr_t, the fold layout) into the
  // controller line address that the arbiter, the queues, the scheduler, the buffers and the
  // error log carry (line_addr_t of ard_pkg, 32 bits):
  //   [31] subchannel (CH_SEL_BIT), [30:25] global bank index {rank, bg[2:0], ba[1:0]},
  //   [24] 0, [23:7] row R16..R0, [6:0] column C10..C4.
  // So gbank_of, the row and the column of line_addr_t read a DDR5 line as they read a DDR4
  // one; the rank and bg fields of line_addr_t are then bits of the global bank index (use
  // gb_rank and gb_group of ard_pkg). The codec stages convert back (d5_fold_addr).
  // verilator lint_off UNUSEDSIGNAL
  // (the half index is not part of a controller line address)
  function automatic line_addr_t d5_ctrl_addr(input ddr5_line_addr_t a);
    return {a.subch, a.rank, a.bg, a.ba, 1'b0, a.row, a.col};
  endfunction
  // verilator lint_on UNUSEDSIGNAL
  // The fold layout of a controller line address, with codeword index half (0 for the line).
  function automatic ddr5_line_addr_t d5_fold_addr(input line_addr_t c, input logic half);
    logic [LINE_ADDR_W-1:0] b;
    ddr5_line_addr_t a;
    b       = c;
    a.half  = half;
    a.subch = b[CH_SEL_BIT];
    a.rank  = b[30];
    a.bg    = b[29:27];
    a.ba    = b[26:25];
    a.row   = b[23:7];
    a.col   = b[6:0];
    return a;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Controller commands of a DDR5 channel and their DDR5 form
  // ---------------------------------------------------------------------------------------------
  // Inside a server-ddr5 channel the scheduler, the refresh manager, the DFI sequencer and the
  // recovery speak the controller's row_cmd_t and col_cmd_t (ard_pkg). At DDR5 a command names
  // its bank by the global bank index held across the fields {rank, bg, ba} (6 bits: rank in
  // the top bit, then bg[2:0], ba[1:0]); a rank command (REF, PREA, MRS) names bank 0 of its
  // rank (rank_gb). Kinds: ACT -> ACT, PRE -> PREpb, PREA -> PREab, REF -> REFab, MRS -> MRW
  // (row[7:0] OP, row[15:8] MRA, row[16] CW, as d5_row_cmd_t carries them), RD/RDA/WR/WRA ->
  // the same; every other kind (ZQCS, ZQCL, PDE, PDX, SRE, SRX) has no DDR5 form in this
  // release and becomes an invalid (deselect) command: a DDR5 channel never issues them.
  // verilator lint_off UNUSEDSIGNAL
  // (a command conversion reads the fields that the DDR5 form carries: a column command's
  // queue index is not sent)
  function automatic d5_row_cmd_t d5_row_of(input row_cmd_t c);
    d5_row_cmd_t d;
    logic [GBANK_W-1:0] gb;
    gb      = {c.rank, c.bg, c.ba};
    d       = '0;
    d.phase = c.phase;
    d.rank  = D5_RANK_W'(gb[5]);
    d.bg    = gb[4:2];
    d.ba    = gb[1:0];
    d.row   = D5_ROW_W'(c.row);
    d.valid = c.valid;
    unique case (c.cmd)
      CMD_ACT:  d.cmd = D5_ACT;
      CMD_PRE:  d.cmd = D5_PREPB;
      CMD_PREA: d.cmd = D5_PREAB;
      CMD_REF:  d.cmd = D5_REFAB;
      CMD_MRS:  d.cmd = D5_MRW;
      default: begin
        d.cmd   = D5_NOP;
        d.valid = 1'b0;
      end
    endcase
    return d;
  endfunction
  function automatic d5_col_cmd_t d5_col_of(input col_cmd_t c);
    d5_col_cmd_t d;
    logic [GBANK_W-1:0] gb;
    gb      = gbank_of(c.addr);
    d       = '0;
    d.phase = c.phase;
    d.rank  = D5_RANK_W'(gb[5]);
    d.bg    = gb[4:2];
    d.ba    = gb[1:0];
    d.col   = c.addr.col;
    d.valid = c.valid;
    unique case (c.cmd)
      CMD_RD:  d.cmd = D5_RD;
      CMD_RDA: d.cmd = D5_RDA;
      CMD_WR:  d.cmd = D5_WR;
      CMD_WRA: d.cmd = D5_WRA;
      default: begin
        d.cmd   = D5_NOP;
        d.valid = 1'b0;
      end
    endcase
    return d;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Subchannel (channel index of the shared units) of a DDR5 line address.
  function automatic logic ddr5_subch_of(input logic [LINE_ADDR_W-1:0] line);
    return line[DDR5_CW_SUBCH_BIT];
  endfunction

endpackage
