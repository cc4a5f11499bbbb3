Known issues
============

The one list of what fails, what misses its target, what is not built, what is weak and what
was not run, on the tree that holds this page. Each entry is one line and its reason; the long
explanations stay in the unit pages and the test plan named in the entry. The test runner
reads ``dv/tests/known_issues.txt`` (one runner test name and its reason a line): a test
listed there runs in both tiers and is reported, and only an unexpected result fails the run
(``doc/testplan.rst``, "CI and regression"). Every entry of that file is named here, in
"Failing tests", by its runner name; the runner fails a run in which a listed test ran that
this page does not name.

To add an entry: one bullet in its group, starting with what it is about (a runner test name
in double back-quotes for a failing test), then the figure or the behaviour, then the reason
or "not analysed", and the page that holds the detail.

Failing tests
-------------

Each is listed in ``dv/tests/known_issues.txt``; "full list only" marks a run that ``make
test`` (the CI tier) does not hold and ``make regress`` does.

* ``top.server_rdimm.perf_starve.s1.starve``: the starvation target, the largest wait from the
  AXI handshake (AR, or the last W beat) to the column command less refresh, 567 cycles
  against 160 with a starvation cap of 128, with the load run until the window that holds the
  busy rank's refresh has passed (``dv/run_tests.py --tier full --only top.server_rdimm.perf_``,
  tree ``caaa6d0``; over any draw of the load at most 810 cycles, a bound from seeds 1 to 24
  on tree ``5856007``, README "Measured results"; 530 on ``d39cf61`` with the earlier load of
  1,500 transactions per port). The largest of seed 1, a write inside the
  window, spent 407 cycles from its last W beat to its queue insert (in the port and the
  arbiter, in front of the queues that the admission throttle holds at their limit of pending
  entries) and 300 in the write queue, 140 of them in a refresh; not fixed.
* ``top.server_rdimm.perf_starve.s1.starve_queue``: the largest wait from the queue insertion
  to the column command less refresh, 221 cycles against 160 (same runs; over any draw at most
  520 cycles, the same kind of bound; 217 on ``d39cf61`` with the earlier load); a starved
  write and a starved read of one
  bank and different rows close each other's row across batch switches (``doc/units/sched.rst``,
  "Starvation bound under full load"). A scheduler with a bank owner for starved entries, an
  immediate batch end and an aged pick class reached 179 to 195 cycles in three forms (trees
  ``f67ba07`` to ``634c5a8`` of its branch) but failed the server-rdimm ``qos`` test (port 0 at
  AxQOS 15 served fewer lines than port 1 at AxQOS 0, also with urgency ahead inside the starved
  class), so it is not in this tree; not fixed. The test's own verdict
  (``top.server_rdimm.perf_starve.s1``: 29,597 queue inserts, all matched; scoreboard and
  storage) passes.
* ``top.server_ddr5.ddr5_perf_starve.s1.starve``: the starvation target at server-ddr5, the
  largest wait from the AXI handshake to the column command less REFab time over both
  subchannels, 451 cycles against 160, with the load run until the window that holds the busy
  ranks' refresh has passed (``dv/run_tests.py --tier full --only top.server_ddr5.ddr5_perf``,
  tree ``caaa6d0``; over any draw at most 560 cycles, the same kind of bound; 434 on
  ``d39cf61`` with the earlier load of 1,500 transactions per port); not fixed.
* ``top.server_ddr5.ddr5_perf_starve.s1.starve_queue``: the largest wait from the queue
  insertion at server-ddr5, 206 cycles against 160 (same runs; over any draw at most 230
  cycles, the same kind of bound; 163 on ``d39cf61`` with the earlier load); a starved miss
  behind a write's recovery takes about 40
  cycles at DDR5, more than the 32-cycle margin; not fixed. The test's own verdict
  (``top.server_ddr5.ddr5_perf_starve.s1``: 19,458 inserts, all matched) passes.
