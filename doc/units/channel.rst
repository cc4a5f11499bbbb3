=====================================
Channel module (rtl/top/ard_channel)
=====================================

Function
========

``ard_channel`` is the back end of one DRAM channel: everything between the arbiter's queue
inserts and the channel's DFI, and the read data on its way back to the reorder buffers. The
top level ``ard_ddrc`` instantiates it once per channel of the configuration
(``cfg_t.NUM_CH``, set to 1 by ``make_cfg``: both DDR4 configurations have one channel) in the
generate block ``g_ch``; the instance of channel *c* is ``u_ddrc.g_ch[c].u_channel``. At
server-ddr5 (architecture page, "Next release: DDR5 with two subchannels and same-bank
refresh") each subchannel is one channel module.

The module is structural. It holds no register; its only logic is what the top level held
between these units before: the maintenance request vector and its enables, the selection of
the DFI sequencer's MPR read into the column slot in front of the monitor, the RMW-read and
patrol-read selection in front of the read queue, the write-data mask of a WR that the monitor
blocked, CKE and tRFC selection, and the collection of its events and fault sources. It adds no
cycle to any path: each unit's latency and handshakes are those of its own page.

=====================  ======================================================================
instance               unit (its page)
=====================  ======================================================================
``u_rdq``, ``u_wrq``   read and write queues (``doc/units/queues.rst``)
``u_sched``            scheduler (``doc/units/sched.rst``)
``u_timing``           timing engine (``doc/units/timing.rst``); at DDR5 the DDR5 engine
                       behind its adapter (section "DDR5" below)
``u_refresh``          refresh and power manager, quiesce (``doc/units/refresh.rst``)
``u_cim``              command integrity monitor, CA parity, alert recovery
                       (``doc/units/cim.rst``)
``u_dfi_cmd``          DFI command stage (``doc/units/dfi_cmd.rst``); at DDR5 the DDR5
                       stage with its read data enable (section "DDR5" below)
``u_wrpath``           write path: write buffer, RMW merge, encoder, CRC, DFI packing
                       (``doc/units/wrpath.rst``)
``u_rdret``            read return path with the codec (``doc/units/rdret.rst``,
                       ``doc/units/ecc.rst``)
``u_scrub``            patrol and demand scrub, ECC initialization (``doc/units/scrub.rst``)
=====================  ======================================================================

Shared by all channels, at the top level: the port front-ends and the secure-region registers
(``u_port``, ``u_port_regs``), the arbiter with its CAM and exclusive monitor (``u_arb``), the
registers (``u_regs``), the error log with the device marks (``u_errlog``), the DFI sequencer
(``u_dfi_seq``) and the safety supervisor (``u_safety``), and the reset synchronizers.

Reset
=====

``i_rst_n`` is the back-end reset of the top level: the synchronized controller reset, or the
supervisor's soft reset of the fail-safe re-initialization (``doc/units/safety.rst``,
"Fail-safe"). Every unit of the channel is in that reset; the ports, the registers, the error
log and the supervisor are not (the arbiter and the DFI sequencer are, as before).

Interfaces
==========

The port list is grouped by the unit on the other side. Inside the module each port is
connected to a net under the name that the units' connections used at the top level, so that
the instantiations of the units are those of the former top level, line for line.

=====================================  =======================================================
group                                  ports (direction seen from the channel)
=====================================  =======================================================
registers                              in: ``i_cfg`` (all settings), the unit register bus
                                       (``i_reg_wr_*``, ``i_ureg_addr``); out:
                                       ``o_reg_rdata`` (monitor, refresh manager and scrub
                                       unit registers, zero outside their addresses),
                                       ``o_event`` (the channel's counter events: beats, ACT,
                                       PRE, RD, WR, row hits, codec and write-buffer errors;
                                       ``fwd`` and ``port_par_err`` are zero), four interrupt
                                       pulses (``o_irq_alert``, ``o_irq_cim``,
                                       ``o_irq_scrub_done``, ``o_irq_ecc_init_done``)
arbiter to read queue                  out: CAM view (``o_rq_valid``, ``o_rq_addr``), free
                                       entry (``o_rq_alloc_ok``, ``o_rq_alloc_idx``), the
                                       scheduler's admission hold ``o_admit_hold``, retire;
                                       in: insert (``i_rq_ins_*``)
arbiter to write queue                 out: CAM view (valid, address, issued, youngest,
                                       whole), free entry, retire; in: insert with its
                                       hazard masks, supersede, merge, hold, forwarding
                                       pending (``i_wq_*``)
