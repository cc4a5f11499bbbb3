================================
Read return path (rtl/rdret)
================================

Function
========

``ard_rdret`` takes the DFI read data of every issued read at the programmed latency, checks
``dfi_rddata_valid`` against the expected phases, computes the syndromes with the expected line
address folded in while the line is moved, corrects and classifies it in the decoder
(``ard_ecc_dec``, doc/units/ecc.rst) and hands each line in DRAM return order to its
reorder-buffer slot, to the write path's RMW merge, to the scrub unit, or back to the read queue
for a retry. It
also puts forwarded lines from the write buffer into the reorder buffer and returns one
read-return credit per line passed on.

=======================  ====================================================================
module                   role
=======================  ====================================================================
``ard_rdret``            output actions, retry counts, forwarded lines, credits, decoder
                         report; the capture and decode front end of the protocol
``ard_rdret_dec``        DDR4 front end: tag FIFO, capture, syndromes (``ard_ecc_syn``),
                         holding FIFO, decoder (``ard_ecc_dec``), valid and beat events
``ard_rdret_ddr5``       DDR5 front end: ``ard_rdret_dec_ddr5`` (doc/units/dpath_ddr5.rst)
                         with the read table by read-queue entry and the worse codeword's
                         report
``ard_rdret_rden_ddr5``  DDR5 read data enable of one subchannel, for the channel (section
                         "DDR5 (server-ddr5)")
``ard_rdret_hold``       in-order holding FIFO (1R1W RAM of ``RD_RET_CREDITS`` lines with a
                         bypass) in front of the decoder: it keeps the lines while the
                         decoder's ``o_ready`` is low
=======================  ====================================================================

Interfaces and handshakes
=========================

* ``i_col_cmd``: for each RD/RDA, ``o_lookup_idx`` = ``qidx`` (combinational); the read queue's
  answer (kind, port, slot, RMW write-queue entry, address parity) is registered into the tag
  FIFO in the same cycle together with the command's line address. The command address parity
  is compared with the entry's address parity here.
* DFI read data: never backpressured. ``RD_RET_CREDITS`` (16) covers every line between issue
  and hand-off: the tag FIFO, the capture stage, the holding FIFO and the decoder (its line
  FIFO and pipeline); asserted: lines between issue and hand-off never exceed it. The holding
  FIFO has ``RD_RET_CREDITS`` lines, so it cannot overflow however long the decoder holds lines;
  the credit count is unchanged (a slow-path line holds its credit up to 8 cycles longer).
* ``i_dev_mark``: the marked devices (error log); the decoder samples them when a line enters
  it (doc/units/ecc.rst, "Mark sampling").
* ``o_dec_report`` / ``o_dec_data``: one report per line handed off (``valid`` for one cycle, in
  the cycle of the hand-off, retries included): class, kind, port, slot, read-queue entry,
  retries of the entry before this decode (decode and valid retries added, saturated at 15),
  ``last`` (the entry retires), expected and reconstructed address, syndromes, positions,
  their number, device, marks applied; ``o_dec_data`` is the corrected line (the received line
  for ADDR, POISON and UE). Scrub-kind lines are retired here and never held; the scrub unit
  takes them from this report.
* Reorder buffer: ``o_rob_wr_valid[port]``, slot, data, err; always accepted; one line per
  cycle. In the fail-safe state after a fatal fault the ports take no fill (their
  slots are answered SLVERR by the reorder buffer, ``doc/units/port.rst``, "Fail-safe"); the
  read return path itself is unchanged and is reset by the back end's soft reset of the
  re-initialization. Lines from DRAM first; a forwarded line (``i_fwd_*``, valid/ready) goes in a cycle when
  the DRAM side does not write (``o_fwd_ready`` low otherwise).
* RMW lines: ``o_rmw_*`` valid/ready. A blocked RMW line holds the lines behind it in the
  holding FIFO, within the credits.
* Read queue: ``o_rq_retire_*`` when a line is answered (reorder buffer, RMW, scrub dropped),
  ``o_rq_retry_*`` when it is sent back for a retry; the two never coincide.
* ``o_rd_credit_return``: one pulse per line handed off by the decoder (answered or retried).
* Events: ``o_rd_valid_err`` (registered) when a phase's valid differs from the expectation;
  ``o_rd_beats`` = 2 x valid phases (registered); ``o_ecc_ce`` on each CE line handed off with
  its corrected data; ``o_ecc_addr`` on each ADDR decode (retried or not); ``o_ecc_ue`` on a line
  answered with an error after its retries (ADDR, UE, address-parity mismatch) or at once
  (POISON). Every line's class, address and syndromes reach the error log through
  ``o_dec_report``; there is no separate error summary port.