* ``unit.sched.s1.starve``, ``unit.sched.s2.starve``, ``unit.sched.s3.starve``,
  ``unit.sched.s4.starve``, ``unit.sched5.s1.starve`` and (full list only)
  ``unit.sched5.s2.starve``, ``unit.sched5.s3.starve``, ``unit.sched5.s4.starve``,
  ``unit.sched5.s5.starve``, ``unit.sched5.s6.starve``, ``unit.sched5.s7.starve``,
  ``unit.sched5.s8.starve``: the scheduler bench's starvation
  bound (the cap plus 32 cycles from the queue insertion, less refresh: 160 with the cap of
  128, 80 with 48) is missed in every seed on this tree's scheduler (``dv/run_tests.py --tier
  full --only unit.sched``, tree ``35a69b1``), most in case B, one queue held at its admission
  limit with row misses of one bank (server-rdimm up to 644 cycles for reads and 870 for
  writes at the cap of 128, server-ddr5 355 and 596, automotive-x8 203 for writes: one bank
  serves one row miss per tRC, which a total admission limit does not bound), and also in the
  random part (server-rdimm 167 and 178, server-ddr5 165 to 185 cycles with the cap of 128;
  116 to 145 with the cap of 48) and case A (171 to 226 with the cap of 128); per-seed figures
  in ``dv/tests/known_issues.txt``. Every other check of these seeds passes (``unit.sched.s1``
  to ``s4``, ``unit.sched5.s1`` to ``s8``); not fixed (``doc/units/sched.rst``, "Starvation
  bound under full load").
* ``top.server_ddr5.ddr5_perf_rw.s1``: 2:1 read/write mix at server-ddr5 without write CRC
  (DDR5 write CRC is not built), over the window that holds the busy ranks' refresh: 71.00 %
  against 75 % (tree ``caaa6d0``, ``dv/run_tests.py --tier full --only
  top.server_ddr5.ddr5_perf``); over any draw at least 70 %, the same kind of bound (seeds 1 to
  24 on tree ``5856007``, the same binary with ``+TEST=ddr5_perf_rw +SEED=<n>``); read/write
  turnarounds and row misses of the adaptive page policy at DDR5
  (``doc/units/ddr5.rst``, "Performance at server-ddr5").
* ``top.server_rdimm.perf_rw_crc.s1``, ``top.server_rdimm.perf_rw_crc.s4`` and (full list only)
  ``top.server_rdimm.perf_rw_crc.s2``, ``top.server_rdimm.perf_rw_crc.s3``,
  ``top.server_rdimm.perf_rw_crc.s5``, ``top.server_rdimm.perf_rw_crc.s6``,
  ``top.server_rdimm.perf_rw_crc.s7``, ``top.server_rdimm.perf_rw_crc.s8``: 2:1 read/write mix
  with write CRC at server-rdimm over the window that holds the busy rank's refresh (rank 0,
  7 x tREFI): 72.84, 72.86, 72.89, 71.87, 71.07, 73.96, 73.12 and 72.67 % on seeds 1 to 8
  against 75 % (tree ``caaa6d0``, ``dv/run_tests.py --tier full --only
  top.server_rdimm.perf_``); over any draw at least 68 %, the same kind of bound (seeds 1 to
  24 on tree ``5856007``). Every seed met 75 % over the earlier window, which held no REF of
  rank 0 (75.74 to 79.69 % on ``8a7ddf0``, the same scheduler); not fixed (``doc/units/sched.rst``,
  "2:1 read/write mix with write CRC").
* ``unit.cim5_rec.s2`` (full list only): no failed check (221,345 checks), but 1 command
  blocked as a dependent of a blocked ACT in the same cycle, against the bench's own minimum
  of 3 (3 in the next cycle; ``dv/run_tests.py --tier full --only unit.cim5_rec``, tree
  ``35a69b1``, seeds 1 and 3 pass); the seed passed before the DDR5 work was merged; why it
  draws too few same-cycle dependents is not analysed.

Missed targets
--------------

