DDR5 units of server-ddr5: shared definitions and interfaces
============================================================

The configuration server-ddr5 (architecture page, "Next release: DDR5 with two subchannels and
same-bank refresh") runs one back end per subchannel. This page fixes the definitions that the
DDR5 units share, so that each unit is built and tested on its own and the channel module of
server-ddr5 wires them without adapters. Each unit's own page describes its internals.

Configuration and packages
--------------------------

* ``ard_ddr5_pkg``: ``ddr5_cfg_t`` and ``CFG_SERVER_DDR5`` (two subchannels of 32 data and 8
  check pins, x4 devices, two ranks of 32 banks in 8 bank groups, BL16, 32-entry queues per
  subchannel), checked by ``ddr5_cfg_ok`` at elaboration; the line address ``ddr5_line_addr_t``
  (half, subchannel, rank, bank group, bank, row R16..R0, column C10..C4), which is also the
  layout folded into both codewords. Every DDR5 unit takes one parameter ``CFG`` of type
  ``ddr5_cfg_t``; the DDR4 configurations keep ``cfg_t`` of ``ard_pkg`` unchanged.
* ``ard_ddr5_cmd_pkg``: the commands inside the controller, ``d5_row_cmd_t`` (ACT, PREpb,
  PREab, PREsb, REFab, REFsb, MRW, MRR, NOP) and ``d5_col_cmd_t`` (RD, RDA, WR, WRA), each with
  the DFI phase of its first cycle, and their CA encodings (``doc/units/dfi_cmd_ddr5.rst``).
* ``ard_ddr5_tim_pkg``: ``d5_tim_cfg_t``, the DDR5 timing register set of one subchannel, every
  value in nCK, and ``D5_TIM_3200``, the test plan's DDR5-3200 timing set. The timing engine reads
  it from the registers, the command integrity monitor from its own copy, the device model from
  the test's settings; none derives a value of another.

Bank index
----------

A subchannel's banks are numbered by the global bank index ``{rank, bank group, bank}``: one
rank bit, three bank-group bits and two bank bits, 64 banks at server-ddr5 (the same six bits as
the DDR4 global bank index of four ranks of 16 banks, so the queues' and scheduler's bank
vectors keep their width). Per-bank answers and per-bank state are arrays over this index; per
bank group arrays are indexed ``{rank, bank group}``; per-rank arrays by the rank.

Command streams and timing answers
----------------------------------

* One row-slot and one column-slot command per subchannel per controller cycle, on their
  earliest legal phases; a two-cycle command (ACT, RD, RDA, WR, WRA, MRW, MRR) takes its first
  phase and the next one (phase 3 spills to phase 0 of the next cycle; the DFI stage's
  ``o_ph0_busy``).
* The DDR5 timing engine answers like the DDR4 one (``doc/units/timing.rst``): per global bank
  and command class (ACT, PRE, RD, WR) a ``phase_ok_t`` (blocked, or the earliest legal phase of
  the coming cycle), per rank and rank command class likewise, all registered; a command issued
  in cycle c is reflected from cycle c+1, and an answer in cycle c is for a command that appears
  in cycle c+2. Times are counted from the command's first cycle.
* The DDR5 timing engine of one subchannel is ``ard_timing_ddr5`` (``rtl/timing``,
  ``doc/units/timing_ddr5.rst``): ACT, PREpb, RD, WR per global bank and PREab, REFab, MRW per
  rank (``d5_rank_cmd_e`` of ``ard_ddr5_tim_pkg``).
* The command integrity monitor's DDR5 rules check each subchannel's final command stream
  (after blocking) against its own shadow state of 32 banks per rank and its own timing copy:
  ``ard_cim_ddr5``, one instance per subchannel (``doc/units/cim_ddr5.rst``).

Data
----

A line is one BL16 burst of one subchannel: 64 bytes, beats 0-7 (codeword 0) and beats 8-15
(codeword 1), carried over two consecutive controller cycles of 8 beats x 40 pins (320 bits) on
the DFI write and read data of that subchannel. Both codewords fold the line address with the
subchannel bit and their half index (``ard_ecc_pkg``, ``DDR5_CW_*``); the codec cells are
``ard_ecc_enc_ddr5``, ``ard_ecc_syn_ddr5`` and ``ard_ecc_dec_ddr5`` (``doc/units/ecc.rst``). A
line's class is the worse of its two codewords'.

Address map
-----------

The ports of server-ddr5 map a line's AXI address with ``ard_port_amap_ddr5``
(``rtl/port/``), combinational like the DDR4 map (``ard_port_amap``) and programmable the same
way: a selector per line-address bit and XOR hashing of the bank fields with the row. Its
register fields are the struct ``ddr5_amap_cfg_t`` of ``ard_ddr5_pkg``, with the reset value
``ddr5_amap_default``:

==================  ======  ================================================================
field               width   meaning (reset value)
==================  ======  ================================================================
``sel[i]``          30 x 6  line-address bit *i* (0 to 29: column, row, bank, bank group, rank)
                            takes AXI address bit ``sel[i]`` of the line's base address; the
                            offset bits inside the line (5:0) and a selector of 40 or more
                            give 0 (reset: the default layout below; the reset writes 63 into
                            every selector that the layout does not use)
``subch_sel``       6       AXI address bit of the subchannel before hashing (reset: 6, line
                            index bit 0)
``subch_xor_mask``  32      subchannel ^= parity of (line index AND mask), the line index
                            being the AXI address divided by the line size, bits 31:0
                            (reset: 0, no hashing). A mask with bit 0 set cancels the selected
                            bit when ``subch_sel`` is 6
``bg_xor_mask[b]``  3 x 17  bg[b] ^= parity of (row AND mask), row = the selected R16..R0
                            (reset: 0x0AAAA, 0x15555, 0x13333 for b = 0, 1, 2)
``ba_xor_mask[b]``  2 x 17  ba[b] likewise (reset: 0x15555, 0x0AAAA for b = 0, 1)
``rank_xor_mask``   1 x 17  rank likewise (reset: 0, no rank hashing)
``win_base``,       20, 20  mapped window in 1 MiB units: ``win_base <= AXI[39:20] <=
``win_limit``               win_limit``; outside it the line is unmapped and the transaction
                            answers DECERR without DRAM access, as at DDR4 (reset: 0 and
                            0x1FFFF, the 128 GiB of two subchannels of two ranks from
                            address 0)
==================  ======  ================================================================

Default layout (the reset value). The line index is the AXI address divided by the line size
(64 bytes: AXI bit 6 is line-index bit 0). Selected fields, from line-index bit 0 upward:

==================  ===============  ==============
field               line-index bits  AXI bits
==================  ===============  ==============
subchannel          0                6
bank group BG2..0   3:1              9:7
column C10..C4      10:4             16:10
bank BA1..0         12:11            18:17
rank                13               19
row R16..R0         30:14            36:20
==================  ===============  ==============

The subchannel is line-index bit 0 XOR the parity of (line index AND ``subch_xor_mask``); with
the reset mask 0 sequential lines alternate the subchannels, as before the bank hashing. Then,
with R the selected row R16..R0 (R0 = line-index bit 14) and parity the XOR of the bits:

* BG0 ^= parity(R AND 0x0AAAA) (the odd row bits R1, R3, .., R15),
* BG1 ^= parity(R AND 0x15555) (the even row bits R0, R2, .., R16),
* BG2 ^= parity(R AND 0x13333) (R0, R1, R4, R5, R8, R9, R12, R13, R16),
* BA0 ^= parity(R AND 0x15555) (the even row bits),
* BA1 ^= parity(R AND 0x0AAAA) (the odd row bits),
* the rank is not hashed.

Why this layout. The bank group sits right above the subchannel bit, so consecutive lines of
one subchannel visit the eight bank groups in turn: BL16 column commands of a stream go to
another bank group each (tCCD_S, and for writes the long tCCD_L_WR of one bank group is never
on the path); the column follows, so a stream stays 128 lines in one row of each bank before
it moves to the next bank, and rank and row sit on top. The XOR terms make streams whose
addresses differ only in row bits (regions a power of two apart, such as four ports' regions
16 MiB apart: row bits R4 and R5) use different banks at the same offset: a single row bit
flips one bank bit and one or two bank-group bits, so four such streams at equal offsets use
four different banks (BA XOR 0, 1, 2, 3) in four different bank groups (BG XOR 0, 6, 5, 3 for
R4, R5 and both clear or set), in both subchannels. The three bank-group masks are linearly
independent, so the eight bank groups are reached by the row offsets as well. For a given row
the hashing permutes the banks of a rank, so the map stays a bijection of the mapped window.

The mapped line address has the layout of ``ddr5_line_addr_t``: half [31] = 0, subchannel [30],
rank [29], bank group [28:26], bank [25:24], row [23:7], column [6:0]; the byte parity of the
line address is generated after the map. With one rank the rank bit selects nothing and the
row follows the bank.

The module also gives ``o_unmapped`` from the window compare; the server-ddr5 port does not use
it and compares the window per transaction in the burst decode, as the DDR4 ports do
(``doc/units/port.rst``, "server-ddr5"). The port converts the mapped line with
``d5_ctrl_addr`` (``ard_port_map``), and the arbiter routes each line to the queues of the
subchannel in bit 31 of that controller line address, ``CH_SEL_BIT`` (``doc/units/arb.rst``,
"Channels (server-ddr5)"); ``ddr5_subch_of`` of ``ard_ddr5_pkg`` reads bit 30 of the fold
layout.

The fields' registers start at ``REG_D5_AMAP_BASE`` (``doc/registers.rst``, "server-ddr5
registers"); the DDR5 timing registers at ``REG_D5_TIM_BASE``.

Verification: ``unit.amap5`` (``dv/unit/amap5``, seeds 1 to 4, and 5 to 8 in the full list)
drives the map with ``ddr5_amap_default`` and compares every output (line address, byte parity,
unmapped) with a reference written from this section (``amap5_ref``), not from the RTL:
4,000 random addresses against the default layout computed straight from the line index (the
hash terms as the list above states them, bit by bit of the row), 20 random subchannel hash
masks, 50 runs of 256 sequential lines that must alternate the subchannels (and keep column,
bank group and row within each pair), 50 runs of 16 lines from an even 16-line boundary that
must reach all eight bank groups of each subchannel, with four streams 16 MiB apart at the
run's start that must use four different banks and four different bank groups, and 200 random
register settings (any selector value including out-of-range ones, random hash masks and
windows) against the reference's selector model, and addresses at and next to both window
bounds of the default and of 199 random windows; the reset value itself is compared field by
field with the reference's default. 76,105 checks per seed; seeds 1 to 8 pass
(``dv/run_tests.py --only unit.amap5``). Planted faults, each in a copy of the module built with
the bench and run on seed 1, all failed it with the earlier default layout (column right above
the subchannel bit, no bank hashing): the subchannel hash without line-index bit 0 (13,208
errors), the window limit compare ``>`` made ``>=`` (151 errors; the bench without the
window-edge addresses let it pass, which is why they were added) and a bank-group hash taking
the bank masks (35,244 errors); they were not rerun with the present default.

The C++ transaction model implements the default layout (``Ddr5Map``, DPI
``ard_model_ddr5_map``; ``doc/units/ddr5_model.rst``) in a form of its own: the subchannel is a
programmable line-index bit XOR the hash parity, and the other line-index bits, with that bit
taken out, give bank group, column, bank, rank and row in this order, then the bank fields are
hashed with the row by the reset masks. With the reset values both give the same line address;
the model does not follow the map's per-bit selectors, so a test that programs other selectors
must program the model to match (the server-ddr5 top-level tests run the reset map;
``doc/testplan.rst``, "server-ddr5 top level").

Verification
------------

The DFI agent's DDR5 RDIMM device model (``ard_ddr5_model``, one per subchannel, and the RDIMM
class holding both) and its unit bench ``unit.ddr5_model``: ``doc/units/ddr5_model.rst``.

