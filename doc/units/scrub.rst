=====================================================
Scrub, error log, device marks (rtl/scrub)
=====================================================

``ard_errlog`` records the errors of the block and keeps the device marks that switch the
decoder to its erasure path; ``ard_scrub`` runs the patrol scrub, the demand-scrub write-back
and the ECC initialization fill. Registers: doc/registers.rst, "Error log, device marks and
scrub". Specification: the architecture page, sections "Errors and faults" and "Request flow
and ordering".

Files
=====

===================  ===========================================================================
module               function
===================  ===========================================================================
``ard_errlog``       input registers, record selection, first and latest record, overflow,
                     per-class status, enable and IRQ_ELOG, read multiplexer
``ard_errlog_dev``   per-rank device CE counters, leak, threshold, DEV_MARK bitmap, margin policy
                     (DEV_MARK_CTRL, DEV_MARK_MARGIN), ``dev_mark``
``ard_scrub``        registers, patrol rate and pass, ECC initialization, maintenance-write
                     port, counters, IRQ_SCRUB_DONE and IRQ_ECC_INIT_DONE
``ard_scrub_walk``   range walker shared by the patrol and the fill
``ard_scrub_rate``   patrol read credits: interval, or lines of the range per pass time
``ard_scrub_wb``     write-back entries and the write snoop
===================  ===========================================================================

Interfaces
==========

* Decoder report ``dec_report`` (``dec_report_t``) and corrected line ``dec_data``: taken in
  every cycle, never backpressured; both units register them first.
* ``dev_mark`` (``dev_mark_t``) to ``ard_rdret``: registered; the lowest set bit of DEV_MARK is
  mark 0, the next one mark 1.
* Patrol read insert ``scrub_rd_valid`` / ``scrub_rd_ready`` into ``ard_rdq``'s maintenance
  insert port with ``RD_KIND_SCRUB``. ``ard_channel`` gives the port to the RMW read first (a
  partial write waits on it); ready = ``o_mnt_scrub_ok`` and no RMW insert in the cycle.
* Maintenance-write port of ``ard_arb`` (``i_mw_*``, ``o_mw_ready``): one whole line per grant
  with its byte parity and address parity, ``i_mw_poison`` and ``i_mw_weak``; ``i_port_hold``
  stops every port grant; ``o_mw_drop`` reports a weak write dropped at the decide stage.
* Write snoop ``o_wr_snoop_valid`` / ``o_wr_snoop_addr`` of ``ard_arb``: every write inserted
  into or merged with the write queue, with its line address, in the cycle of stage D; the write
  queue's ``o_valid`` / ``o_addr`` for the compare at the start of a window.
* Error pulses: ``wbuf_ce``, ``wbuf_ue``, ``enc_par_err``, ``port_par_err`` (per port),
  ``rd_valid_err``; the monitor's ``cim_fault_ca_alert``, ``cim_fault_crc_alert``,
  ``cim_fault_cim_viol``. ``errlog_fault_dev_mark``, ``errlog_fault_degraded`` (fault source ``dev_degraded``) and
  ``scrub_fault_ue`` are pulses for the fault collector; ``errlog_irq_mark_refused`` and
  ``errlog_irq_degraded`` drive IRQ_MARK_REFUSED and IRQ_DEGRADED.
* Arbiter write grants: ``i_port_wr_grant`` (any port write granted, ``wr_req_valid &
  wr_req_ready`` in ``ard_ddrc``) with the maintenance-write grant, and the decide stage's
  write completion ``i_wr_done`` (``ard_arb``'s ``o_wr_done``: every granted write line that
  leaves stage D, inserted, merged or dropped for any reason), for the in-flight count of the
  busy term.

Error log
=========