A bound for any draw is the lowest (for a wait, the largest) figure of seeds 1 to 24 of the
test plan's traffic less (plus) twice the standard deviation of those 24 figures, rounded
outward to a whole per cent or ten cycles (tree ``5856007``; the seeds in the test plan, "Runs
of the missed figures over 24 seeds"); it is derived from the seeds, not proved. The README
gives the same bounds.

* Starvation bound (cap 128, no request waits more than 160 cycles): the largest wait from
  the AXI handshake is at most 810 cycles at server-rdimm and at most 560 at server-ddr5 over
  any draw, and from the queue insertion at most 520 and at most 230 (bounds for any draw;
  ``perf_starve``, ``ddr5_perf_starve``, above); the scheduler benches miss the cap plus 32
  cycles in every seed (``unit.sched``, ``unit.sched5``, above).
* 2:1 read/write mix at server-ddr5: at least 70 % against 75 % (bound for any draw;
  ``ddr5_perf_rw``, above).
* 2:1 read/write mix with write CRC at server-rdimm: at least 68 % against 75 % (bound for any
  draw; ``perf_rw_crc``, above), over the window that holds the busy rank's refresh; the forms
  of the scheduler and the refresh manager tried against it are on the scheduler page ("With
  the busy rank's refresh in the window"); the best of them, a batch that a starved entry of
  the other direction ends only once that direction has a pending hit, gave 72.33 to 74.54 %
  over seeds 1 to 8 (``dv/run_tests.py --tier full --only top.server_rdimm.perf_``) but
  lengthened ``perf_starve``'s queue wait from 221 to 313 cycles, so it is not in this tree.
* Release layout: under the present constraints (minimum port delays of 0) ``make pnr`` has laid
  out 11 of the 16 automotive-x8 units with status ok: ``ard_safety``, ``ard_rdq``, ``ard_wrq``
  (tree ``35a69b1``, their RTL unchanged since), and with the hold repair of
  ``syn/hold_repair.tcl`` (which lets the flow insert hold buffers past its 20 % limit)
  ``ard_errlog`` (``2b33204``), ``ard_scrub``, ``ard_timing`` (``d39cf61``), ``ard_dfi_cmd``
  (``4eaf00e``), ``ard_dfi_seq``, ``ard_regs``, ``ard_arb`` (``ae5ee13``; ``ard_arb`` with the
  repair's setup margin of 50 ps, ``syn/config.mk``) and ``ard_refresh`` (``5346506``). No
  figure under the present constraints: ``ard_cim`` (its RTL changed after its attempt of
  ``4eaf00e``, which was stopped in detailed routing; not run again), ``ard_sched``, and
  ``ard_wrpath``, ``ard_rdret`` and ``ard_port``, which are past 50,000 cells and are to be laid
  out as their sub-units (no sub-unit split is defined yet). The release check does not pass
  (``doc/units/synthesis.rst``, "Layout (make pnr)").
* ``make synth`` (server-rdimm) with the minimum port delays (tree ``d39cf61``; ``ard_refresh``
  on ``530d270`` and ``ard_cim`` on ``f398140``, the present RTL): setup is met in all 16 units; the target fails on hold before placement in
  ``ard_port`` (-50.0 ps, an input into a RAM macro's address pin, 50 ps hold time),
  ``ard_sched`` and ``ard_cim`` (-17.4 ps) and ``ard_dfi_cmd`` (-7.5 ps): inputs captured through
  at most one gate, with ideal clocks and no wire. The layout's hold repair is where such paths
  get their delay; the target's hold check is not changed (``doc/units/synthesis.rst``,
  "make synth").
* The top-level ``make xcheck`` and any per-unit ``make xcheck`` of ``ard_timing``, ``ard_cim``,
  ``ard_regs`` and ``ard_sched`` (no bench) have not been run on the present RTL; the top level's
  last pass is of tree ``c343cfa``.

Features not built
------------------

server-ddr5 is the next release's configuration; these parts of it are not built
(``doc/units/channel.rst``, ``doc/units/ddr5.rst`` and the DDR5 unit pages):

* Same-bank refresh (REFsb with tRFCsb and tREFSBRD) and refresh management (RFM): not in the
  refresh manager, the DDR5 timing engine, the monitor's DDR5 rules or the DDR5 device model,
  so the REFsb-against-REFab target has no test.
* Power-down and self-refresh by command, ZQ calibration (ZQCal Start and Latch), MRR and DDR5
  write CRC: off at DDR5 (the refresh manager issues no ZQ, power-down or self-refresh there; a
  software self-refresh request is not served), so the 2:1 read/write target with write CRC has
  no test at server-ddr5.
* The DDR5 postponement and pull-in rules: the DDR4 refresh manager's limits apply at DDR5.
* A DDR5 reset value of the DFI sequencer's initialization list: the server-ddr5 tests start
  with ``init_skip``.
* The DDR5 DFI command stage has no ODT control and no encodings of RFM, SRE, PDE, MPC and
  VrefCA; stacked-die (3DS) chip IDs are driven low (``doc/units/dfi_cmd_ddr5.rst``).
* The monitor's DDR5 rules do not check REFab, REFsb, RFM, power-down, self-refresh, MRR, MPC
  and ZQ calibration (recognised, no shadow state change), nor whether an MRW needs its banks
  idle (``doc/units/cim_ddr5.rst``, "Not built").
* The DDR5 timing engine has no second same-bank-group write-to-write value (tCCD_L_WR2) and
  no write-CRC adders (``doc/units/timing_ddr5.rst``, "Not built").
* Devices with row bit R17 (64 Gb x4) cannot be addressed at server-ddr5: the 32 folded bits
  hold 17 row bits beside the subchannel bit and the half index.
* Diagnostic injection's codeword select at DDR5 is ``inject.pin[6]``, without a register field
  of its own.
* The DDR5 device model does not model REFsb, RFM, MPC, VrefCA, self-refresh, power-down and MRR
  (reported as ``UNMODELED``), write CRC, ODT, mode-register contents, the initialization
  sequence, CA pin faults other than parity, or write-side data faults
  (``doc/units/ddr5_model.rst``, "Not modelled").
* Fail-safe state: the ranks are kept refreshed by the refresh manager rather than put into
  self-refresh (the refresh manager has no such request input); the DRAM's contents are
  undefined after the fail-safe and the re-initialization resets the DRAM
  (``doc/units/safety.rst``).

Weaknesses found by reasoning
-----------------------------

* Starvation waits from the AXI handshake (``perf_starve``, ``ddr5_perf_starve``): the monitors pair
  a column command with the oldest open request of its line and direction and see neither the
  arbiter's merges nor its forwards, so a read served by forwarding from the write buffer has no
  measured wait (it is closed by its first R beat; if a later read of its line has its column
  command before that beat, the forwarded read takes that command's wait, too long, and the later
  read none), and a write request that became a new queue entry after an earlier write of its line
  had issued, but whose handshake came before that write's column command, is closed by that command
  and its wait understated. The tests print how many matches had another open request of the same
  line and direction and the largest wait of the other matches (``doc/testplan.rst``, "Performance
  targets and their measurement").
* CI time: the clean-clone ``bash .ci/run`` of tree ``986a9b9`` took 13,366 CPU s against the
  budget of 14,400 (at least 111 minutes on 2 cores against 120), about 1.5 times the CPU time
  of the same targets in the earlier run on another host; a slower host or a few more tests
  can pass the budget (``doc/testplan.rst``, "CI and regression").
* DDR4 device model, refresh mode change after a CA parity alert: in ``ref_hold_alert`` on the
  tree before the refresh manager's wait for the alert window, the model's FGR rule flagged
  ranks 1 to 3 but not rank 0 at its re-issued MR3 write, where the test's own count from the
  DFI found 5 REFs of 2x; why the model's count of rank 0 differs is not analysed (the test's
  DFI check covers the case).
* Refresh mode change: the hold waits until more than 255 cycles have passed since every
  rank's last REF and the monitor's recovery is idle, so software that polls for the hold
  waits up to that much longer (the ``ref_hold_alert`` runs: 432 cycles from REF_CTRL in 2x,
  720 in 4x).
* Refresh mode change after an uncertain count: the rank self-refreshes first, so its queue
  traffic waits about tXSDLL plus the extra REFs and the ZQ; software that polls for the hold
  with a short limit may time out sooner than before. Not measured.
* A blocked PDE or SRE: REF_STATUS shows the entry as done until the recovery re-issues it (the
  low-power handshake, the clock stop and the quiesce acknowledge with quiesce_sr wait for the
  entry on the DFI). The assertion ``a_q_ack_sr_dram`` of ``ard_refresh`` was written with the
  mend and was not run on the RTL before it.
* The DDR5 monitor's timing copy (``ard_cim_ddr5_tcopy``) saturates its values where it forms the
  delays, not at the write: it takes the register file's stored set whole, so a byte write
  reaches it merged and saturated. A form that saturates at the write stopped Verilator 5.052's
  lint at server-ddr5 with an internal error of its DFG pass, and is not in this tree.
* Quiesce with REF_CTRL.quiesce_sr at server-ddr5: the refresh manager issues no SRE there, so
  the close step cannot complete; not tested.
* ``SCHED_RETIRE.starve_prep`` (the early-preparation age, reset 96) is read by no unit in this
  tree: the preparation it is for was part of the bank-owner scheduler that was taken out; the
  scheduler bench writes it.
* Alert recovery: a blocked PDE, PDX, SRE or SRX that the monitor's own state forbids when the
  replay reaches it (a repeated entry, an SRE with a bank open or a REF owed, MPR mode, a rank
  not populated) is not re-issued, so the scheduler's and the refresh manager's power state of
  the rank stays apart from the DRAM's until their next entry or exit of it; the block itself is
  flagged (``cim_viol``). The re-issued power commands are counted by no register
  (``REPLAY_MNT_COUNT`` counts the re-issues through ``MNT_RECOVERY``).
* Alert recovery: a PDE, PDX, SRE or SRX that reached the bus inside a CA parity alert window is
  not replayed (the history keeps the blocked ones only); an SRE that the DRAM ignored there
  would leave it out of self-refresh. Not tested.
* server-ddr5, checking only: a command that the monitor's early-phase injection moved onto a
  taken CA phase passes the monitor, and the DDR5 command stage's phase multiplexer drops or
  splits one of the words; a read that lost its words still raises the read data enable of
  ``ard_channel_ddr5_dfi``. At DDR4 the lost column command is dropped whole (``ard_dfi_cmd``).
  Not tested at server-ddr5.
* REF counts after an alert recovery that re-issued a REF of its window: the DRAM may have
  executed that REF twice, and the refresh manager's debt counts it once, so the DRAM can be
  one REF of the mode further ahead than the debt says; and the extra REFs that follow the next
  SRX (sent because the count is uncertain, ``doc/units/refresh.rst``, "Self-refresh in 2x /
  4x") are not counted in the debt either, so when the DRAM did not need them it is one more
  interval of 1x ahead. The offset stays (nothing tells the controller the DRAM's count); at
  the pull-in limit the DRAM is then beyond the standard's limit. ``ref_replay_cim`` and
  ``ref_replay_srx`` run with REF_LIMIT at 8 REFs of the mode, far from it. Not tested at the
  limit.
* Timing registers with tRC below tRAS + tRP (within the legal ranges, for example tRAS and
  tRC both at 255): in a ``cim_tim_sat`` run with TIM_RAS above its maximum the monitor flagged
  an ACT that the timing engine had issued as tRP (``CIM_VIOL_INFO`` 0x80880111). The timing
  engine covers the tRAS part of an auto-precharge's start by the tRC counter of the ACT
  (``doc/units/timing.rst``, "Delay conventions and decisions"), which holds only with tRC >=
  tRAS + tRP; not analysed further. ``cim_tim_sat`` keeps tRAS at its reset value.
* After a write-CRC alert whose window held a REF, the DRAM has executed the REF and its
  re-issue: the monitor's count is exact there, but the recovery reports the count as
  uncertain for both alert classes, so the monitor does not check the extra REFs after the
  next SRX and the refresh manager sends them (``doc/units/cim.rst``, "Refresh around
  self-refresh").
* Alert recovery: after the consecutive-alert limit or the ALERT_n timeout the limit's trigger
  is not replayed; the fail-safe state then answers every outstanding transaction
  (``doc/units/safety.rst``).
* With 8 erasures (two marked x4 devices, or the marked x8 device) any further error, a
  wrong-line read or a poisoned line decodes as correctable into the marked positions and is
  answered OKAY with wrong data: the code has no redundancy left. The block enters this state
  only with software's enable, reports it while in force (DEV_MARK_MARGIN, IRQ_DEGRADED,
  ``dev_degraded``), and threshold marking refuses such a mark, so at automotive-x8 a dying x8
  device is answered SLVERR (or escapes with a small share) until software marks it
  (``doc/units/safety.rst``, "Diagnostic coverage and device marking").
* A CA error on two pins, which CA parity cannot see, can leave a device bank in another state
  than the controller's; ``ca_err`` counts such cases and sets the device model's banks back
  after each window (it fails if that is needed after one-pin errors).
* A run-time change of REF_CTRL.temp_2x clamps the refresh interval counters without
  recomputing the ranks' stagger lead: at server-rdimm rank 0 can lead the DRAM's count by up
  to two intervals, one more than the pull-in limit (refresh page, "Mode change at run time").
  Not tested (``refresh_fgr +TEMP2X=1`` sets it before the first interval ends).
* MPR read (INIT_CTRL.mpr) of a rank in power-down or self-refresh: the read holds queue issue
  from its start, and with it the refresh manager's maintenance requester, whose PDX or SRX its
  MRS to MR3 needs, so the read waits without end with issue held (``doc/units/safety.rst``,
  "Limits of this build", says it waits for the exit). Not tested.
* Quiesce without quiesce_sr: a rank that is in power-down at the close and is woken while
  acknowledged by a REF at its postponement limit or by the periodic ZQCS gets PDX, the command
  and then a PREA (its close flag is set only by a PREA or SRE of the close), so PDX and PREA
  go out beside REF and ZQCS while acknowledged. Not tested (``quiesce_idle`` holds 3,000
  cycles, short of a postponement limit, and no ZQCS falls due).
* A refresh mode change holds the quiesce and low-power entries until it is applied and waits
  while software holds a rank in self-refresh; a software MRS to MR3 outside the mode-change
  procedure is not seen by the refresh manager.
* The monitor, the timing engine and the DDR4 device model take a power-down entry inside tRFC
  as a violation, where the DDR4 standard allows it after tREFPDEN (conservative).
* tXSDLL after a self-refresh exit also holds ACTs (the standard allows an ACT after tXS;
  conservative); the DDR4 device model checks tXSDLL for reads only.
* The monitor's MPR mode checks neither tCCD_L between MPR reads of pages 1 to 3 nor the 1x
  refresh mode that the standard requires for a REF in MPR mode; an initialization-list step
  that writes MR3 with A2 = 1 is not refused (a software MRS of it is).
* server-ddr5: a full queue of one subchannel stalls the arbiter's shared grant pipeline for
  both (head-of-line blocking; ``doc/units/channel.rst``). Per-channel credits at the grant were
  built and failed the automotive-x8 ``par_err`` test (a read answered SLVERR on a clean line),
  so they are not in this tree.
* Port watchdog: a response behind the head of the B or R FIFO is not timed alone, so a master
  that takes at least one response per limit is not reported (``doc/units/safety.rst``).
* Exclusive access: a read of another port between the lines of a passing multi-line exclusive
  write can see part of it (the lock holds other ports' writes only, as the specification
  asks); maintenance writes are not held by the lock (the ECC fill runs with the ports held,
  patrol write-backs are weak).
* ``ard_port_wr``'s first-line flag of an exclusive write has no reset (every AW decode sets it
  before it is used).
* The scrub unit's busy term (quiesce drain) relies on the arbiter completing writes in order
  and on insert, merge or drop being every write's completion (``doc/units/scrub.rst``,
  "Quiesce").
* The driver's ``ARD_IRQ_ERRORS`` enables neither IRQ_MARK_REFUSED nor IRQ_DEGRADED; a refusal
  reaches the interrupt through IRQ_ELOG (record class 14) and the no-margin entry through
  IRQ_FAULT (``dev_degraded``).
* The port tables stay flops at server-rdimm (about 22,000 flop bits per port, half of them the
  asynchronous FIFOs): every array but the reorder buffer is below the 4,096-bit macro
  threshold (``doc/units/port.rst``).
* ``ard_ecc_dec_ddr5`` holds two full decoders per subchannel (four at server-ddr5; 152,359
  cells per pair before placement): a decoder taking the two codewords in turn was built and
  missed the architecture's decode figures (slow path 9 to 12 added cycles against 8,
  erasure-path lines one per 2 cycles against one per cycle), so it was not kept; a shared
  decoder with a second slow path only is not built (``doc/units/ecc.rst``).
* A DDR5 write whose stored line belongs to the other subchannel (fault source ``wr_subch``) is
  not written, but its WR has already gone to the device (which stores undefined data), the
  write was answered OKAY when posted, the error log keeps no address for it and the line's
  real location keeps its old data; only ``unit.dpath5`` reaches the check (no legal traffic or
  injection produces it at the top level) (``doc/units/dpath_ddr5.rst``).
* server-ddr5 diagnostic injection with the address match: INJ_ADDR holds bits [30:0] of the
  controller line address, so the subchannel bit [31] is not stored, and each subchannel's write
  stage compares rank, bank group, bank and column only (the DDR5 column command carries no row)
  and arms ``once`` by itself: a write of each subchannel can be hit (``doc/units/dpath_ddr5.rst``,
  "Diagnostic injection"). Not tested.
* The DDR5 read data enable exists twice: ``ard_channel_ddr5_dfi`` in the channel and
  ``ard_rdret_rden_ddr5``, which only ``unit.wrrd5`` uses.
* The DDR5 CA pin assignments (``ard_ddr5_cmd_pkg`` and the DFI agent's DDR5 decoder) come from
  one reading of the DDR5 standard's command truth table, not compared with a second source; a
  misread pin would be in both. The CA parity (even parity over the 14 CA bits of each phase) is
  the command stage's own definition, not compared with the registering clock driver's.
* The DDR5 turnaround and preamble rules are read three times (timing engine, monitor's DDR5
  rules, DDR5 device model) and the readings have not been run against each other; the
  monitor's placement of the preamble flags (``rd_pre2`` in the read-to-write gap, ``wr_pre2``
  in the write-to-read gap) is to be confirmed against the standard's turnaround table. The
  DDR5-3200 set's figures were not compared with a copy of the standard's tables.
* server-ddr5 ``smoke`` seed 2 (full list only) passes while the monitor prints RULE5_RANK
  violations for REF, ACT and WR (a command to a rank it takes as not populated), and the DDR5
  top-level tests do not check the monitor's fault output: the monitor's rank view or the
  test's rank setting is wrong; not analysed (seen on tree ``63f596d``, not run since).
* The command monitor, the timing engine and the DDR4 device model read the DDR4 standard's
  tCCD_S / tCCD_L as read-to-read and write-to-write spacings (a WR after a RD ruled by the
  read-to-write turnaround, a RD after a WR by tWTR), as the DDR5 standard writes them; the
  DDR4 standard's timing table calls them CAS_n to CAS_n delays, and the reading was not
  checked against a copy of its command-timing figures. With DDR4's tCCD of 4 to 8 nCK the two
  readings never differ (``doc/units/cim.rst``, "Rules").
* The DDR4 monitor's report of a PRE or PREA after an issued RDA/WRA of the same cycle inside
  an earlier WR's write recovery (tRTP, as in a later cycle; the DDR5 monitor's
  ``unit.cim5.s3`` case) has no directed case in ``unit.cim``: its seeds pass, but whether
  their streams hold such a pair is not counted.

Testbench:

* Performance window: the busy ranks are those with column commands in the warm-up; traffic
  that reaches another rank later is not checked for its REFs. The starvation maxima count
  every request of the load, the warm-up's too (seeds 2 and 3 of ``perf_starve`` had their
  largest wait there).