arbiter to write buffer                in: line writes and merges (``i_wb_op_*``), forwarding
                                       copies (``i_fwd_*``); out: their done pulses
scrub unit to arbiter                  out: maintenance writes (``o_mw_*``, valid/ready with
                                       ``i_mw_drop``), the ECC initialization's port hold;
                                       in: ``i_wr_done``, ``i_port_wr_grant``, the write
                                       snoop (``i_wr_snoop_*``)
channel to ports                       out: reorder-buffer writes (``o_rob_wr_*``), the
                                       quiesce gate ``o_port_gate``; in: ``i_port_busy``,
                                       ``i_port_quiet``
error log                              out: ``o_dec_report`` (one report per decoded line);
                                       in: ``i_dev_mark``
fault reports                          out: ``o_fault_src``, a ``fault_src_t`` with the
                                       channel's sources set (codec, write buffer, encoder
                                       parity, read valid, scrub UE, monitor and recovery,
                                       low-power and quiesce timeouts) and the others zero
supervisor                             in: ``i_halt_fault``, ``i_fs_stop``,
                                       ``i_fault_fatal``; out: the scheduler's commands
                                       (``o_row_cmd``, ``o_col_cmd``) and ``o_queued`` (a
                                       queue entry is pending)
DFI sequencer                          in: its halt, refresh hold, init done, RESET_n and CKE
                                       levels, its maintenance request (``i_seq_mnt_*``) and
                                       MPR read (``i_seq_mpr_rd_*``, ``i_seq_mpr_rd_window``);
                                       out: their acknowledges
DFI of the channel                     command bus per phase, ALERT_n, write data with enables
                                       and CS, read data enables and CS, read data and valid,
                                       low-power handshake, DRAM clock disable
quiesce                                ``i_quiesce_req``, ``o_quiesce_ack`` (refresh manager)
=====================================  =======================================================

One channel per shared unit: what becomes an array
==================================================

At the top level every net between the shared units and the channels has a channel dimension
``[NUM_CH-1:0]`` (for example ``rq_ins_valid[c]``, ``rob_wr_valid[c][p]``, ``row_cmd[c]``,
``ch_dfi_address[c]``), and the channel of index *c* connects to element *c*. What the shared
units do with the elements:

* Built, for any number of channels: the fault sources are the OR of the channels' and the
  shared units' sources; the unit register read data is the OR of the channels' and the shared
  units' (each returns zero outside its own addresses); the interrupt pulses of the channels'
  units are ORed; the forward-progress watchdog's "queued" is the OR of the channels' and the
  ports' states; the ports stop while any channel's quiesce gate is up, and the quiesce is
  acknowledged when every channel has acknowledged it. The settings, the unit register bus, the
  supervisor's halt, fail-safe stop and fatal state, the DFI sequencer's levels and requests and
  the device marks go to every channel.
* One interface per channel in the arbiter (``doc/units/arb.rst``, "Channels (server-ddr5)"):
  its queue, write-buffer, forwarding and maintenance-write interfaces, the port hold, the
  write completions and the write snoop take the whole arrays; each line goes to the channel of
  its channel-select bit (bit 31 of the controller line address, ``CH_SEL_BIT``).
* Scrub write counting: the scrub unit of channel *c* takes ``port_wr_grant[c]``, the port
  writes granted in that cycle whose line has channel-select bit *c*, so that it counts the
  writes in flight to its own channel's queues (one channel: every port write, as before).
* Reorder-buffer writes: every channel fills the ports' reorder buffers in parallel, one line
  per channel per cycle, each channel into its own RAM bank of the port's reorder buffer
  (``doc/units/port.rst``, "Reorder buffer: one fill per channel per cycle").
* DFI: one channel interface per channel at the ports of ``ard_ddrc`` (outermost index
  ``[c]``); the DDR5 wrapper has one per subchannel and the DDR4 wrappers connect element 0
  (``doc/integration.rst``). RESET_n is one for the DRAM: every channel drives the DFI
  sequencer's level and channel 0's is the output (asserted equal).
* Temporary, until the shared units below take one interface per channel: the counter events
  of the channels are ORed into one (at two channels a beat count is then that of one channel
  when both transfer in one cycle).
