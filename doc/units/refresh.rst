===========================
Refresh and power manager
===========================

``ard_refresh`` (``rtl/refresh``) refreshes every rank with postponement and pull-in, issues
the periodic ZQCS, puts idle ranks in precharge power-down and self-refresh, runs the DFI
low-power handshake and the DRAM clock disable, and runs the controller's quiesce handshake.
It issues its commands through the scheduler's maintenance requester ``MNT_REFRESH``.

Files: ``ard_refresh`` (tick counter, ZQ timer, occupancy, request to the scheduler, tRFC of
the mode), ``ard_refresh_rank`` (one rank: debt, ZQ, idle timer, power state, next command),
``ard_refresh_lp`` (DFI low-power handshake, clock disable), ``ard_refresh_quiesce`` (quiesce
handshake), ``ard_refresh_regs`` (unit registers), ``ard_refresh_regs_pkg`` (addresses,
fields, encodings); ``rtl/port/ard_port_quiesce`` (gating of one AXI port in its own clock
domain).

Interfaces
==========

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - port
     - dir
     - meaning
   * - ``i_cfg``
     - in
     - ``ref_cfg_t`` (REF_CTRL .. REF_IDLE)
   * - ``i_tim``
     - in
     - tREFI, tRFC (1x), tZQCS, tZQCL, tCKSRE, tCKSRX (tXSDLL comes from ``i_cfg``)
   * - ``i_rank_en``
     - in
     - populated ranks (an unpopulated rank counts as idle and in self-refresh and never requests)
   * - ``i_rq_valid``, ``i_rq_addr``
     - in
     - read-queue entries (valid, line address)
   * - ``i_wq_valid``, ``i_wq_addr``
     - in
     - write-queue entries (posted writes until retired)
   * - ``i_port_busy``
     - in
     - per port: a transaction outstanding (controller domain)
   * - ``i_port_quiet``
     - in
     - per port: every AXI channel closed (synchronized)
   * - ``o_port_gate``
     - out
     - quiesce: ports stop taking requests
   * - ``o_mnt_*``, ``i_mnt_ack``
     - both
     - maintenance requester MNT_REFRESH (valid, ``row_cmd_t``, urgent, ack)
   * - ``o_cke``
     - out
     - per rank CKE level (``refresh_cke`` in ``ard_channel``, not applied to the DFI: see "CKE")
   * - ``o_rfc``
     - out
     - tRFC of the programmed refresh mode, to the timing engine
   * - ``o_dfi_lp_*``, ``i_dfi_lp_ack``
     - both
     - DFI low-power control and data request, wakeup, acknowledge
   * - ``o_dfi_dram_clk_disable``
     - out
     - DRAM clock stopped (every rank in self-refresh)
   * - ``i_quiesce_req``, ``o_quiesce_ack``
     - both
     - quiesce handshake (controller clock domain)
   * - ``o_rank_block``
     - out
     - per rank: after SRX, until its REFs and ZQ are issued and tXSDLL has passed (no ACT
       and no column command from the scheduler)
   * - ``o_rank_pd_sr``
     - out
     - per rank: in precharge power-down or self-refresh (registered power state; every bank
       closed). The DFI sequencer asks for no PREA of such a rank before a PHY update
       (``doc/units/safety.rst``, "PHY and controller updates")
   * - ``i_ref_unsure``
     - in
     - per rank, a pulse from the command integrity monitor's recovery: the rank's REF count
       since its last SRX or mode change is uncertain ("Self-refresh in 2x / 4x")
   * - ``i_rec_busy``
     - in
     - the command integrity monitor's recovery runs (its halt): no mode-change hold begins
       ("Mode change at run time")
   * - ``o_fault_tmo_lp``
     - out
     - pulse: no dfi_lp_ack within the programmed time, or dfi_lp_ack still high the
       programmed time after the request fell
   * - ``o_fault_tmo_quiesce``
     - out
     - pulse: quiesce not reached within the programmed time
   * - register stream, ``i_ureg_addr``
     - both
     - unit registers 0x600-0x65C (``doc/registers.rst``)

Refresh
=======

* **Ticks.** One counter per rank in nCK, decremented by 4 per cycle and reloaded with the
  remainder kept, gives the rank a tick every tREFI of the mode (tREFI, tREFI/2 in 2x,
  tREFI/4 in 4x fine-granularity refresh, halved again with REF_CTRL.temp_2x). The counters
  start at ``i_dram_ready`` with (r + 1) / NR of an interval, so the refreshes of different
  ranks are a quarter (two ranks: half) of the interval apart. REF_CTRL.ref_en = 0 stops the
  REF requests only: the counters keep running and the debt keeps counting the intervals
  (up to 9, one beyond the postponement limit), because the DRAM's refresh need does not
  stop; enabled again, the rank pays what it owes (urgent REFs). A counter that restarted at
  ``ref_en`` gave its rank a tick a stagger after the restart, which could be a second tick
  inside one refresh interval of the DRAM: an idle rank at 8 pulled in then pulled in a
  ninth (the ``refresh`` test at server-rdimm, whose REF counter check turns refresh off for
  400 cycles and on again: rank 0's stagger is a quarter interval, and the ninth REF came
  780 cycles after the re-enable). A change to a
  shorter interval clamps the counters to it at once. A rank's counter stands still in
  self-refresh: the part of the interval before SRE is kept after SRX. (A counter shared by
  the ranks would drop every tick that fell in a self-refresh: a rank would keep or lose a
  whole interval depending on where its self-refresh fell, and repeated short self-refreshes
  would drift its count without bound against the time it really spent outside
  self-refresh, towards too many REFs or too few.)
* **Debt.** Per rank a signed count in REFs of the mode: +1 per tick, -1 per REF issued
  (extra REFs after SRX excepted), kept within the limits of the mode: DDR4 allows 8 REFs of
  1x postponed and 8 pulled in, 16 of 2x and 32 of 4x (the same 8 x tREFI of refresh time;
  JEDEC DDR4 SDRAM standard, "Refresh Command" and "Fine Granularity Refresh Mode"). 7 bits,
  -40..+60 (a conversion at a mode change may stand up to 3 beyond the pull-in limit until
  the next ticks; +60 is the saturation while refresh is disabled). A second count holds the
  ticks since the last REF (6 bits).