* Simulation time: nothing in the project checks that no force or design-signal write comes from
  a testbench process with delays, which would make Verilator evaluate the logic behind it at
  every edge of every testbench clock again (``doc/testplan.rst``, "CI and regression").
* ``cim_tcopy_strb`` before its mend: the first tRCD and tRFC blocks ended each run at the
  alert limit, so its TIM_WTR_L case and the REF_RFC halves were not shown failing on their own.
* Mutant M21 (``dv/mutants/mutants.txt``): its test ``top.server_rdimm.perf_rw_crc.s1`` now
  fails without the fault (the 2:1 target is missed over the window that holds the refresh), so
  the row has no valid killing test on this tree; ``make mutants`` has not been run since.
* The DDR4 device model's refresh rules (debt, tRFC, the REF count of the 2x / 4x mode and the
  extra REFs after SRX) count the REFs sent on the bus, also one that the device ignored after
  a CA parity error: after such a REF and its re-issue it takes the count as one higher than
  the device's (``ref_replay_cim``, whose checks do not rest on it).
* The scoreboard accepts the data of a write whose AW precedes a read's response, so it cannot
  see a write that overtakes an older read of its line (``war_hazard`` checks that case
  itself).
* The scoreboard adds an exclusive write's bytes to the model at its B: a read that returned
  them before the B would be reported as wrong data (not seen in the runs).
