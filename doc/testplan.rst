=========
Test plan
=========

This page fixes what the testbench assumes about the DRAM and how every target of the
requirements is measured: the DDR4-3200 timing set, the DFI latencies of the test PHY, the legal
ranges of the random-timing tests, the traffic of each performance test, the corner cases and the
cover points. The DDR4 device model of the DFI agent (``dv/agents/dfi``) checks the controller
against this page; its checks are listed at the end. The DDR4 figures come from the DDR4 SDRAM
standard (JEDEC JESD79-4), "AC timing parameters by speed bin", "Command/Address Parity" and
"Write CRC"; the DFI conventions from ``doc/architecture.rst``, "DFI conventions".

Devices and speed bin
=====================

* DDR4-3200, speed bin 3200AA (CL-tRCD-tRP 22-22-22), tCK = 0.625 ns, 8 Gb devices: x4
  (server-rdimm, 128K rows, page 512 B) and x8 (automotive-x8, 64K rows, page 1 KB).
* 16 banks in 4 bank groups, BL8 on the fly (MR0 BL = 01, A12 = 1 on every RD and WR), sequential
  burst order, C2..C0 = 0 on every column command, DLL on, AL = 0, 1 nCK read and write
  preamble, no DBI, no data mask (the controller writes whole lines).
* One nCK per DFI phase; all times below are in nCK unless given in ns. A value in nCK is the
  ns rule divided by 0.625 ns and rounded up, and never below the nCK floor of the rule.

Fixed timing set
================

The ``field`` column is the ``ard_csr_pkg::tim_cfg_t`` field and the ``ard_ddr4_cfg`` member
that holds the value.

===========  ==========  ================================================  =====  =====
field        parameter   rule (DDR4-3200)                                  x4     x8
===========  ==========  ================================================  =====  =====
cl           CL          13.75 ns                                          22     22
cwl          CWL         1 nCK write preamble: 16 (20 is the other bin)    16     16
al           AL          0 (additive latency off)                          0      0
pl           PL          CA parity latency of DDR4-3200                    6      6
rcd          tRCD        13.75 ns                                          22     22
rp           tRP         13.75 ns                                          22     22
ras          tRAS        32 ns                                             52     52
rc           tRC         tRAS + tRP = 45.75 ns                             74     74
rtp          tRTP        max(4 nCK, 7.5 ns)                                12     12
wr           tWR         15 ns                                             24     24
ccd_s        tCCD_S      4 nCK                                             4      4
ccd_l        tCCD_L      max(4 nCK, 5 ns)                                  8      8
rrd_s        tRRD_S      max(4 nCK, 2.5 ns) (512 B and 1 KB page)          4      4
rrd_l        tRRD_L      max(4 nCK, 4.9 ns)                                8      8
wtr_s        tWTR_S      max(2 nCK, 2.5 ns)                                4      4
wtr_l        tWTR_L      max(4 nCK, 7.5 ns)                                12     12
faw          tFAW        512 B page: max(16 nCK, 10 ns);                   16     34
                         1 KB page: max(20 nCK, 21 ns)
rfc          tRFC1       8 Gb: 350 ns                                      560    560
refi         tREFI       7.8 us (0 to 85 C)                                12480  12480
xp           tXP         max(4 nCK, 6 ns)                                  10     10
xs           tXS         tRFC1 + 10 ns                                     576    576
mrd          tMRD        DDR4-3200: 10 nCK                                 10     10
mod          tMOD        max(24 nCK, 15 ns)                                24     24
zqcs         tZQCS       128 nCK                                           128    128
zqcl         tZQoper     512 nCK (ZQCL after initialization)               512    512
cke          tCKE        max(3 nCK, 5 ns)                                  8      8
cksre        tCKSRE      max(5 nCK, 10 ns)                                 16     16
cksrx        tCKSRX      max(5 nCK, 10 ns)                                 16     16
rtr_rd       (system)    idle nCK between read bursts of two ranks         2      2
rtr_wr       (system)    idle nCK between write bursts of two ranks        2      2
rtw_extra    (system)    idle nCK added to the read-to-write gap           0      0
wr_crc_dm    CRC adder   tWR_CRC_DM - tWR = tWTR_x_CRC_DM - tWTR_x =       6      6
                         max(5 nCK, 3.75 ns)
===========  ==========  ================================================  =====  =====

Derived latencies: RL = AL + CL (+ PL with CA parity on) = 22 (28); WL = AL + CWL (+ PL) = 16
(22). The write-CRC adder is applied to tWR and to tWTR_S/L whenever write CRC is on (the
standard names it for CRC with data mask; the controller has no data mask, and the test plan
takes the longer value, which the controller's ``wr_crc_dm`` field provides). CA parity delays
every command inside the device by PL, so PL cancels in the command-to-command rules that
follow a write (tWR, tWTR, the internal precharge of WRA: measured with AL + CWL); it counts for
the data on the bus (RL, WL) and for power-down entry, where CKE is not delayed (tRDPDEN,
tWRPDEN).

ALERT_n figures used by the device model (DDR4-3200 ranges, the model's value in brackets):
tPAR_ALERT_ON = PL + 6 ns (PL + 10), tPAR_ALERT_PW = 96..192 (128), tCRC_ALERT = 3..13 (8),
tCRC_ALERT_PW = 6..10 (8). After a CA parity error the device ignores the erroneous command and
every command to its rank until ALERT_n rises, then closes all banks of that rank.

DFI latencies of the test PHY
=============================

The test PHY adds 2 nCK in each direction, so that the DRAM sees the command and the data on
the standard's latencies:

===========  ======================================  =================  ====================
field        meaning                                 rule               value (parity on)
===========  ======================================  =================  ====================
tphy_wrlat   WR phase to dfi_wrdata_en and its data  WL - 2             14 (20)
trddata_en   RD phase to dfi_rddata_en               RL - 2             20 (26)
tphy_rdlat   dfi_rddata_en to dfi_rddata_valid       fixed              8
===========  ======================================  =================  ====================

A read's data is therefore valid ``trddata_en + tphy_rdlat`` = RL + 6 phases after its RD phase
(the PHY read latency of the latency target). A write's 8 beats (10 with write CRC) follow
``dfi_wrdata_en`` on consecutive phases from ``tphy_wrlat`` phases after its WR phase.

Data-bus rules
==============

A read burst occupies DQ from RL to RL + 4 after its RD; a write burst from WL to WL + 4 (WL + 5
with write CRC) after its WR. Two bursts never overlap. Between two bursts the idle time is at
least:

=====================================  ==================================================
previous burst -> next burst           idle nCK between the bursts
=====================================  ==================================================
read -> read, same rank                0 (tCCD_S / tCCD_L govern)
read -> read, other rank               rtr_rd (+1 with 2 nCK read preamble)
write -> write, same rank              0 (tCCD_S / tCCD_L govern)
write -> write, other rank             rtr_wr (+1 with 2 nCK write preamble)
read -> write, any rank                2 + rtw_extra (+1 with 2 nCK write preamble), that
                                       is RD to WR >= RL + 4 + 2 - WL
write -> read, other rank              rtr_rd (+1 with 2 nCK read preamble)
write -> read, same rank               tWTR_S / tWTR_L from the end of the write burst (BL8
                                       part), plus wr_crc_dm with write CRC on
=====================================  ==================================================

With write CRC on, consecutive writes are therefore at least 5 nCK apart.

Legal ranges of the random-timing tests
=======================================

``ard_ddr4_cfg::randomize_legal(seed)`` draws each value uniformly from its range, then applies
the consistency rules, and recomputes the DFI latencies from the rules above. A controller
programmed with any such set must run with no model error.

==========================  ========================  ==========================================
fields                      range                     consistency rule
==========================  ========================  ==========================================
cl / cwl                    22..26 / 16..20           al = 0 always
rcd, rp                     22..28 each
ras                         52..64                    rc = max(rc, ras + rp)
rc                          74..90
rtp, wr                     12..16, 24..30
ccd_s / ccd_l               4..5 / 8..10              ccd_l >= ccd_s
rrd_s / rrd_l               4..6 / 8..10              rrd_l >= rrd_s
wtr_s / wtr_l               4..6 / 12..14             wtr_l >= wtr_s
faw                         x4 16..24, x8 34..40      faw >= 4 x rrd_s
rfc                         560..640                  xs = max(xs, rfc + 16)
xp, mrd, mod                10..14, 10..12, 24..28
zqcs, zqcl                  128..160, 512..600
cke, cksre, cksrx           8..10, 16..20, 16..20
rtr_rd, rtr_wr, rtw_extra   1..4, 1..4, 0..3
wr_crc_dm                   6..8
==========================  ========================  ==========================================

In these ranges tWR can exceed tWTR_L + tRTP (by up to 6 nCK), which the fixed set does not
allow: a read may then follow a write of its bank by the bank group's write-to-read delay while
the write recovery is still running, and an RDA there would start its auto-precharge before the
recovery ends. ``wr_recovery`` (both configurations; seed 1 without, seed 2 with write CRC,
``+WR_CRC``) sets tWR 30, tWTR_L 12 and tRTP 12 in the fixed set, the closed-page policy and the
batching of the automotive-x8 reset values (write watermarks 6 / 1, minimum batches of 8 reads
and 4 writes), so that batches are short at server-rdimm too; each port sends rounds of three
full-line writes and one read to four columns of one row of one bank, with random gaps, over
preloaded regions. An observer of the DFI command bus keeps the nCK of each bank's last ACT and
WR and checks every RDA: its auto-precharge start, the later of RDA + AL + tRTP and ACT + tRAS,
must not come before WR + AL + CWL + 4 + tWR (+ wr_crc_dm with write CRC on); the device model
and the command monitor check the same rule. The test also fails when fewer than 8 RDAs were
issued inside the write recovery of an earlier WR of their bank (the case that the rule governs)
or fewer than 32 reads followed a WR of their bank in the same open row, so that it cannot pass
without reaching the case.

``refi`` stays 12480. CA parity, write CRC and gear-down are chosen by the test, not by the draw.

Register limits: timing saturation and read-queue reservations
==============================================================

The register file stores a timing value above its legal maximum as the maximum (the timing
engine pages, "Legal ranges"; ``doc/registers.rst``) and keeps SCHED_CTRL's read-queue
reservations within their limits. The tests type the maxima and the rule from those pages.

* ``tim_sat`` (server-rdimm and automotive-x8): the closed-page policy and rounds of 16 reads,
  one to a new row of each bank of rank 0, sent over the ports at once; an observer of the DFI
  command bus takes the nCK of every command of rank 0. TIM_FAW written 0x01C0 and then 0xFFFF
  (both read back 127): the fifth ACT of every window of five comes 127 to 127 + 8 nCK after
  the first; TIM_RRD_S, TIM_RRD_L and TIM_RCD written 0x01C0 (read back 63): consecutive ACTs
  63 to 71 nCK apart and each read 63 to 71 nCK after its bank's ACT; TIM_RFC written 0xFFFF
  (read back 2047): after the next REF of rank 0, REF_RANK0_BUSY[15:0] is at most 512 cycles,
  and a read sent at the REF gets its ACT 2047 to 2055 nCK after the last REF. 0x01C0 differs
  from every maximum in each truncation to 6 to 9 bits (64, 192, 448), so a wrapped value
  fails as well as a raw one. Only gaps between ACTs of reads queued from the round's start
  count (the read queue's entries less the reservations at reset: all 16 at server-rdimm, the
  first 6 at automotive-x8), and none with a rank command of rank 0 inside; the test fails
  unless each setting is measured over two rounds' worth of gaps. The device model keeps the
  test plan's timing and checks every command; the command monitor's violation count is
  printed, not judged (the monitor keeps its own copy of the timing registers).
* ``ddr5_tim_sat`` (server-ddr5): the same on subchannel 0 (rank 0, 16 of its 32 banks) with
  the DFI agent's DDR5 command decoder on the CA bus and the DDR5 maxima: D5_TIM_FAW 255,
  D5_TIM_RRD_S, D5_TIM_RRD_L and D5_TIM_RCD 127, D5_TIM_RFC 2047 (REFab).
* ``sched_rsv`` (server-rdimm and automotive-x8): SCHED_CTRL written with both reservations 15,
  both 0, one 0 and the other 9, one 15 and the other 1, and 12 random pairs, each read back
  against the rule (each at least 1, together at most the read-queue entries of HWCFG1[7:0]
  less one, the RMW field first); after both 15, after both 0 and after the random pairs every
  port sends 40 random reads and writes with 40 % partial strobes over preloaded regions, all
  answered and checked by the scoreboard, with the read queue's reservation assertions on.
* ``regs`` and ``regs_ddr5`` read every timing register back as the page's rule gives it (a
  random value above the maximum as the maximum, REF_RFC's halves at 2047).

Runs, seed 1 (``dv/run_tests.py --build <folder> --jobs 2 --build-jobs 2 --only <name>``).
Before the limits (the RTL of tree ``35a69b1`` with these tests): ``tim_sat`` failed at both
configurations (TIM_FAW 0x01C0: the fifth ACT 448 nCK after the first of its window, 0xFFFF:
65,535 nCK; each value read back as written; REF_RANK0_BUSY 16,371 and 16,370 cycles after a
REF with TIM_RFC 0xFFFF; tRRD 64 and tRCD 63 nCK, which the timing engine saturated for
itself); ``ddr5_tim_sat`` failed (D5_TIM_FAW 0x01C0: 448 nCK; busy 16,370 cycles);
``sched_rsv`` failed at server-rdimm (both fields 0 stored as 0: 4 pairs read back wrong) and
at automotive-x8 (``ard_rdq.a_rsv_kept`` fired at the write of 15 and 15); ``regs`` failed at
both (124 read-back mismatches each), ``regs_ddr5`` at server-ddr5 (96). After (the RTL
of tree ``add9ca8`` with these tests) each passed: ``tim_sat`` tFAW windows 127 to 131 nCK at
server-rdimm (48 windows) and 127 at automotive-x8 (8), tRRD 64, tRCD 63, REF_RANK0_BUSY 498
cycles 132 nCK after the REF, the ACT 2047 nCK after it; ``ddr5_tim_sat`` tFAW 255 (48
windows), tRRD 129, tRCD 127, busy 496 cycles, the ACT 2047 nCK after the REFab; ``sched_rsv``
stored every pair by the rule (automotive-x8: 15 and 15 as 6 and 1) and all its traffic was
answered. The command monitor's counts that ``tim_sat`` prints (server-rdimm 85 before, 110
after) come from the monitor's own copy of the timing registers, which this change does not
touch; at server-ddr5 the monitor's DDR5 copy takes the register file's stored set (70 before,
0 after). Also passed on that tree: ``regs``, ``regs_ddr5``, ``rand_timing`` (seeds 1 and 5,
automotive-x8 2), ``wr_recovery`` (4 runs), ``rsv_change``, ``sw_driver`` (5 runs),
``smoke``, ``refresh_fgr`` (6 runs) and ``failsafe_tcopy`` at server-rdimm and automotive-x8,
and ``smoke``, ``ddr5_rand_mix``, ``ddr5_dev_fault`` and ``ddr5_addr_half`` (every seed of the
full list) and ``regs_ddr5`` at server-ddr5; the unit benches ``unit.timing5`` (seeds 1 to 4),
``unit.dpath5``, ``unit.wrrd5`` and ``unit.chan5`` (seeds 1 to 3 each) passed, and
``unit.sched`` (seeds 1 to 4) and ``unit.sched5`` (seeds 1 to 8) failed only their listed
starvation bound (every error printed a wait over the bound, no assertion fired).

``ddr5_inj_half`` (server-ddr5 table below), seed 1: before the pin compare took the index bits
only (the RTL of tree ``35a69b1``) it failed in its 6 cases of kind 0 with pin[6] = 1 (stored
difference none: both codewords written clean), the other 7 cases stored as expected; after
(the RTL of tree ``add9ca8``) it passed: each of the 13 stored differences the pattern on the
chosen pin or device and codeword only, the 13 reads OKAY with the data, 13 lines clean at the
end.

Performance targets and their measurement
=========================================

All at server-rdimm, fixed timing set, refresh on (``ref_en``), ECC and address folding on,
at the integration page's clocks (AXI ports 500 MHz, controller and DFI 400 MHz).

Data-bus utilization is ``(rd_data_phases + wr_data_phases) / (4 x cycles)`` over the window,
counted on the DFI by the performance monitor (``ard_perf_mon``: read-valid phases, 4 phases
per WR command), which is data beats / (8 x cycles) since every phase carries two beats;
write-CRC beats are not counted. At server-ddr5 ``ard_perf5_mon`` counts the data phases of
both subchannels ("server-ddr5 top level").

The window (``ard_test_perf_base``, at both protocols) holds the refresh of the ranks that carry
the test's traffic at its steady rate, one REF per tREFI. The testbench finds it from the REF
and column commands that it decodes on the DFI (``ard_perf_mon``; at server-ddr5
``ard_perf5_mon`` with the DFI agent's DDR5 decoder, per subchannel and rank), not from the
controller's state:

* The busy ranks are those with column commands in the warm-up, the 2,000 controller cycles
  after the first DFI data phase.
* A busy rank is at its postponement limit from its first REF after the warm-up that follows
  its previous REF by less than 1.5 x tREFI. The refresh manager pulls in no REF of a rank
  with queue entries and asks for an urgent one at the postponement limit (8 REFs at DDR4, 4 at
  server-ddr5, ``REF_CTRL``) or 8 intervals after the rank's last REF (refresh page, "When a
  REF is asked for"), so two REFs of a busy rank that close are at the limit, and from then on
  the rank refreshes once per tREFI. The first REF after the traffic began is not enough: a
  rank that had pulled REFs in before the traffic pays its first REF under traffic at the
  8-interval bound, below the limit, and then skips an interval (run records below).
* The window opens at the first cycle after that, for every busy rank, whose distance to each
  busy rank's REF phase (its last REF, modulo tREFI) is at least tREFI / 8, so that the drain
  before a REF, which varies from one REF to the next, moves no REF across an edge of the
  window. It lasts N x tREFI of the fixed timing set, the smallest whole number of tREFI of at
  least 20,000 cycles: 7 x 3,120 = 21,840 cycles at DDR4, 13 x 1,560 = 20,280 at
  server-ddr5. The traffic runs through the whole window and stops at its end; the drain
  follows.
* The test fails unless every busy rank has exactly N REFs and column commands inside the
  window; it also fails when no rank had column commands in the warm-up or a busy rank has not
  reached its limit 20 x tREFI after it. ``PERF-INFO window:`` lines give the busy ranks, the
  REF from which each is at its limit, the opening cycle and the REFs and column commands of
  every rank in the window.

The starvation tests (``perf_starve``, ``ddr5_perf_starve``) run their load until the window
has passed and check its REFs alike; their figures are the largest waits of every request of
the load, warm-up included. The idle latency tests (``perf_idle_lat``, ``ddr5_perf_idle_lat``)
and ``perf_cnt`` have no window: they measure single reads on an idle controller (no refresh
due) and compare counters with the device model's counts.

Reads of the performance tests go to lines preloaded through the device model's backdoor with
valid codewords: a read of never-written memory is an uncorrectable line, which the controller
retries and answers SLVERR, so it would measure retries rather than reads. The sequential
streams wrap inside 8,192 preloaded lines per port; the random reads pick from a pool of 16,384
preloaded lines at uniform random addresses of ranks 0 and 1.

=========================  =====================================================  ==========
test                       traffic                                                target
=========================  =====================================================  ==========
sequential reads           4 ports, INCR bursts of 8 x 32 B (4 lines), each port  >= 90 %
                           streaming up through its own 16 MiB region, AXI ID =
                           address bits 11:8, up to 16 transactions
                           outstanding per port, default map
2:1 read/write, CRC on     4 ports, each transaction a read with probability 2/3  >= 75 %
                           else a write, INCR 8 x 32 B, full strobes (no RMW),
                           sequential in separate read and write regions, AXI
                           ID = address bits 11:8 (16 IDs in turn in each
                           direction), up to 16 reads and 16 writes
                           outstanding per port, ``wr_crc_en`` = 1
random reads, two ranks    4 ports, single-line reads (INCR 2 x 32 B) at uniform  >= 50 %
                           random line addresses of ranks 0 and 1, AXI ID = the
                           port number, up to 16 reads outstanding per port;
                           valid only if the row-hit rate 1 - n_act / n_rd is
                           below 10 % (else the test fails)
idle row-hit read latency  see below                                              <= 12
starvation                 4 ports, single-line transactions (INCR 2 x 32 B),     <= 160
                           each a read or a write with probability 1/2, at
                           uniform random lines among 4,096 per port (the first
                           4,096 lines of the port's 1 MiB region, port p from
                           AXI address p x 1 MiB, preloaded),
                           AXI ID and AxQOS uniform from 16 values, up to 64
                           reads and 32 writes outstanding per port (the port's
                           limits), every port saturating, ``starve_cap`` = 128
=========================  =====================================================  ==========

A transaction counts as outstanding from the moment the test hands it to the port's driver
(the driver presents one AR and one AW at a time; the others wait at the port) to its last
response. Each port's transactions are drawn and handed over one after the other, so a draw
whose direction is at its limit holds the port's next draws. The figures depend on these
rules: the 2:1 figure on the IDs (same-ID order) and the limits, the starvation figure on the
address span, the read share and the limits. The server-ddr5 tests use the same traffic
("server-ddr5 top level").

Idle row-hit read latency: the controller is idle (queues empty, no refresh due), the row of
the target line is open from a previous read (page policy open), and one single-line read is
issued. Latency = (time of the first R beat - time of the AR handshake - (time of the first
``dfi_rddata_valid`` of the read - time of its DFI RD command)) / 2.5 ns, rounded up, in
controller cycles. The device model records the RD command and read-valid times. A corrected
line (one pin fault injected on that read) takes at most 8 cycles more: <= 20.

Random reads over two ranks (``perf_rand2r``): the row-hit rate 1 - n_act / n_rd is counted
over the utilization window from the DFI (ACT and RD commands); at 10 % or more the test fails,
whatever the utilization, as the figure is then not the one of the target. ``+POOL_LINES=<n>``
draws a pool of n lines instead of 16,384; a small pool repeats lines and rows, which is how
the condition's failure is shown (run records below); the figure of the target is that of the
default pool.

Starvation (``perf_starve``; ``ddr5_perf_starve`` at server-ddr5, "server-ddr5 top level"):
the requirement bounds the wait that a master's request sees ("no request waits more than 160
cycles under full load"). The wait of a line request is the number of controller cycles from
its handshake at the port (AR, or the last W beat of a write) to the DFI column command of the
line, less the cycles in which its rank is inside a refresh (REF to REF + tRFC). The
architecture page ("Budgets") counts the wait from the insertion into the read or write queue
(the wait that the starvation cap bounds, probed on the queue inserts) and reports the handshake
wait beside it; but the admission throttle holds requests in the arbiter and the port while the
queues hold their limit of pending entries (scheduler page, "Admission throttle"), so a held
request's queue wait leaves out the time it was held. The requirements stand above the
architecture: the handshake wait is the figure of the target (line ``PERF max_wait``, verdict
``starve``); the queue wait is measured beside it and checked against the same 160 (line ``PERF
max_queue_wait``, verdict ``starve_queue``); both bounds are the specification's and both must
hold. Each has a verdict of its own ("CI and regression"), which also fails when any of its
waits was not measured; the test's own verdict covers the rest: waits were measured, every
queue insert was matched by a column command (a lost request under the heaviest load), and the
checks of every test (scoreboard, storage, device model).

Every transaction is one line, so each request has one wait; ``starve_cap`` is written and read
back before the traffic; the figures are taken once every posted write has had its column
command (the DFI idle). A column command of a line serves the oldest open request of the same
line and direction; a write command closes every open write request of its line (merged into
its queue entry); a read served by forwarding from the write buffer has no column command and is
closed without a wait by its first R beat. With two requests of one line and direction open, the
monitor cannot tell which one a column command served: the count of such matches and the
largest wait of the other matches are printed (``PERF-INFO``), as are the largest handshake and
queue waits of reads and writes and, for the largest handshake wait, its handshake, queue insert
and column command cycles.

The run records from here to "Runs over the window that holds the refresh" measured the
earlier window (from 2,000 cycles after the first DFI data phase to the last accepted request,
at least 20,000 cycles), which held no REF of a rank busy through it; the starvation load was
1,500 transactions per port.

Runs of these checks (tree ``35a69b1``, the scheduler of main; ``dv/run_tests.py --build build
--jobs 2 --build-jobs 2 --build-workers 1 --tier full --only perf_starve``, then ``--no-build``
with ``--only top.server_rdimm.perf_`` and ``--only rand2r``):

* ``perf_starve`` seed 1: 5,982 handshake waits and 5,988 queue waits measured, every insert
  matched, no request left open; largest handshake wait 520 cycles (reads 300, writes 520),
  missed; largest queue wait 245 (reads 221, writes 245), missed, the figure the test checked
  before it measured the handshake wait (tree ``061840b``, the same scheduler); the largest
  handshake wait is a write whose last W beat came 457 cycles before its queue insert and 520
  before its column command; 16 matches had another open request of their line and
  direction, the largest wait of the others is also 520. The test's own verdict passed.
  Seeds 2 and 3 (the binary alone, ``+TEST=perf_starve +SEED=<n>``): handshake 524 and 507
  cycles, queue 216 and 254.
* ``perf_rand2r`` seed 1: row-hit rate 0.002, 85.26 % (met), passed. With ``+POOL_LINES=16``
  (the binary alone): row-hit rate 0.906 and 88.74 % (the utilization target met), the test
  failed on the row-hit condition; before this check the test printed the rate and passed on
  the utilization alone. ``perf_seq`` 99.62 %, ``perf_rw_crc`` 76.99 %, ``perf_idle_lat`` 10 and
  18 cycles passed. ``ddr5_perf_rand2r`` seed 1, which fails at a row-hit rate of 10 % or more
  (the rate from the device models' ACT and RD counts): rate -0.008 (more ACTs than RDs inside
  the window), 82.14 %, passed.
* ``ddr5_perf_starve`` seed 1: 5,997 inserts, all matched; 6,000 AXI line requests, 5,990
  waits measured (the rest closed by a merge or an R beat), none left open; 38 REFab excluded;
  largest handshake wait 405 cycles (reads 392, writes 405; subchannel 0 405, subchannel 1
  404), missed; largest queue wait 165 (reads 134, writes 165), missed; 13 matches with another
  open request of their line and direction, the largest wait of the others 405. The test's own
  verdict passed. Seeds 2 and 3 (the binary alone): handshake 501 and 412, queue 184 and 185.

2:1 read/write (``perf_rw_crc``): each port draws read or write per transaction with
``$urandom`` (the seed draws the sequence); the AXI ID of a transaction is its address bits
11:8, so the 16 transactions a port may have outstanding in each direction carry 16 IDs in
turn (table above). The test runs on seeds 1 to 8 (``dv/tests/top_tests.txt``):
seeds 1 and 4 in the CI tier, 2, 3 and 5 to 8 in the full list only (CPU time per seed in the
run records below). A seed whose figure misses 75 % fails (``PERF rw_2to1_crc_util ...
MISSED`` and ``TEST FAILED``).

Runs of ``perf_rw_crc`` (figures by seed; the scheduler page, "2:1 read/write mix with write
CRC", holds the forms and their trace):

* Tree ``35a69b1`` (the scheduler before the change), the runner's binary run alone with the
  runner's plusargs (``tb_top +TEST=perf_rw_crc +SEED=<n> +verilator+seed+<n>
  +verilator+rand+reset+2``), seeds 1 to 9: 76.99, 77.12, 75.46, 73.17 (failed), 74.42
  (failed), 76.57, 75.36, 74.80 (failed), 76.29 %; seed 1 also through ``dv/run_tests.py
  --only top.server_rdimm.perf_rw_crc`` (76.99 %, 36 CPU s).
* Tree ``ea6fe82`` (first attempt), ``dv/run_tests.py --build build/a1 --jobs 2 --build-jobs 2
  --tier full --only top.server_rdimm.perf_``, seeds 1 to 8: 79.85, 79.65, 78.98, 76.61,
  76.14, 79.06, 78.58, 77.94 %, 22 to 26 CPU s each.
* Tree ``8a7ddf0`` (second attempt, this scheduler), the same command (``--build build/a2``):
  seeds 1 to 8: 79.69, 78.84, 78.30, 75.74, 76.39, 78.93, 78.58, 77.18 %, all met, 25 to 28
  CPU s each; seeds 9 to 12 (binary alone, not in the list): 78.04, 77.81, 78.77, 78.76 %.
* With a window of at least 60,000 cycles, which holds the REFs of rank 0 (a scratch copy of the
  tree with the test's window as a plusarg, ``+MINWIN=60000``; not in the suite), seeds 1, 4, 5
  and 8: tree ``8a7ddf0`` 75.24, 73.36, 72.95, 73.78 %; tree ``35a69b1`` 72.51, 70.88, 70.79,
  71.25 %.
* With a window that holds the busy rank's refresh at its steady rate: from rank 0's first REF
  after the traffic began, 7 x tREFI (21,840 cycles, seven REFs of rank 0), a scratch copy of the
  test with that window behind a plusarg (``+REFWIN``, not committed), the binary alone with the
  runner's arguments (``tb_top +TEST=perf_rw_crc +SEED=<n> +verilator+seed+<n>
  +verilator+rand+reset+2 +REFWIN``). Tree ``ae5ee13`` (this scheduler): seeds 1, 4, 5 and 8
  73.72, 72.55, 71.35 and 72.36 % (all missed); over the test plan's window the same build gives
  79.69 and 75.74 % on seeds 1 and 4 (``dv/run_tests.py --tier ci --only
  top.server_rdimm.perf_rw_crc``). Forms of the admission throttle tried against it (the scheduler
  page, "With the busy rank's refresh in the window"; neither is in this tree): a service limit at
  the column commands of the last 64 cycles, seeds 1, 2, 4, 5 and 8 76.09, 75.27, 74.21, 73.51 and
  73.24 % (seeds 4, 5 and 8 missed), over the test plan's window 81.75 and 78.52 % on seeds 1 and
  4, ``perf_seq`` 99.64 %, ``perf_rand2r`` 85.55 %, ``perf_idle_lat`` 10 and 18 cycles,
  ``perf_starve`` 518 cycles from the handshake and 245 from the queue insertion (530 and 217 on
  ``ae5ee13``, the same command, ``--only top.server_rdimm.perf_starve``); the service limit at
  twice that count less three eighths of the cap, seeds 1, 4 and 8 75.44, 73.17 and 73.59 %,
  ``perf_starve`` 500 and 248 cycles. Neither kept: the queue wait of ``perf_starve`` got worse,
  and neither met 75 % on every seed measured. Seeds 3, 6 and 7 were not run with this window,
  seed 2 only with the first form.

Other runs on tree ``8a7ddf0`` (``dv/run_tests.py --build build/a2 --jobs 2 --build-jobs 2
--build-workers 1``, with ``--tier`` and ``--only`` as named):

* ``--tier full --only top.server_rdimm.perf_``: ``perf_seq`` 99.62 %, ``perf_rand2r`` 85.26 %,
  ``perf_idle_lat`` 10 and 18 cycles (the figures of ``35a69b1``), ``perf_starve`` 217 cycles
  (reads 190, writes 217; 245 on ``35a69b1``; fails as listed).
* ``--tier ci --only top.server_rdimm.`` (``--no-build``): 90 passed, ``perf_starve`` failed
  as listed; ``qos`` with the line counts of ``35a69b1`` (phase 1: 5,606, 5,586, 290, 280).
  ``cim_block_dep`` seeds 2 to 8 (binary alone): 6 and 7 fail (the known issues' testbench
  weakness), as 2 and 3 do on ``35a69b1``.
* ``--tier ci --only top.automotive_x8.``: 88 passed. ``--tier ci --only top.server_ddr5.``:
  13 passed, ``ddr5_perf_rw`` and ``ddr5_perf_starve`` failed as listed.
* ``--tier full --only top.server_ddr5.ddr5_perf``: ``ddr5_perf_seq`` 92.92 %,
  ``ddr5_perf_rand2r`` 82.14 %, ``ddr5_perf_idle_lat`` 12 and 20 cycles, ``ddr5_perf_rw``
  73.19 % (fails as listed), ``ddr5_perf_starve`` 163 cycles (reads 144, writes 163; fails as
  listed); on ``35a69b1`` (the same command in a copy of that tree): the same first three
  figures, ``ddr5_perf_rw`` 72.22 %, ``ddr5_perf_starve`` 165 cycles (reads 134, writes 165).
* ``--tier full --only unit.sched`` (``unit.sched`` seeds 1 to 4, ``unit.sched5`` seeds 1 to
  8): every seed fails as listed, on the starvation bound only (no legality, address, age,
  halt, work-conservation or drain error), as on ``35a69b1`` (the same command in a copy of that
  tree). Largest waits per seed, this tree against ``35a69b1``: server-rdimm 854, 864, 327,
  879 cycles against 870, 869, 328, 867 (case B of one bank); automotive-x8 199, 190, 174, 187
  against 187, 177, 179, 203; server-ddr5 602, 611, 342, 601, 592, 326, 591, 591 against 592,
  593, 334, 596, 591, 327, 591, 592.
* ``make lint`` (``JOBS=2``) and ``make elab``: pass. ``sby -f ard_sched.sby`` (the credit
  proof, tasks q4, q8, q16): pass. No synthesis was run: the scheduler's timing figure
  (+159.2 ps) is of tree ``9c973c3``.

Runs over the window that holds the refresh (tree ``caaa6d0``; ``dv/run_tests.py --build
build/new --jobs 1 --build-jobs 1 --tier full --only top.server_rdimm.perf_`` and ``--build
build/new5 ... --only top.server_ddr5.ddr5_perf``, run side by side on the shared 8-core host at
a load average of 13 to 18; the seeds that the lists do not hold by the same binaries alone with
the runner's arguments, ``tb_top +TEST=<test> +SEED=<n> +verilator+seed+<n>
+verilator+rand+reset+2``). The server-rdimm binary was built before the last change of
``ard_perf5_mon`` in that commit (its data phases counted from the first idle bus cycle), which
the DDR4 bench does not use. Every busy rank had exactly N REFs in the window in every run:

* Warm-up. server-rdimm: first data at cycle 1,725 to 1,736; rank 0 at its postponement limit
  from its REF at cycle 33,566 to 33,584 (10.2 x tREFI after the first data; rank 1 of
  ``perf_rand2r`` from 34,354), the window opened at 33,956 to 33,974 (34,744 in
  ``perf_rand2r``) and closed 21,840 cycles later. server-ddr5: first data at 478 to 486, both
  subchannels' rank 0 at the limit from cycle 8,944 to 8,959 (rank 1 of ``ddr5_perf_rand2r``
  from 9,721 to 9,727), the window opened at 9,142 to 9,158 (9,922 to 9,930) for 20,280
  cycles.
* ``perf_seq``: seeds 1 to 4 94.78, 94.70, 94.78, 94.78 % (met; seed 5 not run, stopped for
  time). ``perf_rand2r``: seeds 1 to 3 78.58, 78.31, 78.14 %, row-hit rate below 0.01 (met; seeds
  4 and 5 not run). ``perf_rw_crc``: seeds 1 to 8 72.84, 72.86, 72.89, 71.87, 71.07, 73.96,
  73.12, 72.67 % (missed, listed; over the earlier window 75.74 to 79.69 % on ``8a7ddf0``, the
  same scheduler). ``perf_starve`` (largest wait from the AXI handshake / from the queue
  insertion, cycles): seeds 1 to 3 567 / 221, 554 / 357, 550 / 351 (missed, listed; the test's
  own verdict passed, every insert matched); the largest handshake wait of seed 1 came inside
  the window (a write at cycle 48,724), those of seeds 2 and 3 in the warm-up (cycles 16,974 and
  32,784). ``perf_idle_lat`` (no window): 10 and 18 cycles (met).
* ``ddr5_perf_seq``: seeds 1 to 5 90.90 % each (met; 92.92 % over the earlier window on
  ``ef69925``). ``ddr5_perf_rand2r``: 78.92, 78.03, 78.33, 78.93, 78.03 % (met), row-hit rate
  below 0.01. ``ddr5_perf_rw``: 71.00, 72.22, 71.74, 71.76, 71.23 % (missed, listed; 72.93 to
  74.79 % over the earlier window on ``d39cf61``). ``ddr5_perf_starve``: seeds 1 to 3 451 /
  206, 417 / 188, 389 / 173 (missed, listed; the test's own verdict passed). With the first
  form of the window in that commit, whose server-ddr5 data count took random start values of
  the DFI outputs before the reset as data at cycle 0, the server-ddr5 seed-1 figures were the
  same (the window is placed by the REFs), the warm-up's first data at cycle 0 instead of 482.
* CPU s per run (the runner's count, or ``/usr/bin/time`` of the binary alone, one slot; before:
  the binary of tree ``ae5ee13``, the same host and load): ``perf_seq`` 76 before, 184 to 214
  after; ``perf_rw_crc`` 93 (seed 1) before, 167 to 185 after; ``perf_rand2r`` 94 before, 177
  after; ``perf_starve`` 52 before (1,500 transactions per port), 185 to 200 after;
  ``perf_idle_lat`` 15 before, 14 after (no window). server-ddr5 after: ``ddr5_perf_seq`` 22 to
  28, ``ddr5_perf_rand2r`` 24 to 31, ``ddr5_perf_rw`` 22 to 25, ``ddr5_perf_starve`` 24 to 26,
  ``ddr5_perf_idle_lat`` 3; its before was not measured (no binary of tree ``ae5ee13`` at
  server-ddr5 was built). The server-rdimm runs take about 56,000 cycles of traffic instead of
  about 24,000 (8,000 for ``perf_starve``), the server-ddr5 runs about 29,400 instead of about
  22,000. The CI tier holds seed 1 of each and seed 4 of ``perf_rw_crc``: about +490 CPU s at
  server-rdimm on this host.
* ``make lint`` (``JOBS=2``) on tree ``72b180e``: pass. No other test was run on this tree.

Runs of the missed figures over 24 seeds
----------------------------------------

The missed figures are given as bounds for any draw of the test plan's traffic: the lowest (for
a wait, the largest) figure of seeds 1 to 24 less (plus) twice the standard deviation of those
24 figures (the sample deviation), rounded outward to a whole per cent or ten cycles. Such a
bound is derived from the seeds, not proved: a draw outside it is a new finding. Tree
``5856007``, one build per configuration (``dv/run_tests.py --tier full --jobs 2 --build-jobs
2 --only top.server_rdimm.perf_starve`` and ``--only top.server_ddr5.ddr5_perf_starve``), then
every seed by that build's binary alone with the runner's arguments (``tb_top +TEST=<test>
+SEED=<n> +verilator+seed+<n> +verilator+rand+reset+2``), two to eight at a time on the shared
8-core host. The refresh manager's mode-change mend that followed does not act without a mode
change, so the figures are those of the present tree. Seeds 1 to 8 of ``perf_rw_crc``, 1 to 3
of ``perf_starve`` and ``ddr5_perf_starve`` and 1 to 5 of ``ddr5_perf_rw`` repeat the figures
of the runs on ``caaa6d0`` above. Every run passed its window check (exactly N REFs of each
busy rank) and, for the two starvation tests, the test's own verdict (every insert matched):

* ``perf_rw_crc`` (``PERF rw_2to1_crc_util``), seeds 1 to 24: 72.84, 72.86, 72.89, 71.87, 71.07,
  73.96, 73.12, 72.67, 70.93, 73.15, 74.07, 72.86, 71.55, 71.42, 72.77, 72.94, 70.15, 73.15, 72.83,
  73.27, 73.51, 72.55, 71.82, 73.74 %; mean 72.58, standard deviation 0.99, lowest 70.15; lowest
  less twice the deviation 68.2: bound at least 68 %.
* ``perf_starve`` (``PERF max_wait``), seeds 1 to 24: 567, 554, 550, 571, 556, 709, 603, 606, 517,
  629, 520, 649, 486, 578, 565, 580, 578, 566, 536, 549, 555, 528, 566, 556; mean 569.75, standard
  deviation 46.02, largest 709; largest plus twice the deviation 801.0: bound at most 810 cycles.
* ``perf_starve`` (``PERF max_queue_wait``), seeds 1 to 24: 221, 357, 351, 299, 282, 265, 299, 390,
  280, 302, 246, 424, 255, 286, 312, 286, 314, 260, 268, 281, 262, 266, 282, 290; mean 294.92,
  standard deviation 45.96, largest 424; largest plus twice the deviation 515.9: bound at most 520
  cycles.
* ``ddr5_perf_rw`` (``PERF rw_2to1_util_ddr5``), seeds 1 to 24: 71.00, 72.22, 71.74, 71.76, 71.23,
  72.08, 72.34, 72.02, 71.85, 71.25, 71.71, 71.21, 71.92, 72.29, 71.71, 71.89, 72.69, 71.66, 72.50,
  71.76, 71.48, 72.23, 72.22, 71.81 %; mean 71.86, standard deviation 0.43, lowest 71; lowest less
  twice the deviation 70.1: bound at least 70 %.
* ``ddr5_perf_starve`` (``PERF max_wait_ddr5``), seeds 1 to 24: 451, 417, 389, 420, 443, 469, 420,
  436, 448, 428, 475, 422, 427, 427, 438, 457, 444, 410, 450, 429, 444, 402, 503, 429; mean 436.58,
  standard deviation 24.42, largest 503; largest plus twice the deviation 551.8: bound at most 560
  cycles.
* ``ddr5_perf_starve`` (``PERF max_queue_wait_ddr5``), seeds 1 to 24: 206, 188, 173, 190, 163, 173,
  174, 177, 169, 185, 181, 170, 173, 168, 186, 172, 179, 168, 166, 174, 164, 186, 184, 162; mean
  176.29, standard deviation 10.41, largest 206; largest plus twice the deviation 226.8: bound at
  most 230 cycles.

Corner cases
============

Each is a directed test with the device model's hooks; the result is checked by the scoreboard
(correct data or an error response, never OKAY with wrong data) and by the model (no timing
error outside the injected fault).

1. ALERT_n during the write-CRC beats of the next write while a read retry is queued: a line is
   read with a device fault on the read (UE, retry queued), and the next write is sent with a
   write-CRC error (write-path injection) so that ALERT_n falls while the following write's CRC
   beats are on the bus.
2. Demand-scrub write-back racing a port write to the same line: a correctable pin fault on a
   read with demand scrub on, and a port write to the same line issued in the same cycle window.
3. A device marked failed between a read's issue and its decode: the CE threshold is set to
   one less than the errors already counted and a read of a faulted line is issued while a
   second faulted read is in flight.
4. Self-refresh requested with refresh postponed to its limit and a read-modify-write half
   done (``refresh_sr_rmw``): traffic keeps rank 0 busy until its debt reaches
   ``ref_postpone_max`` (8, with no idle REF), a PHY update holds the bus over the rank's next
   tick (the urgent REF held back), and inside it a partial write queues its RMW read and
   software sets REF_PWR_CTRL.sr_req. The RMW completes with the merged data before SRE, the
   debt stands still in self-refresh, and after SRX the postponed REFs come first, then the
   ZQ; the device model checks that the postponed REFs before and after never exceed 8.
5. The monitor blocking a row command in the same cycle that the scheduler issues the column
   command that depends on it: a monitor-rule injection turns an ACT illegal; the column
   command of the same cycle must be blocked as well, and recovery must follow.

Exclusive accesses and secure regions
=====================================

The scoreboard and the C++ model carry the AXI exclusive rules and the monitor's answers,
written from the architecture page (section "Ports: exclusive access and secure regions") and
the AXI specification's exclusive-access section, not from the RTL:

* An exclusive burst that breaks a rule (bytes not a power of two or above 128, more than 16
  beats, address not aligned to the bytes, a cacheable AxCACHE, a FIXED burst of several beats)
  must be answered SLVERR; its write bytes never enter the model.
* A legal exclusive read must be answered EXOKAY on its clean beats; the model records it at
  its last R beat (port, ID, address, size, length, its mapped lines, AR and last-R times).
* A legal exclusive write keeps its bytes until its B. The model answers from the handshake
  times: OKAY when no matching read of its port and ID is recorded (or its shape differs), or a
  write of one of the read's lines certainly came in between (AW after the read's last R beat
  and B before the exclusive write's AW); EXOKAY when the read's data had all returned before
  the write's AW and no write of its lines can have been ordered between the read's AR and the
  write's B; either answer otherwise (and when more reads are recorded than the monitor has
  entries). With EXOKAY the bytes are written into the model, with OKAY none is, so later reads
  and the end-of-test storage check see a failed write leave memory unchanged.