* **Limits.** 1x: REF_CTRL[7:4] postponed, REF_CTRL[11:8] pulled in (at most 8); 2x and 4x:
  REF_LIMIT (reset 16 / 16 and 32 / 32, the standard's maxima; larger values act as the
  maxima). The limit in force is the applied mode's.
* **When a REF is asked for.** Urgent when the debt reaches the postponement limit of the
  mode or 8, 16 or 32 ticks of the mode have passed since the last REF (DDR4 allows at most
  9 x tREFI, 17 x tREFI/2 or 33 x tREFI/4 between two REFs, also when pulled-in REFs are used
  up). The REF of that interval bound is not asked for with the debt at the standard's pull-in
  limit of the mode: the debt rises with every tick since the last REF, so at the limit a REF
  came within the last few intervals, and only the rounding up of the interval count at a
  mode change can make the count say otherwise (the refresh-debt proof found a pull-in beyond
  the limit through that REF after repeated mode changes without a REF). Otherwise only once
  the rank has had no queue entries for REF_IDLE cycles (256 by default): postponed REFs are
  paid and up to the pull-in limit are pulled in. A busy rank therefore postpones
  up to the limit, and a sparse request stream (gaps below REF_IDLE) does not meet a
  pulled-in REF (each REF needs the rank's banks closed and holds the rank for tRFC).
* **Urgent request.** ``o_mnt_urgent``: the scheduler closes the rank's banks (drain PREA),
  and issues no ACT and no column command to the rank until the REF is issued.
* **Non-urgent requests** wait until the rank's own tRFC (or tZQ) since its last REF (ZQ) has
  passed (per-rank busy counter), so that a chain of pulled-in REFs on one rank does not hold
  the single maintenance requester while the other ranks wait. The scheduler still blocks
  ACTs to the rank while its request is selected.
* **Fine granularity.** The 2x and 4x modes take tRFC2 / tRFC4 from REF_RFC; ``ard_channel``
  hands the mode's tRFC (``o_rfc``) to the timing engine in place of TIM_RFC, so the timing
  engine's rank busy time after a REF is the mode's. The devices' MR3 must be programmed to
  the same mode (initialization sequence, or the run-time procedure below); the postponement
  and pull-in limits are the mode's (above).
* **Mode change at run time** (JEDEC DDR4 standard, "Fine Granularity Refresh Mode",
  changing the refresh rate: new tREFI and tRFC apply from the change, and before the mode
  is changed again the REF count since the last change must be even in 2x, a multiple of
  four in 4x). The unit keeps an applied mode apart from REF_CTRL.fgr_mode. A REF_CTRL mode
  other than the applied one (REF_STATUS[13] mode_pend) makes every rank leave power-down or
  self-refresh (unless software or a quiesce holds it there), enter neither, pay its
  postponed REFs and complete its REF count of the applied mode to a multiple of 2 (2x) or 4
  (4x), beyond the pull-in limit if needed (at most 3 REFs of 4x, within the standard's 32);
  no REF is pulled in meanwhile; at the pull-in limit of the mode the aligning REF waits for
  the next tick (at most 3 intervals of 4x). An aligning REF also serves a pending software
  REF (REF_CMD[3:0]); a software REF still pending once the count is aligned and nothing is
  owed is issued as outside a change (at the pull-in limit it waits for the next tick), and the
  count is completed again, so that a pending software REF adds at most one interval of the
  mode to the alignment (2x at its pull-in limit with an even count: two intervals of 2x). A
  rank is not ready while its software REF is pending. A rank whose count of the 2x / 4x mode is
  uncertain after an alert recovery (``i_ref_unsure``, "Self-refresh in 2x / 4x") cannot be
  aligned by REFs: the DRAM's count is the rank's or one more. Such a rank first restarts its
  count: a REF if none came since its last SRX, then SRE, and at once SRX (the pending change
  wakes it; the timing engine keeps tCKESR), followed by the 2 (4) extra REFs of the mode, its
  postponed REFs, the ZQ and tXSDLL (the rank block), and only then the alignment above. The
  extra REFs complete the DRAM's count if it was not a multiple at the entry and are regular
  REFs of the new count if it was, so the count since the SRX is the DRAM's in either case
  (DDR4 standard, "Fine Granularity Refresh Mode", self-refresh entry and exit: the count
  that asks for the extra REFs runs from the last SRX or the MRS that set the mode; its
  "Changing Refresh Rate" counts from the last mode change, and this unit takes the SRX with
  its extra REFs as the restart of that count as well, the reading that the device model and
  the command integrity monitor share). A rank is not ready while its count is uncertain.
  Once every rank is so, the monitor's recovery is idle and more than 255 cycles (the longest
  alert window of CIM_ALERT_WIN) have passed since each rank's last REF (from its acknowledge
  or its cycle on the DFI, the later of the two), the hold begins (REF_STATUS[14]
  mode_hold): the ranks issue no REF until software has written the devices' MR3 (run-time
  MRS on every rank) and REF_CMD[16] mode_done. The wait for the alert window means that a
  recovery that starts in the hold (a parity error on one of the MR3 writes, say) has no REF in
  its window and re-issues none: the REF count at the MR3 writes, the MR3 that the recovery
  re-issues included, is the same whether or not the DRAM executed the commands of the window
  (DDR4 standard, "Command/Address Parity"), and no REF reaches the DFI in the hold (assertion
  ``a_hold_no_ref``). A recovery before the hold whose window holds a REF makes the count
  uncertain while the rank is not yet ready, and the rank restarts it as above. A recovery in
  the hold that lost history entries of its window still raises the uncertain-count pulse for
  every rank; the rank takes it as uncertain until the mode is applied, which clears it (no
  REF of the rank lies in that window). A rank counts as ready only if neither the
  request it holds nor the one it loads in the same cycle is a REF (otherwise the hold would
  start with a REF requested in the old mode's terms, acknowledged inside the hold). The new
  mode is applied in the cycle of mode_done, every rank and its interval counter at once:

  - A tick of the old mode in that cycle (the registered one and the counter's own) is
    counted in the old mode first.
  - The debt and the interval count are converted in the rank's own intervals, that is
    with the stagger lead added (below): to a finer mode times 2 or 4, plus the intervals
    of the new mode that have already elapsed in the current interval of the old one (the
    counter's remainder against one to three intervals of the new mode), and the counter
    runs on to the next boundary of the new mode, keeping its phase; to a coarser mode the
    debt is rounded down and the remainder (one to three intervals of the old mode owed but
    not counted) brings the counter's next tick forward by as many intervals of the old
    mode, so that no part of an interval is dropped or counted twice in either direction.
    The interval count is rounded up to a coarser mode (the interval bound is never missed).
  - Stagger lead. The intervals of rank r start (NR - 1 - r) / NR of an interval of the mode
    applied at ``i_dram_ready`` before the DRAM's (the ranks are spread over the interval);
    in 1x that is less than one interval, but in a finer mode it is up to three whole
    intervals (four ranks, 1x to 4x: rank 0's first tick came a quarter interval after
    initialization). The debt leaves those whole intervals out (``stagger_lead`` in
    ``ard_refresh``, 0..3), so that in every mode the rank's count is at most one interval
    ahead of the DRAM's, which keeps the pull-in limit of the mode exact.

  Before the change to 4x of the earlier tree, the rank converted only whole intervals and the
  counter restarted a full interval of the new mode, dropping up to three quarters of a 1x
  interval (``refresh_mode`` at server-rdimm: 1 REF in 8 intervals of 4x with 3 owed at the
  start); that was the unit's error, fixed here. While the change is pending
  the timing engine takes the longer of the two modes' tRFC. Before ``i_dram_ready`` a
  mode is applied at once (initialization programs MR3). ``ard_refresh_set_mode`` in
  ``sw/`` is the procedure. The hold lasts the MRS sequence: at most one tick falls in it
  (the debt was 0 or below when the rank was last ready; a tick in the 256 cycles before the
  hold that raises the debt above 0 asks for the REFs again, and the wait restarts).
* **Self-refresh in 2x / 4x** (JEDEC DDR4 standard, "Fine Granularity Refresh Mode",
  self-refresh entry and exit). Each rank counts its REFs since the last SRX or mode change
  modulo 4. At SRX a count that is not a multiple of 2 (2x) or 4 (4x) asks for 2 (4) extra
  REFs of the mode; they are issued first after the exit, before the postponed REFs and the
  ZQ (the rank block holds the queue commands meanwhile), and are not counted in the debt
  (the standard keeps them out of the average refresh interval). The count is that of the
  acknowledged REFs. An alert recovery of the command integrity monitor re-issues a REF of
  its alert window through its own requester (``MNT_RECOVERY``), and the DRAM may have
  executed the first one as well (DDR4 standard, "Command/Address Parity"): the monitor then
  pulses ``i_ref_unsure`` for the rank (``doc/units/cim.rst``, "Refresh around
  self-refresh"), and until the count restarts (SRX, mode change) it is uncertain. An SRX in
  that time is followed by the 2 (4) extra REFs, as for a count that is not a multiple: if
  the DRAM did not need them, they are REFs of the mode that the debt does not count, which
  leaves the DRAM that much further ahead than the debt says (``doc/known_issues.rst``). A
  mode change restarts an uncertain count by such an SRX before it aligns the count ("Mode
  change at run time").
* **One REF between SRX and the next SRE** (JEDEC DDR4 standard, "Self-Refresh Operation":
  the device needs at least one REF after an exit before it is put back into self-refresh).
  A rank that would enter self-refresh (idle timer, software request or quiesce) with no REF
  since its last SRX requests one first (as a pulled-in REF, when the pull-in limit allows).
* **Software REF** (REF_CMD[3:0]) is one more REF of the rank, counted in the debt; it waits
  while 8 are pulled in.

Refresh debt and the DDR4 rules
-------------------------------

The JEDEC DDR4 SDRAM standard (section "Refresh Command") allows at most 8 REF commands
postponed at any time, at most 8 issued in advance (pulled in), and at most 9 x tREFI between
two surrounding REFs however many were pulled in before; in self-refresh the count of
postponed and pulled-in REFs does not change, and the postponed REFs before entry and after
exit together never exceed 8. Across a self-refresh only that count applies; the 9 x tREFI
bound is between REFs with no self-refresh between them (the unit's interval count since the
last REF restarts at the SRX). The regular REF of the interval in progress may come anywhere
inside it: it is neither postponed nor pulled in. Refresh intervals start when the DRAM is
initialized (section "Power-up and Initialization"): nothing is due during initialization.

The unit counts its debt from its own ticks (one per interval of the rank, the first one an
interval fraction after ``i_dram_ready``): a REF issued after the interval's
tick pays it, so the debt -8 is the regular REF plus 8 pulled in, and +8 is 8 postponed.

Decision on the disagreement between the unit, the device model and the refresh test (the
model flagged 9 pulled in where the unit held -8 and the test expected 8 pulled in within one
tREFI): the unit and the test follow the standard, the device model did not, and the model
is what changed. A count of whole elapsed intervals less the REFs issued calls the regular
REF of the interval in progress a pulled-in one, so its pull-in bound is one lower than the
standard's; and intervals counted from the model's first decoded cycle include the
initialization, when nothing is due. The model now counts from the end of initialization
(the ZQCL of the power-up sequence, or the start with init_skip), counts whole intervals of
the mode in force (tREFI, /2, /4, halved again above 85 degrees C), and flags more than 8
postponed, more than 8 pulled in beyond the regular REF of the interval in progress, and
more than 9 intervals of the mode between two REFs outside self-refresh. The test's
expectation (8 or more REFs within one tREFI on an idle rank: the regular one and 8 pulled
in) stays. With these definitions the unit's range -8..+8 and the model's agree for any phase
between the unit's ticks and the model's intervals: the model sees one interval more or less
only while the unit is between its tick and the model's boundary, never beyond its limits.

Decision on the second disagreement (the model flagged a ninth pulled-in REF on rank 0 of
server-rdimm at the end of the ``refresh`` test, 780 cycles after the test turned refresh on
again): the model is right. Turning REF_CTRL.ref_en off does not stop the DRAM's refresh
intervals, and the unit's interval counters restarted at the re-enable, so rank 0 (stagger a
quarter interval, 780 cycles) got a second tick inside one interval of the DRAM and pulled in
one REF too many. The counters now run from ``i_dram_ready`` on, and the debt keeps counting
while refresh is off. Automotive-x8 (one rank, stagger a whole interval) could not show it.

The 2x and 4x modes use the standard's limits (16 and 32 REF commands of the mode, 8 tREFI
either way, REF_LIMIT). Decision on the ``refresh_mode`` failure at automotive-x8 (2x idle:
4 REFs in 10 intervals after the idle change from 1x): the rank entered 2x 8 REFs of 1x ahead,
16 of 2x, which the standard allows; with the earlier limit of 8 REFs of 2x it stood 8 beyond
its own limit and issued no REF for 8 intervals (legal, but not what the unit is to do in
steady state). With the standard's limit it stands at the limit and issues one REF per
interval, which is the test's expectation (at least 8 REFs in 10 intervals, mean distance
within 2 % of the interval); the expectation is kept. The test's other checks in 2x and 4x
(REF count within L + 1 of the intervals, debt at most L, no gap above L + 1 intervals)
follow the mode's limit L = 8, 16, 32 instead of 8, and its idle phase waits two intervals of
1x instead of two of the mode before it measures (32 REFs of 4x at tRFC4 each take longer than
two intervals of 4x); the device model's interval bound is 8 x N + 1 intervals of the N x mode
(it was 9 in every mode).

ZQ calibration
==============

A cycle counter gives a ZQCS to every rank each REF_ZQ_INTERVAL cycles (REF_CTRL.zq_en);
REF_CMD[11:8] asks for one per rank. After every self-refresh exit the rank issues a ZQCL
(REF_CTRL.zq_srx_long, else ZQCS) after its postponed REFs.

Power-down and self-refresh
===========================

Per rank an idle counter counts the cycles without queue entries. The occupancy is an OR
over the read and write queues' valid entries of the rank, registered; a posted write counts
until the write queue retires it (after its data left), a read until its data returned.

* **Precharge power-down**: PDE after REF_PD_IDLE idle cycles (0: off), once the idle REFs
  (pull-in) are done; the scheduler precharges open banks first. In power-down the postponed
  REFs wait. Exit (PDX) on a queue entry, an urgent REF, a ZQ, a software request or a
  self-refresh entry; the timing engine keeps tCKE, tXP and tRFC.
* **Self-refresh**: SRE after REF_SR_IDLE idle cycles (0: off; not while a quiesce closes or
  holds the ranks closed, as for the power-down entry), on REF_PWR_CTRL.sr_req, or at the end
  of a quiesce with REF_CTRL.quiesce_sr (a rank in power-down leaves it first).
  The debt and the interval count stand still in self-refresh, so the postponed REFs before
  entry and after exit stay within 8 together; after SRX the postponed REFs are paid first,
  then the ZQ. Exit on a queue entry (an entry by the idle timer), or when the software or
  quiesce request is withdrawn (requests to the rank wait meanwhile). tXS before the first
  command is kept by the timing engine.
* **tXSDLL** (REF_XSDLL, reset 1024 nCK: tDLLK of DDR4-3200, JEDEC DDR4 standard, DDR4-3200
  timing table). At SRX the rank loads a counter with REF_XSDLL in cycles (rounded up) and
  holds ``o_rank_block`` until it has run out, besides until its ZQ: no ACT and therefore no
  RD or WR reaches the rank before tXSDLL after its SRX, whatever the ZQ after exit (ZQCL or
  ZQCS) and its time. The counter starts at the SRX's acknowledge; the SRX reaches the bus
  through the same command pipeline as the later ACT, and a RD or WR follows its ACT by tRCD,
  so the distance on the bus is at least tXSDLL. Writes are held as well as reads: DDR4
  writes use the synchronous ODT, which needs the DLL (the standard lets only commands that
  do not need a locked DLL come between tXS and tXSDLL).
* **CKE.** The DFI command stage moves CKE on the phase of PDE/SRE/PDX/SRX; ``o_cke`` is low
  from the cycle after the entry until the exit is requested (shown in REF_STATUS).
  ``ard_channel`` does not apply it to the DFI: CKE follows the command monitor's final
  commands and the initialization sequencer's level, so that a PDE or SRE that the monitor
  blocked does not reach the DRAM (``doc/units/cim.rst``, "Recovery").

Maintenance enables
===================

``ard_channel`` drives the scheduler's per-requester enable ``i_mnt_en`` (``ard_sched`` passes
it to ``ard_sched_mnt``). A requester that is not enabled is not selected; a selection of it
already in the maintenance stage's output register (its command or its drain PREA) is not
offered to the row slot either. Its held request waits unchanged (the held-request protocol
is kept: valid and command stay until the acknowledge, which comes only once enabled).

* **DFI sequencer holding** (``halt_seq``: initialization list, PHY update from its request
  to the drop of the request, controller update): only ``MNT_DFI_SEQ`` (its MRS, ZQCL and
  the update's PREA). No REF, ZQCS, PDE, PDX, SRE or SRX goes out while the PHY owns the bus.
* **Alert recovery** (``halt_cim``): only ``MNT_RECOVERY``. Until ALERT_n rises the DRAM may
  ignore commands, and the recovery replays the REF and MRS of its window itself; a REF of the
  refresh manager in the middle of the recovery would be outside the replay history. The
  sequencer's requests also wait, except while the sequencer itself holds (then it has
  precedence, and the recovery waits for the update to end: the two cannot block each other).
* **Fatal**: the fault collector's halt (FAULT_CTRL.halt) stops queue commands only; every
  requester stays enabled, so the DRAM keeps being refreshed. A recovery that ends in its
  fatal state keeps ``halt_cim``: the refresh manager is enabled again once ``o_fault_fatal``
  is set (the alert limit and the ALERT_n timeout are fatal sources), and a recovery that
  hangs without a fatal fault is caught by the refresh-overdue watchdog.

A disabled refresh manager keeps counting ticks: an urgent REF held back by a PHY update
that lasts past the rank's next tick would be a ninth postponed REF. Software that allows
PHY updates longer than the margin left by REF_CTRL's postponement limit programs a lower
limit (7 for updates up to one tREFI).

Rank block after a self-refresh exit
====================================

After SRX the rank first receives its extra REFs (2x / 4x), its postponed REFs and then its ZQ
(ZQCL with the reset setting); until that ZQ is acknowledged and REF_XSDLL has passed since
the SRX, ``o_rank_block`` holds the rank, and the scheduler (``i_rank_block``) gives it no ACT
and no column command. The refresh manager has one request register for all ranks, so when
several ranks leave self-refresh together the REFs and ZQ of one rank can wait behind
another's: without the block, queue commands reached such a rank before its ZQ. The tXSDLL
counter makes the block independent of the ZQ's time: with ZQCS after exit
(``zq_srx_long`` = 0) tXS + tZQCS (576 + 128 nCK at the reset values) is shorter than tXSDLL,
and the block then ends with the counter.

DFI low-power handshake and clock disable
=========================================

When every populated rank is in power-down or self-refresh and none wants to wake, both in
the ranks' state and on the DFI: self-refresh on every rank with REF_CTRL.sr_clk_dis waits
tCKSRE and raises ``dfi_dram_clk_disable``; then, if REF_CTRL enables it for the state (lp_pd_en, lp_sr_en),
``dfi_lp_ctrl_req`` and ``dfi_lp_data_req`` rise with ``dfi_lp_wakeup`` from REF_LP (the
self-refresh value when every rank self-refreshes, else the power-down value). A wake-up
need withdraws the request, also before the ack; the exit waits until ``dfi_lp_ack`` is low,
starts the clock, waits tCKSRX and only then lets the ranks issue PDX / SRX. The acknowledge
counts as low only from the second cycle after the withdrawal on: a PHY may raise it in the
cycle of the withdrawal (answering the request it saw the cycle before) or one cycle later
through an input register, and the unit registers the pin. A new request
rises only once the acknowledge of the last one has fallen.

The state on the DFI is a copy per rank kept from the PDE, PDX, SRE and SRX that pass the
command integrity monitor (``ard_channel`` brings the monitor's final row command, in which a
blocked command is not valid). A rank's own state changes at the acknowledge of its entry,
cycles before the monitor sees the command; an entry that the monitor blocks is re-issued by
its recovery only after the drain and PREA steps (``doc/units/cim.rst``, "Recovery"). The
copy holds the handshake and the clock stop off until the entry has reached the DFI, so
tCKSRE counts from the SRE on the DFI, the DRAM clock stops only with every rank in
self-refresh there, and the recovery's re-issue of the entry goes out with the request and
``dfi_lp_ack`` low. An exit lowers the rank's state when it is requested, before it reaches
the DFI, so the handshake ends before any exit goes out. At server-ddr5 the refresh manager
issues no power-down or self-refresh entry, and the handshake does not start.

Timeout. REF_LP[31:16] is the one low-power acknowledge timeout of the block (0: no check);
it bounds both edges of the acknowledge.
the supervisor's address 0xA1C, which held an unused copy (TMO_LP), is reserved. The limit
sits with the unit because the unit must withdraw the request in the cycle it expires. The
request timer starts when the request rises; no ack after REF_LP[31:16] cycles withdraws the
request (one cycle later), sets REF_FAULT[0] and pulses ``refresh_fault_tmo_lp``, which is
fault source 21 ``tmo_lp`` of the fault collector (reset severity fatal, programmable in
FAULT_SEV1; FAULT_SRC_STATUS, FAULT_STATUS, ``o_fault_*`` and IRQ_FAULT as for every source,
about three cycles after the expiry). The ranks stay in low power without the handshake, and no
new request is raised, until a wake-up need ends the low-power period; the next period starts
the handshake again. FAULT_CTRL.halt (off at reset) decides whether a fatal report stops
issue.

Acknowledge drop. After the request falls (a wake-up need) the timer starts again; a
``dfi_lp_ack`` still high REF_LP[31:16] cycles later sets REF_FAULT[2] and pulses the same
fault source 21 ``tmo_lp`` once per withdrawal. The unit keeps waiting in the drop state: a PHY
that still acknowledges may still be in low power, so no CKE rise, no exit and no command
goes out until the acknowledge falls; the fault tells software that the PHY does not answer
(with FAULT_CTRL.halt the queue commands stop as well).

Quiesce
=======

``i_quiesce_req`` (controller clock domain, four-phase with ``o_quiesce_ack``):

1. ``o_port_gate``: each port (``ard_port_quiesce``, which registers the gate in the
   controller domain and takes that flop through ``ard_sync`` into its own clock domain: the
   gate is a decode of the quiesce state, whose bits may change at slightly different times)
   drops ARREADY at once, AWREADY at once unless W beats of a write whose AW is
   not yet taken have been accepted (AXI lets W lead AW; that AW is taken first), and WREADY at
   the next write-burst boundary at which every accepted AW has its WLAST. Every gate falls at
   a transaction boundary. The port answers through ``ard_sync`` once its channels are closed
   and every transaction it accepted has its response (a B per AW, an RLAST per AR, counted at
   the AXI handshakes), so that no response waits in a port FIFO at the acknowledge. A master
   that withholds BREADY or RREADY therefore holds the quiesce in this step.
2. Drain: read and write queues empty (posted writes written and retired), every port idle
   and the scrub unit idle, for 8 cycles in a row (a request taken just before the gate may still cross a port
   FIFO).
3. Close: every rank issues PREA (a rank in power-down or self-refresh is closed), or SRE
   with REF_CTRL.quiesce_sr. Refresh goes on meanwhile. Without quiesce_sr the commands while
   acknowledged are REF (pulled in on the idle ranks, or due; every bank is closed, so no drain
   PREA precedes it) and the periodic ZQCS, the PDX of a rank left in power-down that needs
   one of them, self-refresh entry and exit by REF_PWR_CTRL.sr_req (with the REFs and the ZQ
   that they need), what software asks for (REF_CMD, MRS_CMD, the MPR read of
   MPR_CMD), the PREA of every populated rank before a PHY update whose type UPD_CTRL
   precharges, and the PREA of an ALERT_n recovery with the REF, MRS and ZQ that it re-issues;
   no PDE and no queue command. With quiesce_sr, none. The scrub unit inserts no patrol read
   while the ports are gated, and its busy output (write-backs scheduled or in the arbiter, a
   running fill) counts as a busy port in step 2, so scheduled demand and patrol write-backs
   are written before the acknowledge (``doc/units/scrub.rst``, "Quiesce").
4. ``o_quiesce_ack`` high; with quiesce_sr only once every rank is in self-refresh on the DFI
   as well (the copy of "DFI low-power handshake and clock disable"), so an SRE of the close
   that the command integrity monitor blocks holds the ack until its recovery has re-issued
   it. Release (request low, also before the ack): the ranks may leave self-refresh, the ports
   reopen, the ack falls when every port has resumed.

Not reaching the ack within REF_QUIESCE_TMO cycles of the request (steps 1 to 3) sets
REF_FAULT[1] and pulses ``refresh_fault_tmo_quiesce`` once per request: fault source 22
``tmo_quiesce`` of the collector (reset severity fatal). The sequence keeps waiting; the
acknowledge rises when the drain finishes, and a release ends it at any time.

Registers
=========

Settings: REF_CTRL, REF_ZQ_INTERVAL, REF_PD_IDLE, REF_SR_IDLE, REF_RFC, REF_LP,
REF_QUIESCE_TMO, REF_IDLE, REF_XSDLL (configuration registers). Unit registers 0x600-0x65C: state of the quiesce
and low-power handshakes, per-rank power state, requested command, debt, intervals since the
last REF, pending ZQ and software REF, idle counter, REF count, busy counter, self-refresh
entries, the tick counter, the ZQ timer, the handshake timers, REF_CMD and REF_PWR_CTRL
(``doc/registers.rst``).

Interplay with other units
==========================

* The ALERT_n recovery re-issues the REF and MRS commands of an alert window itself; this
  unit counted them when they were first acknowledged.
* The initialization sequencer uses ``MNT_DFI_SEQ`` and drives CKE low during power-up (ANDed
  with the DFI command stage's command state); while it holds, the refresh manager's requests
  wait (maintenance enables above).
* The command integrity monitor keeps its own copy of the timing registers; in 2x / 4x mode it
  needs tRFC2 / tRFC4 from REF_RFC as well.

Verification
============

``ref_replay_srx`` and ``ref_replay_cim`` (both configurations, ``doc/testplan.rst``,
"Command/address errors"): the extra REFs after the SRX that follows a recovery which re-issued
a REF of its alert window ("Self-refresh in 2x / 4x"). ``ref_replay_mode`` (both
configurations, 2x and 4x): the change to 1x after a recovery that re-issued a REF of every
rank; the REF count at each rank's MR3 is a multiple of the mode in the device model's case of
the window (the device executed the REF and its re-issue) and in the other one.

``dv/tests/ard_test_refresh.svh`` (both configurations): random traffic on rank 0 with the
other ranks idle (REF count of every rank within 9 of the elapsed intervals, a postponed REF
on the busy rank), full traffic on every rank with 8 postponed and 8 pulled in (REF counts,
the debt read from the state registers postponed and never beyond 8, no gap above
9 x tREFI), 8 pulled-in REFs on each idle rank within one interval, idle power-down with the DFI low-power handshake and exit by traffic, self-refresh
on the idle timer with the DRAM clock disabled and the handshake acknowledged, exit by
traffic with a ZQ after every exit, software ZQCS, and the unit's REF counters against the
REFs decoded from the DFI. The device model checks tRFC, tXP, tXS, tCKE, tCKESR, the
power-down entry rules and the 9 x tREFI refresh bound; the scoreboard checks every read.

Low-power and quiesce handshakes (both configurations; ``dv/tests/ard_test_lp_base.svh`` holds
the common observers and checks; ``tb_top`` drives ``i_quiesce_req`` from the test):

* ``lp``: handshake on in power-down and self-refresh with random REF_LP wakeup values; the
  DFI agent acknowledges 1..40 cycles after each request and holds the acknowledge 0..12 cycles
  after the request falls. Rounds of scoreboard-checked random traffic (partial writes
  included) over every rank, each followed by an idle period in power-down, in self-refresh
  (DRAM clock disabled in every other such round) or with a late acknowledge (a read withdraws
  the request unanswered). A read while acknowledged must withdraw the request within 100
  cycles. The device model checks the DFI low-power rules of ``doc/testplan.rst`` (request
  only in power-down or self-refresh and with the acknowledge low, wakeup of the state, no
  command, data enable or CKE change while acknowledged) besides every DRAM timing; no fault.
* ``lp_tmo``: the agent withholds the acknowledge; a random REF_LP[31:16] = T. The request must
  fall, and fault source 21 reach ``o_fault_*``, T to T + 8 cycles after it rose, with the
  reset severity (fatal) and then with UE programmed; FAULT_SRC_STATUS, FAULT_STATUS,
  REF_FAULT[0], IRQ_STATUS and ``o_irq`` are checked, no new request in the same low-power
  period, traffic afterwards, W1C clears all. T = 0 raises nothing; an acknowledge within T
  raises nothing. Last, the agent acknowledges and then never drops ``dfi_lp_ack``
  (``lp_ack_stuck``): a read withdraws the request, fault source 21 (fatal) follows T to
  T + 8 cycles after the request fell with REF_FAULT = 4; no command reaches the bus and the
  ranks stay in power-down while the acknowledge stays high (the device model checks the
  commands and CKE too); once the agent drops it the read and more traffic run.
* ``quiesce``: continuous random traffic on every port (reads, full and partial writes, AW
  delayed behind its W beats on every other port, BREADY and RREADY backpressure), seven rounds
  with and without quiesce_sr and one released before the acknowledge. At the acknowledge every
  accepted AW has its B and all its W beats, every AR its RLAST, no burst is open; while it is
  high no AXI request is taken, no data enable and no command but REF and ZQCS (none with
  quiesce_sr, every rank then in self-refresh; without it every bank closed in the model);
  the release drops the acknowledge and traffic resumes; no fault.
* ``quiesce_tmo``: a random port withholds BREADY or RREADY; with a random REF_QUIESCE_TMO the
  quiesce never reaches the acknowledge, fault source 22 (fatal) is reported within 8 cycles
  after the limit, once per request; when the port takes its responses the acknowledge rises
  and the release resumes traffic.
* ``lp_ack_race``: handshake in power-down (REF_PD_IDLE 20); the agent acknowledges 70 cycles
  after the request and drops the acknowledge 10 cycles after the request falls. A first round
  measures the acknowledge delay and the read-to-withdrawal latency; 28 rounds then time a read
  so that its wake-up withdraws the request around the cycle of the acknowledge (submit time
  swept over -3..+3 cycles of the estimate). No CKE rise and no command while ``dfi_lp_ack`` is
  high (the test's monitor and the device model), reads answered, no fault; at least one round
  must withdraw the request in the cycle in which the acknowledge rises.
* ``quiesce_idle``: REF_SR_IDLE random 300..600, quiesce_sr off, four rounds with REF_PD_IDLE 0
  (the request right after the traffic: ranks closed by PREA) and 30 (the request once every
  rank is in power-down), the request held 3,000 cycles after the acknowledge. While
  acknowledged: no self-refresh entry and no power-down entry or exit (device model), no
  command but REF and ZQCS, no data enable, no AXI request taken; traffic afterwards; no fault.
* ``quiesce_skew``: the gate's crossing into the ports. Every port keeps reads pending; 48
  quiesce rounds with short holds. ``tb_top`` makes every change of the quiesce state register
  in more than one bit pass through the codes in between, one bit at a time in a random order,
  each for a third of a port clock period after the controller clock edge (unequal clock-to-Q
  delays of the register's flops); a port clock edge inside such a window samples what that
  code drives into the crossing. No AR taken from 12 controller cycles after the request until
  its release, none while acknowledged, at least 20 port clock edges inside skew windows, reads
  answered, no fault. At RTL it shows a gate that is a decode of the state register reaching the
  synchronizer; it cannot show glitches of the synthesized gates or skew of other registers.

Run (seed 1), branch runs: ``lp_tmo``, ``quiesce`` and ``quiesce_tmo`` passed at server-rdimm
and ``lp`` failed there on tXSDLL after several ranks left self-refresh together (fixed since by
the rank block above); in the server-rdimm ``quiesce`` run, W data led its AW under a quiesce
request on three of the four ports. CI run of the integrated tree (``bash .ci/run``): ``lp``,
``lp_tmo``, ``quiesce``, ``quiesce_tmo``, ``refresh_fgr`` (2x, 4x, temperature),
``refresh_pwr`` and ``refresh_sr_rmw`` pass on both configurations, ``refresh`` passes at
automotive-x8 and fails at server-rdimm (the device model flags more than 8 refreshes pulled in
on rank 0 after the self-refresh phases; a known issue, not yet analysed).

``dv/tests/ard_test_refresh_fgr.svh`` (+FGR=2, +FGR=4, +TEMP2X=1, both configurations):
the mode set by the mode change (hold, MR3 on every rank, mode_done) before the first
interval ends; the device model takes its mode from MR3 (tRFC2 / tRFC4 after every REF, the
debt and the 8 x N + 1 interval bound in intervals of the N x mode, tREFI halved above 85
degrees C, the REF count at a mode change, the extra REFs after SRX before any ACT, a REF
between SRX and SRE); REF_LIMIT at 8 REFs of the mode (below the standard's 16 / 32, so that
the traffic phase reaches the limit); traffic on every rank (REF counts, postponement seen,
never beyond 8, a command sooner
than tRFC1 after a REF in 2x / 4x, none sooner than the mode's tRFC), then idle: 8 pulled
in, and a mean REF distance equal to the mode's interval within 1 %; six software
self-refresh periods requested while rank 0's REF count of the mode is odd: in 2x / 4x the
model must have asked for the extra REFs at least once, and after every exit only REFs come
before the ZQ; the REF counters against the DFI.

``dv/tests/ard_test_refresh_mode.svh`` (both configurations): 1x -> 2x -> 4x -> 1x under
random traffic, then 2x, 4x and 1x again while idle, each by the procedure above
(REF_STATUS[14] within 4 intervals, no REF between the hold and mode_done, mode_pend low
after it); the device model in the mode of each rank's MR3 checks every REF's tRFC, the debt
and the REF count at each MR3 change; per mode (limits at reset: L = 8, 16, 32 REFs of 1x,
2x, 4x) the REF counts within L + 1 of the intervals and the REFs owed at the change (from
the device model's debt), the debt of the state registers within L after the first
interval, no gap above L + 1 intervals and, idle (measured from two intervals of 1x after
the change), the mean REF distance within 2 % of the mode's interval; the monitor flags
nothing.

``dv/tests/ard_test_refresh_pwr.svh`` (both configurations): random traffic in bursts with
random idle gaps, power-down and self-refresh on their idle timers and the DFI low-power
handshake on (every rank enters and leaves both; after every SRX the postponed REFs, then a
ZQ, before any other command); software self-refresh with the DRAM clock disabled (entry of
every rank, traffic submitted meanwhile waits, no command and the debt still for three
intervals, exit with the postponed REFs and the ZQ first, written lines read back); two
software self-refresh periods with ZQCS after exit and a random REF_XSDLL of 1100 to 1600
nCK (the device model's tXSDLL set to the same value): no rank's first RD or WR comes sooner
than REF_XSDLL after its SRX (tXS + tZQCS alone would allow 704 nCK).

``dv/tests/ard_test_refresh_sr_rmw.svh`` (both configurations), the corner case
"self-refresh requested with refresh postponed to its limit and a read-modify-write half
done", forced: REF_IDLE at its maximum and traffic until rank 0's debt reaches 8; a PHY
update whose hold covers the rank's next tick (debt 8, urgent REF held back); inside it a
partial write (RMW read queued, nothing issued) and the software request; then the RMW read,
its merged write and only then SRE; the debt still in self-refresh; after SRX exactly the
postponed REFs, then the ZQ; the line read back against the C++ model's merge.

Runs of this tree (seed 1, ``python3 dv/run_tests.py --jobs 2 --only ...`` through the shared
slot tool, on a loaded host). automotive-x8, final tree: ``refresh``, ``refresh_fgr`` (+FGR=2,
+FGR=4, +TEMP2X=1), ``refresh_limit`` (+FGR=2: rank 0 at 15 postponed after 29,316 cycles,
device model 30 to 32 quarters at the limit, -32 to -30 idle; +FGR=4: 31 to 32 postponed,
model 31 to 32, idle -32 to -31), ``refresh_mode``, ``refresh_pwr`` and ``refresh_sr_rmw``
passed; so did ``lp``, ``lp_tmo``, ``quiesce``, ``quiesce_tmo``, ``quiesce_scrub``,
``failsafe_wdog_refresh``, the five ``seq_*`` tests and ``smoke`` (``rand_timing`` seed 2
fails on its listed tWR issue, unchanged). server-rdimm, on the same RTL with the earlier
versions of two tests: ``refresh``, ``refresh_fgr`` (all three), ``refresh_mode`` (every rank's
REF count, debt and mean distance met in every mode; holds of 572 cycles), ``refresh_pwr`` and
``refresh_sr_rmw`` passed; ``refresh_limit`` failed in both modes on the test's expectation
for the idle ranks while rank 0 was busy: with REF_IDLE at its maximum the idle ranks may not
pull in either (REF_IDLE is the idle time before any non-urgent REF of any rank), so they
postponed to the limit like rank 0 (+31 of 32); its phase (2), every rank at 32 pulled in
and the device model at -32 to -31 quarters (the stagger lead of ranks 0 to 2 left out),
passed. The test now sets REF_IDLE to 2000 cycles in that phase, and ``refresh_fgr`` programs
REF_LIMIT to 8 (its 2x traffic phase had met no REF under the raised limits at automotive-x8,
so its tRFC1 check found no REF followed by a command). server-rdimm, final tree (commit
``2e9f883``'s tests, build of 1978 s): all nine refresh tests passed: ``refresh``,
``refresh_fgr`` (three), ``refresh_pwr``, ``refresh_sr_rmw``, ``refresh_mode`` (286 s) and
``refresh_limit`` +FGR=2 (rank 0 at 15 postponed, device model 28 to 30 quarters; the idle
ranks at -16, model down to -34 quarters, the regular REF2 and 16 pulled in) and +FGR=4
(rank 0 at 31, model 31 to 32; idle ranks at -32, model -32 to -31). On the same build
``lp``, ``lp_tmo``, ``quiesce``, ``quiesce_tmo``, ``quiesce_scrub``, ``failsafe_wdog_refresh``,
``wdog_refresh``, the five ``seq_*`` tests, ``rand_timing`` seeds 1 and 5 and ``smoke`` seeds 1
and 2 passed at server-rdimm, and ``wdog_refresh`` at automotive-x8. The device-model unit
test (``unit.ddr4_model``, three seeds) passed with the 2x limit case (the regular REF2 and 16
pulled in legal, 17 intervals of 2x without a REF legal, past them flagged once per rank).
``make formal``, ``make lint`` and ``make elab`` passed.

Runs of the earlier tree (seed 1, ``python3 dv/run_tests.py --only ...`` on a loaded host):
``refresh`` at server-rdimm passed (1175 s) with the interval-counter fix, the failure of the
earlier tree reproduced before it (the ninth pulled-in REF 780 cycles after the final
re-enable). At automotive-x8, on the RTL before that fix (which changes nothing for one rank
without a ``ref_en`` toggle under check), ``lp_tmo`` (with the acknowledge held: fault 128
cycles after the request fell, T = 125), ``refresh``, ``refresh_fgr`` +TEMP2X=1,
``refresh_pwr`` (first RD/WR 1184 nCK after SRX with REF_XSDLL 1151) and ``refresh_sr_rmw``
passed. On this RTL, ``refresh_fgr`` +FGR=2 and +FGR=4 passed at automotive-x8 once the
test counted the REFs pulled in before the mode change in REFs of the new mode (the device
model asked for the extra REFs after all six exits and flagged nothing). ``refresh_mode`` at
automotive-x8 ran, before that test correction, through 1x -> 2x -> 4x -> 1x under traffic
and into the idle changes (each hold about 200 cycles, no device-model error, the count
checks of 2x, 4x and 1x met; its first check failed on the same counting error), and stopped
14,000 cycles after the idle change to 2x on the unit's own steady-debt assertion: the rank,
8 REFs of 1x ahead at the change (16 of 2x), had its 9-interval REF at a debt of -8 and went
to -9, which the standard allows in 2x (16 ahead) and the device model accepted. The
assertion now leaves out the REF of the 9-interval bound; the corrected test and assertion
were not run again. The device-model unit test (``unit.ddr4_model``,
three seeds) passed with its new planted cases. ``lint`` (Verilator -Wall, slang, Verible)
and ``elab`` pass on both configurations. The CI run of the integrated tree (``58f1ce0``,
``bash .ci/run`` on a clean clone) ran every refresh, low-power and quiesce test on both
configurations: all passed but ``refresh_mode`` (both configurations) and server-rdimm
``refresh_fgr`` +FGR=4, which stopped before the first reset on a picker check of the read
queue's age order (fixed in ``ard_queue_age2``; the run passes alone on the fixed tree).
``refresh_mode`` runs through its changes without a device-model error and fails its own
REF-count check after a change (automotive-x8, 2x idle: rank 0, 4 REFs in 10 intervals;
server-rdimm, 4x: rank 3, 1 REF in 8 intervals with 3 owed at the start); whether the count or
the rank's rate after the debt conversion is wrong is not analysed (README, "Known issues").

``dv/tests/ard_test_refresh_limit.svh`` (+FGR=2, +FGR=4, both configurations): the limits of
the 2x and 4x modes at the standard's maxima. REF_LIMIT written one above them (17 / 33, read
back), the mode set by the run-time change after initialization (so at server-rdimm the
ranks' stagger spans up to three intervals of 4x). (1) REF_IDLE at 2000 cycles and continuous
traffic on rank 0 only: its debt reaches L - 1 (L = 16, 32) within 20 x tREFI (from L pulled
in, 16 x tREFI at one tick per interval) and stays at L - 1 or L for
3 x tREFI, never above L, with one REF per interval of the mode and no gap above two
intervals; the device model's debt of rank 0 (sampled every cycle) reaches the limit (at least
8 x tREFI less one interval of the mode) and never passes it; the idle ranks stand at L pulled
in (state register -L, the device model at least 8 x tREFI less one interval ahead). (2) Idle
with REF_IDLE 256: every rank at -L within 2 x tREFI and there for 2 x tREFI, the device
model's debt at the pull-in limit and no flag. The scoreboard checks every read; the monitor
flags nothing.

Formal: ``dv/formal/ard_refresh_rank.sby`` proves the rank's pull-in limit of the mode, no REF
in the mode hold or at the apply, and the urgent REF at the postponement limit, with every
input free but the handshake and mode-change rules of ``ard_refresh`` (``doc/testplan.rst``,
"Formal proofs"); the same checker (``ard_refresh_rank_props``) is bound into every rank in
every simulation.

Not tested at the top level: a mode change while a rank is held in self-refresh or during a
quiesce, a mode change with a held tick at the postponement limit, the 4x extra REFs
together with postponed REFs after the same exit, and a run-time change of REF_CTRL.temp_2x
(the counters clamp to the shorter interval and the stagger lead is not recomputed: at
server-rdimm rank 0's count can then lead the DRAM's by up to two intervals, one beyond what
the pull-in limit allows for).

Synthesis
=========

See ``doc/units/synthesis.rst``.