* Some formal checkers guard a property by a setting that the proofs keep unchanged (refresh
  enabled since reset; read-queue reservations not changed while an entry is held).
* Performance window (``doc/testplan.rst``, "Performance targets and their measurement"): a
  busy rank counts as at its postponement limit from the first REF after the warm-up that
  follows its previous REF by less than 1.5 x tREFI, so a rank whose first REF at the limit
  came after a longer gap (after a REF at the 8-interval bound) is taken one tREFI later than
  it reached the limit (costs warm-up, not the figure; the server-rdimm tests open the window
  about 32,200 cycles, 10.3 x tREFI, after the first data, the server-ddr5 tests about 8,700,
  5.6 x tREFI). The busy ranks are those with column
  commands in the warm-up; a test whose traffic reached a rank only later would not check that
  rank's REFs. The exact REF count (N per busy rank) assumes that no REF of a busy rank comes
  more than tREFI / 8 from its phase; a later one fails the test rather than being counted.
  The starvation figures are the largest waits of every request of the load, the warm-up's
  (in which the busy rank postpones its REFs) included.
* ``cim_block_dep``, row-field case: it changes the row of the n-th ACT after the injection is
  armed and expects a dependent column command to be blocked, but a legal schedule may close
  that ACT's row without a column command (8 to 13 % of the ACTs under ``perf_rw_crc``'s
  traffic), and then nothing is blocked and the test fails. Seeds 1 to 8 at server-rdimm: 2 and
  3 fail on tree ``35a69b1``, 6 and 7 on ``8a7ddf0`` (the lists hold seed 1, which passes on
  both); the scheduler page, "2:1 read/write mix with write CRC".