* Secure regions: the test tells the scoreboard the settings it programs; a denied request must
  be answered with the programmed SLVERR or DECERR, reads with zero data, and its write bytes
  never enter the model.

Tests: ``excl`` (both configurations, seeds 1 and 2: directed passing and failing pairs of 1
to 128 bytes, a write of another size and a write without a read, the illegal bursts as reads
and writes, then every port's random pairs racing the other ports' pairs and normal full and
partial writes of the same and the neighbouring lines; EXCL_PASS_COUNT and EXCL_FAIL_COUNT
against the answers), ``sec`` (both configurations: regions of every kind, random AxPROT[1]
traffic beside secure traffic of every port in its own area, the directed denial log with the
interrupt and fault source, DECERR with a secure-only background, the lock and writes ignored
while locked, the denial count), and the unit bench ``unit.excl`` (``doc/units/arb.rst``).

Initialization, updates and faults
==================================

Every test except ``init`` and ``sw_driver`` sets DFI_CTRL.init_skip in the common setup: the
controller ends its initialization list (which waits with RESET_n low after reset) and releases
traffic at once; the device model starts initialized. ``init`` (both configurations) clears
init_skip, programs a
list with short waits (RESET_n low 40 cycles, 100 cycles to CKE, tXPR = tRFC + 10 ns, MR3, MR6,
MR5, MR4, MR2, MR1, MR0 encoded by the test from the model's timing, ZQCL, 1,024 nCK, DFI
handshake), starts it and checks done, not skipped, IRQ_INIT_DONE and 7 MRS and one ZQCL per
rank at the model; then scoreboard-checked traffic under controller updates every 1,500 cycles
and two PHY updates with no fault source set (every region preloaded, so no read is
uncorrectable); then the fault outputs: FAULT_TEST on each output with FAULT_ENABLE and W1C, a
port watchdog of 8 cycles on a four-line read (WDOG_PORT_INFO = port 0, read, the read's ID), a
PHY update held past TMO_PHYUPD (tmo_phyupd only), a read queued with every rank disabled
(wdog_progress only, the read completes after the ranks return) and the fatal halt
(FAULT_CTRL.halt holds a read until FAULT_STATUS is cleared).

Tests of the DFI sequencer, the watchdogs and the fault collector (``dv/tests``, both
configurations; expected values are the specification's, typed in the tests, or the device
model's own observations):

``seq_mrs``
  run-time MRS of MR6 per rank under traffic (the model checks banks closed and tRP at the MRS,
  the test compares the value the model received); MPR reads of locations 0..3 of page 0 per
  rank under traffic against the JEDEC page-0 default pattern (0x55, 0x33, 0x0F, 0x00, every
  pin equal), one MPR read per request at the model and MPR mode left; server-rdimm only:
  RDIMM control words (MRS to MR7) against the model's RCD log; no fault source set. The
  command monitor runs with checking and blocking on: the MPR read's MRS and RD pass through it
  (its MPR mode), so a flagged RD would be blocked and leave MPR_DATA with the timeout flag; the
  test also requires CIM_STATUS[1:0] = 0, CIM_VIOL_COUNT = 0 and CIM_BLOCK_COUNT = 0. MPR entry
  by software MRS: MRS_CMD to MR3 with A2 = 1 on every rank under traffic must be refused
  (INIT_STATUS[15] set, MRS busy and acknowledged clear), with no MRS at the model and no rank in
  MPR mode; the next MRS_CMD (MR6) is issued and clears the refusal.
``seq_mpr_cim``
  the command monitor's MPR mode, blocking on, idle controller, periodic ZQ off: the monitor's
  injection (monitor rule, command code) turns the MPR read's exit MRS into an ACT of the rank
  in MPR mode, which must be blocked under RULE_MPR (CIM_VIOL_INFO: ACT, row slot, rank,
  blocked), followed by one recovery that re-issues the exit MRS (REPLAY_MNT_COUNT one up), no
  ACT at the model and the model out of MPR mode; a second MPR read returns its location and
  leaves MPR mode again. Then the MPR read's RD turned into
  a WR: blocked under RULE_MPR (column slot), MPR_DATA valid with the timeout flag, one
  recovery that re-pends no write (REPLAY_WR_COUNT unchanged), no WR and no MPR read at the
  model, MPR mode left. cim_viol in FAULT_SRC_STATUS after each case; then clean MPR reads of
  every location of every rank with nothing flagged, and checked traffic.
``seq_mpr_alert``
  an MPR read during an ALERT_n recovery: CA parity on (PL = 0), blocking on, idle controller;
  the monitor's injection inverts the CA parity of the MPR read's entry MRS, the model ignores
  it and the RD (``ignored_rd_no_valid``: no valid for a read no device executed): MPR_DATA
  valid with the timeout flag, one CA parity error at the model, one read without valid, one
  recovery with a CA parity alert and no gap, limit or timeout, at least the two MRS to MR3
  re-issued, every rank out of MPR mode at the model, nothing flagged; ca_alert in
  FAULT_SRC_STATUS; a second MPR read returns its location; checked traffic.
``init_rcw`` (server-rdimm)
  the list of ``init`` with two RCW steps after CKE high (one to every rank, one to ranks 1 and
  3; the training handoff and the final wait left out to make room, the test waits tDLLK
  after done): the model's RCD log holds each control word for its rank in list order, lowest
  rank first, and nothing else; 7 MRS and one ZQCL per rank (the model checks the power-up
  sequence); checked traffic.
``seq_upd``
  one PHY update of each type 0..3 under traffic (types 1 and 3 with PREA first: every bank
  closed in the model at the acknowledge), each acknowledged within TMO_PHYUPD_RESP, no command
  or data enable while acknowledged; controller updates every 700 cycles under traffic (spacing
  within the drain time); a controller update after self-refresh exit (REF_PWR_CTRL.sr_req).
``seq_upd_lp``
  PHY updates of every type with UPD_CTRL = 0xF (precharge first) while ranks are in
  precharge power-down (REF_PD_IDLE random 20..50, every rank idle), beside a busy rank 0
  (server-rdimm) and in self-refresh (REF_PWR_CTRL.sr_req): each acknowledged within
  TMO_PHYUPD_RESP (512 cycles), every bank closed in the model at the acknowledge, no command or
  data enable while acknowledged, no fault source, traffic answered after each phase.
``seq_ctrlupd_race``
  controller updates every 400 cycles under traffic with TMO_CTRLUPD = 40 (tmo_ctrlupd at CE);
  the agent keeps dfi_ctrlupd_ack 8 cycles after the request falls and answers after a delay
  swept over 36..46 cycles, so that one delay puts the acknowledge into the cycle of the
  withdrawal at the timeout: no command or data enable while dfi_ctrlupd_ack is high (test
  monitor and model), at least one such acknowledge seen, no source but tmo_ctrlupd.
``seq_fields``
  MPR_DATA read first after reset (random start state of every flop): 0x00000000. MRS_CMD,
  UPD_CTRL, CTRLUPD_INTERVAL, MPR_CMD and the 16 INIT_STEP_OP / ARG written with all ones,
  zeros and random values: each reads back the written value under its fields (the register
  model's writable bits, typed from ``doc/registers.rst``) and 0 elsewhere; reset values
  written back. ``regs`` checks the same masks and reset values with the other registers.
``seq_init_reset``
  reset of the whole block under traffic while the reset-value list holds RESET_n low, then the
  short list of ``init`` checked by the model, then checked traffic.
The watchdog and timeout tests ``wdog_tmo``, ``wdog_init``, ``wdog_port``, ``wdog_port_time``,
``wdog_refresh``, ``wdog_progress``, ``lp_tmo``, ``quiesce_tmo`` and the faults of ``init`` run
with the fail-safe state switched off (FAILSAFE_CTRL.en = 0): they check each report with the
controller serving on after it (and ``wdog_progress`` the halt of FAULT_CTRL.halt, which
applies with the fail-safe off); the fail-safe reaction is checked by the ``failsafe_*`` tests
below.

``wdog_tmo``
  TMO_CTRLUPD with the agent withholding dfi_ctrlupd_ack (request withdrawn, traffic resumes),
  TMO_PHYUPD0..3 each (a held update of that type past its limit fires, within it and of the
  other types does not), TMO_PHYUPD_RESP, ALERT_n held low past ALERT_TIMEOUT (alert_tmo).
``wdog_init``
  the agent withholds dfi_init_complete: tmo_init, no command, reads held; the list proceeds
  when the agent raises it. Then, under traffic with TMO_INIT = 0, the agent drops
  dfi_init_complete without dfi_init_start: tmo_init (fatal, IRQ_FAULT) within 50 cycles.
``wdog_port``
  RREADY withheld on port 0 and BREADY on the last port: WDOG_PORT_INFO names port,
  direction and ID (at automotive-x8 the B FIFO holds all 8 writes the port accepts, so the
  write is outstanding only because its B handshake has not happened); every transaction
  completes after readiness returns.
``wdog_refresh``
  REF_CTRL.ref_en = 0: no REF at the model, the report not before 8 x tREFI and by 9 x tREFI +
  WDOG_REFRESH after the last REF; REFs resume after re-enabling (model refresh checks off).
``wdog_progress``
  no report while a PHY update holds issue; FAULT_CTRL.halt after a real fatal event (a PHY
  update past its limit): no RD or ACT at the model, the read outstanding, wdog_progress
  reported; clearing the fatal status releases the read.
Fail-safe state after a fatal fault (``dv/tests/ard_test_failsafe_base.svh``; architecture
page, "Errors and faults", any fatal fault; ``doc/units/safety.rst``, "Fail-safe"). One test per
fatal source, both configurations: ``failsafe_alert_limit`` (ALERT_LIMIT = 2, four forced
pulses), ``failsafe_alert_tmo`` (ALERT_n low for 4 x ALERT_TIMEOUT), ``failsafe_tcopy``
(timing-copy parity, injection kind 8), ``failsafe_wdog_port`` (WDOG_PORT = 64),
``failsafe_wdog_refresh`` (REF_CTRL.ref_en = 0), ``failsafe_wdog_progress`` (every rank
disabled), ``failsafe_tmo_phyupd`` and ``failsafe_tmo_ctrlupd`` (handshake timeouts). Each
brings the DRAM up through the controller's list, runs clean traffic, draws FAILSAFE_DRAIN in
200..1000 cycles and induces its fault under random reads and writes (full and partial lines,
bursts) on every port. From ``o_fault_fatal`` on the scoreboard takes each response's class
from the C++ model's fail-safe rules (``dv/model``: SLVERR for a transaction accepted after the
drain; its normal answer, OKAY only with correct data, or SLVERR beat by beat for one accepted
before; a write answered SLVERR may or may not be stored). Checks: FAILSAFE in the drain
state during the drain and active after it; traffic for 3,000 cycles after the drain, every
transaction answered (the cycle watchdog ends a hang); no RD, WR or ACT at the device model
after the drain; FAILSAFE cause = the source, one entry, ports idle; FAILSAFE_COUNT equal to
the scoreboard's count of fail-safe answers (within the count of SLVERR answers where alert
recoveries may also answer SLVERR); FAILSAFE_TIME inside the run; IRQ_FAILSAFE; then the
shipped driver's ``ard_failsafe_reinit`` over the driver mailbox (soft reset, the power-up list
checked again by the device model with 7 MRS per rank, faults cleared, release), and written,
read-back traffic with every response checked and no fault source raised. Not covered: the
fail-safe after ``tmo_init``, ``tmo_lp``, ``tmo_quiesce`` and with FAILSAFE_DRAIN = 0.

``fault_rdvalid``
  a read returned without dfi_rddata_valid (model knob ``rd_valid_drop``) in an idle
  controller: exactly one more RD at the model, of the same line, with an ACT between the two
  RDs (the read queue's reissue with a row reopen), correct data with OKAY, rd_valid UE (its reset severity: a fatal one would enter the
  fail-safe); the
  same with severity CE (o_fault_ce) and with the source disabled (no status, no output); then,
  with retry_max = 2, every burst of one read without valid: 1 + retry_max RDs and missing
  valids at the model, the read answered SLVERR, FAULT_SRC_STATUS = rd_valid only (ecc_ue is
  for decoded lines, ``doc/units/rdret.rst``), the error log's latest record class UE, source
  port, the line's address; the same line read again returns OKAY with its data. Then 6 rounds
  of random full-line traffic on every port, in each of which one read burst loses its valid
  10 to 60 cycles into the round, with other reads in flight (rd_valid as CE): every read
  answered OKAY with its data (scoreboard, in the AXI order rules), one missing valid at the
  model per round that dropped one (at least 3 of the 6 must), rd_valid and o_fault_ce set.