Pipeline
========

=========  =================================================================================
cycle      what happens
=========  =================================================================================
c          RD in ``i_col_cmd``: lookup, tag with the first data cycle
           ``T = c + 1 + lat/4`` (6-bit stamp) and phase ``sp = lat%4``, where
           ``lat = ph + trddata_en + tphy_rdlat`` (per-phase values registered from the
           settings)
T          the tag at the FIFO head is due: phases ``sp..3`` are expected valid; with
           ``sp = 0`` the line completes now, else the cycle's data is kept in the
           previous-cycle register and the tag in the tail register
T+1        (``sp > 0``) phases ``0..sp-1`` complete the line
X (last)   capture: the line is assembled (pair *j* from phase ``j+sp`` of the previous cycle
           or phase ``j+sp-4`` of this one), the syndromes are computed from it in parallel
           (one registered stage) and the line, tag and valid check are registered
X+1        a clean line with an empty holding FIFO and an empty decoder goes out in this cycle
           (reorder-buffer write, RMW, retry); otherwise it queues in order in the holding
           FIFO or the decoder. A line with nonzero syndromes leaves the decoder 6 (erasures
           only), 7 (slow path, one x4 mark) or 8 (slow path, no marks) cycles later
=========  =================================================================================

Latency: last data phase in cycle X, reorder-buffer write in X+1 for a clean line (measured 1
cycle in the bench whenever nothing queues ahead). A queued line leaves the holding FIFO at the
earliest two cycles after its write; the decoder adds no cycle to a clean line that finds it
empty.

Valid check: each cycle the expected mask is the head's phases ``sp..3`` (when due) OR the tail
read's phases ``0..sp-1``. A missing valid on an expected phase marks that read's line (never
shifted onto the next read); the line goes through the decoder as clean (its syndromes forced
to zero, its data unused) and is retried, see below; a valid on an unexpected phase raises only
the fault event. Bursts do not overlap (asserted), so at most
one read starts and one completes per cycle.

Output actions
==============

From the decoder's class and the line's tag (``verr``: a missing valid; ``addr_err``: command
address parity differs from the read entry's, counted only with ``ecc_en``):

==================================  ==============================  ============================
line                                action                          report class
==================================  ==============================  ============================
``verr``                            retry while the entry's valid   ERR_UE
                                    retry count < ``retry_max``,
                                    then error (SLVERR / RMW UE)
POISON                              error at once (SLVERR / RMW     ERR_POISON
                                    UE, the RMW line written
                                    poisoned), no retry
ADDR, UE, or ``addr_err``           retry while the entry's decode  decoder class (ERR_UE for
                                    retry count < ``retry_max``,    ``addr_err`` on a CLEAN or
                                    then error                      CE line)
CLEAN (``ecc_en`` = 0 included),    delivered: reorder slot (err    ERR_NONE / ERR_CE
CE                                  0), RMW merge of the
                                    (corrected) old line, scrub
                                    retire
==================================  ==============================  ============================

Scrub-kind lines are retired in every case (retries are sent back like any other) and never
held. A retry sends the entry back to the read queue (``o_rq_retry``), which reissues it with a
row reopen. Retry counts are kept here per read-queue entry, 4 bits each: decode retries and
valid retries separately, each incremented by its own kind of retry and both cleared when the
entry retires.

Missing read-data valid: a read whose RD the DRAM ignored after a CA parity error, or that the
command monitor blocked, returns no data; its line is retried up to ``retry_max`` times with its
own count (so a CA-parity recovery does not use up the decode retries of the same read), then
answered SLVERR (RMW: written poisoned). The ALERT_n recovery relies on this rule: the reads of
the alert window that returned no data are reissued by the read queue.

No line is answered OKAY (reorder write with ``err`` 0, or RMW line without ``ue``) unless its
valids were complete and, with ``ecc_en``, its command address parity matched and it is CLEAN
with zero syndromes or CE (assertion ``a_no_okay_dirty``).

Decisions where the specification was silent
=============================================

* The command's line address, not a stored copy, is folded into the syndromes; its parity is
  checked against the read entry's stored address parity, and a mismatch is handled like an
  uncorrectable line (retried, then an error).
* The decoder sits behind the holding FIFO: the FIFO keeps the lines while the decoder's
  ``o_ready`` is low, and ``o_ready`` depends only on the decoder's registered state, so the
  hold FIFO's bypass and the decoder's bypass chain without a combinational loop.