Checks not run
--------------

* ``ard_cim`` was not synthesized after the monitor's tCCD read and write counters and the
  DDR4 row check's second tWR / tRTP verdict (after an RDA/WRA of the cycle) were added; the
  SAT proof of the parallel ``ard_cim_check`` against the serial form was not run again
  (``doc/units/cim.rst``, "Pipeline and latency").

* The refresh manager (``ard_refresh``, ``ard_refresh_lp``, ``ard_refresh_rank``), the DFI
  sequencer (``ard_dfi_seq*``), ``ard_port_quiesce`` and the top-level wiring changed after the
  synthesis and layout runs named in ``doc/units/synthesis.rst`` and the README: no ``make
  synth``, ``make pnr`` or ``make xcheck`` has run on them (``doc/testplan.rst``, "Runs of the
  PHY update, low-power, quiesce and register mends").
* Coverage: ``make coverage`` has not been run whole on the current tree, so no per-unit table
  of line and branch coverage and no full list of missed functional bins exists; the last
  figure is of the automotive-x8 tests alone on an earlier tree (lines 93.1 %, branches 91.3 %;
  ``doc/testplan.rst``, "Coverage").
* Mutants: ``make mutants`` ran whole on ``b967ad6`` (30 killed, 0 survived, 0 waived); the
  changes merged after that tree (scheduler, arbiter split, monitor state split, DDR5 data path)
  were not run against the table again. The draw has no line in the scrub and error-log units
  or in ``rtl/sched`` (the lines are drawn once, so this is not changed by a new draw).
* Formal proofs run at small sizes (age matrices at N = 4 and 8, N = 16 not finished; the read
  queue at 4 and 8 entries; the scheduler's credits at one rank and 4-, 8- and 16-entry queues;
  the reorder-buffer free list at N = 4 and 8, N = 64 not finished); the server-rdimm sizes are
  checked by the same properties in simulation only. The refresh debt's pull-in floor across
  mode changes is not proved (with free stagger leads the proof reached -34 at 4x, limit -32;
  whether the refresh manager can produce such leads is not analysed).
* Not tested at server-ddr5: ALERT_n, CA parity errors and the recovery at the top level (the
  test PHY raises no ALERT_n; ``unit.cim5_rec`` covers the monitor alone), PHY updates, scrub
  and error-log paths, exclusive access, secure regions.
* ``unit.cim5`` plants single violations only: the priority among several rules violated by
  one command is not checked.
* The DDR5 device model's bench keeps conservative timing of its own, so legal streams at the
  minimum gap of every rule are met only beside the planted violations; it runs traffic on one
  subchannel and plants no ``ILLEGAL`` encoding; a precharge of an idle bank does not restart
  the bank's tRP in the model (the standard's rule was not looked up).