``fault_selftest``
  FAULT_TEST on each output alone with IRQ_FAULT and the interrupt output, FAULT_ENABLE per
  output, W1C.

Software driver
===============

``sw_driver`` runs the shipped driver (``sw/ard_driver.c``) against the RTL as an integrator
calls it: seed 1 on both configurations with the DRAM modes off, seed 2 on both with CA parity
and write CRC (``+SW_MODES=3``), seed 3 on automotive-x8 with gear-down (``+SW_MODES=4``); the
device model runs with the same modes and the test PHY's latencies for them. The driver runs in
a POSIX thread of the simulator; the testbench's register-access layer (``dv/sw/ard_io_dpi.c``)
posts each ``ard_read`` and ``ard_write`` to a mailbox and waits; the test polls the mailbox
every two APB cycles through DPI, performs the access on the APB agent and answers, so exactly
one side runs at a time and the run is deterministic. The flow (``dv/sw/ard_sw_flow.c``) checks
every driver return code, reports the values the driver returns, and stops at eight sync points
where the test acts and compares:

* Header constants, before the flow: every register address of the RTL register packages
  (register file, refresh, safety and sequencer, scrub and error log, monitor), and the fields
  and encodings that the header names (interrupt bits, counts, DFI_CTRL, CTRL, error-log
  classes and sources, fault severities, monitor, refresh, scrub, sequencer and watchdog
  fields, initialization operations) against the header's table built with a stringizing
  macro (``dv/sw/ard_regs_table.c``). A missing or different value fails, and so does a header
  entry that no RTL constant matched.
* Bring-up: the common register programming is skipped. ``ard_init`` (HWCFG0 ports, ranks and
  device width against the configuration), the recommended address map (the C++ model keeps
  the same map, so the scoreboard and the end-of-test storage check see any difference), and
  ``ard_dram_init`` with RESET_n low 40 cycles and CKE 100 cycles later. The device model runs
  its initialization checks (init_skip off, its RESET_n and CKE minimums set to the list's 160
  and 400 nCK): RESET_n and CKE order, tXPR, the MR3, MR6, MR5, MR4, MR2, MR1, MR0 order and
  values against its timing (MR5 parity latency, MR3 gear-down), ZQCL and tZQinit, tDLLK.
  Then INIT_STATUS (done, not skipped, RESET_n, CKE of every rank), DFI_CTRL (the modes,
  init_skip clear, every rank enabled), the three DFI latencies against the model's,
  IRQ_STATUS = INIT_DONE only, nothing served by
  ``ard_irq_service`` (INIT_DONE is not an error interrupt), 7 MRS and one ZQCL per rank.
* Traffic: 32 full-line writes and 40 random transactions per port on preloaded regions, then
  8 full-line writes per port each followed 0 to 56 cycles later by a read of the same line
  (reads that the arbiter may forward from the write buffer), checked by the scoreboard.
* Performance counters (``ard_perf_read``): RD, WR and ACT equal the model's counts, read and
  write beats 8 per burst, PERF_CYCLES within 16 of the cycles the testbench counted between
  the driver's clear and snapshot writes, ``ard_perf_util_permille`` from the counters. The
  testbench counts the other three from the register description (``doc/registers.rst``,
  "Performance counters"), not from the RTL: PERF_PRE against the PRE, PREA, RDA and WRA
  commands that it decodes on the DFI phases (the performance monitor's decoder) between the
  clear and the snapshot; PERF_ROW_HIT against the column commands whose bank had no ACT since
  its previous column command or precharge; PERF_FWD against the read lines answered on AXI
  less the RDs at the device model (the traffic has only full-line writes and no fault before
  the snapshot, so every read line is served once, by a DRAM read or by forwarding). An event
  within 40 cycles of the clear or the snapshot write may fall on either side of it (the APB
  crossing and the two-cycle counting delay): the counter must lie between the count without
  and with such events (equal when none falls there, as in every run so far); no precharge or
  no row hit seen at all fails the test.
* ``ard_mrs_write`` of MR6 (tCCD_L and a VrefDQ value) per rank: one MRS per rank at the
  model, which received the value the driver wrote.
* ``ard_mpr_read`` of locations 0..3 per rank: MPR_DATA valid with the model's page-0 pattern
  (bit 7 = UI0 of DQ0), one MPR read per request, MPR mode off after.
* Error path: before the injection the log holds no record and no fault source is set; the
  test flips one pin of one read burst (random pin and pattern, announced to the scoreboard)
  on a written line of port 0: a CE, corrected data, ``o_fault_ce`` and ``o_irq`` high.
  ``ard_elog_read``: two valid records (first and latest), each with the expected line
  address, syndromes, class CE, source port 0, the pin's device, last decode, no mark, the
  lowest position and retry 0 as ``ard_elog_sb`` predicts from the stored burst with the
  pin flipped; overflow 0; no record after the clear. ``ard_fault_service``: source ecc_ce
  only, FAULT_STATUS CE, no watchdog report, nothing after the service, ``o_fault_ce`` low.
  ``ard_irq_service``: ECC_CE, FAULT and ELOG served and counted once each, nothing after,
  ``o_irq`` low.
* ``ard_dev_mark``: without the no-margin permission one mark is taken at server-rdimm (4 check
  symbols left) and refused at automotive-x8 (ARD_ERR_REFUSED, DEV_MARK still 0); with it the
  device's bit is set in both, DEV_MARK_CTRL reads back its old value (the driver restores
  it), and DEV_MARK reads 0 after unmarking.

The test fails on any difference, on a PSLVERR of a driver access, on a flow status other
than 0, and when the flow does not reach all eight sync points.

Command/address errors
======================

Tests of the command/address error handling (``dv/tests``):

* ``ca_err`` (+CA_PINS=1, 2, 0 for all pins; CA parity on): for each command kind ACT, PRE,
  PREA, RD, RDA, WR, WRA, REF, MRS, ZQCS a read-only and a write-only window (column kinds only
  the window of their own direction) with CA errors from the device model, one after the
  other: five per window with one or two pins, the pins of each error drawn from one CA pin
  group (two neighbouring groups for two pins), the groups taken in turn per command class of
  the coverage, so that the windows of a class reach all nine groups; two per window with all
  pins. Queue traffic carries ACT, PRE, RD, RDA, WR and WRA; the test makes the others itself
  while that traffic keeps banks open: REF and ZQCS of every rank through ``REF_CMD``, a
  run-time MRS of MR4 with the op code the programmed initialization list holds (read back from
  ``INIT_STEP_*``, so the device state is unchanged) through ``MRS_CMD`` and ``INIT_CTRL.mrs``;
  each of them finds banks of its rank open and is preceded by the scheduler's PREA of the
  rank, which gives the PREA window its command (the recovery's own PREA also counts there).
  After each window a storage scan (write escapes and damaged lines counted, printed and
  repaired through the backdoor) and clean reads that must return OKAY with the model's data.
  One-pin errors must leave no escape and no damaged line (recovery and replay); every read
  returns correct data or an error response (scoreboard); a planned error that was not applied
  (its command not issued) fails the test. The errors come in bursts: before a burst that would
  take the run of consecutive recoveries past ``ALERT_LIMIT``, the test lets the run end
  (``CIM_STATE[23:16]`` back to 0 after ``ALERT_QUIET`` quiet cycles), and a recovery that ended
  fatally (limit or ALERT_n timeout in ``CIM_STATUS``) ends the test at once.
* ``wr_crc_err``: transmission errors on write data (one pin, one beat, CRC beats included,
  the devices in turn); every write must be re-issued (no damaged line), reads return the
  model's data.
* ``alert_crc_retry``: corner case 1 with the device model's own injections (an uncorrectable
  device fault on the next read, a CRC-beat error on the next write, tCRC_ALERT = 3 nCK, the
  devices in turn), 24 rounds; the model counts the alerts that fall during a later write's CRC
  beats, and at least one must. One recovery per round, about 2,200 cycles apart: the run of
  consecutive recoveries is let end before it passes ``ALERT_LIMIT`` (default 16, whose fatal
  reaction holds the halt until reset and is not what this test checks), a fatal recovery ends
  the test at once, and the watchdog (24 rounds of 8,000 cycles) ends a stuck run.
* ``cim_block_dep``: corner case 5 through the monitor's diagnostic injection of the n-th ACT
  (bank, bank group, row, or earlier phases) with blocking on: a command blocked, a recovery
  counted, the device model sees no column command to a closed bank, the data is correct. The
  earlier-phase case is made illegal by the timing set: in an idle controller two lines of one
  bank and two rows are read (or written) together; the second ACT is due D nCK after the first
  (on phase 0), D = max(tRC, tRAS + tRP, max(tRCD - AL, 1) + AL + tRTP + tRP) for reads (CWL + 4
  + tWR in place of tRTP for writes, used when the read D is a multiple of 4), read from the
  timing registers, and the injection moves it D mod 4 phases earlier, to phase 0. The
  same-cycle dependent column command is checked directly in the monitor's unit testbench.
* ``cim_replay_sched``: the recovery re-issues a blocked command as the scheduler made it.
  Blocking on, periodic refresh and ZQ off, at server-rdimm ranks 0 and 1 populated. Cases
  (``+CIM_CASE=ref``, ``mrs``, ``zqcs``, ``mpr`` runs one): the software REF, MRS (MR6) and
  ZQCS of rank 0 with the rank changed by the injection (XOR 2, a rank not populated), and an
  MPR read of rank 0 whose exit MRS becomes an ACT. Each must be flagged (RULE_RANK_EN, RULE_MPR)
  and blocked, the recovery must end within 2,000 cycles with one re-issue (REPLAY_MNT_COUNT),
  the device model must see exactly one such command, on rank 0 (MR6 holding the op code; for
  the MPR read, the rank out of MPR mode), and traffic to rank 0 must follow with correct data,
  no further violation or recovery, and only cim_viol in FAULT_SRC_STATUS.
* ``cim_pwr_block``: a blocked power-down or self-refresh entry. Blocking on, every rank
  populated, the device model's refresh-debt and ZQ-after-exit checks on. Cases (``+CIM_CASE=
  pde``, ``sre``): the first PDE on REF_PD_IDLE = 40 without traffic becomes a PDX, the first
  SRE on REF_PWR_CTRL.sr_req an SRX (the request held for two refresh intervals); the exit must
  be flagged (RULE_PD_STATE, RULE_SR_STATE) and blocked, the recovery must end within 4,000
  cycles, the blocked rank must be in power-down or self-refresh for the refresh manager and the
  device model, every rank's device-model power state must equal REF_STATUS after the recovery,
  in self-refresh and after the traffic that follows (correct data, no further violation or
  recovery, only cim_viol).
* ``cim_lp_block``: a blocked power-down or self-refresh entry with the DFI low-power handshake
  and the DRAM clock stop on (REF_CTRL ``sr_clk_dis``, ``lp_pd_en``, ``lp_sr_en``), blocking on,
  the device model's refresh-debt and ZQ-after-exit checks on, every rank populated. Cases
  (``+CIM_CASE=sre``, ``pde``): the NR-th SRE on REF_PWR_CTRL.sr_req (the last rank's, the
  others already in self-refresh) becomes an SRX, the request held for two refresh intervals;
  the NR-th PDE on REF_PD_IDLE = 40 without traffic becomes a PDX. The exit must be flagged and
  blocked and the recovery must end; the device model's low-power and clock rules (below, "DFI
  agent": no ``dfi_dram_clk_disable`` outside self-refresh or before tCKSRE, no request unless
  every rank is in power-down or self-refresh, no command and no CKE change while
  ``dfi_lp_ack`` is high) must report nothing; within the case the DRAM clock must stop (sre)
  and a request must be acknowledged (both), so the rules are exercised; every rank's
  device-model power state must equal REF_STATUS in low power and after the traffic that
  follows (correct data, no further violation or recovery, only cim_viol).
* ``cim_phase_move``: the early-phase injection with checking only. Reads of preloaded lines in
  rounds, open page policy (a dropped RDA would leave its bank open, which checking only does
  not recover); in each the n-th ACT (n from 6 to 29) is moved 1 (three rounds of four), 2 or 3
  phases earlier. The
  controller's row timing (tRP, tRC, tRRD_S, tRRD_L, tFAW, tRFC) is programmed 3 nCK above the
  device model's and periodic ZQ is off, so a moved ACT that meets no other command is legal at
  the model. A moved ACT on the phase of its cycle's column command must not stop the run: the
  column command is flagged (RULE_SAME_PHASE, not blocked), the DFI carries the ACT, and the
  read is retried; the rounds go on until three ended so (at most 200), at least one must, no
  error response is accepted, no command is blocked, and the device model and the scoreboard
  find no error.