* With ``ecc_en`` = 0 every line with a correct valid pattern is clean, including the
  address-parity check.
* Scrub reads are retired here; their data and class go to the scrub unit on
  ``o_dec_report`` / ``o_dec_data``.
* ``out_ready`` of the holding FIFO depends on the line (RMW or not) and ``i_rmw_ready``, not on
  its own valid, so the FIFO offers a bypassed line only in the cycle it is taken and valid never
  falls before a handshake.
* Supported latency: ``trddata_en + tphy_rdlat`` up to 120 phases (asserted at each read).

DDR5 (server-ddr5)
==================

At ``CFG.PROTO == PROTO_DDR5`` (``CFG_SERVER_DDR5_CTRL``, one instance per subchannel) the port
list is the DDR4 one with ``i_dfi_rddata`` ``CFG.DFI_DATA_W`` (320) bits wide; the output
actions, retry counts, forwarded lines, credits and the report are those above, and the front
end is ``ard_rdret_ddr5``:

* ``ard_rdret_dec_ddr5`` (doc/units/dpath_ddr5.rst, "Read capture" and "Decoder hookup"): the
  tag FIFO, the capture of the BL16 burst over two cycles with the ``dfi_rddata_valid`` check,
  both codewords' syndromes in the capture stage, the holding FIFO (``RD_RET_CREDITS`` lines)
  and the two codewords' decoders. It takes
  ``d5_col_of(i_col_cmd)``, the read-queue entry, the
  kind from the lookup and the expected line ``d5_fold_addr(i_col_cmd.addr, 0)``; the devices
  of ``i_dev_mark`` (two marks at x4) go to both codewords' decoders, sampled when the line
  enters them.
* Read table: port, reorder slot, RMW write-queue entry and the command address-parity check
  (``line_addr_par`` of the command's address against the entry's stored parity) are written
  with the RD into a table of ``RDQ_DEPTH`` entries by read-queue entry and read by the decoded
  line's entry, so they do not travel through the capture and the decoder. A read-queue entry
  has one read between issue and hand-off (it stays issued until its line is handed off, and a
  retry is a new issue after the hand-off); asserted.
* Report (``o_dec_report``) of a line: ``cls`` is the line's class, the worse of the two
  codewords' (ERR_UE for a missing valid or an address-parity mismatch on a CLEAN or CE line, as
  at DDR4); ``addr_rx``, ``syndrome``, ``err_pos``, ``err_num``, ``err_dev`` and ``mark_used``
  are those of the worse codeword (half 0 when both have the same class); ``addr`` and
  ``addr_rx`` are controller line addresses (``d5_ctrl_addr``; the received address's half bit
  is dropped, so swapped halves report the expected address with class ADDR, and the located
  address positions in ``err_pos`` show the half bit). ``dec_report_t`` is unchanged: a half
  index field would change the report width that the DDR4 users and benches rely on.