* Taken from channel 0 only (one channel's interface): the error log's reports (decoder report,
  write-buffer, encoder, read-valid, alert and monitor pulses); the DFI sequencer's
  acknowledges, its MPR read data and its update handshakes (at two channels channel 1 gets no
  controller update request and no PHY update acknowledge); the scheduler commands that the
  sequencer and the supervisor watch.

For server-ddr5 (two subchannels) these become one interface per channel in the shared units;
the top level, the ports and the arbiter are built for two channels, the rest is not:

* Error log: one report input per channel, the channel index in each record.
* DFI sequencer: one maintenance request and acknowledge, MPR read, update handshake and
  command watch per channel; one initialization handshake for the whole block.
* Supervisor: the refresh-overdue and forward-progress watchdogs over every channel's
  commands.
* Registers: counter events per channel (the beat counts add), and an address window per
  channel for the unit registers of the monitor, the refresh manager and the scrub unit, which
  today sit at one address each.
* Channel module at DDR5: the DDR5 command stage and its CA word (until then the top level
  sends the CA word of a deselected phase), timing engine and data path.

DDR5
====

At ``CFG.PROTO == PROTO_DDR5`` (server-ddr5: ``CFG_SERVER_DDR5_CTRL``, one channel module per
subchannel, ``CH_IDX`` the subchannel) the channel module keeps its port list, adds nothing to
the DDR4 configurations' behaviour and selects in generate blocks what differs. The command
names, the controller line address and the conversions are those of the DDR5 page
(``doc/units/ddr5.rst``, "Controller line address and commands at server-ddr5"): the queues, the
scheduler, the refresh manager, the DFI sequencer's requests and the alert recovery speak
``row_cmd_t`` and ``col_cmd_t``; ``d5_row_of`` and ``d5_col_of`` give the DDR5 form at the DDR5
timing engine and the DDR5 DFI command stage.

=====================  ======================================================================
unit                   at DDR5
=====================  ======================================================================
timing engine          ``g_tim_ddr5.u_timing``: ``ard_channel_ddr5_tim`` (``rtl/top``) holds
                       ``ard_timing_ddr5`` with ``CFG = ddr5_cfg_of(CFG)``, ``i_tim`` the DDR5
                       timing registers (``csr_cfg_t.d5_tim``) and ``i_rank_en`` the
                       populated ranks, fed with the DDR5 form of the scheduler's issued
                       commands (the command point of the DDR4 engine). Its per-bank answers
                       (ACT, PREpb, RD, WR) are in global bank order and go to the scheduler
                       unchanged; per rank, ``RCMD_PREA`` takes PREab, ``RCMD_REF`` REFab,
                       ``RCMD_MRS`` MRW, and ``RCMD_ZQ``, ``RCMD_SRE``, ``RCMD_SRX``,
                       ``RCMD_PDE``, ``RCMD_PDX`` are blocked. Latency that of the engine
                       (``doc/units/timing_ddr5.rst``). The DDR4 ``ard_timing`` is
                       ``g_tim_ddr4.u_timing``.
DFI command stage      ``g_dfi_ddr5.u_dfi_cmd``: ``ard_channel_ddr5_dfi`` (``rtl/top``) holds
                       ``ard_dfi_cmd_ddr5`` with ``NUM_RANKS = CFG.NUM_RANKS`` on the DDR5 form
                       of the monitor's final commands, the monitor's ``o_par_inv`` and
                       ``dfi.ca_parity_en``; ``o_dfi_ca`` (new port, the 14-bit CA word per
                       phase), ``o_dfi_cs_n`` and ``o_dfi_parity_in`` come from it. The same
                       module makes ``o_dfi_rddata_en`` and ``o_dfi_rddata_cs_n``: the 8 phases
                       of each BL16 read from ``dfi.trddata_en`` phases after the phase of the
                       monitor's RD or RDA (the read capture expects data ``tphy_rdlat``
                       phases later), the write-data mask of a WR that the monitor blocked (8
                       phases from ``dfi.tphy_wrlat`` after its phase), and ``o_dfi_reset_n``
                       from the DFI sequencer's RESET_n level. Both delays saturate at 127
                       phases. Every output is a register, as at DDR4.
DDR4-only outputs      held inactive: ``o_dfi_address``, ``o_dfi_bank``, ``o_dfi_bg`` low;
                       ``o_dfi_act_n``, ``o_dfi_ras_n``, ``o_dfi_cas_n``, ``o_dfi_we_n`` high;
                       ``o_dfi_cke`` and ``o_dfi_odt`` low (DDR5 has no CKE pin; its ODT is
                       set by mode registers). At DDR4 ``o_dfi_ca`` is zero.