Controller line address and commands at server-ddr5
---------------------------------------------------

The units that serve both protocols (ports after the map, arbiter, queues, scheduler, write
buffer, reorder buffers, read return path, error log) carry a line of server-ddr5 as the
controller line address, ``line_addr_t`` of ``ard_pkg`` with a DDR5 reading of its 32 bits:

==========  ==================================================================================
bits        field
==========  ==================================================================================
[31]        subchannel (``CH_SEL_BIT``; the reserved bit, always 0, in the DDR4 configurations)
[30:25]     global bank index {rank, bg[2:0], ba[1:0]} (``gbank_of``)
[24]        0
[23:7]      row R16..R0
[6:0]       column C10..C4
==========  ==================================================================================

The port converts the mapped line (``ddr5_line_addr_t``, the fold layout above) with
``d5_ctrl_addr`` of ``ard_ddr5_pkg``; the DDR5 codec stages convert back with
``d5_fold_addr`` (and set the half index). With this reading ``gbank_of``, the row and the
column of a DDR5 line are where a DDR4 unit reads them, and the 6-bit global bank index keeps
its width. The rank and bg fields of ``line_addr_t`` are then bits of the global bank index: a
unit that serves both protocols takes the rank and the bank-group index of a bank from
``gb_rank(CFG, gb)`` and ``gb_group(gb)`` (``ard_pkg``), never from those fields. The arbiter
routes a line to channel ``addr[CH_SEL_BIT]`` and its CAM compares the other 31 bits with a
channel match.