Cycle 1 registers the report (kept only with a class other than NONE) and the pulses. Cycle 2
picks one error: the decoder report, then device mark, refused mark, write-buffer double, encoder parity,
port parity, monitor, CA alert, CRC alert, read valid, write-buffer single. The record (class,
source, port, reorder slot, read-queue entry, retry, last, marks used, device, expected and
reconstructed address, syndromes, error positions, 32-bit cycle stamp) goes to the first record
if that is empty, and always to the latest record. ELOG_OVERFLOW counts the errors that no
record keeps: every error of the cycle but the picked one, and the latest record each time it
is overwritten while it is not also the first. Every class present in the cycle sets its
ELOG_IRQ_STATUS bit; IRQ_ELOG pulses in cycle 3 if one of them is enabled. Each retry's report
of a read is logged with its retry number. The source of a port read is the port and the
reorder slot: the AXI ID does not travel with the read past the port.

Device CE counters and marks
============================

A CE report counts in the counter of (rank of the expected address, ``err_dev``) unless that
device is marked. A counter that reaches ``ecc.ce_threshold`` (0: never) requests a mark; the
request waits in a register for a cycle without a DEV_MARK write, then sets the device's bit if
fewer than the configuration's marks are set (else DEV_MARK_STATUS[17]) and the margin policy
below allows it. A new mark pulses ``errlog_fault_dev_mark`` and IRQ_DEV_MARK and is logged
(class 12). Marks apply to all ranks,
as ``dev_mark_t`` has no rank: an erased healthy symbol costs correction capacity, not
correctness. The leak decrements every nonzero counter every DEV_CE_LEAK x 1024 cycles.

Margin policy
=============

The code has 8 check symbols: with f erasures from the marks it corrects e further symbol
errors with 2e + f <= 8 and detects what lies beyond only while f < 8. A mark set whose
erasures use up all 8 (two marked x4 devices at server-rdimm, the one marked x8 device at
automotive-x8) leaves no margin: any error outside the marks, a wrong-line read or a poisoned
line is solved into the marked positions and answered OKAY with wrong data, and the folded
address no longer detects anything (doc/units/ecc.rst, "Limitation of the code: 8 erasures";
the coverage by state: doc/units/safety.rst, "Diagnostic coverage and device marking"). The
architecture page ("Errors and faults") therefore allows such a set only with software's
enable:

* DEV_MARK_CTRL[0] (``nomargin_en``, reset 0) is the enable. It governs applying a mark; a
  set already in force stays when it is cleared (software removes marks through DEV_MARK).
* Threshold marking stops at the last mark that leaves margin: at server-rdimm the first mark
  (4 erasures, 4 check symbols left) is automatic and the second needs the enable; at
  automotive-x8 the only mark needs it. A crossing whose mark would leave no margin is refused
  when the enable is clear: no bit changes, DEV_MARK_MARGIN[1] is set (W1C) with the device
  ([12:8]), the counter's rank ([17:16]) and a count of refusals ([31:24]), IRQ_MARK_REFUSED
  pulses and the error log records class 14 with the device. The crossing is used up (the
  counter stays at or above the threshold), so a device reports once per crossing; after a
  counter clear, or a leak below the threshold, it can cross and report again. Setting the
  enable later does not apply a refused mark: software marks the device through DEV_MARK, or
  clears the counters and lets the threshold act.
* A DEV_MARK write that would add a device to a set without margin is refused while the enable
  is clear (DEV_MARK_STATUS[16], and DEV_MARK_MARGIN[2] for the reason); writes that keep or
  remove marks are always taken, as they add no erasure.
* While a set without margin is in force, DEV_MARK_MARGIN[0] (degraded) is set: a level taken
  from the marks as the decoder samples them, with DEV_MARK_MARGIN[7:4] the check symbols left
  (8 - f). IRQ_DEGRADED and the fault source ``dev_degraded`` pulse when the set comes into
  force (the cycle after ``dev_mark`` changes), once per entry: a set that is left and entered
  again pulses again.

Decision: ``dev_degraded`` pulses on entry, not repeatedly. The fault collector keeps every
source's status sticky until software clears it, and its output class (FAULT_SEV1 field 26,
reset UE) drives ``o_fault_ce/ue/fatal`` from that status; a source repeated every cycle would
set the status, the output and IRQ_FAULT again in every cycle, so software could neither
acknowledge the fault nor take another fault interrupt while the marks stay. The standing
state is DEV_MARK_MARGIN[0], readable at any time; the fault output stays asserted from the
entry until software clears the collector's status, which is its acknowledgement of the
degraded coverage (it enabled the state in the first place).