* ``ref_replay_cim`` and ``ref_replay_srx`` (CA parity on, the 2x or 4x mode by the run-time
  mode change, REF_LIMIT 8 REFs of the mode, no idle REF; ``+FGR``, ``+BLOCK=1`` for blocking):
  the REF count of a rank after a recovery that re-issued a REF of its alert window, and the
  self-refresh period that follows, with the rank's count aligned by software REFs. In
  ``ref_replay_cim`` the REF itself has the inverted CA parity (the device ignores it, the
  replay executes it; the device's count is a multiple of the mode at the entry); in
  ``ref_replay_srx`` a ZQCS after it (of rank 0 at server-rdimm, the REF on rank 1; of the
  same rank tRFC later at automotive-x8, with a CA parity window raised to cover the REF),
  so the device has executed the REF and its re-issue and needs the extra REFs after the exit.
  Checks: one alert, the recovery and its re-issues, the device model's count against the
  refresh manager's (REF_RANK state), whether the device model asked for extra REFs at the
  exit (the scenario), the extra REFs of the mode between the SRX and its ZQ (the monitor's and
  the refresh page's rule after such a recovery), no command flagged or blocked by the monitor
  in the traffic on every rank after the exit, the device model's timing and refresh rules.
* ``ref_replay_mode`` (settings of ``ref_replay_cim``; 2x, ``+FGR=4`` for 4x): a software REF
  of every rank, then four reads of rank 0 whose first ACT has the inverted CA parity
  (CIM_INJ_SEL = ACT), the CA parity window raised to cover the REFs; the device executed every
  REF before the failing ACT and executes its re-issue. Then the change to 1x by the refresh
  page's procedure. Checks: one alert and one CA parity error in the device model, the
  failing ACT and a fresh one, the re-issue of every REF (two REFs of each rank on the DFI,
  both counted by the device model), and before each rank's MR3 (no REF in the hold) the
  DDR4 standard's rule at a mode change ("Fine Granularity Refresh Mode", changing the refresh
  rate): the device model's REF count of the mode since the last SRX or mode change is a
  multiple of the mode (the device model flags the same at the MR3), and so is the count of
  the other case of the window (the device ignored the first REF: one fewer), which holds only
  with an SRX of the rank after the recovery followed by at least the mode's number of REFs
  before its ZQ; traffic on every rank after the change, no command flagged or blocked by the
  monitor.
* ``ref_hold_alert`` (settings of ``ref_replay_cim``; seed 1 2x, seed 2 ``+FGR=4``, at
  server-rdimm seed 3 2x with ``+HOLD_TRAFFIC=1``): a CA parity alert in the hold of the change
  to 1x, on the MR3 write that changes the mode. Every rank's count is left off a multiple of
  the mode by software REFs, so that the change begins with aligning REFs; then
  CIM_ALERT_WIN[7:0] = 255, CIM_INJ_SEL = the next MRS, INJ_CTRL CA parity once, MRS_CMD = rank
  0's MR3 of 1x, REF_CTRL to 1x, REF_STATUS polled until mode_hold, the driver's MR3 writes of
  every rank (rank 0's fails parity and the recovery re-issues it) and REF_CMD.mode_done. Seed 3
  keeps random reads and writes (80 % full-line writes) on every port from before the change
  until the recovery has finished, so that more than 16 commands of the history fall inside the
  window (the replay gap, counted); at automotive-x8 the 8-entry write queue, whose entries
  retire no sooner than the window (``SCHED_RETIRE``), keeps at most 8 writes in a window, so
  the case does not arise there. Checks: the device model reports nothing (its FGR rule at the
  MR3 it executes included); from the DFI alone (every REF, SRX, MR3 with its mode and its CA
  parity, and ALERT_n), at every MR3 of every rank that passes parity and changes the rank's
  mode, the rank's REFs since its previous mode change or SRX are a multiple of the old mode
  both with every REF counted and without the REFs inside any alert window (CIM_ALERT_WIN[7:0]
  cycles back from the monitor's sight of ALERT_n, taken from the DFI's ALERT_n with 4 cycles
  more), one such check per rank; one alert, one CA parity error, rank 0's MR3 with the inverted
  parity after mode_hold, ALERT_n after it and the re-issue of the MR3 (1x, parity good) after
  ALERT_n; a replay gap with traffic in the hold and none without; the change complete
  (mode_pend clear, REF_CTRL and every device's MR3 in 1x); traffic on every rank before and
  after checked by the scoreboard, no command flagged or blocked by the monitor.
* ``ref_mode_swref`` (reset REF_LIMIT and REF_IDLE; server-rdimm seed 1 ``+RANK=0``, seed 2
  ``+RANK=3``, automotive-x8 ``+RANK=0``): a software REF pending at the pull-in limit when a
  change of the mode begins. The 2x mode by the driver's procedure, the controller idle until
  the rank has pulled in 16 REF2x with an even count of the mode (REF_RANKr_STATE), REF_CMD
  with the rank's bit, a random 20 to 120 cycles later REF_CTRL to 1x, REF_STATUS polled, the
  MR3 writes and mode_done. Checks: mode_hold within 2 intervals of 2x of the fixed timing
  set's tREFI plus 256 cycles plus 64 for the polling (3,440 cycles) from REF_CMD (refresh
  page, "Mode change at run time": the software REF at the next tick, the aligning REF at the
  one after it, then the wait after the rank's last REF); a REF of the rank on the DFI between
  REF_CMD and the hold, REF_RANKr_STATE[23] clear in the hold, no REF between the hold and the
  MR3 writes, an even number of REF2x on the DFI between each rank's MR3 writes, the change
  complete (mode_pend clear, every device's MR3 in 1x), the device model's rules, and traffic
  on every rank afterwards checked by the scoreboard, no command flagged by the monitor.
* ``cim_tim_sat``: nine bank and bank-group timing registers (tRCD, tRP, tRC, tRTP, tWR,
  tRRD_S/L, tWTR_S/L; with ``+CCD=1`` also tCCD_S/L) written above their legal maximum (seed 1
  the maximum + 1, seed 2 0xFFFF, others random), the device model at the maxima, blocking on,
  random reads and full and partial writes: the monitor flags and blocks nothing, no read is
  answered SLVERR. The DDR5 monitor's copy is checked by ``unit.cim5``
  (section C: a set with fields above their maxima, saturated by the bench's reference).
* ``cim_tcopy_strb`` (seed 1 in the 1x refresh mode, seed 2 ``+FGR=2``, seed 3 ``+FGR=4``):
  timing registers written above their maximum with all strobes, then in their low byte with
  PSTRB 0001: TIM_RCD 0x0140 then 0x18, TIM_WTR_L 0x0120 then 0x0C, TIM_RFC 0x0900 then 0x30;
  in 2x and 4x also REF_RFC 0x0900_0900 then 0x0030_0030 with PSTRB 0101, then the refresh
  mode change. Each register reads back as the registers page's rule gives it, typed in the
  test (the byte merged into the stored, saturated value, then saturated: 24, 12, 0x0730, and
  0x0730 in both REF_RFC halves); the device model keeps the test plan's timing; blocking on,
  random reads and full and partial writes with refresh: the monitor flags and blocks nothing,
  no recovery runs, no read is answered SLVERR. At server-ddr5 the monitor's copy takes the
  register file's stored set whole (``doc/units/cim.rst``, "DDR5"), so a byte write reaches it
  merged and saturated; the test does not run there.


Low-power and quiesce handshakes
================================

``lp``, ``lp_tmo``, ``lp_ack_race``, ``quiesce``, ``quiesce_tmo``, ``quiesce_idle`` and
``quiesce_skew`` (both configurations; what each checks is in ``doc/units/refresh.rst``,
"Verification"; ``lp_tmo`` includes a PHY that never drops
``dfi_lp_ack``, the device model's ``lp_ack_stuck``). ``quiesce_scrub`` (both configurations):
with demand scrub on, each of 6 rounds reads 3 lines per port that hold a stored one-pin error
and raises the quiesce request in the cycle after the first of those reads is taken, so that
corrected reads and their write-backs are in flight at the request; at the acknowledge every
write-back counted in SCRUB_DEMAND_CNT has been sent or dropped (SCRUB_WB_CNT) and each line
whose read was answered is stored clean, besides the base test's checks (no command but REF and
ZQCS while acknowledged). Expected values are those of the register
description: the wakeup value programmed for the state, a timeout T reported and the request
withdrawn T to T + 8 cycles after the request rose, the severity programmed for the source; at
the quiesce acknowledge every accepted transaction answered and no burst half taken, and while
it is high no AXI request taken and no command but REF and ZQCS (none with quiesce_sr). The
DFI low-power rules are the device model's (below).

Cover points
============

Collected with covergroups (plain crosses), read from the coverage data file:

* error type x command x pin, in two covergroups so that every bin can be hit: CA errors
  (``cg_err_ca``) type {CA 1 pin, CA 2 pins, CA all pins, CA parity detected} x command {ACT,
  RD, WR, PRE, other} x pin group {A0..A9 column, A10, A11..A13, A14..A16, A17, BA, BG, ACT_n,
  PAR} (180 bins, from the device model's records in ``ca_err``); data-side errors
  (``cg_err_data``) type {write CRC, data pin on read, data pin on write, data device on read,
  data device on write} x device, the command being fixed by the type (write CRC from
  ``wr_crc_err`` and ``alert_crc_retry``, data device on read from ``alert_crc_retry``, the
  others from the ECC tests). For CA errors also pins {1, 2, all} x exact command kind {ACT,
  PRE, PREA, RD, RDA, WR, WRA, REF, MRS, ZQCS, ZQCL, SRE} x caught by CA parity
  (``ard_cov::sample_ca`` from the device model's records; ZQCL and SRE are not planted by the
  CA tests).
* burst type x size x length: {INCR, WRAP, FIXED} x AxSIZE 0..5 x AxLEN {1, 2, 3..4, 5..8,
  9..16, 17..256} (WRAP only 2, 4, 8, 16).
* queue occupancy: read and write queue levels {empty, 1..25 %, 26..50 %, 51..75 %, 76..99 %,
  full}, and the write queue at ``wr_hi_wm`` and ``wr_lo_wm``.
* ECC: decoded class {CLEAN, CE, ADDR, POISON, UE} x source {data fault on read, CA error on RD,
  CA error on WR, poisoned line, mark during a read} x shape {none, 1 pin, 2 pins of one device,
  whole device, device and pin, two devices, address symbols} x marked devices {0, 1, 2}, per
  read line whose class the model predicts or the directed test knows.
* turnaround kinds (from the model's ``last_cmd_*`` fields): RD->RD and WR->WR {same bank group,
  other bank group, other rank}, RD->WR, WR->RD {same bank group, other bank group, other rank},
  ACT->ACT {same bank group, other bank group, tFAW-limited}, each with write CRC off and on.

Sampled inside the units by modules bound into them in the top-level builds
(``dv/cov/ard_cov_bind.sv``; they read the unit's ports and registers and drive nothing; every
instance of a unit adds to one set of bins):

* alert recovery (``ard_cim_rec``): every recovery state {idle, drain, wait, PREA, replay,
  done, fatal} x the trigger {a recovery that includes an ALERT_n pulse, one of blocked
  commands only}, and every
  recovery event {alert start, CA alert, CRC alert, timeout, consecutive-alert limit, replay
  gap, done after an alert, done after a block, write re-pended, REF/MRS/ZQ replayed}.
* refresh states (``ard_refresh_rank``), at every acknowledged REF: the debt against the
  limits of the mode in force {pulled in to the limit, pulled in, none, postponed, postponed to
  the limit} x mode {1x, 2x, 4x}; urgent x mode; the extra REFs after a self-refresh exit x
  mode; and every maintenance command {REF, ZQCS, PREA, PDE, PDX, SRE, SRX} x mode.
* power states: the DFI low-power handshake (``ard_refresh_lp``) states {idle, entry, request,
  on, drop, hold, clock on}; power-down and self-refresh entries and exits per mode above.
* scrub and log paths: the scrub unit (``ard_scrub``) {scrub read issued, strong maintenance
  write, weak write-back, poisoned write, weak write dropped, port hold, scrub UE, pass done,
  ECC initialization done}; the error log (``ard_errlog``) decoded class {CE, ADDR, POISON, UE}
  x read kind {port, RMW, scrub}, and its other sources {write-buffer CE, UE, encoder parity,
  read-data valid, CA alert, CRC alert, monitor violation, device mark, mark refused, no-margin
  mark}.
* fault sources (``ard_safety``): every source of the fault collector, the watchdogs and
  handshake timeouts among them, each time it pulses.

ECC decoder verification
========================

Expected values come from two implementations written from the decoder policy of the
specification, neither from the design: the galois package (``dv/model/gen_dec_vectors.py``,
the package's Reed-Solomon decoder with erasures on the shortened code, then the policy's
classification) and the C++ model's own decoder (``dv/model/ard_model.cpp``: Berlekamp-Massey
started from the erasure locator, Chien search over positions 0..n-1, Forney values). The model
is checked against the galois vectors at the start of every ECC top-level test.

Decoder vectors (``dv/tests/cases/dec_<config>.txt``, generated, committed with their
generator, regenerated and compared by ``make test``): per configuration, 80 lines of each kind
(40 of the smaller kinds): no error (some with marks); 1..4 symbol errors in one device (data
and check devices); 1..4 address symbol errors (read at a wrong address); address plus data
errors; the poison pattern; errors in two devices (UE); one marked device with errors only in it
(x8: with a random second mark, which the decoder must ignore); x4 only: one mark plus 1..2
errors in one other device (CE), one mark plus errors in two devices (UE), one mark plus 1..2
address errors (ADDR), two marks; beyond the capacity: 5..8 random errors, 5..8 errors in two
devices (x8: in one device), errors outside the marks with f = 8, one x4 mark plus 3 errors,
and a poisoned line read with a mark; then (drawn last, so the records before them do not
change) mark inputs the decoder ignores: mark 0 naming a device beyond the channel (x4: half
with mark 1 applied alone) and, at x4, mark 1 naming mark 0's device. Inside the policy the
generator asserts that galois returns exactly the injected pattern.

Decisions where the policy text leaves a choice (the same in the design, the galois
generator, the C++ model and the testbench, which checks every one of them; doc/units/ecc.rst
gives the reasons):

* ``o_err_pos`` holds the positions with a nonzero correction: located errors and erasure
  positions whose value is nonzero; an erased symbol that was right (value zero) is not set.
  ``o_err_num`` counts them. Both are zero for CLEAN and UE.
* ``o_err_dev`` is checked for every CE: the device of the located errors, or, for an
  erasure-only correction, the first applied mark whose device's symbols changed.
* ``o_mark_used`` is checked for every class: zero for CLEAN (nothing is decoded), else the
  applied marks. A mark is applied when valid and naming a device of the channel; at
  automotive-x8 only mark 0; mark 1 is not applied when it names mark 0's device.
* Without marks, nonzero syndromes with no located error are UE. The degree checks use the
  degree of the errata locator (its highest nonzero coefficient), as the policy's text says.
* Beyond the capacity the expected class and corrections are still the policy's decoding (the
  decoding is unique whenever 2e + f <= 8 has a solution), so the design must match them there
  too; miscorrections there (a correction other than the injected pattern) are counted and
  printed, and separately those with 8 erasures (two x4 marks or one x8 mark), where any
  nonzero syndrome pattern is solved into the marked devices (silent wrong data, a limitation
  of the code, doc/units/ecc.rst).

Unit test ``dv/unit/ecc_dec`` (both configurations in one build, seeds in ``seeds``):

1. latency, one line at a time into an empty decoder, ``i_ready`` high: added cycles (output
   transfer cycle minus acceptance cycle) 0 for clean lines, at most 8 on the erasure path
   (marks only), at most 8 for corrected lines on the slow path; UE lines are reported;
2. throughput, ``i_ready`` high: 48 erasure-only lines back to back accepted one per cycle; 48
   slow-path lines back to back accepted at least every 4 cycles (largest gap reported);
3. every vector once, shuffled, with random idle gaps (random values on every input while
   ``i_valid`` is low, marks included), and ``i_ready`` high, 70 % or 25 % of the cycles.

Every output transfer is compared with the oldest accepted line (tag order, class, data,
``o_addr_rx``, ``o_err_pos``, ``o_err_num``, ``o_err_dev``, ``o_mark_used``, ``o_syndrome``);
the outputs must hold while ``i_ready`` is low; ``TEST PASSED`` needs every vector checked.

Unit test ``dv/unit/ecc_ddr5`` (the DDR5 codeword cells of server-ddr5, seeds in ``seeds``),
on ``dv/tests/cases/ddr5_cw.txt`` from ``dv/model/gen_ddr5_vectors.py`` (galois, the 32-pin x4
code per half, the DDR5 fold layout; per half the policy decoding of ``gen_dec_vectors.py``,
the line's class the worse of the two in the order CLEAN < CE < POISON < ADDR < UE). Lines:
clean (some with marks, some with folding off), 1..4 symbol errors of one device in half 0, in
half 1 and in both halves (one failed device), every pair of codeword classes (clean, CE, ADDR,
POISON, UE in each half, 25 pairs), an address error in one half, the whole line at another
address, swapped halves, the other subchannel's line (subchannel bit inverted), poisoned lines,
one and two marked devices, a mark with an address error, and lines beyond the capacity in
one half. Three tests run side by side, after the C++ model's self-check on the same file
(class, corrections, reconstructed address, device per half, line class and worse half) and
of its subchannel mapping:

* encoder (``ard_ecc_enc_ddr5``): both halves of every E record, in order, reversed or apart,
  random idle gaps and idle values; check symbols and half index one cycle after the input;
  then all halves back to back (one codeword per cycle);
* syndrome unit (``ard_ecc_syn_ddr5``): half 0 then half 1 of every L record, with gaps; the
  line exactly one cycle after its half 1 with both syndromes and nonzero flags, no output in
  any other cycle; 64 lines with halves back to back (a line every two cycles); a lone half 1
  (line with ``o_order_err``) and a half 0 replacing a held one (``o_order_err`` alone);
* decoder (``ard_ecc_dec_ddr5``): the three phases of ``ecc_dec`` (latency: clean 0, erasure
  and slow path at most 8 added cycles; throughput: clean and erasure-path lines one per
  cycle, slow-path lines at least every 4 cycles; every vector shuffled with gaps and
  backpressure), every output compared: tag order, line class, worse half, data of both
  halves, and per codeword class, reconstructed folded address, positions, count, device,
  marks used and syndromes; miscorrections beyond the policy counted.

Unit test ``dv/unit/amap5`` (the server-ddr5 address map, ``ard_port_amap_ddr5``, seeds 1 to 4,
and 5 to 8 in the full list): the map registers at their reset value against the default layout
computed from the line index, with random subchannel hash masks, runs of sequential lines that
must alternate the subchannels, addresses at and next to the window bounds, and random register
settings against a selector model written from ``doc/units/ddr5.rst``, "Address map". Unit test
``dv/unit/arb_ch2`` (the arbiter at two channels, the shared units' view of server-ddr5, seeds
1 to 4, and 5 to 8 in the full list): the bench of ``dv/unit/arb`` with per-channel queue,
write-path and scheduler models (``doc/units/arb.rst``, "Channels (server-ddr5)").
Unit test ``dv/unit/dpath5`` (the DDR5 data-path stages of one server-ddr5 subchannel,
``ard_wrpath_wdata_ddr5`` and ``ard_rdret_dec_ddr5`` with its capture stage, seeds in
``seeds``; doc/units/dpath_ddr5.rst): a loop-back of random lines through a write-buffer model,
the write stage, a DFI data model (bursts stored as driven at the write latency, played back
at the read latency), the capture stage and the decoder, both stages on one column-command
stream. Expected bursts and decoded lines come from the C++ model's DDR5 codec
(``dv/unit/dpath5/dpath5_model.cpp`` over ``ard::Ddr5Codec``), never from the RTL. Twelve rounds
per seed (``+ROUNDS``), each with its own settings, the traffic stopped between rounds: round 0
at the smallest latencies (``tphy_wrlat`` 12, ``trddata_en + tphy_rdlat`` 3), round 1 at the
largest (72, 120), every command back to back on its data bus; the others random within those
limits, with folding and ECC on or off, zero, one or two marked devices, idle gaps, random
command phases, decoded-line backpressure, write-buffer faults and diagnostic injection.

* Write stage: every data phase of every WR carries ``dfi_wrdata_en``, the two expected beats
  (the model's check symbols of both halves, poison, injected pin, device or address pattern in
  the selected codeword) and the rank's chip select; no other phase carries an enable or a chip
  select; ``o_wr_beats`` each cycle; ``o_enc_par_err`` and ``o_poison_set`` (index) in write
  order for stored poison, byte-parity, address-parity and address-mismatch faults of the
  write-buffer line; a write-buffer line of the other subchannel (its address parity intact;
  one in round 2 at least) leaves no enable, chip select or data on any phase and pulses
  ``o_subch_err`` in write order.
* Read faults (on a share of the reads): one pin in half 0, half 1 or both; one x4 device
  (random or all four symbols wrong) in one or both halves; two devices in one half; the line of
  another address; swapped halves; a dropped ``dfi_rddata_valid`` on one of the 8 phases; an
  extra valid on the phase before the burst; the read capture's injection of a capture order
  fault (INJ_CTRL kind 9; in round 2 and in a share of the other rounds, mostly pointed at the
  bench's subchannel, otherwise at the other one, where it must hit nothing): the injected read
  leaves marked, like a dropped valid, and ``o_rd_valid_err`` pulses in the cycle its line
  leaves the capture. The bench fails when a run injects no capture order fault or no line of
  the other subchannel.
* Capture: the line leaves the capture stage exactly in the cycle after its last data phase
  (every cycle checked); ``o_rd_valid_err`` exactly in the cycle after each cycle with a dropped
  or extra valid; ``o_rd_beats`` each cycle.
* Decoded lines, in read order: tag (entry, kind, expected address), valid mark, line class,
  both codewords' classes, data, syndromes; with ECC on and no valid fault also the worse
  half, reconstructed addresses, corrected positions and their number, the device of a CE. A
  line with a dropped valid is marked and carries the received data unshifted. In rounds
  without backpressure, a clean line whose predecessor has left leaves in the cycle after its
  last data phase. ``TEST PASSED`` needs every read answered.

Top-level ECC tests (scoreboard class prediction: at each AR the model decodes the burst the
device model holds, with the announced read faults and marks; CLEAN and CE lines must be OKAY
with correct data, POISON SLVERR, ADDR and UE under a persistent fault SLVERR). Every ECC test
switches the error log's threshold marking off (ECC_CTRL.ce_threshold = 0), so the decoder's
marks are exactly those the test writes to DEV_MARK and gives the model; with it on, the CE
lines of ``rd_fault`` marked a device after 16 CEs, and at automotive-x8 the later four-pin
fault in another device was then solved into the marked device (OKAY with wrong data, the
8-erasure limitation), which the model without marks could not predict.

* ``rd_fault``: one pin, two pins of one device, a whole device (x8: four pins of one device) on
  read, persistent, under random reads: CE, OKAY with the corrected data on every beat; then a
  single-shot pin fault, for which no error response is accepted (one symbol: CE).
* ``ecc_mark``: marks through DEV_MARK; x4: a marked device's whole-device fault plus a pin of
  another device, then two marked devices; x8: a marked whole device. CE, OKAY.
* ``ecc_ca_rd``: a column pin flipped on one RD: ADDR, retried, OKAY with correct data; random
  1-pin, 2-pin and all-pin RD errors: correct data or SLVERR.
* ``ecc_ca_wr``: a column pin flipped on one WR: the overwritten line answers SLVERR after
  1 + retry_max reads; the stale intended line is a write escape (counted and printed); random
  1-pin and 2-pin WR errors under traffic.
* ``ecc_poison``: partial writes to never-written lines (written poisoned): SLVERR after one DFI
  read (no retry); rewritten lines answer OKAY (read after the rewrite has reached DRAM, since
  the class is predicted from the DRAM contents and a read behind a queued write is forwarded).
* ``ecc_mark_race``: DEV_MARK written 0..24 cycles after the read's RD command, on lines that
  are UE without the mark and CE with it: OKAY with correct data either way.

DEV_MARK is the error log's register as ``rtl/scrub/ard_errlog_dev.sv`` implements it: a bitmap
(bit d: device d), turned into the decoder's marks as the lowest set bit (mark 0) and the next
one (mark 1); ``ecc_mark`` and ``ecc_mark_race`` write the whole bitmap each time (a write
replaces the marks), never more bits than the configuration's marks. A set without margin
(two x4 marks, the x8 mark) is taken only with DEV_MARK_CTRL.nomargin_en (doc/units/scrub.rst,
"Margin policy"): these two tests set it before such a write (``ecc_mark_race`` once at the
start, so that the racing write is the DEV_MARK write alone), as they test the decoder's
correction with the marks, not the policy.

* ``ecc_margin`` (both configurations): the margin policy, predicted step by step by the C++
  model's marking policy (``MarkPolicy`` in ``dv/model``: per-(rank, device) CE counters, the
  threshold, the marks and the enable, written from the architecture page and the unit page)
  and compared with DEV_MARK, the device's CE counter and DEV_MARK_MARGIN; every read is
  predicted by the model's decoder with the model's marks (``marks_from_policy`` in the
  scoreboard) and checked by the scoreboard. Threshold 3. server-rdimm: pin errors of device
  d1 mark it at the threshold (IRQ_DEV_MARK only, margin 4); at both configurations pin
  errors of device d2 then cross the threshold and its mark, which would leave no margin, is
  refused: marks unchanged, DEV_MARK_MARGIN refused with device, rank and count,
  IRQ_MARK_REFUSED without IRQ_DEV_MARK or IRQ_DEGRADED, no ``dev_degraded``, the latest
  record of class 14 with the device; a further CE of d2 reports nothing; W1C clears the
  record. The no-margin set written to DEV_MARK is refused (DEV_MARK_STATUS[16], [2] of
  DEV_MARK_MARGIN). With the enable and the counters cleared the threshold marks d2:
  degraded, margin 0, IRQ_DEV_MARK, IRQ_DEGRADED, IRQ_FAULT, ``dev_degraded`` in
  FAULT_SRC_STATUS and FAULT_STATUS UE (its reset class), ``o_fault_ue``; cleared, the source
  stays clear while the marks stay (a pulse on entry). Whole-device faults in every marked
  device under read traffic: every line predicted CE, answered OKAY with correct data. Then
  marks cleared, FAULT_SEV1 field 26 set to CE and the set written by software with the
  enable: IRQ_DEGRADED, FAULT_STATUS CE and ``o_fault_ce``, not UE.

Tests that cannot pass until the decoder, the DEV_MARK register and POISON classification are
built are listed in ``dv/tests/known_issues.txt`` with their reasons.

Scrub and error log
===================

Written from the requirements ("Scrub and error log"), the architecture ("Errors and faults")
and the unit page (doc/units/scrub.rst) with its registers (doc/registers.rst), not from the
RTL. Expected records come from the C++ model: ``ard_model_decode_rec`` decodes the burst that
the device model holds for the line (stored faults and announced read faults applied, the
model's marks as erasures) and gives the class, the reconstructed received address, the
syndromes with the expected address folded in, the code positions with a nonzero correction
and the device of the located errors. The error-log scoreboard (``dv/sb/ard_elog_sb.svh``)
reads ELOG_FIRST_* / ELOG_LAST_* over APB and compares class, source, port, expected and
received address, syndromes, positions and the lowest one, device (CE), retry number, last
flag and mark-used flag. Not compared, as the specification leaves them open: the device of
ADDR, POISON and UE records, the positions of UE records, the reorder slot and read-queue
entry; the time stamps are only checked to grow.

Stored faults are bits flipped in the device model's storage (a latent fault in the DRAM);
write-path faults use INJ_CTRL. The scrub box is rank 0, row 0, columns 0..7 of every bank
(128 lines).

* ``scrub_patrol``: five CE lines (one pin, a whole x4 device or three pins of an x8 device, a
  check pin, two pins of one device, one pin by write-path injection) and one UE line (two
  devices), at least 16 walk positions apart; one pass: 5 CE and 1 UE lines, 5 write-backs,
  first record the first CE (source scrub), latest the UE line's last retry, overflow 6; the CE
  lines stored clean with their data, the UE line unchanged (SCRUB_CTRL[2] clear); port reads
  of the repaired lines log nothing; a second pass finds the UE line only.
* ``scrub_mark``: threshold 4, a persistent read fault on one pin: the counter of (rank 0, d)
  counts 1..4, the 4th CE marks d (DEV_MARK, DEV_MARK_STATUS, IRQ_DEV_MARK, class-12 record
  with the device; at automotive-x8 that mark leaves no margin, so the test sets
  DEV_MARK_CTRL.nomargin_en first), a marked device counts no more; then the device dies (all pins, all beats)
  and reads with the mark are corrected (x4: plus a pin error in another device), logged as CE
  with the mark used; DEV_CE_CTRL[0] clears the counters.
* ``scrub_demand``: demand scrub on; six CE lines of four shapes read once by a port: OKAY,
  CE record of a port read, SCRUB_DEMAND_CNT and SCRUB_WB_CNT count one each, the line then
  stored clean, a second read logs nothing; an RMW read of a CE line: source RMW, no
  write-back, the merged line clean; demand scrub off: the line keeps its error.
* ``scrub_race`` (corner case 2): 48 trials, a CE line read on port 0 and a whole-line write
  from port 1 to the same line 0..94 port cycles after the read's AR; a watcher samples the
  device storage each cycle. A race is a dropped write-back, a granted write-back whose port
  write had its AW handshake before the write-back reached the DRAM, or a write-back merged
  under the port write. The old data stored after the new data is an error; the port data must
  be stored and read back (scoreboard). The test prints the counts and fails below 4 races.
* ``scrub_init_pw``: ECC initialization of the never-written box, then at once partial writes
  from every port and reads: all OKAY, no record, every box line a clean codeword of the
  model's data (no poisoned line).
* ``scrub_elog``: five CE reads: first = the first, latest = the fifth, overflow 3, time stamps
  grow; ELOG_IRQ_STATUS W1C per bit; ELOG_CTRL[0] empties the log; a poisoned line (POISON,
  complemented address, no retry), then a line holding another line's codeword (ADDR, latest =
  last retry with the reconstructed address, overflow 2); with ELOG_IRQ_ENABLE = 0 the status
  bits are still set and IRQ_ELOG is not.
* ``scrub_inj``: INJ_CTRL kinds 0 (pin; and a skip count of 2 with once), 1 (device), 2
  (folded address), 5 (write-buffer bits, one and two), 6 (port parity at port 1): the stored
  line's class, the read's response, the log records (decoder records predicted by the model;
  classes 5, 6, 8 with the port) and the FAULT_SRC_STATUS bit. Kinds 3, 4, 7 and 8 belong to the
  write-CRC and command-monitor tests.

Run so far (automotive-x8, seed 1, the runner's Verilator options): ``scrub_patrol``,
``scrub_mark``, ``scrub_demand``, ``scrub_race`` (48 trials: 33 races, 17 write-backs dropped,
9 pending at the port write's AW, 7 merged under it; no old data after new), ``scrub_init_pw``
``scrub_elog`` (10 records compared) and ``scrub_inj`` (13 records) pass. The server-rdimm runs of the seven tests were not finished when this was written. Tests that
fail are listed in dv/tests/known_issues.txt with their reasons.

Device model checks
===================

The model decodes every phase (CS_n low per rank; ACT_n, RAS_n/A16, CAS_n/A15, WE_n/A14, CKE)
into ACT, PRE, PREA, RD, RDA, WR, WRA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX and DES, and
reports as an error (``DDR4 MODEL ERROR``):

* illegal state: ACT to an open bank; RD/WR to a closed bank; REF, MRS, ZQ or SRE with a bank
  open; any command but DES during tRFC, tXS, tZQ, power-down or self-refresh; RAS_n/CAS_n/WE_n
  differing from A16..A14; C2..C0 not 0 or A12 = 0 on a column command; a command on an odd nCK
  with gear-down on;
* timing: tRCD, tRP (also before REF, SRE and after auto-precharge), tRAS, tRC, tRTP, tWR
  (auto-precharge included), tCCD_S/L (RD to RD, WR to WR), tRRD_S/L, tWTR_S/L, tFAW, tRFC,
  tXP, tXS, tMRD, tMOD, tZQCS, tZQCL, tCKE, tXSDLL (reads after SRX), tPD (power-down longer
  than 9 x tREFI), the data-bus rules above, and the refresh debt (only with
  ``check_refresh``, see below);
* fine granularity refresh and self-refresh (JEDEC DDR4 SDRAM standard, "Fine Granularity
  Refresh Mode" and "Self-Refresh Operation"): the REF count of a 2x (4x) mode a multiple of 2
  (4) when the mode changes (MR3 with ``fgr_from_mr``); after an SRX whose count at SRE was not,
  the 2 (4) extra REFs before any ACT or column command, outside the debt; a REF between an
  SRX and the next SRE;
* DFI: ``dfi_rddata_en`` and ``dfi_wrdata_en`` on exactly the phases given by ``trddata_en`` and
  ``tphy_wrlat`` from their command, and never without one;
* CA parity (when on): a command with odd parity is ignored and ALERT_n pulses; write CRC (when
  on): per device, the CRC-8 x^8+x^2+x+1 over D[71:0] (first serial bit D[71], initial value 0),
  with D[8 dq + beat] = DQ dq on beat beat, and D[71:32] (x4) or D[71:64] (x8) = 1; the CRC is on
  beat 8 (x4: DQ i = CRC i, beat 9: DQ i = CRC i+4; x8: DQ i = CRC i, beat 9 all ones). A
  mismatch pulses ALERT_n and leaves that device's data unwritten.

Timing checks follow the command stream as the controller sent it; injected CA errors change only
what the device does (wrong row, column or bank, spurious or lost commands, an ACT to an open
bank copying the open row over the new one), and never count as controller errors.

DFI agent
=========

``dv/agents/dfi``: ``ard_dfi_if`` (the DFI signals of the controller), package
``ard_dfi_agent_pkg`` with ``ard_ddr4_cfg`` (the timing set above, ``randomize_legal``),
``ard_ddr4_crc`` (bit-serial write CRC reference), ``ard_ddr4_rank`` (bank state and timing of one
rank) and ``ard_ddr4_model`` (decode, checks, storage, read return, ALERT_n, injection, PHY
handshakes). The testbench top builds the configuration, then the model on the interface, and
forks ``run()``.

Decisions where the standard or the specification is silent:

* The model starts decoding at the first idle bus cycle (all CS_n high, no data enable), so the
  controller's outputs before its reset are not decoded; ``active`` = 0 suspends checking and
  ``bus_reset()`` drops bursts in flight (reset under traffic).
* Timing and state checks follow the stream as sent; the device state that stores and returns
  data follows the stream as the device sees it (after injected CA errors). A read the device
  does not execute returns random data; a write it does not execute stores nothing; a write it
  executes that the controller did not send stores random data.
* A CA parity error closes the banks of the rank of the failing command only, when its ALERT_n
  pulse ends; other ranks go on. A device with a write CRC error leaves its part of the line
  unwritten; the other devices write theirs.
* A PRE to a closed bank is legal (as in the standard) and not reported.
* Violations are printed with ``$error`` (which stops the simulation); ``soft_errors`` = 1 prints
  them with ``$display`` for a test that plants them, and ``err_count[rule]`` counts them by rule.
  ``par_err_fatal`` / ``crc_err_fatal`` = 0 accept CA parity and CRC errors that the
  controller's own diagnostic injection creates.
* Never-written lines read as a hash of their line address (``pattern``), never as zero.
* ``dfi_init_complete`` stays low until ``dfi_init_start`` and rises ``init_delay`` cycles
  later (each new rising ``dfi_init_start`` restarts it); ``dfi_ctrlupd_ack`` and ``dfi_lp_ack``
  follow their requests after ``upd_ack_delay`` cycles unless the knobs below say otherwise;
  ``dfi_phyupd_req`` rises through ``request_phyupd`` or with ``phyupd_auto``. The handshakes,
  like the decoding, start at the first idle bus.

Refresh (``check_refresh``): the debt of a rank is the number of whole refresh intervals of
the mode in force (tREFI, tREFI/2, tREFI/4; halved again with ``temp_2x``, the device above 85
degrees C) that it spent outside self-refresh since its initialization ended (the ZQCL of the
power-up sequence, or the start with ``init_skip``), less the refreshes issued, counted in 1x
refreshes (a REF of the 2x or 4x mode pays one half or one quarter). It must stay within 8
postponed and 8 pulled in beyond the regular REF of the interval in progress (JEDEC DDR4 SDRAM
standard, "Refresh Command"; the 2x and 4x modes therefore allow 16 and 32 postponed
commands), and no two REFs may be more than 9 intervals of the mode apart outside
self-refresh.
Self-refresh stops the clock of the debt and keeps it: the refreshes postponed before SRE and
those due after SRX count together against the same limit of 8. tRFC follows the mode (tRFC1
560, tRFC2 416, tRFC4 256 nCK at 8 Gb; ``fgr_mode``, or MR3 A8:A6 with ``fgr_from_mr``). A rank
that goes beyond the postponement limit is reported once and, with ``refresh_loss`` (default),
loses every stored line (they read back as never written).

Power states: SRE and power-down entry with every bank closed and the bursts done (tRDPDEN,
tWRPDEN), tCKE, tCKESR = tCKE + 1, tXP, tXS, tXSDLL = tDLLK (1024 nCK) from SRX to a read, tPD at
most 9 x tREFI. The DRAM clock (``dfi_dram_clk_disable``) may stop only with every rank in
self-refresh, tCKSRE after its SRE, and must run tCKSRX before SRX; no command while it is
stopped. With ``check_zq_after_srx`` a column command after SRX needs a ZQ calibration first.

Initialization: with ``init_skip`` (default, the controller's ``init_skip``: the DRAM is
initialized outside the controller) the model checks nothing of it. Otherwise it expects the
JESD79-4 power-up sequence per rank: RESET_n low for ``t_reset_l`` (200 us) with CKE low, CKE
high ``t_cke_wait`` (500 us) after RESET_n rises, tXPR to the first MRS, the mode registers in
the order MR3, MR6, MR5, MR4, MR2, MR1, MR0 (tMRD apart, tMOD after the last), ZQCL and tZQinit
(1024 nCK) before any other command, tDLLK from the DLL reset (MR0 A8) to the first read, and
no command before ``dfi_init_complete``. Any other command before the end of the sequence is a
violation (``INIT``). The values of the sequence's mode registers are compared with the
configuration: MR0 CL and BL8, MR2 CWL, MR3 gear-down, MR5 parity latency, MR6 tCCD_L (``MR``).

DFI protocol: no command and no data enable while a controller update is acknowledged (the
request high and answered, or ``dfi_ctrlupd_ack`` still high after the request fell) or a PHY
update is acknowledged, ``dfi_phyupd_ack`` only for a request and held until the request
drops (``DFI_UPD``). Low-power control interface (``DFI_LP``): ``dfi_lp_ctrl_req`` and
``dfi_lp_data_req`` move together; a request rises only with ``dfi_lp_ack`` low and every rank
of ``lp_rank_mask`` in power-down or self-refresh, and no rank leaves it under the request;
``dfi_lp_wakeup`` is stable under the request and, with ``lp_check_wakeup``, equals
``lp_wakeup_sr`` (every rank in self-refresh) or ``lp_wakeup_pd`` (the values the test
programmed in REF_LP); while ``dfi_lp_ack`` is high, also during the PHY's wake-up time after the
request fell, no command, no data enable and no CKE change (rise or fall).

PHY-side knobs (``ard_ddr4_cfg``): ``init_delay`` / ``init_missing`` (``dfi_init_complete`` late
or never), ``ctrlupd_ack_delay`` / ``ctrlupd_ack_max`` / ``ctrlupd_ack_missing`` and
``lp_ack_delay`` / ``lp_ack_max`` / ``lp_ack_missing`` (acknowledge delay drawn per request in
[delay, max], or never), ``ctrlupd_ack_off`` (``dfi_ctrlupd_ack`` held that many cycles after
the request falls), ``lp_ack_off_min`` / ``lp_ack_off_max`` (``dfi_lp_ack`` held a drawn
min..max cycles after the request falls), ``phyupd_auto`` with ``phyupd_types``,
``phyupd_gap_min/max`` and ``phyupd_hold[type]`` (PHY update requests of the chosen types at
random times, each held its time after the acknowledge; ``request_phyupd`` for a directed one),
and ``force_alert_low`` (ALERT_n held low for a number of cycles or until ``release_alert``).

CA error injection: ``inject_ca_error(n_pins, filter, count, rank, skip, pool)`` flips 1, 2 or
all 24 CA pins (or ``inject_ca_error_mask``: given pins) of the next matching commands; the
filter names a command kind (ACT, PRE_BANK, PREA, RD_NOAP, RDA, WR_NOAP, WRA, REF, MRS, ZQCS,
ZQCL, SRE) or group (RD, WR, PRE, ZQ, COL, ROW, MNT, ANY), several joined by ``|``. Every
applied error is recorded in ``ca_inj_log`` (command sent and command the device decoded, pins,
caught by CA parity, ignored inside an earlier alert window, device effect) for the coverage and
the tests, and counted by command and pin count. ``inject_wr_bus_error`` flips one data pin on
one beat of the next write bursts as the device receives them (before its CRC check).

MPR mode (MR3 A2 = 1): a read returns the page-0 default pattern in the serial format after
tMOD; MRS, RD, RDA, REF and deselects only (other commands are violations, ``MPR``); pages 1..3
and the parallel and staggered formats are not modelled (a violation). MRS to MR7 on the
server-rdimm channel is an RCD control word (``rcw_log``: rank, DA12..DA0, time), a violation on a
channel without a register. ``rd_valid_drop`` returns the next read bursts without
dfi_rddata_valid; ``ignored_rd_no_valid`` does so for reads that no device executed.

Not yet checked by the model: ODT, ``dfi_wrdata_cs_n`` / ``dfi_rddata_cs_n``, mode-register
contents outside the power-up sequence (latencies come from the configuration), tXSDLL for
ODT, the gear-down setup timing (only the even-nCK rule), burst chop, DBI and data mask.
Injected CA errors apply to the command pins (not to CS_n or CKE); an SRE whose code an error
changes is seen as a power-down entry but its refresh consequences are not modelled.

Model self-check (``dv/unit/ddr4_model``): on a 72-pin x4 four-rank channel and a 40-pin x8
one-rank channel, a legal sequence of every command kind (ACT, WR, WRA, RD, RDA, PRE, PREA, REF,
MRS, ZQCS, ZQCL, power-down, self-refresh) must raise no error and return the written data on the
expected phases; one violation each of tRCD, tRP, tFAW, tCCD_L, tWTR_S, CA parity, write CRC and
a late ``dfi_rddata_en`` must each be reported under its rule, and nothing else; the DFI layout
is checked for bursts starting on phases 1..3; the CRC reference is checked against the
standard's parallel equations of CRC[0] and CRC[1]; an injected ACT row-bit error must open the
neighbouring row and a pin fault on a read must flip the returned bits. It also checks: CA
errors of 1, 2 and all pins on every command kind with parity on and off (the record, caught by
parity exactly for odd pin counts, ALERT_n, no controller error), the rank, skip and pin-pool
filters; every PHY handshake knob (delays, missing acknowledges, PHY updates of every type with
their hold times, a command during an acknowledged PHY update reported once, ALERT_n forced
low); the refresh debt (postponement limit with data loss, pull-in limit, tRFC2 in the 2x mode,
self-refresh keeping the debt); tXSDLL and the clock-stop rules (a legal stop, tCKSRE, tCKSRX,
a stop outside self-refresh); in 2x an ACT without the extra REFs after SRX, an SRE without a
REF since the last SRX and a mode change after an odd REF2x count; a legal power-up sequence, then one with a command before
initialization, two mode registers out of order, a wrong MR6 and a read inside tDLLK.

Monitor unit testbench (``dv/unit/cim``, top ``tb_cim``, seeds 1..6): ``ard_cim`` of both
configurations under a command stream from an independent generator (``ard_cim_tb_gen``: its
own bank, rank and bus state and its own timing rules) that issues random legal commands of
every kind over ranks, bank groups and banks (per-rank refresh, mode-register, ZQ, power-down
and self-refresh intents) and plants, one at a time, a violation of every monitor rule (state
rules, every timing rule short by 1..4 nCK, data bus, power states, two commands on one phase,
a column command in the row slot, an unpopulated rank, PRE to an idle bank with that rule on,
odd nCK with gear-down, an SRE without a REF since the last SRX, an ACT before the extra REFs
of the 2x / 4x mode after an SRX (seeds 5 and 6), a read inside tXSDLL after an SRX, a
power-down entry inside tMOD; an RDA inside the write recovery of a WR is planted through the
tWR rule). A directed case with checking only: a WR, an RDA whose auto-precharge starts 1 to 3
nCK before that WR's write recovery ends (a tWR violation of the RDA), a PRE at the start of
that auto-precharge, still inside the write recovery (legal: the row is precharging; it must
not be flagged), an ACT 1 nCK inside the PRE's tRP (flagged) and the expiry. The generator
issues the extra REFs after an SRX (2x / 4x) and a REF between an SRX and the next SRE in legal
traffic. Seed 1 runs the fixed timing set, other seeds a random legal set; the
seed also picks CA parity, write CRC and gear-down; seeds 5 and 6 run the 2x and 4x refresh
modes. The expected verdict of every command comes from ``ard_cim_tb_ref``: the device model's
``ard_ddr4_rank`` and ``ard_ddr4_bus`` plus the controller-side rules (rank not populated,
command code outside its slot, column command to another row, PRE to an idle bank with that
rule on, gear-down, a PRE before the auto-precharge of an RDA/WRA starts, and the read-to-write
command distance of the data-bus rules above for any rank, which the burst compare of the bus
checker does not see when the write burst falls before the read burst). The generator and the
reference take only what reaches the DRAM: not a blocked command, not a column command code in
the row slot (sent as a deselect), not a column command on the phase of the row command. With
blocking on, a blocked command does not change the reference, so a column command that
depends on a blocked ACT (same cycle, later phase, and tRCD later) is expected blocked too.
Every block starts a recovery, whose maintenance requests the bench serves as the scheduler
would (acknowledge held past the clock edge); the blocking section runs with ``ALERT_LIMIT`` =
0, since its blocks come closer together than ``ALERT_QUIET``, and a last section checks the
limit: after ``ALERT_QUIET`` quiet cycles, with ``ALERT_LIMIT`` = 2, two blocks recover and the
third raises ``alert_limit`` once and leaves issue halted. Checked: legal commands pass unchanged, violating ones leave as a
deselect with blocking, ``CIM_VIOL_INFO`` (rule among the reference's, command, rank, bank,
phase, slot, blocked bit) and ``CIM_VIOL_ADDR`` after each planted violation, ``o_irq_cim``
within 2 cycles of each violation and never otherwise, ``CIM_VIOL_COUNT`` and
``CIM_BLOCK_COUNT`` (cycles with a violating or a blocked command), two commands on one phase
(the column command flagged and blocked, the row command unchanged), CA parity injection on
the n-th command of each kind (``o_par_inv`` on its phase only), the timing-copy parity error
(fault pulse and ``CIM_STATUS``), the release of issue after every recovery (within 6,000
cycles) and the consecutive-recovery limit (fault pulse, ``CIM_STATUS``, halt held). Counts per
rule are printed; a rule never planted is a check that did not run and fails the test.


Coverage
========

``make coverage`` (part of ``make regress``) builds and runs the full list once more in its
own folder (``build/cov``) with ``dv/run_tests.py --tier full --coverage``, which adds ``--coverage-line`` to
``--coverage-user`` in every build, and then merges (``dv/cov/coverage_report.py``) the data of
the tests that passed there and checks the requirements' figure: 90 % of the RTL's lines and
90 % of its branches, each on its own, over ``rtl/``. It is not part of the per-landing CI yet:
a coverage build of one top-level configuration takes several times as long as a test build
(measured below), so CI stays within its time. Each run writes
``<build>/coverage/<test>.dat``; ``verilator_coverage`` merges them (``merged.dat``) and
writes the lcov form (``merged.info``), from which a line counts as covered when any coverage point on it was hit in any instance, and
a branch is one arm (if/else, case item, ``?:`` side) of one source line. The report gives
lines and branches per unit folder and for ``rtl/``, the points each exclusion removed, and the
bins hit of every coverpoint and cross of ``dv/cov/ard_cov.svh`` (the cover points above). It
fails below 90 % of lines or of branches, or when no data can be read. ``make test`` and
``make coverage`` both end with the covergroup bins of their runs, read from the coverage data
files (``dv/cov/coverage_report.py``; ``--bins-only`` prints them for any build folder): per
coverpoint and cross the bins hit of all, each hit bin with its hit count, and the missed bins
by name.

Exclusions are in ``dv/cov/coverage_exclusions.txt``, one a line with its reason: a file glob
and a pattern on the source line, so that they do not depend on line numbers.

Functional coverage
-------------------

The coverage run of ``make coverage`` on tree ``a797038`` (the full list of both
configurations and every unit bench) had not ended when this page was last written, so its
bins are not listed here. Measured instead: the covergroup bins of the automotive-x8 full
list on tree ``4f75d16`` (``dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full
--only top.automotive_x8``, 89 runs, all passed; then ``dv/cov/coverage_report.py --build
build --bins-only``): 598 of 1,227 bins hit. Server-rdimm and server-ddr5 runs are not in this
figure, so a bin that only those configurations reach is listed as missed. Missed bins of the
test plan's cover points at automotive-x8:

* CA error type x command x pin group (``cg_err_ca``): 174 of 180; missed: 2 pins x ACT x A10,
  2 pins x ACT x A17, 2 pins x WR x A10, parity-detected x ACT x A11..A13, parity-detected x
  ACT x ACT_n, parity-detected x RD x ACT_n. Exact command kind (``cg_ca``): ZQCL and SRE
  never carry a planted CA error (as the cover points above say), 32 of 72 cross bins.
* Data-side errors (``cg_err_data``), 16 of 25: device fault on write on devices 1 to 4, pin
  fault on read on device 2, pin fault on write on devices 0, 1, 3 and 4.
* Decoder class x source x shape x marks (``cg_ecc``): every class and every source hit;
  shapes "device and pin" and "two devices" and two marked devices missed; the full cross
  15 of 525 (most of its bins pair a class with a shape or source that cannot give it; the
  test plan does not yet say which bins are reachable).
* Alert recovery (``cg_rec_state``, ``cg_rec_evt``): every state and event; the fatal state
  of a recovery of blocked commands only (without ALERT_n) missed.
* Refresh (``cg_ref_debt``, ``cg_ref_cmd``): debt at the pull-in limit in 1x mode missed;
  extra REFs after a self-refresh exit in 1x mode missed (the standard asks for them only in
  2x and 4x); power-down entry and exit, PREA and ZQCS in 2x and 4x modes missed.
* Power states (``cg_lp_state``): all 7 hit.
* Scrub and log paths: scrub (``cg_scrub_path``) 8 of 9, the poisoned maintenance write
  missed; error log (``cg_elog_dec``) 8 of 12, ADDR and POISON classes of RMW and scrub reads
  missed; other log sources (``cg_elog_src``) all 10 hit.
* Watchdog and fault sources (``cg_fault_src``): all 28 hit.
* Outside the list: AxSIZE 5 (32 bytes, wider than the 128-bit automotive-x8 port) and the
  rank-switch turnarounds (one rank) cannot occur in this configuration.

No test or bin was added for these misses.

Formal proofs
=============

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys in prove mode; every task must
end ``PASS``: a failed or undecided proof fails the target. Each block's properties are written
once, in a checker module of ``dv/formal`` (``*_props.sv``), as clocked ``assert property``
statements of one expression (the form that ``read_slang`` proves; values of the previous
cycle are registers of the checker, not ``$past``). ``dv/formal/ard_formal_bind.sv`` binds each
checker into every instance of its block; SymbiYosys reads the same bind, and
``dv/run_tests.py`` adds ``dv/formal/files.f`` to every test build, so the proved properties
also run as concurrent SVA in Verilator under every unit and top-level test. Every ``.sby``
reads the whole RTL list (``rtl/ard_rtl.f``) and the checkers (``dv/formal/files.f``), so that
each bind finds its block. The ``*_fv.sv`` wrappers hold what the proofs assume: reset in the
first cycle and the block's input rules, taken from the interface specification; where the
block's users are checked by the rule, the same rule is an assertion of the checker in
simulation (the "user's rules" below). The checkers of the control blocks read only the
blocks' ports and parameters (the FIFO checker also reads its state); where a k-induction
needs an invariant of the block's internal state, that lemma (``l_*``) is an assertion of the
wrapper, not of the checker, so a change inside the block cannot break a simulation build.
Engines: ``abc pdr``, or ``smtbmc yices`` k-induction where the wrapper holds the lemmas. An
undriven signal of a wrapper is not a free input under ``read_slang`` (each use becomes an
independent unknown): every free input is a port of the wrapper.

======================  ============================================  ==============================
block                   properties                                    proved at, engine
======================  ============================================  ==============================
``ard_sync_fifo``       ready/valid are not full/not empty; count in  DEPTH 4 and 5, WIDTH 2; pdr
                        range, flags, count step from the two         (depth 8)
                        handshakes; pointers in range and count
                        apart; a held head does not change; every
                        entry in order against a reference queue of
                        the checker (shifted on every pop)
``ard_rr_arb``          grant one-hot, among the requests, present    N 3, 4 and 8; pdr
                        whenever a request is, named by
                        ``o_gnt_idx``; round robin: a requester that
                        keeps requesting is granted before N - 1
                        grants of others are taken
``ard_port_freelist``   an available index is in range and not        N 4 (its FIFO included), pdr;
                        allocated; ``o_used`` is the number of        N 8, k-induction depth 3,
                        allocated indices; an index is available      lemmas: each index exactly
                        exactly while fewer than N are allocated      once allocated, not handed
                        (the reorder-slot and transaction-entry       out or in the FIFO
                        credits); assumed: allocate only while
                        ``o_avail``, free only an allocated index
``ard_sched``           read-return credits: the reads in flight      one rank, Q-entry queues, Q 4,
                        (read commands, ``o_rq_issue_valid``, less    8, 16 (``make_cfg(1, 128, 32,
                        credit returns) never exceed                  8, 1, Q, Q, 8, 8, 16)``),
                        ``RD_RET_CREDITS``, the one in ``o_col_cmd``  every other input free;
                        included: no read without a credit, so the    k-induction, depth 2, lemma:
                        count never goes below zero and every issued  credit count plus reads in
                        read has a place in the read return path;     flight is the pool
                        the read commands are the valid RD / RDA
                        column commands; the scheduler's own credit
                        count ``credit_r`` (bound by name) stays in
                        0..``RD_RET_CREDITS`` and a read is picked
                        only with a credit left. Assumed (user's
                        rule, asserted in simulation): a credit
                        returns only for a read of an earlier cycle
                        whose credit has not returned (ard_rdret
                        returns one per line handed off); the count
                        never exceeds the pool follows from it
``ard_rdret_hold``      the holding FIFO that the credits cover:      DEPTH 4 and 5, WIDTH 2; pdr
                        lines leave in arrival order with their data
                        (reference queue), none lost or repeated; a
                        line is offered only while one is held or
                        arrives; at most DEPTH held. Assumed (user's
                        rule, asserted in simulation): a line
                        arrives only while fewer than DEPTH are
                        held, which the scheduler's proof above
                        gives (DEPTH = ``RD_RET_CREDITS``)
``ard_age_matrix``      strict total order over all N entries from    N 4 and 8; pdr
                        reset (so over the valid ones): exactly one
                        of each pair older, diagonal 0, transitive
                        (every triple; and for any N the older-than
                        counts all differ); ``ard_age_pick`` over a
                        probe set of requesters (a register without
                        reset stepping through a full-period
                        sequence: in the proof every set in every
                        state) grants exactly one of a non-empty
                        set, older than every other requester; an
                        inserted entry is younger than every other
                        entry from the next cycle. No assumption
``ard_age_matrix``      with two insert ports (NINS 2): the same      N 4 and 8; pdr
                        order properties; both inserts of a
                        cycle younger than every entry not inserted
                        with them, insert 0 older than insert 1.
                        Assumed (user's rule, asserted in
                        simulation): two inserts of one cycle name
                        different entries
``ard_cim_hist``        a reference model of the history kept from    HIST_DEPTH 16, TS_W 16 (the
                        the ports (records REF/MRS/ZQCS/ZQCL, a       package's); pdr
                        PDE/PDX/SRE/SRX kept off the bus and
                        WR/WRA unless frozen or cleared, two per
                        cycle in phase order, at ``o_oldest +
                        o_count``): ``o_count`` is the records less
                        the overwritten ones (at most 16); a slot is
                        valid exactly within ``o_count`` of
                        ``o_oldest`` (the replay pointer ``o_oldest
                        + k`` names the k-th oldest entry); the
                        newest slot advances by the records; the
                        entry read at ``i_rd_idx`` is the model's
                        (valid, time stamp, blocked, kind); every
                        lost entry (overwritten, or dropped while
                        frozen or cleared) is reported in
                        ``o_lost_valid`` / ``o_lost_ts``, a lost
                        blocked one in ``o_lost_blocked`` until the
                        acknowledge: no gap without the report. No
                        assumption
``ard_rdq``             reservations: from the ports, the RMW and     ``make_cfg(2, 128, 32, 8, 1,
                        scrub reads held, R and S (reservations       RDQ, 8, 8, 8, 16)``, RDQ 4 and
                        left, between 0 and the programmed value)     8; k-induction, depth 3,
                        and the free entries F: inserts land in free  lemmas: the queue's free, RMW
                        entries, only a retire frees one;             and scrub counters and entry
                        ``o_count`` counts the valid entries; with    kinds agree with the checker's
                        the settings at most N together, whatever
                        their changes under traffic: a port read is
                        offered an entry only when F > R + S
                        (ordinary reads never take a reserved
                        entry); with the settings also not changed
                        while an entry is held: F >= R + S, an RMW
                        (scrub) read is always offered one while R >
                        0 (S > 0): a partial write always gets its
                        RMW read.
                        Settings free. Assumed (user's rules,
                        asserted in simulation): inserts only when
                        offered, issue of a pending entry, retire or
                        retry of an issued one
``ard_refresh_rank``    refresh debt of one rank: no REF that counts  one rank, every input free
                        in the debt is acknowledged with the debt at  (settings, ticks, occupancy,
                        the DDR4 pull-in limit of its mode (8, 16,    software and quiesce
                        32 REFs of 1x, 2x, 4x beyond the regular      requests, the mode change's
                        one), the REF of the interval bound           new mode, elapsed intervals
                        included; no REF acknowledged in the mode     and stagger leads); pdr.
                        hold, none held or raised in the cycle that   Assumed (ard_refresh's
                        applies a mode; a rank at the postponement    rules): the maintenance
                        limit of its mode (active, nothing else       handshake, the hold rising
                        taken, not in the hold) asks for an urgent    only after a cycle with
                        REF in the next cycle; the debt stays in the  ``o_mode_ready``, the apply
                        register's range -40..60
                                                                      only in the hold to another
                                                                      mode, the rank enable never
                                                                      falling and rising outside
                                                                      a hold
======================  ============================================  ==============================

Run times: see the README's measured results (``make formal`` on the shared host under a
load average near 30, so the figures are several times those of an idle host).

Every proof was also run once on a scratch copy of ``rtl/`` and ``dv/formal/`` outside the
repository with one planted fault in the block (the product is never changed); each ended
``FAIL`` with a counterexample, so no property holds vacuously: the round-robin mask kept on
the granted requester, the FIFO read pointer wrapping one entry early, the free list's initial
count one short (earlier runs); and, for the proofs above: ``ard_age_matrix`` an insert making
the lower entry older (``p_ins_youngest``, step 4); ``ard_age_matrix`` with two inserts, insert 1
older than insert 0 (``p_ins_youngest``, step 3); ``ard_rdret_hold`` the bypass taken with lines held
(``p_order``, step 3); ``ard_cim_hist`` the second overwritten entry of a cycle not reported
(``p_lost``, step 12); ``ard_rdq`` a port read admitted with F = R + S (``p_port_rsv``, step 2);
``ard_sched`` reads issued without a credit (``i_col_en`` without the credit test;
``p_credit_cover``, step 22, found by a bounded check of depth 24 on the copy: the proof's
k-induction of depth 2 only reports the lemma broken); the refresh debt counter below.

The refresh debt counter (``ard_refresh_rank``, ``ard_refresh_rank.sby``): an earlier proof
of it found 9 REFs pulled in (one beyond the DDR4 standard's 8) after two mode changes in
quick succession (1x to 4x and at once back to 1x): the rank reported itself ready for the
change in the cycle in which it raised a REF, so the hold started with that REF requested and
it was acknowledged inside the hold, and the cycle that applied a mode still raised a request
in the old mode's terms. Now the rank is ready only if neither its held request nor the one
it loads in that cycle is a REF, the conversion happens in the apply cycle (in the hold, with
no REF request) and the REF of the interval bound waits at the pull-in limit; the proof
passes. On a scratch copy each of four planted faults ended ``FAIL``: the pull-in test at
``>=`` (``p_pull_limit``, step 10), the ready term without the REF loaded in the same cycle
(``p_apply_no_ref`` and ``p_hold_no_ref``, step 5, the earlier finding), the urgent REF one
above the postponement limit (``p_urgent_at_limit``, step 7) and the interval-bound REF
without the pull-in test (``p_pull_limit``, step 26, after repeated mode changes without a
REF). Not proved: the postponement side needs the scheduler to serve an urgent REF, which is
outside the block (the simulations and the device model check it); the exactness of the
conversion at a mode change, which involves the interval counters of ``ard_refresh`` (checked
against the device model in ``refresh_mode`` and ``refresh_limit``).

Not proved: ``ard_age_matrix`` (one and two inserts) at N = 16 (neither engine finished within
5 minutes) and at the server-rdimm size of 64 (the simulations check them there); ``ard_rdq``
at the server-rdimm queue size and ``ard_sched`` beyond 16-entry queues and one rank; the
write queue's side of the RMW request (held until ready, one at a time) only by its own
assertions; ``ard_cim_hist``'s row-command
and write-queue index fields of an entry (the model keeps valid, time stamp, blocked flag and
kind). ``ard_port_freelist`` at N = 6 was proved once by ``abc pdr`` (10 minutes, left out
of CI); N = 8 is proved in CI by k-induction on lemmas (below); N = 64 is not proved.

Control-block properties of the closure list, where each is proved and which concurrent
assertion checks it in the simulations (the checker bound by ``dv/formal/ard_formal_bind.sv``
into every instance at the shipped sizes, and the block's own assertions in ``rtl/``). Times:
wall time of each task (in the order of the sizes) from SymbiYosys' summary in ``make formal
JOBS=2`` of tree ``3bdd670``, run through the machine's slot tool on the shared host: all 20
tasks of the nine ``.sby`` files ``PASS``, the target exited 0, in about 4 minutes.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 14 8 18

   * - property
     - module (checker's properties)
     - task: sizes
     - engine
     - time
     - SVA in the simulations
   * - read-return credits never below zero, never above the pool
     - ``ard_sched`` (``ard_sched_props``: ``p_credit_max``, ``p_credit_spend``, ``p_credit_cover``,
       ``p_return_rule``)
     - ``ard_sched.sby`` ``q4``, ``q8``, ``q16``: one rank, 4-, 8- and 16-entry queues
     - ``smtbmc yices``, k-induction depth 2
     - 29, 38, 51 s
     - the same checker (every rank and queue size); RTL ``a_credit_max``, ``a_credit_spend``,
       ``a_credit_return``
   * - per-rank refresh debt within the DDR4 bounds
     - ``ard_refresh_rank`` (``p_pull_limit``, ``p_urgent_at_limit``, ``p_debt_range``,
       ``p_hold_no_ref``, ``p_apply_no_ref``)
     - ``ard_refresh_rank.sby`` ``rank``: one rank, every input free but the handshake and
       mode-change rules
     - ``abc pdr``
     - 3 s
     - the same checker (every rank); RTL ``a_pull_limit``, ``a_debt_range``, ``a_debt_steady``,
       ``a_mode_hold``
   * - age matrices antisymmetric, one oldest
     - ``ard_age_matrix`` (``p_antisym``, ``p_transitive``, ``p_ranks``, ``p_pick_one``,
       ``p_pick_oldest``, ``p_ins_youngest``)
     - ``ard_age_matrix.sby`` ``n4``, ``n8``, ``n4_two``, ``n8_two``: N 4 and 8, one and two insert
       ports
     - ``abc pdr``
     - 6, 17, 6, 16 s
     - the same checker in the read and write queues (64 entries at server-rdimm)
   * - command history pointers of the monitor
     - ``ard_cim_hist`` (``p_count``, ``p_count_range``, ``p_window``, ``p_advance``, ``p_entry``,
       ``p_lost``)
     - ``ard_cim_hist.sby`` ``h16``: 16 entries, 16-bit time stamps (the shipped size)
     - ``abc pdr``
     - 44 s
     - the same checker in the monitor of every build
   * - write queue's reserved slots: a partial write always gets its RMW read
     - ``ard_rdq`` (``p_rsv_kept``, ``p_port_rsv``, ``p_rmw_slot``, ``p_scrub_slot``)
     - ``ard_rdq.sby`` ``q4``, ``q8``: 4 and 8 entries (automotive-x8 shape)
     - ``smtbmc yices``, k-induction depth 3
     - 8, 19 s
     - the same checker (64 entries at server-rdimm); RTL ``a_rsv_kept``, ``a_mnt_ins_ok``,
       ``a_alloc_free``
   * - reorder-buffer free list
     - ``ard_port_freelist`` (``p_idx_range``, ``p_idx_free``, ``p_used``, ``p_avail``; its FIFO:
       ``ard_sync_fifo_props``)
     - ``ard_port_freelist.sby`` ``n4``, ``n8``: N 4 and 8 (8: the automotive-x8 reorder slots and
       transactions)
     - ``n4`` ``abc pdr``; ``n8`` ``smtbmc yices``, k-induction depth 3
     - 12, 23 s
     - the same checker (64 slots and transactions at server-rdimm); RTL ``a_alloc_free_idx``,
       ``a_free_held``, ``a_fifo_room``

Changes behind this table. The scheduler's checker now reads the credit count itself
(``credit_r``, bound by name), so the proof shows the count in range and no read picked
without a credit, besides the reads in flight. The read queue's ``a_rsv_kept`` compared a
setting with itself in its ``$past`` term, so its exemption for a change of the reservations
never applied; it now exempts the cycles from a change of ``rsv_rmw`` or ``rsv_scrub`` while
the queue holds an entry until the queue is empty (the reservations then hold again), and
the checker's ``p_port_rsv`` (a port read never takes a reserved entry) holds whatever the
changes (only the settings' sum within the queue is required); ``p_rsv_kept``, ``p_rmw_slot``
and ``p_scrub_slot`` keep the rule that the settings are not changed while an entry is held.
The top-level test ``rsv_change`` (both configurations) rewrites both reservations every 50
to 300 cycles under random traffic with partial writes, so the simulations reach the change
path of both assertions; it fails unless at least 8 changes came with reads queued. On tree
``4f75d16`` it passed at automotive-x8 (13 changes, 12 with reads queued, 142 partial writes)
and at server-rdimm (10 changes, 9 with reads queued, 273 partial writes). With the changed
checkers bound, the automotive-x8 full list (89 runs) passed on that tree, and at server-rdimm
``rsv_change``, ``sw_driver`` (seeds 1 and 2), ``fault_rdvalid``, ``rand_mix`` seed 1,
``bursts``, ``war_hazard``, ``scrub_race``, ``refresh_sr_rmw`` and ``smoke`` seed 1 passed
(``dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full --only <name>``); the
server-rdimm and server-ddr5 full lists and the unit benches were not run on it. The refresh
checker gained the register range of the debt (``p_debt_range``).
The free list's proof at N = 8 is a k-induction on lemmas in its wrapper: every FIFO entry
(``o_count`` of them from the read pointer) holds a distinct index below the initial count
that is not allocated, no index at or above the initial count is allocated, and the FIFO holds
as many entries as there are free indices already handed out; with the checker's allocation
map equal to the wrapper's, each index is exactly once allocated, not yet handed out or
queued. The scheduler's credit proof also runs at 8- and 16-entry queues.
Planted faults for the changed proofs, on a scratch copy of ``rtl/`` and ``dv/formal/`` in the
build folder (the product unchanged): ``ard_rdq`` with a port read admitted at F = R + S
failed ``p_port_rsv`` (now without the unchanged-settings guard) at step 2; ``ard_port_freelist``
at N = 8 with its initial count starting at 1 (index 0 never handed out) failed the lemma
``l_fifo_count`` at step 2; the refresh debt range bounded at 30 instead of 60 was reached
(``abc pdr`` reported the assertion at frame 8; the run was stopped before its trace was
written), so the debt does climb towards the range's end when no REF is served. The
scheduler with its credit count never decremented was not run (its run waited for a machine
slot past the time for it).

Tried and not kept: the pull-in floor of the debt as an invariant (``debt_r >= -mode_max``)
failed at step 11 (``abc pdr``): five mode changes in consecutive cycles, with stagger leads
that differ from one change to the next, took the debt to -34 in 4x mode. The proof leaves
the leads free; ``ard_refresh`` derives them from the rank's stagger and the modes, which the
wrapper does not model, so whether the controller can reach that state is not analysed; the
floor is checked per REF by ``p_pull_limit`` and outside mode changes by the RTL's
``a_debt_steady``. The age matrix at N = 16 by ``smtbmc yices`` k-induction of depth 2 did not
finish its induction step within 6 minutes (stopped), nor did the matrix at N = 64 elaborate
(``read_slang``'s unroll limit); the free list at N = 64 by k-induction with the lemmas above
did not finish its induction step within 10 minutes (stopped); the scheduler's credits at
64-entry queues were not run (the attempt waited for a machine slot past its time limit).

Mutation testing
================

``make mutants`` (``dv/mutants/run_mutants.py``) runs the 30 one-line faults of
``dv/mutants/mutants.txt``. They are test bugs planted on purpose, to show that the tests
catch them; none is in the product. The table records how the lines were drawn (once, with
``shuf`` and a fixed random source over the candidate lines of ``dv/mutants/candidates.sh``,
taken in draw order until 15 control and 15 data lines were held), and for each fault the
line, the class, the bench, the test, the old and the new text and the result. The script
copies ``rtl/`` and ``dv/`` to ``build/mutants/tree`` and writes every fault there as a mutant
schema (the old and the new statement under ``ard_mut_pkg::sel``, set by ``+ARD_MUT=<n>``), so
that one build per bench serves all of its faults; the product is never changed. Each test
runs once without a fault (it must pass) and once per fault; a fault is killed when its test
fails (a check, an assertion or the cycle watchdog). A wall-clock time-out or a build error is
no kill. The target fails when a result differs from the table or a fault survives without an
equivalence proof or a waiver (at most two, each with its reason in the table).

Benches and tests. Each fault runs in the smallest configuration that has its line
(automotive-x8) or in a unit bench that reaches it; M21 (the read queue's starvation flag) runs
at server-rdimm, where the performance targets are: ``perf_seq`` (reads only) meets its target
with the fault, ``perf_rw_crc`` does not (55.04 % against 75 % in the whole run below). A fault
is judged only by a test that passes without it, so the faults first given to ``alert_faults``
(failing, ``dv/tests/known_issues.txt``) and the monitor rules that only the failing
``unit.cim`` checked have other tests. Tests written for faults that no earlier test caught:

* ``perf_cnt``: the performance counters against the device model's command counts (M01).
* ``alert_fatal`` (automotive-x8): the ALERT_n timeout and the consecutive-alert limit, each
  followed by the fail-safe state (every transaction answered, FAILSAFE active with the fault as
  its cause; before the fail-safe the monitor's halt kept them unanswered until reset) and a
  block reset:
  CIM_STATUS, FAULT_SRC_STATUS, FAULT_STATUS and ``o_fault_fatal``, the class of a long pulse
  (CA parity), exactly ``ALERT_LIMIT`` recoveries before the fatal trigger, clean checked
  traffic after each reset (M08, M10, M16).
* ``wr_crc_single`` (automotive-x8): a write-CRC error on a lone write in an idle controller,
  so that the errored write is the newest entry of the monitor's history; the storage scan
  after each of 16 windows finds no damaged line and a read returns the written data (M02).
* ``init_tmod`` (automotive-x8): ``init`` with tMOD programmed at 240 nCK: the list's MRS
  steps come tMRD apart, inside tMOD, and the monitor must take them as legal (M09).
* ``wdog_port_time`` (automotive-x8): the port watchdog's report time with RREADY withheld,
  between one limit after the first AR handshake and 1.125 limits (plus the crossing and the
  output registers, 40 cycles) after the last, as WDOG_PORT specifies (M23).
* ``war_hazard`` (automotive-x8 and server-rdimm, test PHY read latency 72 phases): same-line
  reads and writes in a window all ports share; then reads of fresh lines each followed, once
  its AR handshake is seen, by a write of the same line, first while the other port keeps the
  write queue full with row misses of one bank (starvation cap 1024 cycles, so that reads wait
  in write batches), then with a single-shot fault on two pins of two devices on the read
  (uncorrectable, retried, clean on the retry), so that the write is queued while the read is
  issued and not retired. The scoreboard accepts either value for a write whose AW precedes a
  read's response, so it cannot see a write that overtakes an older read; the last phase
  therefore compares each retried read with the line it preloaded whenever the read's queue
  insert (the grant order, the memory order) came before the write's (M26).
* ``unit.cim_pair``: a directed bench of the monitor's checker (``ard_cim_check``,
  automotive-x8) on the pair rules and the rule priority of ``doc/units/cim.rst``: a column
  command on the row command's phase (flagged, off the bus, unseen by the row command), the
  phase-order pairs with and without blocking, a column command inside tRFC and inside tRFC
  and tRCD (M20, M27).

Where the table's first test did not reach the fault, another passing test that does was
taken: M22 (``wr_fault`` writes only full lines; ``bursts`` has partial writes) and M29 (the
line is the software MRS path; ``seq_mrs``).

Four drawn lines had changed since the draw, so that their old text was no longer in the
tree; each is restated in the table at its current place with the same fault (the header
gives the draw-time texts): M13 (the low-power timeout output now also takes the exit
timeout; the drawn term is the one tied low), M19 (the merge condition now also excludes a
failing exclusive write; the drawn weak-write term is the one removed), M27 (the column
command's tRFC rule moved to the tail part of the rule chain) and M29 (the maintenance path
moved to ``ard_dfi_seq_mnt``). An old text that is not in the tree is reported for its mutant
and gives no result. At tree ``a797038`` every row's old text was found unchanged, once in its
file, and each line was read in its context (the same statement in the same branch, so the
same fault); the 26 rows whose line had moved since ``0f7438a`` carry their current line (the
table's header lists the earlier lines), and no fault or text changed.

Units of the draw. The 30 lines fall on the safety units as follows: decoder, 3 (M04, M07,
M15: ``ard_ecc_dec``, ``ard_ecc_dec_chien``); monitor and recovery, 10 (M02, M06, M08, M09,
M10, M11, M14, M16, M20, M27: ``ard_cim``, ``ard_cim_rec``, ``ard_cim_inj``,
``ard_cim_tcopy``, ``ard_cim_check``); refresh, 1 (M13, the low-power acknowledge timeout
output of ``ard_refresh``); supervisor, 4 (M03, M24: ``ard_safety``; M23:
``ard_safety_tmo``; M29: ``ard_dfi_seq_mnt``); arbiter hazards, 2 (M19, the merge condition of
a weak or failing exclusive write in ``ard_arb``; M26, the read-wait hazard of a write queued
behind an older read in ``ard_wrq``). The draw has no line in scrub and error log
(``rtl/scrub``) and none in the scheduler proper (``rtl/sched``): the nearest are M21 (the
read queue's starvation flag, which the scheduler reads) and M30 (the timing engine's ACT
load). The lines are drawn once, so these units stay without a mutant; the other 10 lines are
in the ports (M12, M18, M25, M28), the registers (M01, M05), the write path (M17) and the write
queue's RMW tracking (M22).

Results: ``make mutants JOBS=2`` (``dv/mutants/run_mutants.py --build build/mutants --jobs 2``)
run whole, through the machine's slot tool, on a clean working tree at commit
``c56f39e`` with ``build/mutants`` removed first. It closed with (one line, wrapped here)::

  mutants: 30 of 30 run: 30 killed, 0 survived, 0 waived, 0 equivalent, 0 not judged;
  tree c56f39e (clean); wall 39 min

Every test of the table passed without its fault in the same schema build, so no mutant was
left unjudged. M04, M07 and M15 are killed by ``unit.ecc_dec.s1``, M20 and M27 by
``unit.cim_pair.s1``, M21 by ``top.server_rdimm.perf_rw_crc.s1`` (55.04 % against the 75 %
target; 76.55 % without the fault), the other 24 at automotive-x8. M28 (a new read transaction
never waits for an unstarted same-ID predecessor) had its first run here: ``bursts`` fails
with wrong data and a missing RLAST on reads of ID 0. The target exited non-zero on that run
only because the table still held M28 as not run; no mutant survived, so no test was added.
Times of that run (2 jobs, load average 13 to 15 on the shared 8-core host): schema builds
594 s (automotive-x8), 1239 s (server-rdimm), 200 s (``ecc_dec``) and 33 s
(``cim_pair``); every run of the table, with or without its fault, under 100 s.

A second whole run of the same command, on a clean working tree at commit ``0f7438a`` (the
table with M28's result) and ``build/mutants`` removed first, closed with::

  mutants: 30 of 30 run: 30 killed, 0 survived, 0 waived, 0 equivalent, 0 not judged;
  tree 0f7438a (clean); wall 47 min

and ``make mutants`` exited 0; its server-rdimm schema build took 1978 s (load average 11 to
13), M21's figure was again 55.04 % (76.55 % without the fault).

A third whole run, on the table restated at tree ``a797038`` (current lines, same faults) and
the runner's two-step build (Verilator, then the C++ compile at the test builds' optimization
levels): ``make mutants JOBS=2 PYTHON=/work/venv/bin/python`` through the machine's slot tool,
on a clean working tree at commit ``b967ad6``, ``build/mutants`` removed first. It closed
with::

  mutants: 30 of 30 run: 30 killed, 0 survived, 0 waived, 0 equivalent, 0 not judged;
  tree b967ad6 (clean); wall 35 min

and ``make mutants`` exited 0. Every test of the table passed without its fault in the same
schema build. Schema builds: automotive-x8 331 s (401 CPU s), ``ecc_dec`` 109 s, ``cim_pair``
25 s, server-rdimm 1332 s (1654 CPU s); the longest mutant runs M22 (``bursts``, 81 s) and
M21 (``perf_rw_crc``, 80 s). M21's figure on this tree: 27.56 % with the fault, 76.99 %
without (target 75 %).

server-ddr5 top level
=====================

The top-level bench at server-ddr5 (define ``ARD_CFG_SERVER_DDR5``, configuration
``server_ddr5`` of ``dv/run_tests.py``, RTL list ``rtl/ard_server_ddr5.f``): ``tb_top``
instantiates ``ard_ddrc_server_ddr5`` with its four AXI ports and APB, one ``ard_dfi5_if`` per
subchannel with the DDR5 RDIMM model (``ard_ddr5_rdimm``, one ``ard_ddr5_model`` per subchannel,
``doc/units/ddr5_model.rst``) and a test PHY for the handshakes the model does not serve
(``dfi_init_complete`` 16 cycles after ``dfi_init_start``, ``dfi_ctrlupd_ack`` and
``dfi_lp_ack`` 2 cycles after their requests, no PHY update). The DDR4 DFI interface and model
are not built at server-ddr5. The DRAM timing is the DDR5-3200 set ``D5_TIM_3200`` of
``ard_ddr5_tim_pkg``, the reset value of the DDR5 timing registers, in the device model and
(unprogrammed) in the controller. The register setup programs only the DFI latencies of the
model's PHY, which adds no delay: ``tphy_wrlat`` = CWL (24), ``trddata_en`` = CL - 8 (18),
``tphy_rdlat`` = 8; CA parity and write CRC off; ``init_skip`` = 1.

The scoreboard is the DDR4 one with the C++ model in its server-ddr5 mode
(``ard_model_init_ddr5``): 64-byte lines at the line addresses of the DDR5 map (``Ddr5Map``, the
reset map: subchannel = line-index bit 0), the same byte candidates, ordering and response
rules. Backdoor preloads encode both codewords with ``Ddr5Codec`` into the line's subchannel;
the predicted class of a read (when a test announces a fault) is the ``Ddr5Codec`` decoding of
the stored burst with the announced faults applied (the worse half); the end-of-test storage
check decodes both codewords of every line the model knows. The data-bus monitor
``ard_perf5_mon`` counts read-valid and write-enable phases of both subchannels.

=================  ==========================================================================
test               what it checks; pass criteria (besides no scoreboard, storage, model error)
=================  ==========================================================================
``smoke``          port 0 writes 16 single-line and one four-line INCR burst and reads them
                   back: 20 lines of OKAY read beats with the written data
``ddr5_rand_mix``  all four ports over all ports' regions (preloaded): 120 full-line INCR
                   transactions per port, then 120 of every burst kind (INCR, WRAP, FIXED,
                   narrow sizes, unaligned starts, 25 % partial strobes: read-modify-write);
                   every response checked against the model
``decerr``         transactions above the 128 GiB window (DECERR, no DRAM access) interleaved
                   with mapped ones on the same IDs: responses and same-ID order
``backpressure``   random AW/W/AR valid delays and B/R ready low on every port, then R and B
                   stalled for 3,000 cycles: every response correct, nothing lost
``reset``          two resets of every domain under random traffic of all ports, with the
                   DRAM reset held (``dram_reset`` of the model): afterwards a full pass of
                   writes and reads; writes cut by the reset are accepted either way
``ddr5_dev_fault`` 24 one-shot x4 device faults (flip, stuck at 0, stuck at 1) on lines of both
                   subchannels, on beats 0-7 and 8-15 (both codewords, 2 of 4 reads), 0-7 only
                   and 8-15 only; then a persistent device flip on all 16 beats over 3 reads of
                   a line of each subchannel: the model predicts CE (a stuck device may be
                   clean), every read is answered OKAY with correct data, each knob is spent
                   on its read; at least half the faulted reads are CE
``ddr5_addr_half`` one codeword of a line replaced (backdoor) by the codeword of another line
                   of the subchannel, half 0 or half 1: the model predicts ADDR. Transient (the
                   good burst restored after the first device read): OKAY with correct data
                   after 2 to 1 + ``retry_max`` device reads; persistent: SLVERR on every beat
                   after exactly 1 + ``retry_max`` (reset value 2) device reads
``ddr5_swap``      swapped halves (``inject_swap_halves``): the model predicts ADDR (each half
                   folds the other half index); transient (one read): OKAY with correct data;
                   persistent: SLVERR after 1 + ``retry_max`` device reads
``ddr5_perf_seq``  sequential reads from four ports (INCR 8 x 32 B, 16 outstanding per port,
                   streams inside 8,192 preloaded lines per port): data phases of both
                   subchannels over the window of "Performance targets and their
                   measurement" (13 x tREFI, the busy ranks' refresh at its steady rate);
                   line ``PERF seq_read_util_ddr5``; target >= 90 % (architecture page,
                   server-ddr5 targets)
``ddr5_perf_       random line reads over two ranks: single-line reads from all four ports (16
rand2r``           outstanding each) at uniform random lines of the 128 GiB map, from a pool of
                   16,384 preloaded lines of both ranks (each rank at least a third of the
                   pool, else the test fails); valid only with a row-hit rate 1 - ACT / RD
                   (device models, window) below 10 % (else the test fails); line ``PERF
                   rand_read_2rank_util_ddr5``; target >= 50 %
``ddr5_perf_rw``   2:1 read/write mix (INCR 8 x 32 B, full strobes, sequential read and write
                   regions per port) without write CRC: DDR5 write CRC is not built in this
                   release, so the figure has neither its beats nor its bus time; line ``PERF
                   rw_2to1_util_ddr5``; target >= 75 % (the architecture page's figure is
                   with write CRC; it is measured again once write CRC is built)
``ddr5_perf_       idle row-hit read on port 0 with the open-page policy: AR handshake to the
idle_lat``         first R beat less the PHY read latency (the RD's first DFI phase to the
                   first read-valid phase, both from the DFI: ``ard_ddr5_decode`` on the CA
                   bus), in cycles rounded up, the best of the reads among four that ran
                   without an ACT (at least two); target <= 13 (line ``PERF
                   idle_rowhit_read_latency_ddr5``); then one x4 device flipped on all 16 beats
                   of a read (both codewords CE by the C++ model), answered OKAY with the data:
                   target <= 21, 8 more (line ``PERF corrected_read_latency_ddr5``)
starvation         ``ddr5_perf_starve``: the load, register setting, waits and verdicts of
                   the DDR4 ``perf_starve`` ("Performance targets and their measurement"; four
                   ports, random single-line reads and writes with random AxQOS, every port
                   saturating, ``starve_cap`` = 128 written and read back): a line's wait runs
                   to its column command on its subchannel's DFI (DDR5 decoder of the DFI
                   agent), less the cycles of its rank inside a REFab (REFab to REFab + tRFC1;
                   REFsb is counted, not excluded), from the AXI handshake (the line's
                   subchannel by the C++ model's DDR5 map; line ``PERF max_wait_ddr5``,
                   verdict ``starve``) and from the insertion into the subchannel's queue
                   (probed per subchannel; line ``PERF max_queue_wait_ddr5``, verdict
                   ``starve_queue``), taken once the DFI is idle; every insert must be
                   matched; target <= 160 cycles for both (architecture page, server-ddr5
                   targets). Runs: "Performance targets and their measurement", run records
``ddr5_inj_half``  diagnostic injection into either codeword of a line (INJ_CTRL pin[6]): kind
                   0 with pin[6] = 1 on data and check pins (0, two random data pins, 32, a
                   random check pin, 39), kind 0 with pin[6] = 0 (three random pins), kind 1
                   with pin[6] = 1 and 0 (random devices), each armed once with the address
                   match on one full-line write of random data: the device model's stored burst
                   XOR the clean burst of the written data (the C++ model's DDR5 encoder) must
                   be the pattern 0x5A on the chosen pin or device, on beats 8-15 for pin[6] = 1
                   and 0-7 for 0, and nothing else; the line then reads OKAY with its data and
                   is rewritten clean
``ddr5_tim_sat``   the DDR5 timing registers above their maxima act at the maxima (section
                   "Register limits" above)
``ddr5_rd_order``  capture order fault of the DDR5 read capture, planted by the diagnostic
                   injection (INJ_CTRL kind 9, ``device`` = subchannel), on both
                   subchannels: once, the read is retried (2 device reads, none on the other
                   subchannel) and answered OKAY with correct data, FAULT_SRC_STATUS holds
                   rd_valid only and o_fault_ue is set; the other subchannel selected: no
                   effect; every read: SLVERR after 1 + ``retry_max`` device reads, rd_valid
                   only, then OKAY with the injection off
=================  ==========================================================================

CI runs seed 1 of each, ``make regress`` seeds 2 (and 3 for ``ddr5_rand_mix``) as well
(``dv/tests/top_tests.txt``). The four ``ddr5_perf_*`` tests share ``ard_test_ddr5_perf_base``
(the window on ``ard_perf5_mon``, the device models' ACT, PRE, RD, WR and REF counts of the
window per subchannel, ``+D5TRACE=<n>`` for a command trace); their figures over the window
that holds the refresh are in the run records of "Performance targets and their
measurement"; the DDR5 page (``doc/units/ddr5.rst``, "Performance at server-ddr5") holds
those of the earlier window and the analysis of the figures.

Cover points of server-ddr5, each reached by the directed cases above and printed by the test
(``ddr5_dev_fault:``, ``ddr5_addr_half:``, ``ddr5_swap:`` lines) and by the scoreboard's
predicted-class line (``SCOREBOARD: predicted lines CLEAN/CE/ADDR/POISON/UE``), not by a
covergroup: CE in both halves, in half 0 only and in half 1 only; flip, stuck at 0 and stuck
at 1; one-shot and persistent device faults; ADDR in half 0 and in half 1, transient (retry
answered OKAY) and persistent (SLVERR); swapped halves transient and persistent; each of these
on both subchannels (random lines); every burst kind on every port; DECERR between mapped
transactions of one ID; reset under traffic with the DRAM reset; B and R stalled.

What was run (no server-ddr5 simulation has run yet): the testbench elaborates at
``ARD_CFG_SERVER_DDR5`` (``verilator --lint-only --timing -Wno-fatal -Wno-lint -Wno-style
-Idv +define+ARD_CFG_SERVER_DDR5 -f rtl/ard_server_ddr5.f -f dv/tb/files.f -f
dv/formal/files.f --top-module tb_top``, no error) on a scratch tree, outside the repository,
that adds the server-ddr5 top level, the channel module at DDR5 and the DDR5 data paths under
development to tree ``aaa1892``; the DDR4 configurations elaborate the same way on
``rtl/ard_rtl.f``. On tree ``aaa1892`` without its DDR5 codeword self-check in
``ard_test_base`` (a server-ddr5 path), ``dv/run_tests.py --only`` ``top.automotive_x8.smoke``,
``top.server_rdimm.smoke`` and ``sw_driver`` passed (8 runs). The server-ddr5 tests stand in
the known-issues list until the top level is in the tree.

Not covered at server-ddr5 yet: the DDR4 tests that use the DDR4 model's knobs or DFI monitor
(CA errors, write CRC, ALERT_n, refresh and low-power observers, the other performance
figures), DDR5 timing programming through the registers, marked devices, the error log's
subchannel field and the fault outputs.

CI and regression
=================

Two tiers run the same tests. ``dv/tests/top_tests.txt`` is the full list of top-level runs
and ``dv/unit/<bench>/seeds`` the seeds of each unit bench; no test leaves them. Both tiers
read ``dv/tests/known_issues.txt``: a listed test runs and is reported, and only an
unexpected result (a failure, or a pass of a listed test) or a run of no test at all fails.

* ``make test`` (what CI runs, ``dv/run_tests.py --tier ci``): every line of the list except
  those tagged ``@regress``, with the plusargs that follow an ``@ci`` tag added; the seeds of a
  unit bench except those on a line starting with ``@regress``. A test's name carries only the
  plusargs before the tag, so both tiers report, and list known issues, under one name.
* ``make regress`` (outside CI, ``--tier full``): every line and seed as listed on both
  configurations and every unit bench, then ``make coverage`` (the same full list again, built
  with line and branch coverage in ``build/cov``, and the coverage report). It fails when
  either part fails.

Verdicts of their own. A missed figure must not hide the other checks of the same run, as a
listed test's failure counts as known whatever failed in it. A run therefore prints one verdict
per check group: ``TEST PASSED`` or ``TEST FAILED: <reason>`` for its checks as a whole, and
``CHECK <check> PASSED`` or ``CHECK <check> FAILED: <reason>`` for each check that
``dv/run_tests.py`` names in ``SEPARATE_CHECKS``, left out of the ``TEST`` verdict. The runner
reports the first as the run's name and each other as ``<run name>.<check>``, both in the
known-issues list and in the pass and fail counts; a declared check without its ``PASSED`` line
(a run that ended before it) fails, and a ``CHECK`` line of an undeclared check fails the run.
One simulation gives all of a run's verdicts. Today the starvation bound is the one such check:

* ``unit.sched.s<n>`` and ``unit.sched5.s<n>``: every check of the bench but the bound (timing
  and bank state of the reference, entries and addresses, age, halt, work conservation,
  drains); ``unit.sched.s<n>.starve`` and ``unit.sched5.s<n>.starve``: the bench's bound, the
  cap plus 32 cycles from the queue insertion.
* ``top.<cfg>.perf_starve.s<n>`` and ``top.<cfg>.ddr5_perf_starve.s<n>``: waits measured, no
  lost request, and the scoreboard, storage and model checks of every test; ``.starve``: the
  largest wait from the AXI handshake at most 160 cycles; ``.starve_queue``: the largest wait
  from the queue insertion at most 160 cycles.

Runs of the split verdicts (tree ``35a69b1``, the scheduler of main): ``dv/run_tests.py --build
build --jobs 2 --build-jobs 2 --tier full --only unit.sched``: ``unit.sched.s1`` to ``s4`` and
``unit.sched5.s1`` to ``s8`` passed (no timing, bank-state, address, age, halt,
work-conservation or drain error in any seed), and every ``.starve`` verdict failed (known
issues; the same figures as the first run of the bench with the split counts, before its
verdict lines took their final form: waits over the bound per seed, server-rdimm 69, 67, 91,
71, automotive-x8 33, 109, 33, 33, server-ddr5 69, 71, 87, 75, 68, 99, 70, 70). Before the
split, each of these 12 runs was one failing, listed verdict. ``--only perf_starve``: the two
test verdicts passed and the four bound verdicts failed (figures above, "Performance targets
and their measurement"). ``--only unit.cim5_rec``: seeds 1 and 3 passed, seed 2 failed its
own minimum of same-cycle dependents (listed).

A line of ``top_tests.txt`` reads ``<config> <test> <seed> [+plusargs] [@regress | @ci
+plusargs]``; a new line without a tag runs in both tiers as written. What the CI tier leaves
to the full list, and why each left run only repeats a feature that CI runs:

====================================  ===================================================
full-list run left out of CI          the CI run of the same feature
====================================  ===================================================
server_rdimm ``smoke`` seed 2         ``smoke`` seed 1 (directed traffic; the seed only
                                      changes the data)
server_rdimm ``rand_mix`` seed 7      ``rand_mix`` seed 1
server_rdimm ``rand_timing`` seed 5   ``rand_timing`` seed 1 (server-rdimm) and 2
                                      (automotive-x8): other legal timing sets
server_rdimm ``rank_mix`` seed 3      ``rank_mix`` seed 1
``unit.arb`` seeds 5 to 8             seeds 1 to 4: the traffic mix is the seed modulo 4
``unit.arb_ch2`` seeds 5 to 8         seeds 1 to 4: the traffic mix is the seed modulo 4
``unit.amap5`` seeds 5 to 8           seeds 1 to 4: random addresses and settings only
``unit.cim`` seed 4                   seed 2 (random timing set with write CRC), 6 (write
                                      CRC); random sets also in 2 and 3
``unit.ecc`` seeds 7 and 23           seed 1: the vectors are fixed, the seed only draws
                                      the idle gaps
``unit.cim5`` seed 3                  seed 2: seeds 2 and 3 both run two random timing sets
                                      (seed 1 the test plan's set, then a random one),
                                      each seed with every rule planted at least 3 times
                                      per mode, 20 pair plants and a dependent column
                                      command as its own minimums
``excl`` seed 2, each configuration   ``excl`` seed 1 of the same configuration: the
                                      directed phases are the same, the seed draws only
                                      the shapes and races of the random phase, whose end
                                      checks (both answers, both certain predictions,
                                      the pass and fail counters) every seed meets alone
====================================  ===================================================

Shortened in CI (``@ci`` plusargs): ``wdog_refresh`` and ``failsafe_wdog_refresh`` on both
configurations run with ``+REFI=3120`` (a quarter of the test plan's tREFI, above tRFC). The
checks of ``wdog_refresh`` are in multiples of the programmed tREFI (no report before 8 x tREFI,
a report by 9 x tREFI + WDOG_REFRESH); ``failsafe_wdog_refresh`` withholds refresh until the
watchdog's fatal report (after 9 x tREFI) and waits for it at most 10 x tREFI / 4 + 5,000
cycles, then checks the fail-safe state. Both runs are about four times shorter and check the
same rule; the full list keeps 12480. ``ard_test_base`` applies ``+REFI`` after the test's own
timing and refuses it (the test fails) for the ``refresh*`` and ``perf_*`` tests, which keep the
test plan's tREFI in both tiers. No other test waits for a number of refresh intervals, so a
shorter tREFI would not shorten it.

Random traffic draws its transactions with ``$urandom`` (``ard_axi_txn::urandomize``: the same
knobs and legal shapes the constraints had, uniform over them); no testbench code calls
``randomize()``, whose constraint solver is a separate process (z3) of each simulation that
used it, at about 100 calls a second. New testbench code keeps to ``$urandom``.

Clean-clone ``bash .ci/run`` of tree ``1e74a2a`` (the skew force in its own block and the
performance window that holds the refresh), 2026-12-22 02:04 to 02:45 UTC, empty HOME,
``JOBS=4``, on the 8-core host with no layout running and one synthesis (``ard_cim``) for its
first 20 minutes: lint, elab, formal (20 of 20 tasks) and test passed; the test tier 299 of 311
verdicts passed, the 12 others listed; CPU time lint 285 s, test 7,464 s, elab 221 s, formal
95 s, total 8,064 CPU s against the budget of 14,400 (at least 67 minutes on 2 cores), wall
time 2,436 s; the runner's estimate on 8 idle cores 15.4 minutes.

Clean-clone ``bash .ci/run`` of tree ``986a9b9`` (the refresh mode-change mend and its tests
``ref_hold_alert`` and ``ref_mode_swref``), 2026-12-22 07:53 to 09:00 UTC, empty HOME,
``JOBS=4``, on the 8-core host with no layout or synthesis running and no other build after its
first minutes: lint, elab, formal (20 of 20 tasks) and test passed; the test tier 307 of 319
verdicts passed, the 12 others listed; CPU time lint 411 s, test 12,431 s (builds 6,741,
simulations 5,595 over 310 runs; the eight new runs 67), elab 357 s, formal 167 s, total 13,366
CPU s against the budget of 14,400 (at least 111 minutes on 2 cores), wall time 4,002 s. Every
target took about 1.5 times the CPU time of the run of ``1e74a2a`` above (lint 411 against 285
s, formal 167 against 95), which ran on another host of the same kind; the tree added little
(the new tests 67 s), so the host's speed sets most of the difference, and the margin to the
budget is about 7 %.

Testbench processes with delays. Verilator evaluates a combinational block of the design again in
every time step in which a variable that it reads may have changed. A variable that a process with a
delay (``#``) writes may change whenever such a process resumes, and Verilator cannot tell which one
does: every block that reads it, and every block behind those, is evaluated in each time step at
which any delayed process resumes (the trigger that the generated C++ calls
``awaitingCurrentTime``), in both the active and the NBA region. The testbench clocks are delayed
processes (four port clocks, the controller clock and the APB clock at server-rdimm, each edge a
time step, about 12 time steps per controller cycle), so that such a variable costs about 24
evaluations of the logic behind it per controller cycle where one would do. The skew of the quiesce
state register (``quiesce_skew``) was forced from its process in ``tb_top``, which waits on delays:
every block behind ``state_r``, the read queue's same-bank matrix (the largest combinational logic
of the model) among them, ran in every time step of every test of the DDR4 configurations: 56 % of
the samples of ``perf_rw_crc`` and 62 % of ``refresh_mode`` at server-rdimm were in those blocks
(``perf record -F 200`` of seed 1, tree ``ae5ee13``; the rest is spread over the other logic of the
design, Verilator's assertion sampling (3 %) and its scheduler, each function at most 2 %). The
force is now applied by ``q_force`` in ``tb_top``, a block without a delay that the skew process
triggers in the same time step (both are in Verilator's active region, before the flops of that time
step sample, as the force was before), so that the register's readers are evaluated again only when
a force changes. Testbench code that drives a signal of the design (a force included) does not do it
from a process that waits on a delay. The C++ of the server-rdimm model that runs under that trigger
(the generated files, searched for the code under it): 27.8 MB of the design's combinational logic
in 23 functions on tree ``ae5ee13``, none after the change (only the resumption of the delayed
processes and the copy of the clocks into the control interface); the server-ddr5 model (its
``tb_top`` branch has no quiesce skew), verilated from the same tree, has none either.

Runs of the change (before: tree ``ae5ee13``; after: tree ``2a2e864``, which changes only
``tb_top`` and this page), on the shared 8-core host at a load average of 11 to 16 (a layout
and other builds and tests). The server-rdimm model built in a clean folder each
(``dv/run_tests.py --build <dir> --jobs 2 --build-jobs 2 --tier ci`` with ``--only
top.server_rdimm.perf_rw_crc.s1`` after; the before build is the first of a CI tier run that
was stopped after it): 1,279 CPU s (Verilator 166) before, 1,108 (Verilator 167) after.
Single runs of each binary with the runner's arguments and seed 1 (``tb_top +TEST=<test>
+SEED=1 +verilator+seed+1 +verilator+rand+reset+2 +verilator+coverage+file+<file>``, timed
with ``/usr/bin/time``; the before runs of ``perf_rw_crc`` and ``refresh_mode`` under ``perf
record -F 200``, the profile above), CPU s before and after:

=================  ======  =====
server-rdimm test  before  after
=================  ======  =====
``perf_rw_crc``      93.6   19.7
``quiesce_skew``     70.8   18.8
``refresh_mode``    638.3  133.3
``rand_mix``         26.8    5.4
=================  ======  =====

Every pair passed with the same log but the ``$finish`` line number and Verilator's time report
(``perf_rw_crc``: 79.69 % utilization in a window of 20,088 cycles; ``quiesce_skew``: 48 rounds, 144
skewed state changes of 666 ps, 251 port clock edges inside them, 0 AR taken while gated;
``refresh_mode``: the same REF counts, debts and distances) and a byte-identical coverage data file.
The whole server-rdimm CI list on the after binary (``dv/run_tests.py --build <dir> --no-build
--jobs 2 --tier ci --only top.server_rdimm``, same host and load): 109 runs, 111 verdicts, 109
passed and the two listed ``perf_starve.s1.starve`` and ``.starve_queue`` failed (530 and 217
cycles, the listed figures); no unexpected result; 1,518 CPU s of simulation in all (951 s of wall
time), the longest ``refresh_mode`` 127 CPU s, ``refresh`` 56, ``refresh_pwr`` 49, ``ca_err`` seed 1
48. The automotive-x8 model of the after tree (built with ``--jobs 1 --build-jobs 1 --only
top.automotive_x8.quiesce_skew``: 251 CPU s, Verilator 50, the runtime objects from the server-rdimm
build) and its whole CI list (``--no-build --jobs 2 --only top.automotive_x8``): 106 runs, 106
passed, 258 CPU s of simulation (131 s of wall time), the longest ``refresh_mode`` 22 CPU s;
``quiesce_skew`` with 48 rounds, 144 skewed changes and 133 port clock edges inside them, the
figures of its mend. Not measured: both lists before the change (the four server-rdimm runs above
took 830 CPU s before and 177 after), a whole CI tier or ``bash .ci/run`` before or after (at this
load a 2-job tier takes longer than the session had), and a profile of the server-ddr5 simulations.

Budget. CI (``lint``, ``test``, ``elab``, ``formal``) must end within 30 minutes on an idle 8-core
host, so that it ends within 120 minutes on 2 cores. The host is shared with other users, whose load
inflates every wall time, so the budget is judged by CPU time: at most 14,400 CPU seconds (8 cores x
30 minutes). A run over 120 minutes on 2 cores does not land, so the CI tier aims at about 9,000 CPU
seconds for today's content (about 80 minutes on 2 cores), leaving room for the tests that the
server-ddr5 work adds. ``dv/run_tests.py`` reports, beside the wall times, the CPU time (user +
system) of every build and simulation and of everything each waited for (``os.wait4``: Verilator,
make and the C++ compiler of a build), and of orphaned processes it adopts as a child subreaper (the
solver that ``randomize()`` would start is not reaped by the simulator); then the total and the
estimate on 2 and on 8 idle cores: the total spread evenly, or the longest build (its CPU time over
2) plus its longest simulation, whichever is longer. ``.ci/run`` runs ``lint``, ``elab`` and
``formal`` side by side (short and independent), then ``test`` with the whole machine; every target
runs even after a failure, and the run fails if any does. It prints each target's wall and CPU time
(``os.wait4`` of its make) and the total; each target's output is in ``build/ci/<target>.log`` and
is printed when the target ends. ``make lint`` runs its six parts (Verilator and slang on each
configuration, the format check, the C99 check) side by side, up to ``JOBS`` at once: its wall time
is that of its longest part, Verilator on server-rdimm.

Where the time goes: the automotive-x8 full list (71 runs, ``dv/run_tests.py --build
build/<dir> --jobs <n> --tier full --only top.automotive_x8``) before the change to
``$urandom`` (tree ``3ead247`` with the CPU accounting of ``dv/run_tests.py``, 3 jobs) and
after it (the ``$urandom`` draw of ``bb1620b`` and the runner of ``fdead65``, before the later
changes of ``sw_driver`` and ``fault_rdvalid``, 2 jobs), on the shared host at a load average
of 6 to 30:

===========================  ==================  ==================
CPU seconds (wall)           with randomize()    with ``$urandom``
===========================  ==================  ==================
build (Verilator, C++ -O1)   499 (319 s)         516 (757 s)
simulations                  507                 423
solver processes (z3)        2,073 (51 of them)  0
total                        3,080 (1,907 s)     939 (1,065 s)
===========================  ==================  ==================

The solver took two thirds of the automotive-x8 CPU time, and its wall time counted in every
simulation that waited for it (``refresh_sr_rmw``: 371 s wall for 20 CPU s of simulation).
Both runs passed every test but the listed ``refresh_mode`` and, in the second, the first
version of the extended ``fault_rdvalid`` (too few dropped valids under traffic; rewritten
since). The longest automotive-x8 runs
after the change are ``refresh_mode`` (46 CPU s), ``ca_err`` (19 to 26 each),
``alert_crc_retry`` (24) and ``refresh`` (20); no automotive-x8 run needs shortening.
server-rdimm runs and the unit benches were not measured separately: their figures are in the
CI run below.

Build options. A build runs in two steps (``dv/run_tests.py``). Verilator writes the C++ model
in as many compile units as the build's compile slots (``--output-groups``; ``--build-jobs``,
by default half of ``--jobs``, at least 2), then Verilator's makefile compiles them with that
many compiler processes; each takes 1.2 to 2.2 GB at server-rdimm. Optimization:

* the fast-path files (the evaluation of the design, the processes and class methods of the
  testbench: what runs every cycle) at ``-O1`` (``BUILD_OPT``, ``--opt``);
* the ``__Slow`` files (constructors, the start-up reset of every variable, the static and
  settle code: what runs once) at ``-O0`` (``BUILD_OPT_SLOW``, ``--opt-slow``), with their own
  precompiled header; about a third of the generated C++ at server-rdimm (92 of 272 MB) and of
  the scheduler's bench (52 of 140 MB);
* a fast-path file that holds nothing but initial processes (Verilator's ``_eval_initial``
  coroutines) at ``-O0`` as well. In a module-based bench Verilator expands the module's tasks
  into the initial process at every call (``run_cycle`` of the monitor's bench is called at
  27 places), so the monitor bench's environment gives one such file of 9 MB per
  configuration. In the CI run of tree ``3d461dc`` both were still compiling at ``-O1`` (one
  process each) four minutes after every other file of the build, 13 minutes after Verilator
  had written them; at ``-O0`` each compiled in 60 CPU s (62 s wall), and with both at ``-O0``
  (the other files as built) seed 1 of ``unit.cim`` ran in 58 CPU s instead of 51, with the
  same check counts (206,983 and 226,561, 0 failed). Only the monitor's bench has such files
  today; the runner finds them in every build, a new bench's too. Since the builds write their
  fast files in ``--output-groups`` group files (``V<top>_vm_classes_<n>.cpp``, each including
  its share of the generated files), the runner searches the members of each group: the
  search of the makefile's list alone found no such file, so that the CI tier of tree
  ``a797038`` compiled them at ``-O1`` again (the ``unit_cim`` build: two compile processes of
  more than 1,000 CPU s each). The members that hold only initial processes are taken out of
  their group file and compiled at ``-O0`` in a group of their own
  (``V<top>_vm_classes_init_Slow.cpp``, with the slow precompiled header); the build log
  names them.
* Verilator's runtime library at ``-O1``. Its files (``verilated.cpp`` and the others of the
  makefile's ``VM_GLOBAL_FAST`` and ``VM_GLOBAL_SLOW`` lists) are the same sources compiled with
  the same command in every build of a run: the first build that needs an object compiles it,
  the runner keeps it in ``<build>/vlib/<key>`` (the key: the Verilator version and root, the
  optimization, the build's ``VM_*`` settings but its name, and the user C flags), and every
  later build of the same key gets a copy, dated after its makefile, so that make takes it as
  built. The build log says which objects came from an earlier build.

Everything else is the same for every build, a new unit bench's too, and as before: X handling
stays ``--x-assign unique`` and ``--x-initial unique`` with ``+verilator+rand+reset+2`` and the
test's seed, so that every run starts from the random initial state its seed gives (the
requirements' "from random initial state"; ``fast`` or ``0`` would compile a little less but
start every run from zeros and hide a missing reset); ``--assert``, ``--coverage-user`` and the
property checkers of ``dv/formal`` are in every build. The level of the fast path was measured
at automotive-x8 (``dv/run_tests.py --build build/o0 --jobs 2 --tier full --opt=-O0 --only
top.automotive_x8``, tree ``d39fd86``): ``-O0`` built in 286 CPU s instead of 516, but its
simulations took 5.4 times as long (the first 20 runs of the list: 280 CPU s against 52), so
the 423 CPU s of simulation at ``-O1`` would become about 2,300: ``-O1`` stays. ``-O2`` was not
measured (its build was stopped for lack of memory on the shared host), nor was
``--output-split-cfuncs`` (which would split the 3 to 7 MB evaluation functions of the
server-rdimm model). Keeping the monitor bench's tasks as functions of their own was tried and
is not possible with Verilator 5.052: a configuration file's ``no_inline -task`` is unsupported,
and the ``no_inline_task`` metacomment fails (IMPURE) on a task that uses the module's
variables, as all of them do. The two top-level configurations are two builds (the
configuration is a compile-time parameter set) and each unit bench is one more; the monitor's
bench keeps both configurations in one binary (one test name per seed).

Scheduling (``dv/run_tests.py``). Builds and simulations share the ``--jobs`` slots. Verilator's
own step, mostly one thread (270 CPU s of the server-rdimm build), holds one slot, and the C++
compile holds the build's compile slots, granted in the order the builds asked for them; while
a compile waits for its slots no new simulation starts, so that they come free. At most
``--build-workers`` (2) builds run at once. The build that took the most CPU time in the last
run of the build folder starts first; in a clean clone the order is ``BUILD_FIRST``
(server-rdimm, the scheduler's and the monitor's benches, automotive-x8), then the other
benches. Tests start as soon as their build is done, longest first by the previous run's times
(top-level tests first when there are none).

Measured on tree ``a797038`` (three configurations and 20 unit benches). Its CI tier in one
slot of 2 jobs on the shared host (``dv/run_tests.py --build build --jobs 2 --build-jobs 2
--tier ci``), at a load average of 10 to 16, was stopped after its first four builds, as the
whole tier would not have ended within the session at that load (the runner starts the builds
first; no simulation had begun): ``unit_sched`` 688 CPU s (Verilator 133), server-rdimm 1,601
(Verilator 223), ``unit_cim`` 2,312 (Verilator 36) and automotive-x8 476 (Verilator 86). The
``unit_cim`` figure is the missed search of the output groups ("Build options"): at 2 compile
slots Verilator wrote both 9 MB files of the monitor bench into its two fast group files, so
they were compiled at ``-O1``, as CI on a 2-core host (``JOBS=2``, 2 compile slots) would have
done; the 4-slot run of ``de7e37d`` below, with other groups, measured 820 CPU s.

With the group search and the shared runtime library (tree ``18500da``), the four monitor
benches (``dv/run_tests.py --build build/x1 --jobs 2 --build-jobs 2 --tier ci --only
unit.cim``, a clean build folder, the same host): builds ``unit_cim`` 394 CPU s (its 15
initial-process files at ``-O0``, the runtime objects from ``unit_cim5``), ``unit_cim5`` 102,
``unit_cim5_rec`` 119, ``unit_cim_pair`` 32; all nine runs passed: ``unit.cim`` seeds 1, 2, 3,
5 and 6 in 66, 75, 83, 71 and 84 CPU s, ``unit.cim5`` seeds 1 and 2 in 169 and 139,
``unit.cim5_rec`` seed 1 in 31, ``unit.cim_pair`` seed 1 in 0.

One compile of the runtime library with the builds' flags (``c++ -O1`` of each file alone,
timed with ``/usr/bin/time`` on the same host): ``verilated`` 8.8 CPU s, ``verilated_dpi`` 3.9,
``verilated_cov`` 5.4, ``verilated_covergroup`` 3.2, ``verilated_timing`` 2.6,
``verilated_threads`` 4.0, ``verilated_random`` 6.4: 28 CPU s for a top-level build's set, 31
for a unit bench's, so the 23 builds of the CI tier compile it once or twice instead of 23
times, about 600 CPU s less per run.

The automotive-x8 CI list (87 runs, ``excl`` seed 2 left to the full list) on the automotive-x8
binary of that ``a797038`` run (``dv/run_tests.py --build build --no-build --jobs 2 --tier ci
--only top.automotive_x8``): 87 passed, 488 CPU s of simulation (259 s wall); the longest
``refresh_mode`` 44 CPU s, ``ca_err`` 20 to 28, ``alert_crc_retry`` 22, every other run at
most 17.

Not measured on these trees: a whole CI tier or ``bash .ci/run`` (the host's load left no
room for one within the session), the simulations of the server-rdimm and server-ddr5 lists,
and the runs left to the full list above
(``unit.cim5`` seed 3 took 121 to 172 CPU s per seed on earlier trees, ``excl`` was not
measured alone). The last whole run remains the clean-clone ``bash .ci/run`` of ``3f82d73``
(12,516 CPU s, 8 jobs; below, "Record moved from the README"). A CI run at 2 jobs would
have added the ``unit_cim`` difference above (2,312 CPU s at 2 compile slots on ``a797038``,
820 in the 4-slot run of ``de7e37d``), which the group search removes.

Measured CI and regression times. The CI tier holds 143 top-level runs (all 130 configuration
and test pairs of the full list's 147) and the unit seeds but arb 5..8, cim 4 and ecc 7 and 23:
206 runs, 12 builds. Clean-clone ``bash .ci/run`` runs before the build changes above (both
with ``JOBS=8``, empty HOME, the host shared with a second CI run): tree ``f923607``: lint,
test, elab and formal passed, 201 of 202 test runs passed, ``perf_starve`` failed as listed,
9,767 CPU s, 2,236 s of wall time; tree ``3d461dc`` (the rebuilt scheduler and its unit bench):
204 of 206 test runs passed (``perf_starve`` as listed; server-rdimm ``wr_recovery`` seed 1
below its own RDA minimum, since lengthened), lint 275 CPU s (278 s wall), test 11,656 (2,464),
elab 203 (175), formal 137 (111); 12,272 CPU s, 3,028 s of wall time, 102 minutes on 2 cores
by CPU time. Its builds took 7,035 CPU s: ``unit_cim`` 2,517, server-rdimm 1,982, ``unit_sched``
1,026, automotive-x8 579, the other eight 931; its simulations 4,524 CPU s (server-rdimm 3,545,
automotive-x8 556, ``unit.cim`` 368, the other benches 54); the longest are server-rdimm
``refresh_mode`` (383 CPU s), ``regs`` (159) and ``refresh`` (158).
The same CI tier of tree ``e69c2bc`` (the runner before these changes, one slot over 4
cores, ``make test JOBS=4`` with ``--build-jobs 4``) was stopped during its second build, to
give its machine slot to the run below: its automotive-x8 build took 603 CPU s (729 s wall).

The tree with the build options and scheduling above (``de7e37d``), its CI tier run on a clone
in one machine slot spread over 4 cores (``dv/run_tests.py --build build --jobs 4 --build-jobs 4
--tier ci``), on the shared host at a load average of 9 to 22: every build
passed; the 12 builds took 4,677 CPU s (server-rdimm 1,732, ``unit_cim`` 820, ``unit_sched``
745, automotive-x8 543, the other eight 837), 2,358 fewer than at ``3d461dc``; the Verilator
step of the server-rdimm build took 223 of its 1,732 CPU s. 205 of the 206 runs passed and
``perf_starve`` failed as listed (the same 206 names as at ``3d461dc``; server-rdimm
``wr_recovery`` seed 1, failing there, passes since its lengthening); simulations 3,459 CPU s
(the longest ``refresh_mode`` 214, ``regs`` 171, ``refresh`` 128), on a host loaded
differently from the earlier runs, so the change of the simulation times is not put down to
the build options; total 8,137 CPU s (11,559 at ``3d461dc``), 4,545 s of wall time on 4 cores
of the shared host; the runner's estimate on 8 idle cores 18.0 minutes (the longest build and
its longest test), on 2 idle cores 67.8 minutes. With the lint, elab, formal and vector-check
figures below, CI of this tree takes about 8,760 CPU s, 73 minutes on 2 cores by CPU time
(the parts measured in separate runs, not one ``.ci/run``).

``make lint``, ``make elab``, ``make formal`` and the vector check of ``make test`` on the same
tree, the four side by side (``JOBS=4``, under ``nice``, the host at a load average of 15 to
20): all passed, lint 250 CPU s (664 s wall), elab 162 (621), formal 124 (524; all 17 tasks
PASS), vector check 90 (497). On this host the wall times say little: the Verilator lint of
automotive-x8 took 48 CPU s in 307 s.

Clean-clone ``bash .ci/run`` of tree ``8251320`` (the changes above with the DDR5 unit benches
``unit.timing5``, ``unit.cim5``, ``unit.dpath5``, ``unit.amap5``, ``unit.arb_ch2`` and
``unit.ddr5_model``; ``JOBS=8``, empty HOME, the 8-core host shared with a unit synthesis, a
layout and a top-level synthesis): lint, test, elab and formal passed; 228 of 229 test runs
passed, ``perf_starve`` failed as listed; lint 254 CPU s (201 s wall), test 8,682 (2,197),
elab 165 (161), formal 145 (140); 9,246 CPU s and 2,399 s of wall time in all, 77 minutes on 2
cores by CPU time; the runner's estimate on 8 idle cores 17.8 minutes, on 2 idle cores 71.4
(test stage only). The longest simulations: server-rdimm ``refresh_mode`` (261 CPU s),
``unit.cim5`` seed 1 (164), server-rdimm ``refresh`` (161).

``make regress`` (the full list on both configurations, every unit seed, then ``make
coverage``) of tree ``de7e37d`` was started after that CI tier run, in the same slot (``nice -n
19``, ``JOBS=2``), and stopped before its first build ended, to give the host to the clean-clone
CI run above: no result of ``make regress`` is recorded for this tree.

Clean-clone ``bash .ci/run`` of the integration tree ``52dc872`` (empty HOME, ``JOBS=8``, the
8-core host shared with one layout, one synthesis and test builds): elab and formal passed; lint
failed on the Verible format of three files of the arbiter's per-channel credits; test: 252
runs, 240 passed, 12 failed: the 8 listed then, and ``qos`` (server-rdimm), ``cim_block_dep``
(server-rdimm), ``par_err`` (automotive-x8) and ``ddr5_subch_hold`` (server-ddr5) unexpectedly.
``par_err`` failed on a tree with the arbiter's per-channel credits alone and passed without
them, ``cim_block_dep`` passed without them, and ``ddr5_subch_hold`` is their own test, so the
credits were taken out of the tree (``doc/known_issues.rst``); ``qos`` failed with the bank-owner
scheduler (a tree with the scheduler change alone failed it too), which led to the urgent-first
order among starved entries (``doc/units/sched.rst``, "Priority and selection"). CPU: lint 418
s, test 11,093 (builds 6,799: server-ddr5 1,868, server-rdimm 1,650, ``unit_sched`` 796,
automotive-x8 481, ``unit_cim`` 407), elab 366, formal 187; in all 12,064 CPU s and 3,702 s of
wall time, at least 101 minutes on 2 cores by CPU time (within the 120-minute limit; the aim of
about 9,000 CPU s is missed); the runner's estimate for the test stage on 8 idle cores 22.9
minutes.

Runs of the PHY update, low-power, quiesce and register mends
-------------------------------------------------------------

Seed 1 of each test, ``dv/run_tests.py --build <dir> --jobs 1 --no-build --only
top.<config>.<test>.s1`` after one build per configuration (``--jobs 2 --build-jobs 2``), on
the shared host. "Before" is the branch's base tree (``35a69b1``) with this tree's testbench
and tests; "after" is this tree.

* ``seq_upd_lp``: before, both configurations fail ("power-down, type 0: PHY update of type 0
  not acknowledged in 2000 cycles"); after, both pass (server-rdimm 12 updates, the largest
  acknowledge latency 25 cycles; automotive-x8 8 updates, 7 cycles).
* ``lp_ack_race``: before, both stop on the device model's "DFI_LP: ... CKE rises in low
  power" (server-rdimm rank 3 in round 3, automotive-x8 rank 0); after, both pass (5 and 4
  rounds withdrew the request in the cycle of the acknowledge).
* ``seq_ctrlupd_race``: before, both stop on "DFI_UPD: command or data during an acknowledged
  ctrlupd" (a RD and a PRE while the acknowledge was held after the withdrawal at the timeout);
  after, both pass (2 acknowledges in the cycle of a withdrawal each).
* ``quiesce_idle``: before, both fail (server-rdimm round 0: 4 self-refresh entries while
  acknowledged; the power-down rounds also power-down exits and PREAs; automotive-x8: 1); after,
  both pass.
* ``quiesce_skew``: before, both fail (server-rdimm 65 AR taken while gated, 275 port clock
  edges in skew windows; automotive-x8 36 AR, 142 edges); after, both pass (0 AR; 251 and 133
  edges).
* ``seq_fields``: before, both fail ("MPR_DATA after reset 000000ea", and the read-back of
  MRS_CMD, MPR_CMD and every INIT_STEP_OP); ``regs`` fails too (41 and 36 APB errors on the
  same registers); after, both tests pass at both configurations.
* ``lp_tmo``: on this tree before its drop phase was corrected, automotive-x8 failed ("ack
  held: no fault within 141 cycles of the withdrawal", the phase had taken an earlier
  request's acknowledge for its own) and server-rdimm passed; after the correction both pass.

The tests of the changed units on this tree's RTL (the server-rdimm runs on a build whose RTL
differed only in a comment), every one passing: at both configurations ``lp``, ``lp_tmo``,
``quiesce``, ``quiesce_tmo``, ``quiesce_scrub``, ``refresh``, ``refresh_pwr``, ``refresh_sr_rmw``,
``seq_upd``, ``seq_mrs``, ``seq_mpr_cim``, ``seq_mpr_alert``, ``seq_init_reset``, ``init``,
``wdog_tmo``, ``wdog_progress``, ``failsafe_tmo_phyupd``, ``failsafe_tmo_ctrlupd``, ``sw_driver``,
``smoke``, ``reset`` and ``regs``; ``init_rcw`` at server-rdimm; at server-ddr5 (no power-down or
self-refresh there; the two-channel wiring of the rank state, the sequencer's registers and the port
gate) ``smoke``, ``reset``, ``backpressure``, ``regs_ddr5`` and ``ddr5_rand_mix``. ``make lint``
(Verilator -Wall and slang on the three configurations), ``make elab`` (three configurations) and
the ``ard_refresh_rank`` proof passed. Not run: the rest of the lists, coverage, mutants, synthesis,
layout and ``make xcheck`` (the changed units have no synthesized or routed netlist of this tree).

Record moved from the README
----------------------------

The run histories that the README held until it was shortened, as they stood there (each names its
tree; later trees may differ).

CI runs:

Earlier, ``bash .ci/run`` from a clean clone (tree ``58f1ce0``) ran lint and the 171 tests in 55
minutes on the 8-core host, two thirds of the simulation CPU in the constraint solver that
``randomize()`` starts (automotive-x8: 2,073 of 3,080 CPU s); the testbench now draws with
``$urandom``, and the automotive-x8 list takes 939 CPU s. A clean-clone ``bash .ci/run`` of tree
``f923607`` (``JOBS=8``, empty HOME, on the 8-core host while a second CI run and other builds
shared it): lint, test, elab and formal passed; 201 of 202 test runs passed and ``perf_starve``
failed as listed; 9,767 CPU s in all (test 9,236 CPU s, builds 2,417 CPU s of it for the command
monitor's unit bench and 1,553 CPU s for the server-rdimm top level), 37 minutes of wall time on the
shared host; by its CPU time 20 minutes on 8 idle cores and 81 minutes on 2 (CPU / 2), within CI's
budget. The command monitor's unit bench, which before ran every seed into the 1800 s guard, takes
57 to 80 CPU s a seed. The same run of tree ``3d461dc`` (with the rebuilt scheduler and its unit
bench, started beside the first): 204 of 206 test runs passed; ``perf_starve`` failed as listed and
server-rdimm ``wr_recovery`` seed 1 failed its own coverage minimum (4 RDAs inside a write recovery,
at least 8 needed; no rule was violated), after which the test's rounds per port went from 200 to
600 (then all four ``wr_recovery`` runs passed, ``dv/run_tests.py --only wr_recovery``: 27 and 44
RDAs inside a write recovery at server-rdimm); test stage 11,559 CPU s (builds 7,035, of it 1,026
for the scheduler's unit bench); lint, elab and formal passed; in all 12,272 CPU s, 102 minutes on 2
cores by CPU time (within the 120-minute limit, with little margin). Since then the builds compile
Verilator's run-once (``__Slow``) files and the monitor bench's initial-process files at ``-O0``
(the rest stays ``-O1``), Verilator's own step holds one slot of the runner instead of a whole
build's, the costliest build starts first, lint runs its parts side by side and ``.ci/run`` runs
lint, elab and formal side by side before test (``doc/testplan.rst``, "CI and regression"). The CI
tier of that tree (``de7e37d``, one machine slot over 4 cores, ``dv/run_tests.py --build build
--jobs 4 --build-jobs 4 --tier ci``, shared host): 205 of 206 runs passed and ``perf_starve`` failed
as listed; 8,137 CPU s (11,559 at ``3d461dc``): builds 4,679 (``unit_cim`` 820 instead of 2,517,
server-rdimm 1,732 instead of 1,982, ``unit_sched`` 745 instead of 1,026), simulations 3,459; with
lint (250 CPU s), elab (162), formal (124) and the vector check (90), measured apart on the same
tree, CI takes about 8,760 CPU s, 73 minutes on 2 cores by CPU time. A clean-clone ``bash .ci/run``
of tree ``8251320`` (these CI changes with the DDR5 unit benches ``unit.timing5``, ``unit.cim5``,
``unit.dpath5``, ``unit.amap5``, ``unit.arb_ch2`` and ``unit.ddr5_model`` added; ``JOBS=8``, empty
HOME, on the 8-core host while a synthesis, a layout and a top-level synthesis shared it): lint,
test, elab and formal passed; 228 of 229 test runs passed and ``perf_starve`` failed as listed; lint
254 CPU s (201 s wall), test 8,682 (2,197), elab 165 (161), formal 145 (140); in all 9,246 CPU s and
2,399 s (40 minutes) of wall time on the shared host, 77 minutes on 2 cores by CPU time; the
runner's estimate on 8 idle cores 17.8 minutes (the longest build and its test). The clean-clone
``bash .ci/run`` of tree ``3f82d73`` (server-ddr5 added: its lint, elab, top-level build and 10 CI
runs, and the unit benches ``unit.sched5``, ``unit.cim5_rec``, ``unit.chan5``, ``unit.wrrd5``; empty
HOME, ``JOBS=8``, on the 8-core host while other unit runs shared it): lint, elab, formal and test
passed; 244 of 247 test runs passed, and ``perf_starve``, ``ddr5_perf_seq`` and ``unit.wrrd5`` seed
1 failed as listed then (the last was a bench fault, fixed since, ``doc/units/rdret.rst``); lint 412
CPU s, test 11,607 (builds 7,039: server-ddr5

The CI tier of tree ``d39cf61`` (the register limits and the read batch ends of the 2:1 mix
merged; ``make lint JOBS=3``, then ``dv/run_tests.py --build build --tier ci --jobs 3
--build-jobs 3`` on the 8-core host while a layout (4 threads) and ``make synth`` (4 jobs) shared
it): lint passed; 290 runs, 299 verdicts, 287 passed and 12 failed, every failure listed in
``dv/tests/known_issues.txt`` (the runner's exit status 0); test 14,153 CPU s (builds 4,607,
simulations 9,546), 5,867 s of wall time; the runner's estimate 117.9 minutes on 2 idle cores and
29.5 on 8 for the test target alone. Elab and formal were not run on that tree. The CPU figure
was taken on a host at a load of 7 to 9 and is above the 9,000 CPU s aim; with lint, elab and
formal it is at the 14,400 CPU s budget (the clean-clone run of ``1e74a2a``, "Testbench
processes with delays" above, is within it).
A clean-clone ``bash .ci/run`` of tree ``4eaf00e`` (the monitor's tCCD by direction merged on
top; empty HOME, ``JOBS=4``, on the 8-core host while a layout used 4 threads): lint, test, elab
and formal passed; 290 runs, 299 verdicts, 289 passed and 10 failed, every failure listed; lint
326 CPU s (148 s wall), test 14,937 (4,177), elab 268 (232), formal 123 (87); in all 15,654 CPU s
and 4,409 s of wall time, above the budget of 14,400 CPU s: by CPU time 130 minutes on 2 cores,
past the 120-minute limit of a 2-core host (the runner's estimate for the test target alone:
123.8 minutes on 2 idle cores, 30.9 on 8).

Formal and mutants:

Formal (``make formal JOBS=2``, tree ``d2392fd``, through the flow slot on the shared host): every
task passed, the refresh-debt proof ``ard_refresh_rank`` included. Proof times per task (sby's
elapsed clock), seconds: ard_age_matrix N 4 / 8: 2 / 7; ard_queue_age2 4 / 8: 2 / 7; ard_cim_hist
35; ard_rdq 4 / 8 entries: 5 / 14; ard_rdret_hold 2 / 4; ard_refresh_rank 2; ard_sched 17;
ard_port_freelist 10; ard_rr_arb 2 / 2 / 3; ard_sync_fifo 2 / 25. The whole target took 2 min 12 s
of wall time. An earlier run of the target (tree ``c6035cd``, load average 30 to 40) took 38 min 43
s, most of it in reading the design under that load.

Mutants (``make mutants JOBS=2``, the 30 planted test bugs of ``dv/mutants/mutants.txt``, run whole
on a clean working tree at commit ``c56f39e``, then again at ``0f7438a`` with the table's results,
where it exited 0): 30 killed, 0 survived, 0 waived, 0 not judged in each run (every test passed
without its fault); 39 and 47 minutes of wall time with 2 jobs on the shared host, 1239 s and 1978 s
of it the server-rdimm schema build.

Known issues as the README recorded them (each is now a line of ``doc/known_issues.rst``):


* Largest request wait (target 160 with a cap of 128, perf_starve): 286 cycles with the rebuilt
  scheduler (reads 242, writes 286; tree ``e6aa073``, ``dv/run_tests.py --only top.server_rdimm``),
  220 cycles before the rebuild. The rebuild's queues hold the wait counters while the entry's rank
  is in refresh and its batches end within 8 commands or 32 cycles for a starved entry of the other
  direction; before it, two attempts (ending batches at once for starved entries, a batch time
  limit, starved rows holding their bank, an admission hold while an entry is starved) gave 204
  cycles and were removed (scheduler page). Measured again at tree ``e69c2bc`` (``dv/run_tests.py
  --only top.server_rdimm.perf_starve``): 286 cycles. A per-cycle trace (scheduler page, "Starvation
  bound under full load") shows the largest wait's mechanism: a starved write and a starved read of
  one bank and different rows close each other's row (a starved miss may close a bank that a starved
  entry of the other direction opened, and the batches end every 8 commands while both directions
  are starved), four ACT/PRE round trips with nothing served; the service after the cap (16 to 29
  cycles) leaves no room for one. The remedy outlined there is not built; the test stays listed.
* CI's 30 minutes on an idle 8-core host are not shown: no run was made on an idle host, and the
  shared host's wall times were 37 and 50 minutes (trees ``f923607`` and ``3d461dc``, 9,767 and
  12,272 CPU s, "Build and test"). By CPU time the budget (14,400 CPU s) holds, but the aim of about
  8,000 CPU s for today's content is missed: tree ``de7e37d`` takes about 8,760 CPU s (test 8,137 of
  it, measured on 4 cores of the shared host, 4,545 s of wall time), and the clean-clone ``.ci/run``
  of ``8251320``, with six DDR5 unit benches more, 9,246 CPU s and 40 minutes of wall time on the
  shared 8-core host (77 minutes on 2 cores by CPU time). The longest steps are the server-rdimm
  build (1,732 CPU s, of it 223 in Verilator's own step) and its simulations. With server-ddr5 (tree
  ``3f82d73``) the run takes 12,516 CPU s (104 minutes on 2 cores by CPU time), 44 minutes of wall
  time on the shared 8-core host.
* Coverage and mutants are not in CI: a coverage build of one top-level configuration takes about 25
  minutes of Verilator alone; coverage measured on the automotive-x8 tests only (lines 93.1 %,
  branches 91.3 %, ``make coverage`` on an earlier tree; server-rdimm and unit tests not included).
  ``make coverage`` now also checks the 90 % figure in every module of ``rtl/`` (a module without a
  coverage point fails) and reports the functional bins sampled inside the units
  (``dv/cov/ard_cov_bind.sv``: alert recovery, refresh, low-power, scrub, error-log and fault-source
  bins); it has not been run whole with them, so no per-module table exists yet. A scratch run of 13
  automotive-x8 tests (not the suite) left bins missed that those tests do not aim at (for example a
  PREA from the refresh manager, the replay gap, power-down in 2x and 4x, write-buffer and encoder
  faults at the error log). Mutants (``dv/mutants/mutants.txt``): ``make mutants JOBS=2``, run whole
  on clean working trees at commits ``c56f39e`` and ``0f7438a``, killed all 30 each time (0
  survived, 0 waived, 0 not judged; figures in "Measured results"); the target takes 39 to 47
  minutes with 2 jobs, about half of it the server-rdimm schema build, for M21 alone. Four drawn
  lines (M13, M19, M27, M29) had changed since the draw and are restated in the table at their
  current place with the same fault; a later change to a mutated line makes its old text vanish
  again, which the target reports.

* server-ddr5, first top-level runs (tree of this README, ``dv/run_tests.py --tier full --only
  top.server_ddr5``): 18 of 19 runs pass (smoke, ddr5_rand_mix, decerr, backpressure, reset,
  ddr5_dev_fault, ddr5_addr_half, ddr5_swap, regs_ddr5); ``ddr5_perf_seq`` misses its target (53.79
  % of cycles with data over both subchannels, 0.538 each, target >= 90 %; listed): the device model
  counts about one ACT and one PRE per 8.8 RDs, so the four ports' streams meet in the same banks on
  different rows (the DDR5 default map hashes no bank bits, the DDR4 default does); not confirmed,
  no attempt at the figure yet. Not tested at server-ddr5: ALERT_n, CA parity errors and the
  recovery at the top level (the test PHY raises no ALERT_n; ``unit.cim5_rec`` covers the monitor
  alone), PHY updates, the other perf figures (2:1 with CRC: DDR5 write CRC is not built; random
  reads; REFsb against REFab: REFsb is not built; idle latency, target 13 cycles), scrub and
  error-log paths, exclusive access, secure regions. ``smoke`` seed 2 at server-ddr5 passes while
  the monitor prints RULE5_RANK violations for REF, ACT and WR (a command to a rank it takes as not
  populated) and the test does not fail on monitor violations: the monitor's rank view or the test's
  rank setting is wrong (not analysed), and the DDR5 tests do not check the monitor's fault output.
  ``unit.sched5`` seeds 3 and 6 exceed the bench's starvation bound (124 and 145 cycles against 112
  with a cap of 48; listed), and ``unit.cim5_rec`` seed 2 (full list only) misses its own coverage
  minimum of blocked dependents with no failed check (listed; it passed before the merge of the DDR5
  work). The DDR5 read data enable exists twice (``ard_channel_ddr5_dfi`` in the channel,
  ``ard_rdret_rden_ddr5`` used by ``unit.wrrd5``). The ports' reorder buffer has one 64 x 512 RAM
  bank per channel at server-ddr5 (two per port). Diagnostic injection's codeword select at DDR5 is
  ``inject.pin[6]`` (no register field of its own). Not synthesized at server-ddr5: the top level,
  the channel, ``ard_wrpath`` and ``ard_rdret``; ``ard_cim`` at server-ddr5: 71,444 cells, +193.2 ps
  setup, +100.6 ps hold (``syn/run_unit.sh ard_cim server_ddr5 af5ca2b`` with ``ARD_MAKE_ARGS=
  "ARD_CFG_server_ddr5=ard_ddr5_pkg::CFG_SERVER_DDR5_CTRL"``, ``doc/units/cim.rst``).

* Exclusive monitor and secure regions: ``excl`` (seeds 1 and 2), ``sec`` and ``unit.excl`` (seeds 1
  to 4) run in CI on both configurations; the in-flight count of the scrub unit's quiesce drain did
  not end a failing exclusive write's dropped line at first (its assertion stopped ``excl``), fixed
  in the tree that adds this line (``excl`` seeds 1 and 2 pass on it at both configurations, with
  ``seq_upd`` and the ``scrub`` tests).

* Scheduler unit bench (``unit.sched``): the suite's seeds 1 to 4 pass on both configurations
  (largest waits in the bench: server-rdimm 111 cycles with a cap of 48, 160 with a cap of 128;
  automotive-x8 105 with a cap of 48). An earlier scratch build of the automotive-x8 half alone,
  with other settings per seed, missed the bench's bound (the cap plus 64 cycles) in seeds 5, 6 and
  8 (every violation a write, seed 5 with a cap of 128: 195 cycles against 192); those settings are
  not among the suite's seeds and the cause was not analysed.

* The rebuilt scheduler: the automotive-x8 and server-rdimm top-level lists and ``unit.sched`` ran
  on tree ``e6aa073`` (scheduler page, "What was run"). Not run on it: coverage, mutants, ``make
  formal`` whole (only the age-matrix, read-queue and scheduler-credit proofs). The changed queues
  (``ard_rdq``, ``ard_wrq``: bank decode at insertion, wait-counter pause) have not been
  synthesized.

Runs of the monitor's tCCD by direction and its precharge after an auto-precharge
---------------------------------------------------------------------------------

``dv/run_tests.py --build <dir> --jobs 1 --build-jobs 1 --only <name>`` (every line of the
lists, ``--tier full``, unless named), one build at a time, on the shared host. "Before" is the
tree ``d39cf61`` (the branch's base), "after" the tree that adds this section.

* ``cim_tim_sat`` seed 4 (``+CCD=1``, tCCD_S and tCCD_L above their maximum, the device model
  at 63 nCK): before, fails at server-rdimm (17 cycles flagged and blocked, ``CIM_VIOL_INFO``
  ``80c50166``: RULE_TCCD_S; ``ALERT_LIMIT`` reached, 445 of 507 R beats and 112 of 132 B
  SLVERR) and at automotive-x8 (17 cycles, ``80e40176``: RULE_TCCD_L; 235 of 285 R beats
  SLVERR); after, passes at both (``CIM_STATUS`` 0, every response OKAY, the device model with
  its read-to-read and write-to-write tCCD reports no violation). Seeds 1 to 3 pass before
  (server-rdimm, automotive-x8) and after.
* ``--only top.server_rdimm.cim`` and ``--only top.automotive_x8.cim`` after: ``cim_recovery``,
  ``cim_block_dep``, ``cim_replay_sched``, ``cim_pwr_block``, ``cim_phase_move`` and
  ``cim_tim_sat`` seeds 1 to 4 pass at both configurations (9 of 9 each).
* ``unit.cim`` seeds 1 to 6 after (its reference, the device model's checkers, and its
  generator with tCCD read to read and write to write): all pass, 150,490 to 173,100 checks at
  server-rdimm and 166,388 to 220,978 at automotive-x8 per seed, 0 failed; tCCD_S and tCCD_L
  planted and reported in both modes.
* ``unit.cim5`` seeds 1 to 3: before, seed 3 fails with the 2 checks of the listed case (cycle
  1839, section B with blocking: PREPB of r0 bg1 ba2 on phase 3 after an RDA of that bank on
  phase 0, reported RULE5_TWR, expected RULE5_TRTP), seeds 1 and 2 pass; after, all three pass
  (about 451,000 checks each; 29, 83 and 149 pair plants; sections A, B and C without a failed
  check).
* After: ``unit.cim_pair`` passes; ``unit.cim5_rec`` seeds 1 and 3 pass, seed 2 fails as listed
  (0 failed checks of 221,624, 1 same-cycle dependent against the bench's minimum of 3);
  ``unit.ddr4_model`` seeds 1 to 3 pass (the device model's tCCD by direction).
* Saturation table (``ard_cim_tcopy`` and ``ard_cim_ddr5_tcopy`` on ``TIM_CFG_MAX`` and
  ``D5_TIM_CFG_MAX``): a Yosys ``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2``
  run of each module against the one before (scratch copies outside the project) proves all
  6,448 (DDR4, ``CFG_SERVER_RDIMM``) and 1,969 (DDR5) equivalence cells. After:
  ``cim_tim_sat`` seeds 1 to 4 (above), ``unit.cim5`` section C (above) and ``ddr5_tim_sat``
  (``--only top.server_ddr5.ddr5_tim_sat``, seed 1) pass.
* ``make lint`` (Verilator -Wall and slang on the three configurations, Verible format) and
  ``make elab`` pass.

Runs of the refresh mode change after a recovery that re-issued a REF
---------------------------------------------------------------------

``dv/run_tests.py --tier full --jobs 2 --build-jobs 2 --only <name>`` (one build per
configuration, then ``--no-build``), on the shared host. "Before" is tree ``6fdf61a`` (the
branch's base RTL with the test ``ref_replay_mode``), "after" tree ``b1d9c26``.

* ``ref_replay_mode`` (``--only ref_replay_mode``, seed 1 2x, seed 2 ``+FGR=4``): before, all
  four runs fail on the device model's FGR rule at rank 0's MR3 to 1x: server-rdimm 2x "after 5
  REFs of the 2x mode" (5 counted after the recovery), 4x "after 5 REFs of the 4x mode" (4
  after the recovery, one aligning REF of the refresh manager); automotive-x8 the same in 2x (4
  after the recovery) and 4x (3). After, all four pass: every rank had an SRX after the
  recovery followed by 2 (4) REFs before its ZQ, and its count at the MR3 was 2 (4) in the
  device model's case and in the other case of the window.
* After, ``--only top.server_rdimm.ref`` and ``--only top.automotive_x8.ref`` (``refresh``,
  ``refresh_fgr`` three, ``refresh_pwr``, ``refresh_sr_rmw``, ``refresh_mode``,
  ``refresh_limit`` two, ``ref_replay_cim`` two, ``ref_replay_srx`` two, ``ref_replay_mode``
  two): 15 of 15 pass at each configuration (server-rdimm ``refresh_mode`` 672 s);
  ``--only replay`` (with ``cim_replay_sched``), ``--only wdog_refresh`` (with
  ``failsafe_wdog_refresh``) and ``--only cim_recovery``: all pass at both configurations.
* After, ``make lint JOBS=2`` (Verilator -Wall and slang on the three configurations, Verible
  format, C99 of ``sw/``) passes; ``make elab JOBS=2`` passed at server-rdimm, and Yosys
  stopped with a segmentation fault at automotive-x8; the same command for automotive-x8
  alone and then for server-ddr5 passed. The ``ard_refresh_rank`` proof
  (``dv/formal/ard_refresh_rank.sby``) passes.
* After, ``unit.ddr4_model`` seeds 1 to 3 pass (the device model is unchanged; there is no
  refresh bench).
* Not run: the rest of the lists, the other unit benches, coverage, mutants, synthesis, layout
  and ``make xcheck`` of the changed ``ard_refresh_rank``.

Runs of the monitor's timing copy after byte writes
---------------------------------------------------

``dv/run_tests.py --tier ci --jobs 2 --build-jobs 2 --only cim_tcopy_strb`` (both DDR4
configurations, seeds 1 to 3), on the shared host. "Before" is the tree ``db1250c`` (the test on
the monitor that merged a write into its raw word and saturated only where it unpacked the
copy), "after" the tree ``86dc2bc`` (the copy stores the saturated word at the write).

* Before: all six runs fail. Every register reads back as the registers page's rule gives it
  (TIM_RCD 0x3F then 0x18, TIM_WTR_L 0x3F then 0x0C, TIM_RFC 0x7FF then 0x730, REF_RFC
  0x07FF_07FF then 0x0730_0730), but the monitor flags and blocks legal commands under tRCD
  (its copy 63 against the register's 24) and tRFC (2047 against 0x730 = 1840; in 2x and 4x
  the MRS of the mode change after a REF is flagged as well, before blocking is on):
  ``CIM_VIOL_COUNT`` at server-rdimm 47 (seed 1; commands flagged: 15 tRCD, 33 tRFC), 38 (seed
  2: 30, 8) and 35 (seed 3: 34, 1), at automotive-x8 36 (28, 8), 35 (34, 1) and 35 (34, 1);
  each block starts a recovery, the consecutive recoveries reach ``ALERT_LIMIT``
  (``CIM_STATUS`` 0x143), and the fail-safe answers the rest of the traffic SLVERR. The first blocks end each run, so tWTR_L
  (the server-rdimm case of the report) was not reached in these runs.
* After: all six pass: the same read-backs, ``CIM_STATUS`` 0, no violation, block or recovery,
  every response OKAY (server-rdimm 530 to 557 R beats per run, automotive-x8 268 to 275), the
  device model without error (server-rdimm 36, 26 and 16 REFs in 1x, 2x and 4x).
* Also after, on the same builds (``--tier full --no-build``): ``--only .cim_tim_sat`` (seeds 1 to 4 at both
  configurations), ``--only .tim_sat.`` (``tim_sat`` at both), ``--only top.server_rdimm.cim_``
  and ``--only top.automotive_x8.cim_`` (``cim_recovery``, ``cim_block_dep``,
  ``cim_replay_sched``, ``cim_pwr_block``, ``cim_phase_move``, ``cim_tim_sat``,
  ``cim_tcopy_strb``): all pass (12 of 12 at each configuration).
  ``ref_replay_cim`` (seeds 1 and 2) and ``seq_mpr_cim`` pass at both configurations.
* ``unit.cim`` (``--tier ci --only unit.cim.s``, seeds 1, 2, 3, 5, 6, tree ``a6cfad5``): all
  pass, 150,490 to 173,100 checks at server-rdimm and 166,388 to 220,978 at automotive-x8 per
  seed, 0 failed. The bench writes whole words (all strobes), so it has no byte-write case of
  its own. ``unit.cim5`` (``--tier ci --only unit.cim5.s``, seeds 1 and 2): both pass.
* ``make lint JOBS=1``: Verilator -Wall and slang at server-rdimm and automotive-x8, slang at
  server-ddr5, Verible format and the C check pass; Verilator at server-ddr5 stopped with an
  internal error of its DFG pass on a version of ``ard_cim_ddr5_tcopy`` that saturated at the
  write, which was then left as it is on main (the tree ``a6cfad5``), where ``make
  lint-verilator-server_ddr5`` passes.
* ``make elab JOBS=1`` (tree ``a6cfad5``): passes at the three configurations.
* Not run: ``ddr5_tim_sat`` (the DDR5 copy is main's; no server-ddr5 build), ``make synth`` of
  ``ard_cim`` with the saturation at the write.

Runs of the low-power handshake after a blocked power-down or self-refresh entry
--------------------------------------------------------------------------------

"Before" is the tree ``68651fe`` with ``rtl/`` of its parent ``ae5ee13`` (the testbench with
the new test and the device model's CKE rule, built in ``build/base``), "after" the tree
``68651fe``. ``dv/run_tests.py --tier ci --jobs 2 --build-jobs 2 --only cim_lp_block`` (with
``--build build/base`` before); the other runs are the after build's ``tb_top`` with the
runner's arguments (``+TEST=<name> +SEED=<n> +verilator+seed+<n> +verilator+rand+reset+2``
and the line's plusargs), two at a time, on the shared host.

* ``cim_lp_block`` seed 1: before, fails at automotive-x8 (the SRX made of rank 0's SRE is
  blocked, then the device model's "DFI_LP: cycle 4221: request with a rank neither in PD nor
  in SR"; ``+CIM_CASE=pde`` alone: the same rule at cycle 4216) and at server-rdimm (rank 3's
  SRE blocked, the same rule at cycle 4233; ``+CIM_CASE=pde``: rank 3's PDE, cycle 4228);
  after, passes at both (no DFI_LP, CLK or tCKSRE violation; sre: one clock stop, one
  acknowledged request; pde: one acknowledged request; the rank blocked is 0 at automotive-x8
  and 3 at server-rdimm).
* After, pass at both DDR4 configurations (seed 1): ``cim_pwr_block``, ``lp``, ``lp_ack_race``,
  ``lp_tmo``, ``refresh``, ``refresh_pwr``, ``refresh_sr_rmw``, ``quiesce``, ``quiesce_idle``,
  ``quiesce_tmo``, ``quiesce_scrub``, ``quiesce_skew``, ``seq_upd``, ``seq_upd_lp``,
  ``seq_mpr_cim``, ``seq_mpr_alert``, ``seq_ctrlupd_race``, ``cim_recovery``,
  ``cim_replay_sched``, ``cim_block_dep``, ``cim_phase_move``, ``alert_crc_retry``,
  ``ref_replay_cim`` and ``ref_replay_srx`` (seed 1), ``failsafe_alert_tmo``,
  ``failsafe_alert_limit``; at automotive-x8 also ``alert_faults``, ``alert_fatal``,
  ``refresh_fgr`` (3 lines),
  ``refresh_mode``, ``ref_replay_cim`` (2), ``ref_replay_srx`` (2), ``failsafe_alert_tmo``,
  ``failsafe_tmo_phyupd``, ``failsafe_tmo_ctrlupd``, ``smoke``. The
  device model's CKE rule (any change, not only a rise, while ``dfi_lp_ack`` is high) makes none
  of them fail. Not run on this tree: at server-rdimm ``ref_replay_cim`` and ``ref_replay_srx``
  seed 2, ``failsafe_tmo_*``, ``refresh_fgr``, ``refresh_mode``, ``refresh_limit``,
  ``cim_tim_sat``, ``smoke``; at automotive-x8 ``refresh_limit``, ``cim_tim_sat``;
  ``unit.ddr4_model``; the rest of the CI tier.
* ``make lint JOBS=2`` (Verilator -Wall and slang on the three configurations, Verible format,
  the C driver) and ``make elab`` (Yosys check on the three configurations: 0 problems) pass.
* Case ``qsr`` (a quiesce with REF_CTRL.quiesce_sr whose NR-th SRE the monitor's injection
  turns into a blocked SRX) and the close of the quiesce from the DFI's copy of the power
  state: "before" is the tree ``739b359`` (the case added, ``rtl/`` as in ``3179c3e``),
  "after" the mend's commit ``ae72cd4`` on top of it; ``dv/run_tests.py --tier ci --jobs 2 --build-jobs 2
  --only cim_lp_block``, seed 1. Before, fails at both DDR4 configurations: the quiesce
  acknowledge rises with the blocked rank not in self-refresh in the device model (rank 0 at
  automotive-x8, rank 2 at server-rdimm), the cases ``sre`` and ``pde`` pass. After, passes at
  both (one acknowledge, with every rank in self-refresh; one recovery; no DFI_LP, CLK or
  tCKSRE violation; reads after the release correct). On the after build, pass at both DDR4
  configurations (seed 1; the runner with ``--no-build --only quiesce`` and ``--only
  refresh_pwr``, ``lp`` as the runner calls ``tb_top``): ``quiesce``, ``quiesce_idle``,
  ``quiesce_tmo``, ``quiesce_scrub``, ``quiesce_skew``, ``lp``, ``refresh_pwr``. ``make lint
  JOBS=2`` and ``make elab`` pass on ``ae72cd4``. Not run on this tree: the rest of the CI
  tier.

Runs of the refresh mode change with an alert in the hold and a pending software REF
------------------------------------------------------------------------------------

``dv/run_tests.py --tier full --jobs 2 --build-jobs 2 --only <name>`` (one build per
configuration, then ``--no-build``), on the shared host. "Before" is the RTL of tree
``5856007`` with the tests of tree ``f280856`` (at server-rdimm seed 3 of ``ref_hold_alert``
with an earlier form of its traffic, batches of 8 transactions per port); "after" is the tree
that adds this section.

* ``ref_hold_alert`` before: fails at every line. server-rdimm seed 1 (2x): mode_hold read at
  cycle 2668, 192 cycles after REF_CTRL; rank 0's MR3 with the inverted parity at 2747,
  ALERT_n at 2749, its re-issue at 2957 after the re-issue of the four aligning REFs; the run
  stops at the device model's "FGR: rank 1 nCK 18128: refresh mode 2x -> 1x after 5 REFs of the
  2x mode". The same binary with ``+verilator+error+limit+1000`` runs on: the test's own check
  fails at every rank (rank 0 at the re-issued MR3, cycle 2957, and ranks 1 to 3: 5 REFs of
  2x with every REF counted, 4 without those of the window), the device model flags ranks 1 to
  3 only. Seed 2 (4x): "FGR: rank 2 nCK 20188: refresh mode 4x -> 1x after 5 REFs of the 4x
  mode"; seed 3: "FGR: rank 1 nCK 18332", 5 REFs of 2x. automotive-x8 seed 1: the device model
  reports nothing, the test's check fails: "rank 0: MR3 2x -> 1x at cycle 2036 after 5 REFs of
  the 2x mode (every REF executed)" (4 without the window); seed 2: cycle 2160, 5 REFs of 4x;
  a seed 3 there found no replay gap (at most 8 writes in a window, see the test's entry) and
  is not listed.
* ``ref_mode_swref`` before: fails at server-rdimm, mode_hold 25,088 cycles after REF_CMD
  against the bound of 3,440 (seed 1 rank 0, REF_CTRL 105 cycles after REF_CMD; seed 2 rank 3,
  57 cycles), then the change completes with an even count at every rank; at automotive-x8
  25,060 cycles (REF_CTRL 77 cycles after REF_CMD; built from an export of the "before" tree
  in the build folder).
* ``ref_hold_alert`` after: all five lines pass. Hold read 432 cycles (2x) and 720 cycles (4x)
  after REF_CTRL, 528 with traffic; the recovery re-issues only the MR3 (one command; seed 3 at
  server-rdimm with one replay gap, 310 writes checked); at every rank's MR3 to 1x 4 REFs of
  the mode in both cases of the window (rank 3 in 4x: 8); the device model reports nothing.
* ``ref_mode_swref`` after: all three lines pass; mode_hold 3,212 (server-rdimm rank 0), 3,352
  (rank 3) and 3,320 (automotive-x8) cycles after REF_CMD, within 3,440; 18 REF2x between the
  MR3 writes of the rank with the software REF, 16 or 18 at the others.
* After, ``--only ref_replay_mode`` (seed 1 2x, seed 2 ``+FGR=4``, both configurations) and
  ``--only refresh_mode`` pass (server-rdimm ``refresh_mode`` 586 s, automotive-x8 46 s).
* On the mend's tree ``5346506`` (``--jobs 4``): ``--only refresh`` (``refresh``,
  ``refresh_fgr`` three, ``refresh_pwr``, ``refresh_sr_rmw``, ``refresh_mode``,
  ``refresh_limit`` two, ``wdog_refresh``, ``failsafe_wdog_refresh`` at both DDR4
  configurations) 22 of 22 pass, and ``--only ref_replay`` (``ref_replay_cim``,
  ``ref_replay_srx``, ``ref_replay_mode``, two lines each at both) 12 of 12; the
  ``ard_refresh_rank`` proof passes; ``make lint`` (three configurations, Verible format, C99
  of ``sw/``) and ``make elab`` pass. The CI tier of the whole tree: "CI and regression".

Measured so far
===============

All with 2 jobs on the shared 8-core machine under a load average of 22 to 33, so the times
are upper bounds:

* ``make formal``: all six tasks PASS in 2 min 16 s (``ard_sync_fifo`` DEPTH 5 the longest,
  78 s).
* Top-level build of automotive-x8 with ``--coverage`` (line and branch points, property
  checkers bound): 3177 s; the same testbench as a mutant schema copy without coverage had
  left Verilator for the C++ compile after 5 min, against about 25 min with coverage, which
  instruments the testbench classes as well as the RTL. The unit ``ecc_dec`` build without
  coverage: 472 s.
* ``dv/run_tests.py --no-build --only top.automotive_x8`` on that build: 32 of the
  automotive-x8 tests that must pass passed with the proved properties bound in, the 6 known
  failures failed; simulation 5102 s over 41 runs, 2552 s wall on 2 slots; the slowest are the
  runs that end at the wall-clock limit (``cim_block_dep``, ``ca_err`` all pins,
  ``alert_crc_retry``: 906..913 s each), then ``scrub_patrol`` 419 s, ``refresh`` 304 s,
  ``ca_err`` one pin 303 s, ``scrub_mark`` 291 s; every other test is below 65 s.
* ``make coverage`` on the data of those 32 passing tests (server-rdimm and the unit tests not
  run): lines 93.1 % (5666 of 6087), branches 91.3 % (2185 of 2393) of ``rtl/``, the lowest
  units ``refresh`` (79.2 % lines, 64.7 % branches) and ``cim`` (82.9 %, 80.4 %). The cover
  points of CA errors (``cg_ca``) are all unhit, as only the failing ``ca_err`` tests sample
  them; the crosses of ``cg_err`` and ``cg_ecc`` are below 3 %. Code that Verilator does not
  elaborate (a module no configuration instantiates, such as ``ard_clk_gate``) has no
  coverage point and does not count.