The configuration is one ``cfg_t``: ``CFG_SERVER_DDR5_CTRL`` of ``ard_ddr5_pkg``
(``ddr5_shared_cfg(CFG_SERVER_DDR5)``), made by ``with_ddr5_cfg`` of ``ard_pkg``: ``PROTO`` =
``PROTO_DDR5``, ``NUM_BG`` 8, ``BANKS_PER_RANK`` 32, ``GB_RANK_LSB`` 5, ``BURST_CYCLES`` 2, the
64-byte line (``LINE_BYTES``, ``LINE_W``), and the pin, device, DFI data and code fields of one
subchannel and one codeword (``NUM_DQ`` 32, ``NUM_PINS`` 40, ``NUM_DEV`` 10, ``DFI_DATA_W``
320, ``CODE_N`` 44); ``NUM_CH`` 2. The DDR4 configurations have ``PROTO_DDR4``, ``NUM_BG`` 4,
``BANKS_PER_RANK`` 16, ``GB_RANK_LSB`` 4, ``BURST_CYCLES`` 1. The DDR5 units of a channel take
``ddr5_cfg_of(CFG)``.

Inside a DDR5 channel the scheduler, the refresh manager, the DFI sequencer's maintenance
requests and the alert recovery speak the controller's ``row_cmd_t`` and ``col_cmd_t``. A
command names its bank by the global bank index across the fields {rank, bg, ba}; a rank
command (REF, PREA, MRS) names bank 0 of its rank (``rank_gb``). ``d5_row_of`` and
``d5_col_of`` (``ard_ddr5_pkg``) give the DDR5 form for the DDR5 timing engine, the monitor's
DDR5 rules and the DDR5 DFI command stage: ACT, PRE to PREpb, PREA to PREab, REF to REFab,
MRS to MRW (row[7:0] OP, row[15:8] MRA, row[16] CW), RD, RDA, WR, WRA. ZQCS, ZQCL, PDE, PDX,
SRE and SRX have no DDR5 form in this release (they become deselects); a DDR5 channel does not
issue them (the refresh manager's ZQ, power-down and self-refresh are off at DDR5, see the
known issues).

