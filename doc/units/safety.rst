==============================================
DFI sequencer and safety supervisor
==============================================

``rtl/safety``: ``ard_dfi_seq`` (with ``ard_dfi_seq_regs``, ``ard_dfi_seq_list``,
``ard_dfi_seq_mnt``, ``ard_dfi_seq_upd`` and ``ard_dfi_seq_mpr``), ``ard_safety`` (with
``ard_safety_tmo`` and ``ard_safety_failsafe``), and the per-port transaction watchdog ``rtl/port/ard_port_wdog``. Registers
in ``doc/registers.rst`` ("Fault collector, DFI sequencer and watchdogs"), addresses in
``rtl/safety/ard_safety_regs_pkg.sv``.

Sequencer structure (``ard_dfi_seq`` instantiates the five and forms INIT_STATUS, the halt and
the refresh hold):

=====================  =========================================================================
module                 function
=====================  =========================================================================
``ard_dfi_seq_regs``   INIT_STEP list, MRS_CMD, MPR_CMD, UPD_CTRL, CTRLUPD_INTERVAL; the
                       INIT_CTRL command pulses; the read multiplexer
``ard_dfi_seq_list``   the step engine: PHY handshake after reset, fetch and execution of the
                       16 steps, RESET_n and CKE levels, waits, per-rank command steps, skip,
                       restart, done
``ard_dfi_seq_mnt``    the maintenance request path (requester ``MNT_DFI_SEQ``): one registered
                       request at a time, list first, then the PHY update's PREA, the MPR read's
                       MRS, the software MRS; mrs_busy / mrs_ack
``ard_dfi_seq_upd``    PHY and controller update handshakes (below)
``ard_dfi_seq_mpr``    the MPR read (below)
=====================  =========================================================================

Initialization
==============

Order after a controller reset:

1. **PHY initialization handshake.** ``dfi_init_start`` is high from reset until
   ``dfi_init_complete`` is seen (the DFI specification's initialization order: the PHY owns the
   DFI, the controller drives deselect on every phase and issues nothing). RESET_n and CKE are
   low. TMO_INIT times the handshake (fault ``tmo_init``).
2. **The list.** The 16 INIT_STEP registers run from step 0, one step after the other (one fetch
   cycle per step). Operations: RESET_LOW (RESET_n and CKE low), RESET_HIGH, CKE_LOW/CKE_HIGH
   (rank mask), WAIT (controller cycles or nCK), MRS to MR0..MR6 (rank mask, one MRS per rank
   through the scheduler's maintenance port MNT_DFI_SEQ; tMRD and tMOD are the timing engine's),
   RCW (RDIMM control word: an MRS to MR7, BG0 = BA1 = BA0 = 1, with DA12..DA0 on A12..A0; the
   RCD decodes it and does not forward it), ZQCL (tZQinit by the timing engine), DFI_HS (training
   handoff: ``dfi_init_start`` until ``dfi_init_complete``, optionally after seeing it low first).
   The list ends at END or after step 15.
3. **Done.** INIT_STATUS.done, IRQ_INIT_DONE (one pulse). Until done, queue issue is held:
   ``o_halt`` goes to the scheduler's ``i_halt`` (the arbiter keeps accepting requests into the
   queues; nothing is issued from them), so traffic waits in the queues and the ports.

The reset values of the list are the DDR4 power-up sequence with the test plan's DDR4-3200
mode registers; the long waits (200 us, 500 us) are in registers.

Start and skip (product behaviour). The list starts by itself after reset (step 2 above). The
registers that hold it reset with the controller, so software that needs other values writes
them and then INIT_CTRL.start: a running list then restarts from step 0 at its next step
boundary, and a WAIT in progress ends at once (the default list is in its 200 us RESET_n-low
wait for the first 80,000 cycles, so programming and starting takes no extra time). The
running list fetches each step when it reaches it, so a step written before its fetch runs in
that list (one written during the PHY handshake, for example); a list written while the default
list waits in step 1 (INIT_STATUS[7:4] = 1), with the start written within that wait, does not
run before INIT_CTRL.start.
DFI_CTRL.init_skip = 1 (the DRAM was initialized outside the controller, for example by the PHY)
ends the list at its next step boundary, again ending a WAIT at once: RESET_n goes high, CKE high
on every populated rank, INIT_STATUS.skipped and done are set and traffic is released. For a
DRAM initialized outside the controller, init_skip is written before dfi_init_complete, and the
PHY, which owns the DFI until then, must not pass the controller's dfi_reset_n, low from reset
through the handshake, to the DRAM; the list then ends at its first fetch and dfi_reset_n rises
4 cycles after dfi_init_complete rises. The test bench's common setup writes init_skip = 1
(``dv/tests/ard_test_base.svh``); the bring-up test (``ard_test_init``) writes a short list
and start instead. A command step (MRS, RCW, ZQCL) and DFI_HS always complete before a skip or
restart takes effect. With init_skip still set, start ends the list again at once.

Run-time MRS. After done, INIT_CTRL.mrs issues MRS_CMD (mode register 0..7, 7 being the RDIMM
control word) to one rank through the maintenance port; the scheduler closes the rank's banks
first (drain PREA). INIT_STATUS.mrs_busy / mrs_ack report it.

MPR read (``ard_dfi_seq_mpr``, JEDEC DDR4 SDRAM standard, multipurpose register, serial read
format). INIT_CTRL.mpr reads MPR location MPR_CMD[21:20] of rank MPR_CMD[25:24]:

1. The start waits for the list to be done, no software MRS pending and no PHY or controller
   update in progress; while it is busy no new update starts (a PHY request waits, bounded by
   the read's length, well inside TMO_PHYUPD_RESP).
2. Queue issue is held (``o_halt``); at the safe point of the update engine (no column command
   for the drain time) no data-path burst is in flight.
3. MR3 = MPR_CMD[17:0] with A2 = 1 goes through the maintenance port; the scheduler closes the
   rank's banks first (drain PREA, tRP), as for any MRS.
4. After tMOD (counted here: the RD does not pass the timing engine; tRFC again after a REF of
   the rank) one RD with BG = 0, BA = the location, column 0 goes to the DFI command stage. It
   joins the column slot in ``ard_channel`` in front of the command integrity monitor, in a cycle
   in which the scheduler has no command in either slot, so that the monitor checks it like
   every other command: its MPR mode, entered with the first MRS, makes the RD legal with every
   bank closed (``doc/units/cim.rst``, "MPR mode"); a RD that the monitor blocks returns no
   data (MPR_DATA[9]). The DFI command stage makes the read data enable and CA parity as for
   any RD.
5. The four read-data phases are captured here: MPR_DATA[7:0] is DQ0's eight UIs (bit 7 = UI0,
   the MPR bit order), [8] is set if any data or check pin differs from DQ0 (serial format: every
   pin carries the same UIs), [9] if no valid came within 96 cycles.
6. MR3 = MPR_CMD[17:0] with A2 = 0 ends the mode; MPR_DATA.valid and INIT_STATUS.mpr_done are
   set. tMOD after it is the timing engine's, as for any MRS.

How the read return path tells the MPR data apart: it never sees it. From the RD request to
the end of the capture ``ard_channel`` masks ``dfi_rddata_valid`` to the read return path
(``o_mpr_rd_window``); no data-path read can return in that window, because queue issue is held
and the safe point was reached before the first MRS. So the MPR data is neither decoded as a
codeword nor counted as an extra valid. While the rank is in MPR mode (first MRS acknowledged
to the last MRS acknowledged) the refresh manager's maintenance requests are held in
``ard_channel`` (``o_refresh_hold``): the standard allows only MRS, RD, RDA, WR, WRA, REF and
deselects in MPR mode, and a REF would only delay the read.

PHY and controller updates
==========================

``ard_dfi_seq_upd``. On ``dfi_phyupd_req`` (after done) issue is held, the sequencer waits until
no column command has been issued for the drain time (max(trddata_en + tphy_rdlat,
tphy_wrlat) + 12 phases, in cycles, plus 3), so no burst is in flight, precharges every
populated rank first when UPD_CTRL selects it for the request's type, raises
``dfi_phyupd_ack`` and holds issue until the request drops. A rank that the refresh manager
holds in precharge power-down or self-refresh (its ``o_rank_pd_sr``, taken when the precharge
starts, after the drain) gets no PREA: its banks are closed, the scheduler issues it no command
but its exit, and the exit waits for the refresh manager, whose requests are held during the
update. A controller update is requested every CTRLUPD_INTERVAL cycles (0: none) and after each
SRX seen on the row commands (UPD_CTRL[4]); it waits for the same idle point, holds
``dfi_ctrlupd_req`` until the acknowledge (or the supervisor's TMO_CTRLUPD), withdraws it and
resumes when the acknowledge has dropped.
The acknowledge counts as low only from the second cycle after the withdrawal on: at the
timeout a PHY may raise it in the cycle of the withdrawal or one cycle later, and the sequencer
registers the pin.
The two never overlap. Queue issue is held by ``i_halt``; the other maintenance
requesters are held by the scheduler's maintenance enables, which ``ard_channel`` drives from
``halt_seq`` (only ``MNT_DFI_SEQ`` is enabled while it is high; ``doc/units/refresh.rst``,
"Maintenance enables"); the refresh manager's enable also falls with ``o_refresh_hold`` (MPR
mode, and an update from the start of its drain to its end), so no REF, ZQ or power-down
command of the refresh manager can reach the DFI while an update is acknowledged; a held
request keeps valid and waits for its acknowledge as usual.

Safety supervisor
=================

``ard_safety_tmo`` watches the DFI pins and the scheduler's outputs, independently of the
sequencer's state: ``dfi_init_start`` without ``dfi_init_complete`` (TMO_INIT), a fall of
``dfi_init_complete`` while ``dfi_init_start`` is low (see below), ``dfi_ctrlupd_req`` without
acknowledge (TMO_CTRLUPD), ``dfi_phyupd_req`` without acknowledge
(TMO_PHYUPD_RESP) and a PHY update held past the limit of its type (TMO_PHYUPD0..3, both
``tmo_phyupd``); per rank, cycles without a REF on ``o_row_cmd`` beyond 9 x tREFI plus
WDOG_REFRESH (paused between SRE and SRX, active after done for a populated rank, also with
REF_CTRL.ref_en = 0: the rank loses its data whatever the reason, and software that disables
refresh on purpose writes WDOG_REFRESH = 0) — independent of the refresh manager; cycles with requests pending in a queue or a
port busy, issue not held by the sequencer and no command at all (WDOG_PROGRESS). Each pulses
once when its count reaches the limit; 0 disables it. The low-power and quiesce timeouts come
from the refresh unit and ALERT_n held low from the monitor; a missing or extra read valid
comes from the read return path.