* Fail-safe: not covered by any test after ``tmo_init``, ``tmo_lp`` and ``tmo_quiesce``, with
  FAILSAFE_DRAIN = 0, on a refused release, or with a quiesce request during the fail-safe
  (its drain never ends: the queues keep their halted entries until the soft reset).
* No test drives exclusive accesses or secure-region denials into the fail-safe state; that
  handling rests on reasoning and on two assertions of ``ard_port_wr`` that meet the case in no
  test (``doc/units/port.rst``, "Fail-safe with exclusive accesses and secure regions").
* ``ard_refresh_set_limits`` (driver, REF_LIMIT) is not called by any test (``refresh_limit``
  writes the register itself); the driver's MPR read is run on page 0 only.
* ``refresh_mode``'s traffic phases (8 intervals) are shorter than a rank needs to reach the
  raised postponement limits of 2x / 4x, so there its REF-count check meets only the limit's
  own bound; ``refresh_limit`` checks the busy rank at those limits.
* No test makes the quiesce drain wait on the scrub unit alone (the write-backs of port reads
  are written before the ports report quiet).
* Scheduler bench: an earlier scratch build of its automotive-x8 half with other settings per
  seed (not the suite's seeds) missed the bench's bound in seeds 5, 6 and 8 (every violation a
  write; 195 cycles against 192); not analysed.
* ``verilator -Wall`` is run on the RTL only; the testbench classes still have lint warnings.
* Not synthesized: ``ard_port_regs`` (not in ``SYNTH_UNITS``), the exclusive monitor
  ``ard_arb_excl`` and the region filter ``ard_port_sec`` alone, and at server-ddr5 the top
  level, the channel, ``ard_wrpath`` and ``ard_rdret``; the two-channel top level and the DDR5
  channel are not in any ``make synth`` run.
* ``make gls`` (a top-level test on the synthesized automotive-x8 netlist) has no result: the
  build was quadratic in Verilator's inlining (now ``-fno-inline`` and ``-O0``); the build of
  the hierarchical netlist of ``a797038`` was stopped for host memory after 26 minutes of
  Verilator's own step (it needs more than 6 GB free). The top-level ``make xcheck`` passes on
  ``c343cfa``; on ``a797038`` it was not completed (host memory); the unit start-from-X benches
  pass on ``a797038``'s synthesized units (``doc/units/synthesis.rst``).
* ``make xcheck`` covers an idle window after reset; counters without reset that are loaded
  before use (for example the MPR read engine's wait counter) were not examined.