Top level of server-ddr5
------------------------

``ard_ddrc_server_ddr5`` (``rtl/top``, file list ``rtl/ard_server_ddr5.f``) fixes
``CFG_SERVER_DDR5_CTRL``. Its AXI, APB, clock, reset, quiesce, interrupt and fault ports are
those of ``ard_ddrc_server_rdimm``. Its DFI has one interface per subchannel *c* (index
``[c]``, outermost), and one initialization handshake and one RESET_n for the RDIMM:

==========================  =========================================  ==========================
port                        width                                      meaning
==========================  =========================================  ==========================
``o_dfi_address``           [NUM_CH][4][14]                            CA word per phase
``o_dfi_cs_n``              [NUM_CH][4][NUM_RANKS]                     chip selects per phase
``o_dfi_parity_in``         [NUM_CH][4]                                CA parity per phase
``o_dfi_reset_n``           [4]                                        RESET_n per phase
``i_dfi_alert_n``           [NUM_CH][4]                                ALERT_n per phase
``o_dfi_wrdata``            [NUM_CH][320]                              8 beats x 40 pins
``o_dfi_wrdata_en``         [NUM_CH][4]                                write data enable
``o_dfi_wrdata_cs_n``       [NUM_CH][4][NUM_RANKS]                     write data rank
``o_dfi_rddata_en``         [NUM_CH][4]                                read data enable
``o_dfi_rddata_cs_n``       [NUM_CH][4][NUM_RANKS]                     read data rank
``i_dfi_rddata``            [NUM_CH][320]                              8 beats x 40 pins
``i_dfi_rddata_valid``      [NUM_CH][4]                                read data valid
``o_dfi_init_start``,       1, 1                                       initialization (one)
``i_dfi_init_complete``
``o_dfi_ctrlupd_req``,      [NUM_CH] each                              controller update
``i_dfi_ctrlupd_ack``
``i_dfi_phyupd_req``,       [NUM_CH], [NUM_CH][2], [NUM_CH]            PHY update
``i_dfi_phyupd_type``,
``o_dfi_phyupd_ack``
``o_dfi_lp_ctrl_req``,      [NUM_CH], [NUM_CH], [NUM_CH][4], [NUM_CH]  low-power handshake
``o_dfi_lp_data_req``,
``o_dfi_lp_wakeup``,
``i_dfi_lp_ack``
``o_dfi_dram_clk_disable``  [NUM_CH]                                   DRAM clock stop
==========================  =========================================  ==========================