* Latency: last data phase (in the burst's second cycle) in X, the reorder-buffer write in X+1
  for a clean line with nothing queued ahead, as at DDR4: the table and the worse-codeword
  selection add no register. A decoded line leaves 7 to 12 cycles later (doc/units/ecc.rst,
  "Latency and throughput" of the DDR5 codeword).
* Ports of DDR5 only (tied off or unused at DDR4): ``i_subch``, the channel's subchannel index
  (``ard_channel`` ties it to ``CH_IDX``), and ``i_inject``, the diagnostic injection settings,
  of which the read capture uses kind 9 (``INJ_RD_ORDER``, a capture order fault of subchannel
  ``device``). A capture order fault of the syndrome unit reaches this page's missing-valid
  handling: the line it concerns arrives with ``verr`` set (retried with the valid retry count,
  SLVERR when it runs out) and ``o_rd_valid_err`` pulses (fault source 8 ``rd_valid``);
  doc/units/dpath_ddr5.rst, "Read capture".
* Command address parity at DDR5: as at DDR4, ``line_addr_par`` of the RD's controller line
  address (the expected address folded into both codewords) is compared with the read entry's
  stored address parity when the RD issues, here into the read table rather than the tag FIFO;
  a mismatch is ``addr_err`` with ``ecc_en`` (retried like an uncorrectable line, then
  SLVERR). No top-level knob or injection can make the parities differ (the port computes the
  parity of the address it maps); ``unit.wrrd5`` plants it through the lookup's parity.

Verification at DDR5: unit bench ``dv/unit/wrrd5`` (``tb_wrrd5``, seed 1 in CI, seeds 2 and 3
in the full list). It drives ``ard_wrpath`` and ``ard_rdret`` at ``CFG_SERVER_DDR5_CTRL``,
connected as the channel connects them, and ``ard_rdret_rden_ddr5``; the environment plays the
arbiter, the queues and the scheduler. Six rounds (the smallest latencies, the largest, folding
off, then random settings and one marked device in some rounds) of 100 to 160 activities: whole
line writes, partial writes completed by an RMW read of the stored line (the merged line, or a
poisoned one when the old line fails), writes with a byte-parity fault, one write per round with
a diagnostic address injection into one codeword, forwards of held rows, port and scrub reads.
Every WR burst is compared on the DFI (phases, enables, chip selects, beats) with the C++
model's DDR5 encoder (``dpath5_encode``) and stored as driven; reads play the stored burst back
at the read latency, with faults on about a third of the attempts (one pin in one half, one
device in both halves, two devices in one half, swapped halves, one half of another line, a
dropped valid, a command address-parity fault, a device in both halves plus one more pin) kept
on the retries of some reads. Every decoder report, decoded line, reorder-buffer write, RMW
line, retry, retire, credit return, event, forwarded line and read data enable is compared with
the model's decoder (``dpath5_decode``) and the output actions of this page, never with the
RTL; a clean line with nothing queued ahead must reach the reorder buffer in the cycle after its
last data phase.

Run with ``python3 dv/run_tests.py --build build/u --jobs 1 --build-jobs 2 --tier full
--only unit.wrrd5`` on commit ``7e7d7e7``: seeds 1, 2 and 3 pass (seed 1: 368 write
bursts, 592 decoded lines and 182 forwarded lines checked; seed 2: 333, 501 and 162; seed 3:
363, 587 and 196; 0 errors); ``unit.dpath5`` seeds 1 to 3 pass on the same tree. Planted faults,
each in a copy of the tree, built and run with the bench: the report's syndromes always taken
from half 0 in ``ard_rdret_ddr5`` fail seed 3 with 44 errors (report syndromes, on ``5c896fa``);
the write path's stored address parity read with the index of the current cycle instead of the
read cycle's fails seed 3 with 2,223 errors (poisoned bursts on the DFI and their decodes, on
``5c896fa``); the bench's former settings change in the cycle of the last hand-off fails seeds
1 to 3 with 2 to 4 environment errors each (on ``7e7d7e7``).

Seeds 1 and 2 failed before ``7e7d7e7`` with one error each: the first report of a reused
read-queue entry carried a retry count of 3 (seed 1) and 2 (seed 2), the new round's
``retry_max``, where the model expects 0. The cause was the bench, not the retry counts: the
environment applied the next round's settings in the cycle of a round's last hand-off, after the
scoreboard had sampled it and before its clock edge. ``retry_max`` reaches the retry decision
without a register, so an ADDR line at the old limit (seed 1: entry 6, count 2, ``retry_max`` 2
raised to 3) was retried at that edge (``o_rq_retry``, count 3) while the bench retired the
entry, and the entry's next read reported the count. ``ard_rdret`` clears both counts of an
entry at every retire, at DDR4 and DDR5 alike; its retry output and count stayed consistent. The
bench now applies a round's settings at the drive point of the cycle after the drain and fails
if a report is valid when they change.

With the time-shared decoder that was not kept (doc/units/ecc.rst), the capture order handling
and the subchannel check: ``python3 dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full
--only unit.wrrd5`` on the tree of commit ``40f6666``: seeds 1, 2 and 3 pass (363, 399 and 399
write bursts, 574, 607 and 613 decoded lines, 157, 184 and 205 forwarded lines; 22, 32 and 31
reads with a command address-parity fault, each retried and, where the fault was kept, answered
SLVERR as the model of this page predicts; ``o_subch_err`` never set). Seed 1 had failed on the
tree of commit ``84b8b96`` with 8 errors: a read data enable window with no RD, at the start of
a round whose ``trddata_en`` (61) differed from the previous round's (29). The cause was the
bench: it changed the setting about 14 cycles after the round's last RD, while
``ard_rdret_rden_ddr5``'s delay line (16 cycles) still held that RD's window, which the new
delay tap played again (the decoder's later hand-offs had moved the end of the round). The
setting is static during traffic; the module's header now states the 16 cycles, and the bench
waits 16 cycles after the last RD before changing settings.

Read data enable: at DDR4 ``ard_dfi_cmd`` drives ``dfi_rddata_en`` and ``dfi_rddata_cs_n``. At
DDR5 ``ard_rdret_rden_ddr5`` drives them for a subchannel: for every RD/RDA of the final column
command stream (the command the DFI command stage sends, after the command integrity monitor) the
8 phases of the BL16 burst from ``trddata_en`` phases after the command's phase, with the target
rank's chip select (``gb_rank`` of the command's bank), registered so that they line up with the
DFI command output register; ``trddata_en`` up to 63 phases (asserted). The channel instantiates
it beside the DDR5 DFI command stage; ``ard_rdret``'s port list does not carry it.