scheduler              the DDR5 stage's ``o_ph0_busy`` is the channel net ``ph0_busy`` for
                       the scheduler's phase-0 input (see after this table). The scheduler's
                       DDR4 timing settings stay those of the DDR4 registers, with tRFC from
                       the refresh manager (at DDR5 the DDR5 tRFC1); the scheduler reads the
                       DDR5 timing registers itself (``doc/units/sched.rst``).
refresh manager        ``ard_refresh`` as at DDR4, its REF issued as REFab. What it is given at
                       DDR5: ``refi`` and ``rfc`` of its timing input from ``d5_tim.refi`` and
                       ``d5_tim.rfc`` (tRFC1), the refresh mode forced to 1x, and ZQ
                       (``zq_en``, ``zq_srx_long``), power-down (``pd_idle``), self-refresh
                       (``sr_idle``, ``quiesce_sr``, ``sr_clk_dis``) and the DFI low-power
                       handshake (``lp_pd_en``, ``lp_sr_en``) forced off, whatever the
                       registers hold; postponement, pull-in and the high-temperature rate
                       are the registers'. Inside ``ard_refresh`` at DDR5 the software ZQ and
                       self-refresh requests of REF_CMD are not served (their register bits
                       have no effect), and the rank of a queue entry for the occupancy is
                       ``gb_rank`` of its global bank (the rank field at DDR4, so DDR4 is
                       unchanged). Its per-rank outputs (CKE, rank block) and the scheduler's
                       wait-counter pause are indexed by the rank, 0 to ``NUM_RANKS`` - 1.
maintenance requests   a rank command names bank 0 of its rank (``{rank, bg, ba} =
                       rank_gb(CFG, rank)``); the refresh manager forms its requests so in
                       both protocols (at DDR4 that is the rank field with zero bank fields,
                       as before). The alert recovery asks for its own PREA of each rank with
                       the rank in the rank field and re-issues history entries that are the
                       scheduler's commands, already in that form; a DFI sequencer may name
                       the rank either way. With at most two ranks the two forms of a rank
                       command differ (bank fields zero, the rank in bit 0 or in bit 1 of the
                       rank field), so at DDR5 the channel brings every rank command of the
                       recovery and of the sequencer to bank 0 of its rank from either form
                       (function ``rank_cmd_of``; ACT and PRE pass unchanged) and asserts that
                       such a command has zero bank fields and an existing rank. An MRS
                       becomes MRW in ``d5_row_of`` (row[7:0] OP, row[15:8] MRA, row[16] CW:
                       the DFI sequencer's request must carry them so).
ZQCL, ZQCS             have no DDR5 form: a DDR5 channel acknowledges a request of the DFI
                       sequencer without a DDR5 form (ZQCL, ZQCS and any power-down or
                       self-refresh kind) in the cycle it sees it and drops it
                       (``seq_mnt_drop``); the scheduler never sees it. The sequencer holds
                       its request until the acknowledge, so its list goes on.
scrub walker           ``ard_scrub`` and ``ard_scrub_walk`` take ``CH_IDX``; at DDR5 the walk
                       runs over the controller line address of the subchannel: bit 31 =
                       ``CH_IDX``, rank bit 30 over the ranks of SCRUB_RANKS that are
                       populated, bank within the rank {bg[2:0], ba} bits 29:25 (32 banks),
                       bit 24 zero, row R16..R0 bits 23:7, column bits 6:0; SCRUB_START and
                       SCRUB_END hold corners in that layout (their rank, bit 31 and bit 24
                       are ignored). The reset value of SCRUB_END at DDR5 is ``0x3EFF_FFFF``
                       (every bank, row and column; ``0x1FFF_FFFF`` at DDR4). The pass-time
                       rate (``ard_scrub_rate``) counts lines on the same fields. At DDR4 the
                       walk is that of before (the same fields by bit position).
MPR read               the select in front of the monitor is kept; DDR5 has no MPR mode, and
                       a DFI sequencer of a DDR5 channel must not request it (not checked).
=====================  ======================================================================

Off and not built at DDR5 in this release: ZQ calibration (ZQCal Start and Latch), power-down,
self-refresh (idle, quiesce and software requests: a software self-refresh request is not
served), the DFI low-power handshake and DRAM clock stop, same-bank refresh (REFsb), refresh
management (RFM), MRR, and DDR5 write CRC. The connection of ``ph0_busy`` to the scheduler
waits for the scheduler's phase-0 input: until then the scheduler may place a command on phase 0
of the cycle after a phase-3 two-cycle command, which the DDR5 command stage's and the channel's
assertions report. The write path's and the read return path's DDR5
data (320-bit DFI data over two cycles, the two codewords) are those units' (``ard_wrpath``,
``ard_rdret``); the channel passes its DFI data and the command streams to them unchanged.