Channels (server-ddr5)
======================

With more than one channel (``cfg_t.NUM_CH``) the error log takes one decoder report and one
set of error pulses (write buffer, encoder parity, read valid, CA and CRC alerts, monitor) per
channel; the ports' parity errors are shared and count as channel 0's. Every report and pulse
sets its class's status bit. The record of a cycle is chosen as above, the decoder reports
first (channel 0's before channel 1's); the other errors of the cycle count as overflow. A
record names its channel in ELOG_*_INFO[28] (the subchannel at server-ddr5, 0 with one
channel): the channel of its report, or for a pulse class the lowest channel that had it.

``ard_errlog_dev`` is instantiated once per channel: each channel has its own device CE
counters, leak, threshold crossing, DEV_MARK bitmap and margin policy, and its marks go to its
own decoders (``o_dev_mark[c]``): a mark names a device of one subchannel. The registers of
0x880-0x8AC (DEV_CE_*, DEV_MARK*) reach the channel of CTRL.UNIT_CH (``doc/registers.rst``,
"Per-channel unit registers"); the log records and ELOG_* are shared. The device CE counter of
a line is chosen by the rank of its bank (``gb_rank`` of the global bank index), so the DDR5
line address, whose rank is a bit of the global bank index, counts in the right rank.
The mark, refused-mark and degraded pulses of the channels are ORed into the fault sources and
interrupts.

With one channel everything is as described above.

What was run for the channels: Verilator ``-Wall`` (three configurations) and slang (both DDR4
configurations) report nothing in ``ard_errlog`` or ``ard_errlog_dev``. A scratch testbench in
the build folder (not part of the suite) ran ``ard_errlog`` at ``CFG_SERVER_DDR5_CTRL``: a CE
report of channel 0, a UE report of channel 1 and a CA alert of channel 1 in one cycle gave
the first record CE with channel 0, the three status bits and an overflow of 2; a later CA
alert of channel 1 gave a latest record naming channel 1; three CEs of device 5 in rank 1 on
channel 1 (threshold 3) marked device 5 on channel 1 only (``o_dev_mark[1]``, DEV_MARK with
UNIT_CH = 1 read 0x20, with UNIT_CH = 0 read 0); DEV_CE_SEL written through channel 1 left
channel 0's, and channel 1's counter of the device read 3. All checks passed. No top-level test
drives two channels. Not run on this tree: the DDR4 top-level
tests of these units (no simulation slot of the host became free for them in the time of the
change).

Patrol scrub
============

The walker covers the box between SCRUB_START and SCRUB_END: column fastest, then bank {BG, BA},
then row, then the ranks of SCRUB_RANKS (and populated). Each field counts up with wrap-around
until it equals its end value. The fields are those of the controller line address of the
protocol: at server-ddr5 the walk stays in its subchannel (bit 31 = the channel module's
``CH_IDX``) and counts the 32 banks of a rank {BG[2:0], BA} in bits 29:25, row R16..R0 in bits
23:7 and the column in bits 6:0, the rank in bit 30 and bit 24 zero; SCRUB_END resets to
``0x3EFF_FFFF`` there (``doc/units/channel.rst``, "DDR5"). ``ard_scrub_rate`` gives read
credits: one every SCRUB_INTERVAL cycles, or, with SCRUB_CTRL[3], L credits per T =
SCRUB_PASS_TIME x 65,536 cycles, L being the lines of the range (column, bank and row spans with
wrap-around, times the ranks; three register stages with two small multiplies). No divider:
every second cycle an accumulator adds 2L, and each time it reaches T it loses T and gives one
credit. Credits saturate at four, so a stalled patrol catches up on four lines at most. With a
credit, a free write-back entry and no entry already holding the line, the read is inserted and
the entry allocated. The report of a scrub read with ``last`` set decides: CE, write the
corrected line back; UE, write it back poisoned when SCRUB_CTRL[2] is set, else leave it; NONE,
ADDR, POISON: nothing. After the last line of the range, no read is inserted until every patrol
entry is free; then SCRUB_STATUS counts the pass and IRQ_SCRUB_DONE pulses (with SCRUB_CTRL[1]
the patrol then stops). The scheduler serves scrub reads at its lowest priority; the
reservation of ``sched.rsv_scrub`` read-queue entries keeps port reads from starving them.