Not done at DDR5: synthesis of ``ard_rdret`` and ``ard_wrpath`` at ``CFG_SERVER_DDR5_CTRL``
(the stages alone were synthesized, doc/units/dpath_ddr5.rst); the read table and the
worse-codeword multiplexers sit on the output path beside the DDR4 retry-count reads, which
have the same depth.

Timing
======

Capture: DFI input through a 4:1 phase multiplexer into the syndrome XOR trees (about 300
inputs, 9 levels) and the capture register. Output: holding FIFO or capture register, then
the decoder's line FIFO head or bypass (a 64-bit zero test of the syndromes selects it), then
the output actions (a few gates on the class and the tag) and the DRAM line or forwarded line
multiplexer into the reorder buffer's write port; the retry counts are two 4-bit 64:1 reads and
compares. The decoder's own stages are described in doc/units/ecc.rst.

Measured (``ARD_TIMEOUT=5400 syn/run_unit.sh ard_rdret server_rdimm fd9fe01``, ASAP7 slow
corner, 2500 ps, before placement, with the holding FIFO in 10 ``fakeregfile_64x64``): 137,137
cells, 10,986 registers, worst setup slack +629.3 ps, on the output path above (holding FIFO
macro read data, bypass, decoder clean bypass, retry-count compare, reorder-buffer write
multiplexer; 30 levels, with 500 ps of output delay reserved for the reorder buffer's write
port); register to register +1046.2 ps (into the decoder's line FIFO), input to register
+1055.9 ps (marks into the erasure locator), worst hold +48.4 ps (capture register into the
holding FIFO macro, 50 ps macro hold time). No path needed an RTL change. Figures and paths in
doc/units/synthesis.rst.

Verification
============

Scratch bench (not committed), both configurations, three seeds each: about 2,600 reads per run
at random phases, back-to-back and with gaps, under trddata_en + tphy_rdlat of 3, 28, 29, 30,
32, 33 and 100 phases, retry_max 0 to 3, folding on and off; port, RMW (with random
``i_rmw_ready``) and scrub reads; persistent and transient pin errors, missing valids, spurious
valids and address-parity mismatches; forwarded lines with random timing. The bench encodes the
lines with its own LFSR RS encoder and checks every reorder-buffer write, RMW line, retry,
retire, credit and valid-error event. All checks pass.

Top level with the decoder and the error log's marks (both configurations), run with
``python3 dv/run_tests.py --build build --jobs 3 --only rd_fault`` and ``--only ecc_``:
rd_fault, ecc_mark, ecc_mark_race, ecc_ca_rd, ecc_ca_wr and ecc_poison pass (results and the
figures of perf_idle_lat in doc/testplan.rst and doc/units/ecc.rst). In rd_fault every line
with an injected data fault (one pin, two pins of one device, a whole x4 device, four pins of
one x8 device) is predicted CE by the model and answered OKAY with its original data: 698 lines
(1,396 beats) at server-rdimm, 353 lines at automotive-x8, no error response. The ECC tests
switch the error log's threshold marking off: with it on, the CE lines of rd_fault marked a
device at automotive-x8 after 16 CEs, and the later four-pin fault in another device was then
solved into the marked device and answered OKAY with wrong data (the code's 8-erasure
limitation, doc/units/ecc.rst). The decoder's own tests are described in doc/units/ecc.rst.

Earlier, without the decoder: with the working tree of the whole team at the time of writing, the automotive-x8
top-level tests smoke, regs, clocks, decerr, par_err, rd_fault and wr_fault passed; bursts,
backpressure, rand_mix, reset and wr_crc failed with the end-of-test storage check finding a
few lines whose stored codeword holds an older value of some bytes (write escapes). Those runs
are superseded by the CI run of the integrated tree (README.md, "Build and test"), whose
failures are listed there.

Consumers: the error log drives ``i_dev_mark``; ``dec_report`` and ``dec_data`` go to the error
log, the scrub unit and the fault collector.