The data bits follow ``ard_dfi5_if``: bit (2p + b) * 40 + pin is beat 2p + b of pin ``pin``
(DQ0..DQ31, then CB0..CB7) on phase p; a line's beats 0-7 are in the first controller cycle
of its burst and beats 8-15 in the second.

Performance at server-ddr5
--------------------------

The architecture page's targets at server-ddr5 ("Next release: DDR5 with two subchannels and
same-bank refresh") are measured by four top-level tests (``doc/testplan.rst``, "server-ddr5
top level"), each printing its figure as a ``PERF`` line and failing when it misses:
``ddr5_perf_seq`` (sequential reads from four ports, >= 90 %), ``ddr5_perf_rand2r`` (random
line reads over two ranks under 10 % row hits, >= 50 %), ``ddr5_perf_rw`` (2:1 read/write mix,
>= 75 %; without write CRC, which DDR5 does not have in this release) and
``ddr5_perf_idle_lat`` (idle row-hit clean read <= 13 cycles beyond the PHY read latency, a
corrected line <= 21). Utilization is data phases of both subchannels over 2 x 4 phases per
cycle of the window (``ard_perf5_mon``), with the test plan's DDR5-3200 timing set and refresh
on (REFab; same-bank refresh is not built). The common frame (``ard_test_ddr5_perf_base``)
also prints the device models' ACT, PRE, RD, WR and REF counts of the window per subchannel;
``+D5TRACE=<n>`` makes the device models print every command of the window's first *n*
cycles, for the analysis of a figure.