Demand scrub
============

With ``ecc.demand_scrub_en``, the report of a corrected port read allocates an entry with the
corrected line (skipped and counted in SCRUB_DEMAND_CNT when all entries are in use). RMW reads
need no write-back: the merged line is re-encoded anyway.

Write-back ordering
===================

A write-back carries data read at some time in the past; any write to the line after that
read is newer and must win. Each entry opens an ordering window: for a patrol read at its
insertion into the read queue (cycle S), for a demand write-back at the registered report
(S = report + 1). In cycle S the line is compared with every valid write-queue entry and with
the write the arbiter inserts or merges in S; from S + 1 with every such write (the snoop),
until the write-back is granted. A match sets the entry's hit bit, and an entry with hit is
dropped, never sent. After the grant, the arbiter's CAM and bypass see every write ahead of the
write-back in grant order, and a weak write that finds any same-line write (queued, or
completing stage D while it is in stages C or R) is dropped there. Writes granted after it are
ordered behind it by the arbiter's usual rules (merge with newer bytes winning, supersede,
wait vectors).

Why no newer write is lost:

* A write *W* that reaches the write queue before S and is still there in S is found by the
  compare in S. One that retired before S has written the DRAM before S.
* A patrol read is issued after S, so it sees the DRAM after every write retired before S.
* A demand write-back's read was a port read: the arbiter forwards a read that finds a
  same-line write entry, so a read from the DRAM had no older write in the queue at its
  compare, and every later same-line write was inserted with a wait on the read's queue entry.
  That entry retires with the report, so such a write is still in the write queue (unissued) or
  in the arbiter in S: found by the compare or by the snoop.
* A write that reaches stage D between S and the write-back's grant is seen by the snoop.
* A write that is ahead of the write-back in the arbiter at the grant reaches the queue before
  the write-back's compare (or completes stage D during it, caught by the bypass); the write
  cannot retire before that compare, since it has not been issued. The arbiter drops the
  write-back.

A write-back therefore reaches the write queue only if no write to its line was in the write
queue at any time from S on, so its data is the line's latest content. Dropping is always
safe: the line is left with its correctable error for the next pass. Assertions check that an
entry with hit never requests, that a weak write never merges, and that a dropped write sends
no write-buffer operation.

The maintenance write is granted when no port request is eligible, while the ports are held,
or after it has waited 15 cycles, so port traffic cannot starve it. It takes a write-buffer
operation credit like a port write; a drop returns the credit in the same cycle.

Quiesce
=======