Loss of ``dfi_init_complete``. The DFI lets the PHY drop ``dfi_init_complete`` only in answer
to a new ``dfi_init_start`` from the controller. A fall while ``dfi_init_start`` is low, after
the pin was high (the registered pin high one cycle and low the next), means the PHY has lost
its initialization (a lost lock, for example) and can no longer carry commands or data
reliably: the supervisor pulses ``tmo_init`` (reset severity fatal) at once, three cycles after
the pin falls, whatever TMO_INIT holds (0 included); it does not wait for the pin to stay low.
The fail-safe state (below) stops the controller and answers every transaction; nothing
restarts the training: recovery is software's (block reset, or the soft reset and
initialization of the fail-safe's release).
A loss before the first rise is the initialization timeout's case.

Port watchdogs. ``ard_port_wdog`` in each port keeps a 4-bit age per transaction inside the
controller, with no ID compare: a read's age by its read transaction table index (from its AR
out of the AR FIFO until the table frees the entry, when its last beat leaves the R sequencer;
the port names the index at both events and the report takes the ID from the table), a write's
by its place in AW order (AW out of the AW FIFO until its B enters the B FIFO; the write side
answers in AW order, so the watchdog keeps a ring of MAX_WR_TXN ages and IDs whose head is the
oldest write). One head timer per response FIFO times the responses waiting for their AXI
handshake: the timer restarts at every R or B handshake and
ages while a response waits at the head, so a master that withholds BREADY or RREADY is
reported however few transactions it has open. A read's last beat that waits in the port's
output register after its table entry is freed waits only because the R FIFO is full, so the
R head timer runs meanwhile. The handshakes happen in the port clock domain;
``ard_port_retire`` (one for B, one for R) follows the FIFO's read pointer, which the FIFO's
full flag already synchronizes to the controller domain, and names the waiting head's ID (see
``doc/units/port.rst``, "Response FIFO heads"). The supervisor ticks every WDOG_PORT / 8 cycles;
ages saturate. An age or a head timer reaching 9 reports once, between 1 and 1.125 times the
limit (plus the few cycles of the report's registers) after the point it counts from: a
transaction's age from the transaction's start (a read's AR, a write's AW out of its FIFO)
until its end inside the controller (the read table frees the entry; the write's B enters the
B FIFO); a response waiting for its AXI handshake from the cycle in which it reached the head
of its FIFO as the controller domain sees it (the handshake of the response before it, or its
own entry into an empty FIFO). A write whose B waits for BREADY is therefore timed from its B's
arrival at the head of the B FIFO, not from its AW handshake or its BVALID (BVALID follows the
arrival by the FIFO's pointer synchronization). A transaction whose end is applied in the cycle
does not report. A response behind the FIFO head is not timed alone:
a master that takes at least one response per limit is not reported. The first report is kept
in WDOG_PORT_INFO (port, direction, ID) until FAULT_SRC_STATUS bit 23 is cleared.

Fault collector
===============

Every field of ``fault_src_t`` is a source with a sticky status bit (W1C), an enable and a 2-bit
severity (CE, UE, fatal; reset values in ``doc/registers.rst``). An enabled event sets the
sticky FAULT_STATUS bit of its severity; o_fault_ce/ue/fatal are FAULT_STATUS under
FAULT_ENABLE, registered (two cycles from the source pulse). IRQ_FAULT pulses for every enabled
event. FAULT_TEST sets FAULT_STATUS bits directly (self-test of the outputs and the interrupt).
FAULT_CTRL.halt holds queue issue while the fatal status is set (``halt_fault``); with
FAILSAFE_CTRL.en (reset on) an enabled fatal source event also enters the fail-safe state
below.

Fail-safe
=========

``ard_safety_failsafe`` (inside ``ard_safety``) implements the reaction of the architecture
page, section "Errors and faults", to any fatal fault: issue stops, the DRAM is left in a safe
state, and after a programmed drain time every accepted, unanswered AXI transaction and every
new one is answered SLVERR without DRAM access, until reset or the software
re-initialization below. An SoC master never hangs on the block.

Decisions where the specification was silent:

* **Always on for fatal faults, with a switch.** FAILSAFE_CTRL.en (reset 1) enables the
  fail-safe; any enabled fault source whose FAULT_SEVn severity is fatal (2 or 3) enters it,
  whatever FAULT_CTRL.halt holds. With en = 0 the block behaves as before: a fatal fault only
  reports, and FAULT_CTRL.halt holds queue issue while the fatal status is set (a master then
  waits until software clears it). FAULT_TEST does not enter the fail-safe: it tests the
  outputs and the interrupt only. A fault event while the fail-safe is already in force is
  reported as usual and changes nothing; writing en = 0 then does not leave it (the release
  does).
* **Severity of a missing read valid.** Source 8 ``rd_valid`` resets to UE, not fatal: the read
  is retried (the ALERT_n recovery relies on it for the reads the DRAM ignored) and answered
  SLVERR when the retries run out; with a fatal reset severity every recovered CA parity error
  would have entered the fail-safe.
* **Severity of a DDR5 write of the other subchannel.** Source 28 ``wr_subch`` (server-ddr5
  only: the DDR5 write data stage found the stored line's subchannel bit different from its
  subchannel and did not write the line, doc/units/dpath_ddr5.rst) resets to UE: the line's
  own location keeps its older data and no retry is possible; software that treats this as a
  controller fault can program it fatal.
* **Stop.** In the cycle after the fault event (``o_stop``): the scheduler's ``i_halt`` holds
  queue issue (commands of the queues), the arbiter's port hold keeps every port's line
  request waiting (no new line enters the queues, so no write is posted OKAY after the fault),
  the forward-progress watchdog pauses (issue is held on purpose). The drain time
  (FAILSAFE_DRAIN, reset 1024 cycles, 2.56 us at 400 MHz; 0: none) lets the reads and writes
  already issued finish: DFI read data of issued reads is decoded and delivered (reads
  retried go back to the queue and wait there), write data of issued writes leaves.
* **Safe state of the DRAM.** No command but what the DRAM needs to keep its contents: the
  refresh manager keeps running (REF and its drain PREA, which precharge every bank of a rank
  before its REF; periodic ZQCS), the DFI sequencer still answers PHY updates and runs its
  controller updates, the ALERT_n recovery still precharges and replays its window (which,
  with queue issue held, holds no column command). No ACT, RD or WR from the queues reaches
  the DRAM after the fault. With a recovery that ended in its fatal state (consecutive-alert
  limit, ALERT_n timeout) or a monitor fault the command path is suspect: the REFs still go
  out (the monitor checks them; with blocking on it blocks an illegal one), because stopping
  them loses the contents for certain, while the contents are of no use to software anyway
  until the re-initialization (which resets the DRAM). Self-refresh as the safe state is not
  built: the refresh manager's software self-refresh request is a register of that unit, and
  its quiesce path waits for the queues to drain, which the fail-safe never lets happen (a
  request input of the refresh manager would be needed).
* **Answers (``o_active``, after the drain).** Each port (``ard_port``, ``i_fs``):

  - takes no reorder-buffer fill any more (a late line of the back end can never reach a slot
    that meanwhile holds another transaction);
  - decodes every new AR and AW as SLVERR without DRAM access, the path of the DECERR and
    protocol-error transactions (same-ID order kept like any other);
  - marks every reorder slot that is allocated and still waits for its line as full with an
    error (``ard_port_rob``): the R sequencer answers it SLVERR on every beat, with zero data
    (the slot's RAM was never written for it), in the same-ID order and without interleaving
    as always; the read being split allocates its remaining slots without line requests, and
    they are answered the same way;
  - answers the write being assembled SLVERR at its last W beat (its remaining beats are taken
    and dropped), and the write whose last line waits in the request register SLVERR at once;
  - keeps a line request already registered frozen towards the arbiter (its port hold grants
    nothing), so that the arbiter's request-stability rules hold; the back end's soft reset
    drops it (``i_fs_clr``).

  Per-transaction rule: every line carries its own answer. A read line that came back
  correctly before the fail-safe (clean or corrected, or forwarded) is answered OKAY with its
  data; a line the fail-safe completes is answered SLVERR on each of its beats; so a
  transaction with any SLVERR line answers SLVERR on those beats and OKAY on the others (AXI
  allows a response per beat; beats already sent before the fault cannot be taken back, so a
  whole-transaction rule could not be kept for a stream that had started). A write answered
  SLVERR may have some of its lines in the write queue, never issued. Writes posted OKAY before
  the fault may never reach the DRAM: the DRAM's contents are undefined to software after the
  fail-safe. Transactions decoded before the fail-safe as DECERR or SLVERR (unmapped,
  protocol or parity error) keep their answer.
* **Count.** FAILSAFE_COUNT counts the transactions answered by the fail-safe: a read whose
  stream carried a fail-safe line or that was decoded in the fail-safe (at its last beat), a
  write whose B the fail-safe gave. It is cleared at the entry and saturates.
* **Status.** FAILSAFE: state (0 off, 1 drain, 2 active), soft reset in progress, soft reset
  done since the entry, ports idle (no AXI transaction outstanding on any port), last release
  refused, the cause (the lowest fatal source index of the entry cycle) with its valid bit, and
  the number of entries since reset. FAILSAFE_TIME: the controller cycle count (from reset,
  32 bits, wrapping) at the fault. IRQ_FAILSAFE (IRQ_STATUS bit 19) pulses when the fail-safe
  answers start (end of the drain).

Release: a reset of the block, or the software re-initialization (``ard_failsafe_reinit`` in
``sw/ard_driver.c``):

1. Software stops every master of the block and waits for FAILSAFE.ports_idle (every accepted
   transaction has its answer; the ports keep answering SLVERR meanwhile, so this cannot hang).
2. It clears DFI_CTRL.init_skip (so that the restarted sequencer holds RESET_n low) and writes
   FAILSAFE_CMD.soft_reset: the back end is held in reset for 512 cycles (``o_soft_rst``,
   ``be_rst_n`` in ``ard_ddrc``): arbiter, read and write queues, scheduler, timing engine,
   refresh manager, command monitor and recovery, DFI command stage (RESET_n and CKE low),
   write path, read return path, scrub unit and DFI sequencer. Their state and their unit
   registers go to reset values; the DRAM is held in reset from then on. The ports (their
   frozen requests dropped), the register file (the configuration), the error log (its records
   and the device marks) and the supervisor (fault status, watchdog settings, the fail-safe)
   keep their state. 512 cycles cover tRFC, tZQinit and tMOD after the last command. Accepted
   only in the active state.
3. Software writes the configuration registers that the monitor copies (timing, DFI,
   scheduler and refresh settings) again with their values: the monitor's parity-protected copy
   was reset to the reset values. Diagnostic injection (INJ_CTRL) must be off.
4. It runs the initialization list (RESET_n low, CKE, the mode registers, ZQCL, the training
   handoff; the DRAM is brought up from reset) and waits for INIT_STATUS.done. The refresh
   manager starts with it, as after power-up.
5. It clears FAULT_SRC_STATUS, FAULT_STATUS and IRQ_FAILSAFE, then writes FAILSAFE_CMD.release.
   The release is taken only in the active state with a soft reset done since the entry, none
   in progress, the ports idle and the list done; otherwise it is refused (FAILSAFE.refused)
   and the fail-safe stays. The watchdog and timeout settings that caused the fault are
   software's to correct before the release; a fatal fault after it enters the fail-safe again.

Every unit is consistent afterwards: everything that held state about DRAM traffic was reset
together, the ports hold no transaction (step 1) and no request (step 2), and the DRAM was
reset and initialized by the list. The memory holds no defined data: software writes (or
ECC-initializes) it before reading.

Channels (server-ddr5)
======================

With more than one channel (``cfg_t.NUM_CH``, the two subchannels of server-ddr5;
``doc/units/channel.rst``) the sequencer and the supervisor take one interface per channel.
With one channel (both DDR4 configurations) every per-channel array has one element and the
behaviour is the one described above, cycle for cycle.

Sequencer (``ard_dfi_seq``):

* One initialization handshake (``dfi_init_start`` / ``dfi_init_complete``) and one list, one
  RESET_n level for the whole RDIMM.
* One maintenance port per channel (``o_mnt_valid[c]``, ``o_mnt_cmd[c]``, ``o_mnt_urgent[c]``,
  ``i_mnt_ack[c]``), each with its own ``ard_dfi_seq_mnt``. A command step of the list is asked
  of every channel for the same rank; the list takes the rank as done when every channel has
  acknowledged it (``list_acked_r`` records the channels that have; a channel that has answered
  asks nothing more for that rank), so the step ends when all have acknowledged all its ranks.
* A software MRS (INIT_CTRL.mrs) goes to the channels of MRS_CMD[29:28] (0: both; the field
  is not stored with one channel) and is taken only when no channel has a software MRS in
  progress. INIT_STATUS.mrs_busy is any channel's, mrs_ack is set when every channel of the
  last accepted MRS has acknowledged it.
* One update engine (``ard_dfi_seq_upd``) per channel on that channel's ``dfi_phyupd_*`` and
  ``dfi_ctrlupd_*``, its column commands (drain) and its SRX; its PREA requests go through its
  channel's maintenance port. Its hold reaches that channel only (``o_halt[c]``,
  ``o_refresh_hold[c]``): the other subchannel keeps serving during an update. INIT_STATUS
  phyupd / ctrlupd are the OR over the channels. The supervisor's TMO_CTRLUPD pulse (one fault
  source for both channels) withdraws the controller update of every channel.
* Software MRS, MPR read and the list hold every channel's updates (the enable of each update
  engine) as before.
