// ard_pkg: shared widths, the named configurations, DRAM command encodings, line-address fields
// and error classes of the Arbor-DDRC memory controller.
// Function: types and constants only; no logic.
// Every module takes one parameter `CFG` of type cfg_t; widths that differ between the shipped
// configurations are fields of cfg_t (derived fields are filled by make_cfg and checked by
// cfg_ok at elaboration). Widths that are the same in every configuration are localparams here.
package ard_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed widths (the same in every configuration)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W = 16;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ADDR_PAR_W = AXI_ADDR_W / 8;  // one even-parity bit per byte
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;

  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned MAX_CH = 2;  // channels (subchannels of server-ddr5)
  localparam int unsigned MAX_RANKS = 4;
  localparam int unsigned MAX_EXCL_ENTRIES = 32;  // exclusive-monitor entries
  localparam int unsigned MAX_SEC_REGIONS = 8;  // secure regions (register map room)

  // DRAM protocol of a configuration (cfg_t.PROTO).
  localparam int unsigned PROTO_DDR4 = 0;
  localparam int unsigned PROTO_DDR5 = 1;
  // Channel-select bit of the controller line address: the subchannel of a server-ddr5 line
  // (always 0 in the DDR4 configurations, where the bit is the reserved bit of the layout).
  localparam int unsigned CH_SEL_BIT = 31;

  // Line address: the DRAM coordinates of one BL8 burst, as sent on the CA pins.
  localparam int unsigned LINE_ADDR_W = 32;
  localparam int unsigned LINE_ADDR_PAR_W = LINE_ADDR_W / 8;  // one even-parity bit per byte
  localparam int unsigned COL_W = 7;  // column bits C9..C3 (C2..C0 are zero for BL8)
  localparam int unsigned ROW_W = 18;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BG_W = 2;
  localparam int unsigned RANK_W = 2;
  localparam int unsigned NUM_BG = 4;
  localparam int unsigned NUM_BA = 4;
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;  // 16
  localparam int unsigned RBANK_W = BG_W + BA_W;  // bank index inside a rank
  localparam int unsigned GBANK_W = RANK_W + RBANK_W;  // bank index over all ranks

  localparam int unsigned NUM_CB = 8;  // check pins CB0..CB7
  localparam int unsigned BURST_BEATS = 8;  // BL8
  localparam int unsigned CRC_BEATS = 10;  // BL8 plus two write-CRC beats
  localparam int unsigned DFI_PHASES = 4;  // DFI 1:4
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned BEATS_PER_PHASE = BURST_BEATS / DFI_PHASES;  // 2
  localparam int unsigned DFI_ADDR_W = 18;  // A17..A0; A16/A15/A14 double as RAS_n/CAS_n/WE_n
  localparam int unsigned NUM_ADDR_SYM = 4;  // address symbols A0..A3 folded into the code
  localparam int unsigned NUM_CHECK_SYM = 8;
  localparam int unsigned SYM_W = 8;

  localparam int unsigned TIM_W = 16;  // width of a timing value in nCK
  localparam int unsigned QOS_LVL_W = 4;

  // Write-buffer input operations accepted by ard_wrpath without backpressure (credits held by
  // ard_arb), forwarding requests likewise, and read-return credits held by ard_sched.
  localparam int unsigned WBUF_OP_CREDITS = 4;
  localparam int unsigned FWD_CREDITS = 4;
  localparam int unsigned RD_RET_CREDITS = 16;

  // Maintenance requesters of the scheduler's row-command slot.
  localparam int unsigned NUM_MNT = 3;
  localparam int unsigned MNT_REFRESH = 0;  // ard_refresh: REF, ZQCS, PDE/PDX, SRE/SRX
  localparam int unsigned MNT_DFI_SEQ = 1;  // ard_dfi_seq: MRS, ZQCL during initialization
  localparam int unsigned MNT_RECOVERY = 2;  // ard_cim: PREA of the recovery sequence

  // APB register address width (4 KiB register space).
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    // primary
    int unsigned NUM_PORTS;     // AXI ports
    int unsigned AXI_DATA_W;    // AXI data width in bits
    int unsigned NUM_DQ;        // data pins of the channel
    int unsigned DEV_W;         // device width: 4 (x4) or 8 (x8)
    int unsigned NUM_RANKS;     // ranks
    int unsigned RDQ_DEPTH;     // read queue entries
    int unsigned WRQ_DEPTH;     // write queue entries (= write buffer lines)
    int unsigned MAX_RD_TXN;    // AXI read transactions outstanding per port
    int unsigned MAX_WR_TXN;    // AXI write transactions outstanding per port
    int unsigned ROB_SLOTS;     // reorder-buffer line slots per port
    // derived by make_cfg
    int unsigned PORT_W;        // port index width (at least 1)
    int unsigned AXI_STRB_W;
    int unsigned LINE_BYTES;    // bytes of one line = NUM_DQ (8 beats x NUM_DQ bits / 8)
    int unsigned LINE_W;        // data bits of one line
    int unsigned NUM_PINS;      // NUM_DQ + NUM_CB
    int unsigned NUM_DEV;       // devices on the channel
    int unsigned DFI_DATA_W;    // DFI read/write data: 8 beats x NUM_PINS
    int unsigned CODE_N;        // RS code length: NUM_PINS + 4 address symbols
    int unsigned BEATS_PER_LINE;// AXI beats of one line at full width
    int unsigned OFFS_W;        // byte-offset bits inside a line
    int unsigned RQ_IDX_W;
    int unsigned WQ_IDX_W;
    int unsigned SLOT_W;
    int unsigned RD_TXN_W;
    int unsigned WR_TXN_W;
    int unsigned NUM_GBANKS;    // NUM_RANKS x 16
    // primary, set by with_port_cfg
    int unsigned EXCL_ENTRIES;  // exclusive-monitor entries (arbiter)
    int unsigned SEC_REGIONS;   // secure regions of the port filters
    // primary, set to 1 by make_cfg
    int unsigned NUM_CH;        // channels: one back end (ard_channel) each
    // protocol and bank organization, set by make_cfg (DDR4) or with_ddr5_cfg (DDR5)
    int unsigned PROTO;         // PROTO_DDR4 or PROTO_DDR5
    int unsigned NUM_BG;        // bank groups of one rank (4 DDR4, 8 DDR5)
    int unsigned BANKS_PER_RANK;// banks of one rank (16 DDR4, 32 DDR5)
    int unsigned GB_RANK_LSB;   // global bank index bit where the rank starts (4 DDR4, 5 DDR5)
    int unsigned BURST_CYCLES;  // controller cycles of one line on the data bus (1 BL8, 2 BL16)
  } cfg_t;

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic cfg_t make_cfg(input int unsigned num_ports, input int unsigned axi_data_w,
                                    input int unsigned num_dq, input int unsigned dev_w,
                                    input int unsigned num_ranks, input int unsigned rdq_depth,
                                    input int unsigned wrq_depth, input int unsigned max_rd_txn,
                                    input int unsigned max_wr_txn, input int unsigned rob_slots);
    cfg_t cfg;
    cfg.NUM_PORTS      = num_ports;
    cfg.AXI_DATA_W     = axi_data_w;
    cfg.NUM_DQ         = num_dq;
    cfg.DEV_W          = dev_w;
    cfg.NUM_RANKS      = num_ranks;
    cfg.RDQ_DEPTH      = rdq_depth;
    cfg.WRQ_DEPTH      = wrq_depth;
    cfg.MAX_RD_TXN     = max_rd_txn;
    cfg.MAX_WR_TXN     = max_wr_txn;
    cfg.ROB_SLOTS      = rob_slots;
    cfg.PORT_W         = clog2_min1(num_ports);
    cfg.AXI_STRB_W     = axi_data_w / 8;
    cfg.LINE_BYTES     = num_dq;
    cfg.LINE_W         = num_dq * BURST_BEATS;
    cfg.NUM_PINS       = num_dq + NUM_CB;
    cfg.NUM_DEV        = (num_dq + NUM_CB) / dev_w;
    cfg.DFI_DATA_W     = (num_dq + NUM_CB) * BURST_BEATS;
    cfg.CODE_N         = num_dq + NUM_CB + NUM_ADDR_SYM;
    cfg.BEATS_PER_LINE = (num_dq * BURST_BEATS) / axi_data_w;
    cfg.OFFS_W         = $clog2(num_dq);
    cfg.RQ_IDX_W       = clog2_min1(rdq_depth);
    cfg.WQ_IDX_W       = clog2_min1(wrq_depth);
    cfg.SLOT_W         = clog2_min1(rob_slots);
    cfg.RD_TXN_W       = clog2_min1(max_rd_txn);
    cfg.WR_TXN_W       = clog2_min1(max_wr_txn);
    cfg.NUM_GBANKS     = num_ranks * BANKS_PER_RANK;
    cfg.EXCL_ENTRIES   = 0;  // set by with_port_cfg
    cfg.SEC_REGIONS    = 0;
    cfg.NUM_CH         = 1;  // the DDR4 configurations have one channel
    cfg.PROTO          = PROTO_DDR4;
    cfg.NUM_BG         = NUM_BG;
    cfg.BANKS_PER_RANK = BANKS_PER_RANK;
    cfg.GB_RANK_LSB    = RBANK_W;
    cfg.BURST_CYCLES   = 1;
    return cfg;
  endfunction

  // The DDR5 form of a configuration made by make_cfg with num_dq = the line's bytes (64): a
  // subchannel of 32 data and 8 check pins of x4 devices carrying a 64-byte line as one BL16
  // burst over two controller cycles, 8 bank groups of 4 banks per rank. LINE_BYTES, LINE_W,
  // BEATS_PER_LINE and OFFS_W (the line as the ports, arbiter, queues and buffers see it) stay
  // those of the 64-byte line; the pin, device, DFI data and code fields become those of one
  // subchannel and one codeword (CODE_N 44). Global bank index {rank, bg[2:0], ba[1:0]}.
  function automatic cfg_t with_ddr5_cfg(input cfg_t cfg_in);
    cfg_t cfg;
    cfg                = cfg_in;
    cfg.PROTO          = PROTO_DDR5;
    cfg.NUM_DQ         = 32;
    cfg.NUM_PINS       = 32 + NUM_CB;
    cfg.NUM_DEV        = (32 + NUM_CB) / cfg_in.DEV_W;
    cfg.DFI_DATA_W     = (32 + NUM_CB) * BURST_BEATS;  // 8 beats per controller cycle
    cfg.CODE_N         = 32 + NUM_CB + NUM_ADDR_SYM;
    cfg.NUM_BG         = 8;
    cfg.BANKS_PER_RANK = 32;
    cfg.GB_RANK_LSB    = 5;
    cfg.NUM_GBANKS     = cfg_in.NUM_RANKS * 32;
    cfg.BURST_CYCLES   = 2;
    return cfg;
  endfunction

  // Exclusive-monitor entries and secure regions of a configuration made by make_cfg.
  function automatic cfg_t with_port_cfg(input cfg_t cfg_in, input int unsigned excl_entries,
                                         input int unsigned sec_regions);
    cfg_t cfg;
    cfg              = cfg_in;
    cfg.EXCL_ENTRIES = excl_entries;
    cfg.SEC_REGIONS  = sec_regions;
    return cfg;
  endfunction

  // Channels of a configuration made by make_cfg and with_port_cfg (one back end each; two for
  // the subchannels of server-ddr5).
  function automatic cfg_t with_ch_cfg(input cfg_t cfg_in, input int unsigned num_ch);
    cfg_t cfg;
    cfg        = cfg_in;
    cfg.NUM_CH = num_ch;
    return cfg;
  endfunction

  // Checked by every module at elaboration: the configuration is one this design supports.
  function automatic bit cfg_ok(input cfg_t cfg);
    bit   ok;
    cfg_t ref_cfg;
    ok = 1'b1;
    ok &= (cfg.NUM_PORTS >= 1) && (cfg.NUM_PORTS <= MAX_PORTS);
    ok &= (cfg.AXI_DATA_W == 128) || (cfg.AXI_DATA_W == 256);
    ok &= (cfg.NUM_DQ == 32) || (cfg.NUM_DQ == 64);
    ok &= (cfg.DEV_W == 4) || (cfg.DEV_W == 8);
    ok &= (cfg.NUM_RANKS == 1) || (cfg.NUM_RANKS == 2) || (cfg.NUM_RANKS == 4);
    ok &= (cfg.RDQ_DEPTH >= 4) && (cfg.RDQ_DEPTH <= 64) && ((cfg.RDQ_DEPTH & (cfg.RDQ_DEPTH - 1)) == 0);
    ok &= (cfg.WRQ_DEPTH >= 4) && (cfg.WRQ_DEPTH <= 64) && ((cfg.WRQ_DEPTH & (cfg.WRQ_DEPTH - 1)) == 0);
    ok &= (cfg.MAX_RD_TXN >= 1) && (cfg.MAX_RD_TXN <= 64);
    ok &= (cfg.MAX_WR_TXN >= 1) && (cfg.MAX_WR_TXN <= 64);
    ok &= (cfg.ROB_SLOTS >= 4) && ((cfg.ROB_SLOTS & (cfg.ROB_SLOTS - 1)) == 0);
    ok &= (cfg.LINE_W % cfg.AXI_DATA_W) == 0;
    ok &= (cfg.NUM_PINS % cfg.DEV_W) == 0;
    ok &= (cfg.EXCL_ENTRIES >= 1) && (cfg.EXCL_ENTRIES <= MAX_EXCL_ENTRIES);
    ok &= (cfg.SEC_REGIONS >= 1) && (cfg.SEC_REGIONS <= MAX_SEC_REGIONS);
    ok &= (cfg.NUM_CH >= 1) && (cfg.NUM_CH <= MAX_CH);
    ok &= (cfg.PROTO == PROTO_DDR4) || (cfg.PROTO == PROTO_DDR5);
    // The configuration that make_cfg, with_port_cfg (and with_ddr5_cfg at DDR5) and
    // with_ch_cfg make from the primary fields; make_cfg takes the line's bytes at DDR5 (the
    // DDR5 form then sets the pins of one subchannel).
    ref_cfg = with_port_cfg(
        make_cfg(
            cfg.NUM_PORTS,
            cfg.AXI_DATA_W,
            (cfg.PROTO == PROTO_DDR5) ? cfg.LINE_BYTES : cfg.NUM_DQ,
            cfg.DEV_W,
            cfg.NUM_RANKS,
            cfg.RDQ_DEPTH,
            cfg.WRQ_DEPTH,
            cfg.MAX_RD_TXN,
            cfg.MAX_WR_TXN,
            cfg.ROB_SLOTS
        ),
        cfg.EXCL_ENTRIES,
        cfg.SEC_REGIONS
    );
    if (cfg.PROTO == PROTO_DDR5) begin
      // DDR5: x4 devices, one or two ranks (one rank bit of the global bank index)
      ok &= (cfg.DEV_W == 4) && (cfg.NUM_RANKS <= 2) && (cfg.LINE_BYTES == 64);
      ref_cfg = with_ddr5_cfg(ref_cfg);
    end
    ok &= cfg == with_ch_cfg(ref_cfg, cfg.NUM_CH);
    return ok;
  endfunction

  // server-rdimm: four 256-bit ports, 72-bit channel of x4 devices, four ranks, 64-entry queues.
  // Exclusive monitor 16 entries, 8 secure regions.
  localparam cfg_t CFG_SERVER_RDIMM = with_port_cfg(
      make_cfg(4, 256, 64, 4, 4, 64, 64, 64, 32, 64), 16, 8
  );
  // automotive-x8: two 128-bit ports, 40-bit channel of x8 devices, one rank, 8-entry queues.
  // Exclusive monitor 4 entries, 4 secure regions.
  localparam cfg_t CFG_AUTOMOTIVE_X8 = with_port_cfg(
      make_cfg(2, 128, 32, 8, 1, 8, 8, 8, 8, 16), 4, 4
  );

  // ---------------------------------------------------------------------------------------------
  // Line address
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic              rsvd;  // [31] always 0
    logic [RANK_W-1:0] rank;  // [30:29]
    logic [BG_W-1:0]   bg;    // [28:27]
    logic [BA_W-1:0]   ba;    // [26:25]
    logic [ROW_W-1:0]  row;   // [24:7]
    logic [COL_W-1:0]  col;   // [6:0] C9..C3
  } line_addr_t;

  // At server-ddr5 the same 32 bits are the controller line address of a subchannel line:
  // [31] subchannel, [30:25] the global bank index {rank, bg[2:0], ba[1:0]}, [24] 0, [23:7]
  // row R16..R0, [6:0] column C10..C4 (ard_ddr5_pkg, d5_ctrl_addr); the rank and bg fields then
  // hold bits of the global bank index, and gb_rank and gb_group give the rank and group.

  // Global bank index {rank, bg, ba} of a line address.
  // verilator lint_off UNUSEDSIGNAL
  // (the function reads only the bank fields of the address)
  function automatic logic [GBANK_W-1:0] gbank_of(input line_addr_t addr);
    return {addr.rank, addr.bg, addr.ba};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bank organization of a configuration, on the global bank index {rank, bank group, bank}
  // (GBANK_W bits: {rank[1:0], bg[1:0], ba[1:0]} at DDR4, {rank, bg[2:0], ba[1:0]} at DDR5).
  // Units that serve both protocols (queues, scheduler) take the rank and the bank-group
  // index of a bank through these functions, never from the rank or bg field of an address.
  // verilator lint_off UNUSEDSIGNAL
  // (the functions read one field of the configuration and the bits of the index they name)
  // Rank of global bank gb.
  function automatic logic [RANK_W-1:0] gb_rank(input cfg_t cfg, input logic [GBANK_W-1:0] gb);
    return RANK_W'(gb >> cfg.GB_RANK_LSB);
  endfunction
  // Bank-group index over all ranks {rank, bg} of global bank gb (4 bits in both protocols).
  function automatic logic [GBANK_W-BA_W-1:0] gb_group(input logic [GBANK_W-1:0] gb);
    return gb[GBANK_W-1:BA_W];
  endfunction
  // Global bank index of bank 0 of rank r (the bank fields of a rank command).
  function automatic logic [GBANK_W-1:0] rank_gb(input cfg_t cfg, input logic [RANK_W-1:0] r);
    return GBANK_W'(r) << cfg.GB_RANK_LSB;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One even-parity bit per byte (parity bit = XOR of the byte).
  function automatic logic [LINE_ADDR_PAR_W-1:0] line_addr_par(input line_addr_t addr);
    logic [LINE_ADDR_W-1:0] bits;
    logic [LINE_ADDR_PAR_W-1:0] par;
    bits = addr;
    for (int b = 0; b < LINE_ADDR_PAR_W; b++) begin
      par[b] = ^bits[b*8+:8];
    end
    return par;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DRAM commands inside the controller
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CMD_NOP  = 4'd0,
    CMD_ACT  = 4'd1,
    CMD_PRE  = 4'd2,   // one bank
    CMD_PREA = 4'd3,   // all banks of the rank
    CMD_RD   = 4'd4,
    CMD_RDA  = 4'd5,   // read with auto-precharge
    CMD_WR   = 4'd6,
    CMD_WRA  = 4'd7,   // write with auto-precharge
    CMD_REF  = 4'd8,
    CMD_MRS  = 4'd9,   // bg/ba select the mode register, row[17:0] carries the op code
    CMD_ZQCS = 4'd10,
    CMD_ZQCL = 4'd11,
    CMD_PDE  = 4'd12,  // precharge power-down entry (CKE low)
    CMD_PDX  = 4'd13,  // power-down exit (CKE high)
    CMD_SRE  = 4'd14,  // self-refresh entry
    CMD_SRX  = 4'd15   // self-refresh exit
  } cmd_e;

  // Row-slot command: ACT, PRE, PREA or a maintenance command, on one DFI phase.
  typedef struct packed {
    logic              valid;
    cmd_e              cmd;
    logic [PHASE_W-1:0] phase;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;   // ACT: row; MRS: op code A17..A0
  } row_cmd_t;

  // Column-slot command: RD, RDA, WR or WRA, on one DFI phase. qidx is the read- or write-queue
  // entry (the write-buffer line for writes); addr is the whole line address of that entry.
  typedef struct packed {
    logic               valid;
    cmd_e               cmd;
    logic [PHASE_W-1:0] phase;
    logic [5:0]         qidx;   // entry index, upper bits zero in small configurations
    line_addr_t         addr;
  } col_cmd_t;

  function automatic bit is_col_cmd(input cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA) || (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction
  function automatic bit is_rd_cmd(input cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA);
  endfunction
  function automatic bit is_wr_cmd(input cmd_e cmd);
    return (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction

  // Timing-engine answer for one command class: earliest legal DFI phase of the coming cycle.
  typedef struct packed {
    logic               blocked;  // 1: not legal on any phase of the coming cycle
    logic [PHASE_W-1:0] phase;    // earliest legal phase when not blocked
  } phase_ok_t;

  // Rank-level command classes answered by the timing engine.
  typedef enum logic [2:0] {
    RCMD_REF  = 3'd0,
    RCMD_MRS  = 3'd1,
    RCMD_ZQ   = 3'd2,
    RCMD_PREA = 3'd3,
    RCMD_SRE  = 3'd4,
    RCMD_SRX  = 3'd5,
    RCMD_PDE  = 3'd6,
    RCMD_PDX  = 3'd7
  } rank_cmd_e;
  localparam int unsigned NUM_RANK_CMDS = 8;

  // ---------------------------------------------------------------------------------------------
  // Read kinds, responses and error classes
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RD_KIND_PORT  = 2'd0,  // AXI read
    RD_KIND_RMW   = 2'd1,  // old line of a partial write
    RD_KIND_SCRUB = 2'd2   // patrol or demand scrub
  } rd_kind_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [2:0] {
    ERR_NONE   = 3'd0,
    ERR_CE     = 3'd1,  // corrected data error
    ERR_ADDR   = 3'd2,  // located error in an address symbol
    ERR_POISON = 3'd3,  // complemented address reconstructed exactly
    ERR_UE     = 3'd4,  // uncorrectable
    ERR_PEND   = 3'd5   // nonzero syndromes, decode not done (no slow path in this build)
  } err_class_e;

  // ---------------------------------------------------------------------------------------------
  // Decoder, error log and fault collector interfaces
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MAX_MARKS = 2;  // marked devices: two at x4, one at x8
  localparam int unsigned DEV_IDX_W = 5;  // device index (up to 18 devices)
  localparam int unsigned MAX_CODE_LEN = 76;  // RS code positions of the widest configuration
  localparam int unsigned CODE_POS_W = 7;  // code position index
  localparam int unsigned RETRY_W = 4;  // retry number of a read (retry_max is 4 bits)

  // Devices marked failed, as the decoder samples them when a line enters it. Mark k is valid
  // when valid[k]; dev[k] is the device index (pins 4d..4d+3 at x4, 8d..8d+7 at x8 of the bus
  // DQ0..DQn-1, CB0..CB7). At x8 only mark 0 is used.
  typedef struct packed {
    logic [MAX_MARKS-1:0]                valid;
    logic [MAX_MARKS-1:0][DEV_IDX_W-1:0] dev;
  } dev_mark_t;

  // Report of one decoded line, one pulse per line when it leaves the decoder (in DRAM return
  // order), to the error log, the scrub unit and the fault collector.
  typedef struct packed {
    logic                                valid;
    err_class_e                          cls;       // ERR_NONE .. ERR_UE (never ERR_PEND)
    rd_kind_e                            kind;      // port read, RMW read or scrub read
    logic [1:0]                          port;      // port of a port read
    logic [5:0]                          slot;      // reorder slot of a port read
    logic [5:0]                          qidx;      // read-queue entry
    logic [RETRY_W-1:0]                  retry;     // retries of this entry before this decode
    logic                                last;      // no further retry: the entry retires
    line_addr_t                          addr;      // expected line address
    line_addr_t                          addr_rx;   // reconstructed received address (ADDR,
                                                    // POISON); equals addr otherwise
    logic [NUM_CHECK_SYM-1:0][SYM_W-1:0] syndrome;  // [j-1] = S_j, expected address folded
    logic [MAX_CODE_LEN-1:0]             err_pos;   // code positions corrected (CE) or located
    logic [3:0]                          err_num;   // number of set bits of err_pos
    logic [DEV_IDX_W-1:0]                err_dev;   // device of the corrected symbols (CE)
    logic [MAX_MARKS-1:0]                mark_used; // marks applied as erasures
  } dec_report_t;

  // Fault sources of the block, one pulse per occurrence, to the fault collector (ard_safety),
  // which holds status, enable and severity per source.
  typedef struct packed {
    logic ecc_ce;        // corrected line (CE)
    logic ecc_ue;        // uncorrectable line after its retries (SLVERR or poisoned RMW)
    logic ecc_addr;      // address error after its retries
    logic ecc_poison;    // poisoned line read
    logic wbuf_ce;       // write-buffer SEC-DED single-bit corrected
    logic wbuf_ue;       // write-buffer SEC-DED double-bit (line written poisoned)
    logic enc_par;       // parity mismatch at the encoder (line written poisoned)
    logic port_par;      // AXI W or address parity error at a port
    logic rd_valid;      // missing or extra dfi_rddata_valid
    logic dev_mark;      // a device was marked failed
    logic scrub_ue;      // patrol scrub found an uncorrectable line
    logic ca_alert;      // ALERT_n for a CA parity error (recovered)
    logic crc_alert;     // ALERT_n for a write CRC error (recovered)
    logic cim_viol;      // command monitor violation (flagged or blocked)
    logic replay_gap;    // alert window not covered by the command history
    logic alert_limit;   // consecutive alerts beyond the programmed limit
    logic alert_tmo;     // ALERT_n low beyond the programmed timeout
    logic tim_copy_par;  // parity error of the monitor's timing copy
    logic tmo_init;      // dfi_init_complete timeout
    logic tmo_ctrlupd;   // dfi_ctrlupd_ack timeout
    logic tmo_phyupd;    // PHY update held beyond its time
    logic tmo_lp;        // dfi_lp_ack timeout
    logic tmo_quiesce;   // quiesce not reached in time
    logic wdog_port;     // an AXI transaction outstanding beyond the port watchdog limit
    logic wdog_refresh;  // a rank without REF beyond the refresh watchdog limit
    logic wdog_progress; // requests queued and no command for the programmed time
    logic dev_degraded;  // a device mark that leaves no check symbol for detection is in force
    logic sec_deny;      // an access denied by a secure region
    logic wr_subch;      // DDR5: a write's stored line names the other subchannel (not written)
  } fault_src_t;
  localparam int unsigned NUM_FAULT_SRC = $bits(fault_src_t);

  // Exclusive access (AxLOCK) of a line request, from the port to the arbiter's exclusive
  // monitor. A burst that is exclusive by the AXI rules covers an aligned block of at most
  // EXCL_MAX_BYTES; its lines are requested in address order, first to last.
  localparam int unsigned EXCL_MAX_BYTES = 128;
  localparam int unsigned EXCL_OFFS_W = 7;  // AxADDR bits inside the largest exclusive block
  localparam int unsigned EXCL_LEN_W = 4;  // AxLEN of an exclusive burst (at most 16 beats)
  typedef struct packed {
    logic                  excl;   // the line belongs to an exclusive access
    logic                  first;  // first line of that access
    logic                  last;   // last line of that access
    logic [AXI_ID_W-1:0]   id;
    logic [EXCL_OFFS_W-1:0] offs;  // AxADDR[6:0] of the access
    logic [AXI_SIZE_W-1:0] size;   // AxSIZE
    logic [EXCL_LEN_W-1:0] len;    // AxLEN
  } excl_req_t;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } page_policy_e;

endpackage