A quiesce acknowledge means that the memory is quiet (and, with quiesce_sr, in self-refresh):
nothing the controller has accepted or scheduled may still reach the DRAM. The scrub unit
therefore drains its write-backs before the acknowledge rather than holding them across it.
From the quiesce request (``i_quiesce``, the ports' gate from the refresh manager) to the
release:

* no patrol read is inserted (the walker keeps its position and resumes after the release);
* write-backs already scheduled, demand or patrol (a patrol read inserted before the request is
  in the read queue, which the drain waits for, and its report then decides), are requested as
  usual and written, still as weak writes ordered behind every newer port write by the rules
  above; no new demand write-back can be scheduled once the drain has finished, because every
  port read has been answered and no read is left in the read queue;
* ``o_busy`` (an entry in use, a fill running, or a maintenance write granted and not yet
  through the arbiter's decide stage) is ORed into the ports' busy inputs of the refresh
  manager's drain, so the acknowledge waits until every write-back is in the write queue and,
  like any write, written. No latency of the arbiter is assumed: the unit counts the writes in
  the arbiter's pipeline (``wr_flight_r``: every write grant, port writes from
  ``i_port_wr_grant`` included, less every decide-stage completion ``i_wr_done``) and keeps the
  position of its youngest maintenance write in that order (``mw_pos_r``, set to the count at
  its grant, one less at each completion). The arbiter completes writes in grant order, one per
  cycle at most, so the write is through when its position reaches zero, and every older one
  with it. ``o_busy`` is registered and covers the cycle after the completion, in which the
  write-queue entry becomes visible to the drain; a stalled decide stage (a full write queue)
  keeps the unit busy for as long as it stalls. Assertions check that the count neither
  underflows (a completion without a counted grant) nor exceeds 8, and that a maintenance grant
  and a port write grant never coincide. The completion is the arbiter's single write-completion
  output, not an OR of the fates of a write (insert or merge on the write snoop, weak-write
  drop, failing-exclusive drop) formed here, so that a drop reason added to the arbiter cannot
  leave a write counted in flight for ever (a busy term that never falls would hang the quiesce
  drain);
* an ECC_INIT_CTRL start written during a quiesce waits (SCRUB_INFO[2] stays clear) and starts
  after the release; a fill already running completes before the acknowledge.

Holding the write-backs instead would leave scheduled DRAM writes behind an acknowledge that
software takes for a quiet memory (before a clock change, a power-down of the controller or a
snapshot of the DRAM), and a write-back lost that way leaves the line with its correctable
error. Draining costs at most a few write-backs (4 entries) in the drain time.

ECC initialization
==================

ECC_INIT_CTRL[0] loads the walker with the scrub range and holds every port grant
(``i_port_hold``). From the next cycle each grant of the maintenance-write port takes one zero
line (a strong write: like a port write, it merges with or supersedes older queued writes); the
encoder folds the line address, so each line gets a valid codeword. After the last line is
granted the hold is released, SCRUB_INFO[3] is set and IRQ_ECC_INIT_DONE pulses. The fill
writes are then in the write queue or behind; later reads forward from them or wait by the
arbiter's rules. The patrol pauses during the fill and restarts from the first line.

Latency and timing
==================

Report to write-back request: 2 cycles. Patrol insert: the cycle after the token. The longest
paths are expected in the compare at the start of a window (write-queue addresses, 64 x 32-bit
equality, OR into the entry's hit bit) and the 4:1 line multiplexer into the arbiter's grant
stage payload; see doc/units/synthesis.rst for the measured figures.

Verification
============

Top-level test ``scrub`` (dv/tests/ard_test_scrub.svh, both configurations): software device
marking through DEV_MARK and DEV_MARK_STATUS (accepted, refused for too many marks and, without
DEV_MARK_CTRL.nomargin_en, for a set without margin, cleared); ECC initialization
of 128 lines, each checked in the device model's storage with the C++ model's codec (clean
codeword of zero data at its line address); a port write stored with one pin symbol corrupted
by INJ_CTRL (once), then one patrol pass, which must count one CE line and one write-back, log
a CE of a scrub read at the line, and leave a clean codeword of the written data (checked
directly and by the end-of-test storage check). Test ``scrub_init``
(dv/tests/ard_test_scrub_init.svh) runs the first two steps alone. The tests of the unit's
other functions (``scrub_patrol``, ``scrub_mark``, ``scrub_demand``, ``scrub_race``,
``scrub_init_pw``, ``scrub_elog``, ``scrub_inj``) and of the margin policy (``ecc_margin``) are
described in doc/testplan.rst, "Scrub and error log" and "ECC decoder verification"; their results are listed
under "What was run" below.

Quiesce (``quiesce_scrub``, dv/tests/ard_test_quiesce_scrub.svh): six rounds with corrected
port reads in flight at the quiesce request, then an ECC initialization requested while
acknowledged (see doc/testplan.rst). Run at automotive-x8 and server-rdimm (seed 1): passes;
at automotive-x8 in every round the six write-backs were scheduled and sent before the
acknowledge and the six lines were clean there, and the fill started only after the release.
The write-backs of port reads are written before the ports report quiet (the report precedes
RLAST), so the drain's scrub term is not what holds the acknowledge in this test; the fill
round checks the hold of the fill's start. On a copy of the RTL without that hold (and
without its assertion ``a_quiesce_no_fill_start``), ``quiesce_scrub`` at automotive-x8 fails
in the fill round (SCRUB_INFO shows the fill running while acknowledged); the base test's
command check did not fire there, as the fill's writes waited in the write queue for the
release. ``scrub_demand``, ``scrub_race``,
``scrub_patrol``, ``scrub_init`` and ``scrub_init_pw`` pass at automotive-x8 with the quiesce
changes.

Diagnostic injection
====================

INJ_CTRL, INJ_ADDR and INJ_SKIP (doc/registers.rst) drive ``inject_cfg_t``. The write path
corrupts write data symbols (a pin or a device, by pattern), the folded address byte, a
device's write CRC (``ard_wrpath_wdata``) and write-buffer bits (``ard_wrpath``); the port
front-end takes a W beat as having a parity error (``ard_port_wr``, kind INJ_PORT_PARITY at
the port in the device field). After a rising edge of the enable, INJ_SKIP eligible writes
(rows, W beats) pass over, then one is corrupted (once) or every following one (persistent);
with the address match, only writes to INJ_ADDR are eligible (write-path data, address and CRC
kinds): this places a latent fault on one line, or on the *n*-th write command. CA parity,
monitor rule and timing-copy parity are the command monitor's.

Margin policy and busy term: what was run
=========================================

On the tree with the margin policy, the in-flight busy term and the removal of the read return
path's summary ports (``python3 dv/run_tests.py --build build --jobs 2 --no-build --only
<test>`` after one build, seed 1 unless named): at automotive-x8 ``smoke``, ``regs``,
``rd_fault``, ``ecc_mark``, ``ecc_mark_race``, ``ecc_poison``, ``ecc_ca_rd``, ``scrub``,
``scrub_init``, ``scrub_mark``, ``scrub_demand``, ``scrub_race``, ``scrub_init_pw``,
``scrub_elog``, ``scrub_inj``, ``scrub_patrol``, ``quiesce_scrub``, ``fault_rdvalid`` and
``sw_driver`` (seeds 1, 2, 3) pass, and so do ``reset``, ``quiesce`` and ``backpressure`` (port writes, resets and drains under the in-flight count and its assertions). ``ecc_margin`` passes (its first run failed on the test's own expectation that a threshold mark clears DEV_MARK_MARGIN[2], which only a DEV_MARK write does; the test was corrected). Verilator ``-Wall`` and slang
on both configurations and ``make elab`` (both configurations, 0 problems) are clean.
Not run: every server-rdimm test on this tree, ``ecc_margin`` at server-rdimm included (two
builds of the server-rdimm testbench were ended by the host's out-of-memory killer while
compiling the testbench classes); the replaced mutant M28; a test in which the quiesce drain
waits on the scrub unit's busy term alone (see README.md, known issues).

Tests changed with the specification: ``ecc_mark`` and ``ecc_mark_race`` (their marks of two
x4 devices or the x8 device now need DEV_MARK_CTRL.nomargin_en, which they set),
``scrub_mark`` (at automotive-x8 the threshold's only mark needs the enable), ``scrub`` and
``scrub_init`` (the software marking step now also checks the refusal without the enable),
``regs`` (DEV_MARK's one-device values at automotive-x8 need the enable; the degraded and fault
interrupts they raise are cleared before the interrupt checks), ``sw_driver`` (the driver's
``ard_dev_mark`` takes an allow flag and returns ARD_ERR_REFUSED; the flow checks the refusal
at automotive-x8 and the restored DEV_MARK_CTRL). No check was removed or loosened.

Limits and weak points
======================

* Marks are channel-wide, not per rank (``dev_mark_t``).
* The patrol has at most four lines in flight (write-back entries) and one read per credit.
* The write-buffer injection has no address match (the write buffer sees the entry, not the
  address).
* A demand write-back is skipped (counted) when the four entries are in use.
* The busy term's in-flight count relies on the arbiter's write completions staying in grant
  order and on every granted write ending in an insert, a merge or a drop at the decide stage
  (the arbiter page's pipeline); a new kind of write completion in the arbiter would have to
  be added to ``wr_done`` (the underflow assertion would not see a missing completion, which
  keeps the unit busy: a quiesce timeout, never an early acknowledge).