What was run at DDR5, on the tree of commit ``85ca3c5`` (no simulation of a whole DDR5 channel:
the server-ddr5 top level and its tests are not in that tree). A scratch top in the build folder
(not in the repository) instantiates ``ard_channel #(.CFG(CFG_SERVER_DDR5_CTRL), .CH_IDX(1))``
with every port:

* ``verilator --lint-only -Wall lint/verilator_waivers.vlt -f rtl/ard_rtl.f`` with that top: no
  warning apart from package constants that the channel alone leaves unused;
* ``slang -f rtl/ard_rtl.f`` with that top: clean in the channel, its adapters, the refresh
  manager and the scrub unit; the DDR4 monitor's shadow state (``ard_cim_state``) gives two
  index-out-of-range errors at DDR5, which its DDR5 form is to remove;
* Yosys ``read_slang`` (with ``-Wno-index-oob`` for that reason), ``hierarchy -check``,
  ``proc``, ``flatten``, no latch cell and ``check -assert -noinit``: 0 problems.

DDR4 unchanged: Yosys ``equiv_make``, ``equiv_simple -seq 3``, ``equiv_induct -seq 3`` and
``equiv_status -assert`` prove ``ard_refresh`` (5,863 equivalence cells), ``ard_scrub_walk``
(125) and ``ard_scrub_rate`` (293) of this tree equivalent to those of the tree before the DDR5
changes (``5f905e8``) at server-rdimm (their default parameter); the other DDR4 changes of the
channel module are conversions that are the identity at DDR4 and generate branches that keep
the DDR4 instances and their connections.

Elaboration checks
==================

``cfg_ok`` (``rtl/pkg/ard_pkg.sv``) accepts 1 to ``MAX_CH`` (2) channels and the protocols
``PROTO_DDR4`` and ``PROTO_DDR5``; a DDR4 configuration must equal the one ``make_cfg``,
``with_port_cfg`` and ``with_ch_cfg`` make from its primary fields, a DDR5 configuration the one
``with_ddr5_cfg`` also applies (x4 devices, one or two ranks, the 64-byte line; ``NUM_CH`` from
``with_ch_cfg``), which ``CFG_SERVER_DDR5_CTRL`` is. ``ard_channel`` checks ``cfg_ok`` and
that ``CH_IDX`` is below ``NUM_CH``; at DDR5 its adapters check ``cfg_ok`` and the protocol,
the DDR5 timing engine ``ddr5_cfg_ok`` of ``ddr5_cfg_of(CFG)`` and that the global bank count
is the engine's, the DFI adapter that the DFI phases and ranks are those of the DDR5 command
stage, and the scrub walker that its line-address layout and ``CH_IDX`` fit the configuration.
``ard_ddrc`` checks ``cfg_ok`` and that ``NUM_CH`` is 1 at DDR4 and 2 at DDR5; each wrapper
checks that its ``CFG`` is its configuration's.

Assertions
==========

The units carry their own assertions. The channel module adds four on the joints of two units:
a maintenance acknowledge of the scheduler comes with its command in the scheduler's row slot;
while the DDR5 command stage holds the second CA word of a phase-3 command (``ph0_busy``), no
command of the monitor's output uses phase 0 (always true at DDR4, where ``ph0_busy`` is low);
at DDR5, a rank command of the alert recovery, and one of the DFI sequencer, has zero bank
fields and names an existing rank in either of its two forms (section "DDR5").
``ard_channel_ddr5_tim`` asserts that every row command of the scheduler has a DDR5 form;
``ard_channel_ddr5_dfi`` that every command of the monitor has one and that the read data
enable selects at most one rank per phase and is high exactly when one is selected.

Verification
============