* The MPR read is DDR4's: it runs on channel 0 (the only channel of a DDR4 configuration). At
  DDR5 INIT_CTRL.mpr starts nothing and sets INIT_STATUS[20] (mpr_refused) until the next
  INIT_CTRL.mpr; MRR is not in this release.
* At DDR5 (``cfg_t.PROTO``) a rank command names bank 0 of its rank (the global bank index of
  ``rank_gb`` across the rank, bank-group and bank fields), and every mode-register command is
  an MRS whose row carries the MRW fields (row[7:0] OP, row[15:8] MRA, row[16] CW), which the
  DDR5 DFI command stage sends as MRW (``doc/units/ddr5.rst``): an MRS step takes
  INIT_STEP_ARG[16:0] as that row, an RCW step INIT_STEP_ARG[15:0] with CW set, a software MRS
  MRS_CMD[16:0] (MRS_CMD[20:18], the DDR4 mode register, has no meaning at DDR5, and no MRS is
  refused as an MPR entry). ZQCL, CKE_LOW and CKE_HIGH steps end at once with no effect (DDR5
  has no CKE pin; its ZQ calibration is the ZQCal Start / Latch pair, which the controller does
  not issue in this release). RESET_n steps are as at DDR4.
* The reset value of the list is the DDR4 power-up sequence at every configuration: server-ddr5
  software writes its DDR5 list (or sets DFI_CTRL.init_skip) before INIT_CTRL.start.