What bounds the figures (from the timing set, not measured): a BL16 line takes 8 nCK (two
cycles) of its subchannel's data bus, and tCCD_S = tCCD_L = 8 nCK for reads at DDR5-3200, so
reads of one subchannel may follow every two cycles on the same phase, in any bank group; a
rank switch between reads adds 3 nCK (tRTR 2 and the read preamble); from command to command
a write-to-read turn takes 36 nCK in another bank group (CWL + 8 + tWTR_S) and 48 in the same
one, a read-to-write turn 16 nCK, and same-bank-group writes are 32 nCK apart (tCCD_L_WR). All-bank refresh every tREFI
(6,240 nCK, 1,560 cycles) keeps its rank for tRFC (472 nCK, 118 cycles), plus the precharge
before and the activates after it: with the four sequential streams of ``ddr5_perf_seq`` in
one rank (the 8,192 lines of a port's stream lie inside line-index bits 12:0, below the rank
bit), this alone takes about 8 % of the cycles, so the sequential figure has little margin to
90 % beyond the refresh; the DDR4 figure at server-rdimm pays less (tREFI 3,120 cycles,
tRFC 140 cycles). The window of every performance test holds the busy ranks' refresh at its
steady rate (``doc/testplan.rst``, "Performance targets and their measurement"); the figures
below are of tree ``ef69925`` and the earlier window, whose first third or so held no REF of
the busy ranks (they were postponing theirs); over the present window ``ddr5_perf_seq`` gives
90.90 %, ``ddr5_perf_rand2r`` 78.03 to 78.93 % (seeds 1 to 5) and ``ddr5_perf_rw`` at least
70 % for any draw (a bound from seeds 1 to 24, README "Measured results"; test plan, run records
of "Performance targets and their measurement").

Measured (``dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full --only
top.server_ddr5.ddr5_perf``, the files of tree ``ef69925``, seed 1, windows of 20,022 to 20,163
cycles):

=============================  ========  ===============  =====================================
figure                         target    measured         device-model counts of the window
=============================  ========  ===============  =====================================
``seq_read_util_ddr5``         >= 90 %   92.92 % (met)    per subchannel about 9,360 ACT,
                                                          9,330 RD, 22 REF: nearly every read
                                                          opens its row (RDA)
``rand_read_2rank_util_ddr5``  >= 50 %   82.14 % (met)    8,396 / 8,182 ACT, 8,325 / 8,122 RD;
                                                          pool 8,254 lines of rank 0, 8,130 of
                                                          rank 1
``rw_2to1_util_ddr5``          >= 75 %   72.22 %          subchannel 0: 8,078 ACT, 1,493 PRE,
                               (no CRC)  (missed)         4,822 RD, 2,461 WR
``idle_rowhit_read_latency_``  <= 13     12 cycles (met)  11.90 cycles on all four reads (AR to
``ddr5``                                                  RD 6.2 to 6.8, PHY 6.5, first valid to
                                                          first R 5.1 to 5.7)
``corrected_read_latency_``    <= 21     20 cycles (met)  19.90 cycles, 8.00 more than clean;
``ddr5``                                                  the C++ model's class CE
=============================  ========  ===============  =====================================

``ddr5_perf_rw`` on tree ``35a69b1`` over seeds 1 to 5 (seed 1 by the command above with
``--only top.server_ddr5.ddr5_perf_rw``, the others by the same build's ``tb_top`` with the
runner's arguments and ``+SEED=<n>``): 72.22, 73.50, 72.50, 72.48 and 72.00 %, seed 1 with the
counts of the table.

With the earlier default map (no bank hashing, column above the subchannel bit) the
sequential figure was 53.79 %, the four ports' streams meeting in the same banks on other rows.
A command trace of the first 4,000 window cycles (``+D5TRACE=4000``, same binary): in
``ddr5_perf_seq`` every read of a subchannel followed the previous one by 8 nCK (1,999 of 1,999
gaps), each an RDA after its own ACT, so the streams run at the ACT rate that tFAW allows (one
ACT per burst per rank) with no slack; the figure's 7 % loss is the refresh of the rank that
holds the streams, outside the traced cycles. In ``ddr5_perf_rw`` 1,281 of 1,536 column
commands of subchannel 0 followed at 8 nCK; of the 3,714 nCK lost, 1,117 are read/write turns,
304 refresh, 228 same-bank-group writes and about 2,065 gaps between commands of one direction
in other bank groups, where ACT (every access closes its row) and conflict PREs hold the column
command. The adaptive page policy keeps no row open for these streams; a likely cause, not
traced in the scheduler: the next access to a bank comes about 16 cycles after the previous one
(eight lines of a subchannel between two visits of one bank), when no hit to the bank is
pending yet, so the policy closes the row. Not done: a DDR5 page-policy change in the
scheduler, and the measurement with the arbiter's per-channel flow control.