Every top-level test of both DDR4 configurations runs through the channel module
(``doc/testplan.rst``). Its DDR5 parts have a unit bench, ``unit.chan5`` (``dv/unit/chan5``,
seeds 1 to 3); a bench of the whole channel module at DDR5 (queue inserts and write-buffer
writes against the DFI agent's DDR5 device model) is not built. ``tb_chan5`` runs three parts:

* DFI: ``ard_channel_ddr5_dfi`` on 8,000 cycles of random legal ``row_cmd_t`` / ``col_cmd_t``
  commands (ACT, PRE, PREA, REF, MRS, RD, RDA, WR, WRA, rank commands on bank 0 of their rank,
  two-cycle commands on any phase, phase 0 left free after a phase-3 start), CA parity on and
  inverted on about 2 % of the phases, blocked-WR pulses and RESET_n changes, with random
  ``trddata_en`` (10 to 120 phases) and ``tphy_wrlat`` (12 to 72). The DFI agent's DDR5 decoder
  (``ard_ddr5_decode``, written from the DDR5 truth table) decodes the DFI phases; every
  command is compared in order with what was sent (kind, nCK, rank, bank group, bank, row,
  column, BL*, WR_Partial, MRA, OP, CW), the parity errors with the inverted phases, and every
  phase's read data enable and rank, write-data mask, RESET_n and ``o_ph0_busy`` with the
  bench's expectation (8 phases from ``trddata_en`` or ``tphy_wrlat`` after the command's
  phase). The run fails unless all nine kinds were sent.
* Timing: ``ard_channel_ddr5_tim`` with the test plan's DDR5-3200 set: the rank classes
  without a DDR5 form are blocked in every cycle, REF, PREA and MRS are free on an idle
  subchannel, a REFab of rank 1 blocks REF and ACT of rank 1 and neither of rank 0, and rank 1
  is free again between tRFC - 3 and tRFC cycles after it (116 of 118: the answers are for the
  commands two cycles ahead); the per-bank answers equal the engine's.
* Walker: ``ard_scrub_walk`` at server-ddr5 with ``CH_IDX`` 1 and at server-rdimm, 60 random
  boxes (every corner bit random, spans with wrap-around, bit 24 of the DDR5 end corner flipped
  in a third of them) and rank masks, two passes each, every address and ``o_last`` against
  ``chan5_walk_ref``, which assembles the addresses field by field from the two layouts.

Run on the tree of the commit that adds the bench (``python3 dv/run_tests.py --build build/u
--jobs 2 --only unit.chan5``): seeds 1 to 3 pass (about 7,100 commands, 1,200 read bursts and
46,000 to 78,000 walker steps per seed). Its first run failed on a fault of the bench (the
expected commands of a cycle were queued row first, not in phase order), which was fixed.
Planted faults, each in a copy of the tree and run on seed 1: the DDR5 walker's row made 18 bits
wide fails the bench (walker part); ``RCMD_REF`` taking the MRW answer instead of REFab passes
it, as both are blocked for tRFC after a REFab: the timing part does not tell REF from MRW (an
MRW followed by REF within tMRD would). The BL16 read enable shortened to 4 phases was not run.

DDR4 after these changes (tree ``85ca3c5`` with the bench, ``python3 dv/run_tests.py --build
build/d4 --jobs 2 --only`` each of ``top.automotive_x8.smoke.s``, ``top.server_rdimm.smoke.s``,
``top.server_rdimm.perf_seq.s``, ``top.server_rdimm.refresh.s``): 5 of 5 runs pass; the other
DDR4 tests were not run on this tree. The testbench's queue-insert probes for the request
waits read the arbiter's insert nets at ``u_ddrc`` (``rq_ins_valid[0]``, ``wq_ins_valid[0]``)
and the read queue's maintenance insert at ``u_ddrc.g_ch[0].u_channel.u_rdq``.

Runs with the channel module in place (tree ``9c24705``, ``python3 dv/run_tests.py --jobs 2
--only top.automotive_x8`` and ``--only top.server_rdimm``): automotive-x8, 81 of 83 passed,
the two failures those of the known-issues list, and every log is the same, line for line
apart from the simulator's run-time lines, as that of the tree before the channel module
(``9020b6f``, run the same way); server-rdimm, 86 of 88 passed, the two failures those of the
known-issues list, and the logs of the five ``perf_*`` runs are the same as those of
``9020b6f`` (the other server-rdimm runs were not compared with ``9020b6f``). No test drives
more than one channel.

Synthesis
=========

The units stay the synthesis granularity (``make synth``, ``SYNTH_UNITS`` in the Makefile):
``ard_channel`` is wiring only and too large to synthesize flat at server-rdimm.