Supervisor (``ard_safety``, ``ard_safety_tmo``):

* TMO_CTRLUPD, TMO_PHYUPD_RESP and TMO_PHYUPD0..3 count on each channel's own handshake (one
  counter set per channel, the same limits); ``tmo_ctrlupd`` and ``tmo_phyupd`` are the OR
  over the channels.
* Refresh-overdue watchdog: one counter per rank of each channel, on that channel's row
  commands; the rank of a command is ``gb_rank`` of its bank fields (at DDR5 a REF names bank 0
  of its rank). tREFI is TIM_REFI at DDR4 and D5_TIM_REFI at DDR5 (``ard_ddrc`` gives the
  supervisor the protocol's value). The limit stays 9 x tREFI plus WDOG_REFRESH: the DDR5
  standard allows at most 5 x tREFI between two REFab at the normal rate, so the watchdog is
  looser there than the standard, never tighter.
* Forward progress: the watchdog over all channels (no command on any channel while a request
  is queued in any channel or a port is busy, and no channel held) and, with more than one
  channel, one per channel (no command on a channel while a request is queued in it and it is
  not held), so a subchannel that stops while the other runs is caught. ``wdog_progress`` is
  the OR of them.
* ``ard_ddrc`` ORs every channel's fault sources into ``fault_src`` (``doc/units/channel.rst``).

What was run for the channels: Verilator ``-Wall`` at server-rdimm, automotive-x8 and
server-ddr5 and slang at both DDR4 configurations report nothing in ``rtl/safety``. Two
scratch testbenches in the build folder (not part of the suite) ran the units at
``CFG_SERVER_DDR5_CTRL``: ``ard_dfi_seq`` with stub schedulers acknowledging after random,
per-channel delays ran a list of RESET, WAIT, CKE_HIGH, MRS to every rank, ZQCL, RCW to rank 1
and END: each channel received the same three MRW-form commands (bank fields of rank 0 and
of rank 1 as ``rank_gb``, rows 0x12345, 0x12345 and 0x1ABCD), no ZQCL, CKE stayed low and the
list ended; a software MRS with channel mask 2 reached channel 1 only and one with mask 0
both, with mrs_ack set; a PHY update of channel 1 held channel 1 only and was acknowledged
on channel 1 only; INIT_CTRL.mpr set INIT_STATUS[20] and started nothing. ``ard_safety`` with a
tREFI of 40 nCK: channel 0 refreshing both ranks and channel 1 rank 0 only gave one
refresh-watchdog pulse (channel 1, rank 1); a channel with a queued request and no command
while the other issued gave one forward-progress pulse, none while it was held; a controller
update of channel 1 without acknowledge gave one TMO_CTRLUPD pulse. All checks passed. No
top-level test drives two channels (the server-ddr5 testbench is not in this tree). Not run on this tree: the DDR4 top-level
tests of these units (no simulation slot of the host became free for them in the time of the
change).

Interfaces and interface notes
==============================

* ``ard_channel``: ``i_halt = halt_seq | halt_fault | halt_cim | fs_stop``. ``ard_ddrc``: the
  arbiter's ``i_port_hold`` is the scrub unit's hold or ``fs_stop``; the ports take ``fs_active`` and
  ``fs_soft_rst`` and return their fail-safe answer pulses; ``be_rst_n`` (registered: the
  controller reset or the soft reset) resets the back-end units; IRQ_FAILSAFE is the
  supervisor's; ``ard_dfi_cmd`` takes RESET_n and CKE from the sequencer; the DFI init, ctrlupd and
  phyupd outputs, the fault outputs, IRQ_FAULT and IRQ_INIT_DONE, ``safety_reg_rdata`` and the
  ``fault_src`` assembly are the supervisor's.
* Refresh and power manager: start requesting after ``seq_init_done``; its maintenance
  enable is low while ``o_refresh_hold`` is high (a request keeps valid and waits for its
  acknowledge as usual); ``refresh_fault_tmo_lp`` and ``refresh_fault_tmo_quiesce`` connect to
  ``fault_src``; their limits are REF_LP[31:16] and REF_QUIESCE_TMO (0xA1C, once TMO_LP, is
  reserved).
* PHY update precharge: ``ard_dfi_seq`` takes ``i_rank_pd_sr`` (per channel and rank, the
  refresh manager's ``o_rank_pd_sr`` through ``ard_channel``'s ``o_rank_pd_sr``).
* MPR read: ``ard_dfi_seq`` has ``i_tim``, ``i_row_ref`` / ``i_row_rank`` (REF in the
  scheduler's row slot), the RD request ``o_mpr_rd_valid`` / ``o_mpr_rd_cmd`` with
  ``i_mpr_rd_ack`` (taken in the DFI command stage's column slot), ``i_dfi_rddata`` /
  ``i_dfi_rddata_valid``, ``o_refresh_hold`` (hold the refresh manager's requests: MPR mode,
  and from the start of a PHY or controller update to its end) and
  ``o_mpr_rd_window`` (mask ``dfi_rddata_valid`` to the read return path). ``ard_safety`` no
  longer takes the refresh configuration.
* ``ard_port`` has a tick input and three report outputs (``i_wdog_tick``, ``o_wdog_fire``,
  ``o_wdog_fire_wr``, ``o_wdog_fire_id``).

Diagnostic coverage and device marking
======================================

What the read path corrects, detects or lets escape depends on the device marks in force
(doc/units/scrub.rst, "Margin policy"). It follows from the code (doc/units/ecc.rst): a
shortened Reed-Solomon code over GF(2^8) with 8 check symbols, minimum distance 9; with *e*
erasures (the symbols of the marked devices, 4 per x4 mark, 8 for the x8 mark) the decoder
corrects *t* further symbol errors with 2t + e <= 8, that is up to t_c = (8 - e) / 2 (rounded
down). Bounded-distance decoding at that radius leaves no pattern beyond it detected for
certain: the code with its erasures removed has distance 9 - e = 2 t_c + 1 (e even), so a
pattern of t_c + 1 or more symbols may lie within t_c of another codeword. On top of the code,
the correction policy answers OKAY only when every located error lies in one device (or, with
marks, in the marked devices plus one more); located errors in two devices are UE, located
errors in the four folded address symbols are ADDR (retried, then SLVERR), the complemented
address is POISON. "Escape" below means an answer OKAY with wrong data.

For a pattern beyond the radius whose syndromes are spread evenly (a model, not a guarantee
for a particular fault), the chance of an escape is the share of syndrome values that the
policy accepts as CE: at server-rdimm without a mark 18 devices x (patterns of 1 to 4 symbols
in one device) / 256^8 = 4.2 x 10^-9; at automotive-x8 without a mark 5 x (1 to 4 symbols in
one x8 device) / 256^8 = 8.0 x 10^-8; at server-rdimm with one mark the 4 syndromes left after
the erasures accept the erasure-only solution or 1 or 2 symbols in one of the 17 other devices,
(1 + 17 x (4 x 255 + 6 x 255^2)) / 256^4 = 1.5 x 10^-3; with no margin every syndrome value is
accepted (share 1).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - state (erasures, t_c)
     - corrected (OKAY, correct data)
     - detected for certain (SLVERR after the retries)
     - can escape
   * - no mark, both configurations (e = 0, t_c = 4)
     - any error of up to 4 symbols in one device: a whole x4 device at server-rdimm, up to 4
       pins of one x8 device at automotive-x8
     - up to 4 symbols in two or more devices (UE); a read of another line whose address
       differs in up to 4 address bytes (every wrong-line read: ADDR); a poisoned line
       (POISON, no retry)
     - 5 or more symbols: two x4 devices, a whole x8 device (8 symbols), an address error
       together with data errors of more than 4 symbols in all; escape share about 4.2 x 10^-9
       (server-rdimm) and 8.0 x 10^-8 (automotive-x8)
   * - one x4 mark, server-rdimm only (e = 4, t_c = 2)
     - anything in the marked device plus up to 2 symbols in one other device
     - up to 2 symbols in two unmarked devices (UE); a wrong-line read whose address differs
       in 1 or 2 address bytes (ADDR), which covers every single CA-pin error on a RD
     - 3 or more symbols outside the mark: a second failing device, a wrong-line read
       differing in 3 or 4 address bytes, a poisoned line (4 address bytes; answered UE or,
       rarely, OKAY); escape share about 1.5 x 10^-3
   * - no margin: two x4 marks, or the x8 mark (e = 8, t_c = 0)
     - anything confined to the marked devices
     - nothing: no check symbol is left for detection
     - every error outside the marked devices, every wrong-line read (the address folding no
       longer detects anything) and every poisoned line: all are solved into the marked
       positions and answered OKAY with wrong data
   
The decoder unit test (``unit.ecc_dec``, vectors from ``dv/model/gen_dec_vectors.py`` with the
galois package) checks every in-policy vector for exact correction and counts, beyond the
policy, the vectors the decoder solves into a wrong codeword (class CE, ADDR or POISON with
positions other than the injected ones; it prints them as ``MISCORRECTIONS``). The test passes
only when the decoder's output equals every vector's expected result, so its counts are those
of the committed vector files (``dv/tests/cases/dec_*.txt``, counted with the test's rule):

=========================  =====================================  ======================
state                      beyond-capacity vectors                escapes (OKAY, wrong)
=========================  =====================================  ======================
server-rdimm, no mark      120 (80 random 5..9 symbols, 40 two    0 (all UE)
                           or more devices)
server-rdimm, one mark     60 (40 beyond 2 errors, 20 poisoned    0 (all UE)
                           lines read with the mark)
server-rdimm, no margin    80 (errors outside the two marks)      80
automotive-x8, no mark     120 (80 random, 40 two devices)        0 (all UE)
automotive-x8, no margin   100 (80 errors outside the mark, 20    100
                           poisoned lines read with the mark)
=========================  =====================================  ======================

Run on this tree (``python3 dv/run_tests.py --build build --jobs 1 --only unit.ecc``, which
runs ``unit.ecc`` and ``unit.ecc_dec`` with seeds 1, 5 and 29; all pass), seed 1 printed, per
line check (the random, latency and throughput phases check some vectors more than once):
server-rdimm 108 miscorrections in 319 beyond-capacity checks, all 108 of them among the 108
checks with 8 erasures (0 in the 211 others); automotive-x8 150 in 295, all 150 among the 150
checks with 8 erasures (0 in the 145 others).

The zero counts with margin agree with the escape shares above (about 10^-8 and 10^-3 per
pattern: none expected in 120 or 60 vectors); with no margin every such vector escapes.

The no-margin state is therefore entered only with software's enable (DEV_MARK_CTRL[0]); it is
reported while in force (DEV_MARK_MARGIN[0]) and on entry (IRQ_DEGRADED, the fault source
``dev_degraded`` at its class in FAULT_SEV1, reset UE). Threshold marking stops at the last
mark that leaves margin: at server-rdimm the first mark; at automotive-x8 no automatic mark at
all, so a dying x8 device stays in the "no mark" row (its lines, 8 symbols, are answered
SLVERR after the retries, or escape with the share above) until software decides to mark it.

Limits of this build
====================

* MPR reads: page 0..3 and any format are requested as programmed, but only the serial format
  is captured meaningfully (MPR_DATA holds DQ0); a rank in power-down when the read starts
  waits for the refresh manager's exit like a software MRS; the periodic ZQCS and power-down
  entry wait only through the held refresh requests. An ALERT_n recovery of the command
  monitor during an MPR read waits with its PREA and replay for the read's end
  (``MNT_RECOVERY`` is disabled while the sequencer holds issue); the read goes on and reports
  a RD that the DRAM ignored as missing data (MPR_DATA[9]); see ``doc/units/cim.rst``, "MPR
  mode" (not tested).
* MPR mode entered through MRS_CMD (a software MRS to MR3 with A2 = 1) is not supported: the
  sequencer holds neither queue issue nor the refresh manager for it, and the command monitor
  flags (with blocking on: blocks) the queue commands to that rank that follow. INIT_CTRL.mpr
  is the MPR access of this build.
* RDIMM address mirroring and B-side inversion are left to the RCD; the list issues one MRS per
  rank with the same value.
* The port watchdog keeps its own write IDs (server-rdimm: a ring of 32 x 16 bits per port):
  the write side has no transaction table (it decodes one AW at a time and its B queue holds an
  ID only from the B push on), so the report's ID for a write comes from the watchdog's ring.
  Reads take their ID from the read table.
* Without the refresh manager no REF is issued, so the refresh watchdog fires (fatal) about
  60,800 cycles after done with the reset values; tests that run longer see ``wdog_refresh`` in
  FAULT_SRC_STATUS. This is the watchdog doing its job, not a false report.

What was run
============

* The port watchdog with ages by read table index and a ring of write ages (``rtl/`` as in
  ``f3ea78b``, seed 1 unless named, ``dv/run_tests.py --only <test>``): at automotive-x8
  ``wdog_port``, ``wdog_port_time``, ``failsafe_wdog_port``, ``smoke``, ``rand_mix``,
  ``bursts``, ``backpressure``, ``reset``; at server-rdimm ``wdog_port``,
  ``failsafe_wdog_port`` and ``smoke`` (seeds 1 and 2): all passed, with the watchdog's
  assertions on. The other tests of the lists were not run on that tree.

* Sequencer split, MPR read through the command monitor and the new tests
  (``python3 dv/run_tests.py --build build --jobs 2 --only <test>``): at automotive-x8 with the
  final RTL ``seq_mrs``, ``seq_mpr_cim``, ``seq_mpr_alert``, ``seq_upd``, ``seq_init_reset``,
  ``init``, ``wdog_init``, ``fault_rdvalid``, ``fault_selftest``, ``cim_recovery``,
  ``cim_block_dep``, ``smoke``, ``rand_mix``, ``wdog_tmo``, ``wdog_progress``,
  ``wdog_refresh`` pass and ``wdog_port`` fails as listed. At server-rdimm with the final RTL: ``seq_mrs``, ``seq_mpr_cim``,
  ``seq_mpr_alert``, ``init``, ``init_rcw``, ``fault_rdvalid``, ``cim_recovery``,
  ``cim_block_dep``, ``smoke`` (seeds 1, 2) pass; before the last monitor change also
  ``seq_upd``, ``seq_init_reset``, ``wdog_init``, ``rank_mix``, ``gear_down``. Not run: the
  rest of the suite, the monitor's unit bench (linted only), a planted fault that makes the
  monitor flag the MPR read against ``seq_mrs``.
  ``make lint`` parts: Verilator -Wall on both configurations, slang on both, the Verible
  format check: clean. ``make elab``'s Yosys check (``syn/elab.tcl``) on both configurations:
  0 problems. Unit synthesis of the split ``ard_dfi_seq`` (``syn/run_unit.sh ard_dfi_seq
  server_rdimm 896cbd0``): 9,343 cells, worst setup slack +1028.2 ps, hold +102.8 ps
  (``doc/units/synthesis.rst``).

* Lint: Verilator -Wall and slang on both configurations, Verible format check of the changed
  files.
* Unit synthesis of ard_safety and ard_dfi_seq at server-rdimm (``doc/units/synthesis.rst``):
  no negative slack at 2500 ps, before the MPR read was added (not run again).
* ``init`` (``dv/tests/ard_test_init.svh``) on both configurations: bring-up through a short
  list (7 MRS and one ZQCL per rank and the training handoff's dfi_init_start seen by the device
  model), scoreboard-checked traffic under controller updates and two PHY updates, the fault
  self-test, an induced port watchdog report, a PHY-update timeout, an induced forward-progress
  report and the fatal halt.
* The sequencer, watchdog and fault tests of ``doc/testplan.rst`` (``seq_mrs``, ``seq_upd``,
  ``seq_init_reset``, ``wdog_tmo``, ``wdog_init``, ``wdog_port``, ``wdog_refresh``,
  ``wdog_progress``, ``fault_rdvalid``, ``fault_selftest``): every one was run on
  automotive-x8 in its final form; on server-rdimm all but ``wdog_tmo``, ``wdog_port`` and
  ``fault_rdvalid`` were run in their final form (those three only in an earlier form, whose
  waits were too short). Failures are in ``dv/tests/known_issues.txt`` with their reasons.
* ``make elab`` (Yosys) on both configurations after the MPR read: clean.
* ``smoke``, ``init``, ``regs``, ``reset``, ``rd_fault``, ``rand_mix`` on both configurations
  with the final RTL: pass.

* With the port watchdog timed to the AXI handshakes, the quiesce drain's scrub term and the
  loss of ``dfi_init_complete`` (seed 1, ``dv/run_tests.py`` on the committed tree): at
  automotive-x8 ``wdog_port`` (now reporting the withheld BREADY), ``wdog_init`` (with the
  loss phase), ``alert_faults``, ``quiesce``, ``quiesce_scrub``, ``smoke``, ``clocks``,
  ``decerr``, ``backpressure``, ``reset``, ``rand_mix`` and ``scrub_demand`` pass; on earlier
  states of the same changes also ``wdog_tmo``, ``wdog_progress``, ``wdog_refresh``,
  ``quiesce_tmo``, ``bursts``, ``scrub_race``, ``scrub_patrol``, ``scrub_init``,
  ``scrub_init_pw`` and ``seq_init_reset`` passed (not run again); at server-rdimm ``wdog_port``, ``wdog_init``, ``quiesce``, ``quiesce_scrub``, ``smoke``, ``reset`` and
  ``backpressure`` pass. ``make elab`` and Verilator -Wall and slang on both configurations
  are clean. ``ard_port`` and ``ard_port_wdog`` were not synthesized again.

Not covered by any test yet: RCW steps in the initialization list, an MPR read racing an
ALERT_n recovery, retries of a missing read valid exhausted (SLVERR).
