============================
ard_sched: command scheduler
============================

``ard_sched`` picks one row command (ACT, PRE, or a maintenance command) and one column command
(RD, RDA, WR, WRA) per controller cycle from the read and write queues, each on its earliest
legal DFI phase. The block specification is the architecture page, section "Command path".

Files
=====

======================  ========================================================================
module                  function
======================  ========================================================================
``ard_sched``           stage 1 per bank (timing answers at distance 2), batching, credits, idle
                        fast path, per-bank stage-2 phases, row/column selection
``ard_sched_pkg``       floors of the commands in flight (``inflight``), gear-down, helpers
``ard_sched_bank``      bank state from the scheduler's own commands, hit history, power-down,
                        four-activate window
``ard_sched_bsum``      per-bank summaries of one queue: pending hit, two hits, starved hit,
                        starved miss (balanced OR trees over the entries' one-hot banks)
``ard_sched_elig``      stage 1 per bank for one queue: eligibility classes, the class bit of
                        the bank's candidates, registered attributes
``ard_sched_cand``      stage 1 per entry for one queue: the bank's candidates (oldest pending
                        hit, oldest pending miss) with their class bit, registered
``ard_sched_pick``      stage 2 per queue: the previous command by relation to each
                        candidate's bank, starvation protection, two picks across the
                        candidates, entry and bank index of the winners
``ard_sched_out``       output register; the commands' row and column address read by entry
                        index from the queues' storage
``ard_sched_mnt``       maintenance selection, drain (PREA), blocks, row-slot candidate
``ard_sched_adm``       admission throttle: pending counts of both queues against a limit
                        derived from ``starve_cap``
``ard_sched_rfw``       refresh windows per rank for the queues' wait counters
``ard_cmd_path_syn``    synthesis wrapper of the joined command path (``ard_sched_out``,
                        ``ard_cim``, ``ard_dfi_cmd``), for timing only; not instantiated
======================  ========================================================================

Pipeline and timing contract
============================

The output register (``o_row_cmd``, ``o_col_cmd``, queue updates, broadcasts, ``o_mnt_ack``)
holds the command *X* of the current cycle. The timing engine's answer of cycle *c* is for a
command in the output register in *c+2* and includes commands up to *c-1*. Two commands are
therefore not in the answer: *X* (in the output register in *c*) and the pick of cycle *c*
(in the output register in *c+1*).

* Stage 1 (cycle *c*, registered at its end), per bank: the four answers (ACT, PRE, RD, WR)
  and per rank the eight rank answers are combined with the constraints of *X* at distance 2
  cycles (``inflight``), then rounded for gear-down. With the bank state, the rank blocks and
  the per-bank summaries of both queues (``ard_sched_bsum``), each bank forms per queue its
  eligibility classes (``ard_sched_elig``): column command for an entry that is not starved or
  one that is; row command (ACT of a closed bank, PRE of an open one) for an entry that is
  neither starved nor in retry, or one that is; with the phase floors, the auto-precharge
  decision and the kind of row command (registered per bank).
* Stage 1, per entry (``ard_sched_cand``): every bank has at most two candidates per queue,
  its oldest pending row hit and its oldest pending miss, found with the queue's same-bank age
  relation (``o_same_older`` of the queue: the age matrix restricted to the entries of one
  bank). The oldest entry of a kind in a bank is the one that has waited longest (entries of
  one bank belong to one rank, whose wait counters pause together), so it is starved whenever
  any entry of its kind in the bank is, and the bank's class bit for it is the starved one
  exactly then (``o_el_hit``, ``o_el_miss`` of ``ard_sched_elig``). Each candidate takes that
  bit through its one-hot bank (held in the queue); this is the only place where an entry reads
  per-bank state. Registered per entry: column candidate, ACT candidate, PRE candidate (the
  kind from the entry's bank-open tag, which the queue keeps from the broadcasts like the
  row-hit tag), and the entry's classes (starved; starved or in retry; urgent). The entry of
  *X*'s column command is not a candidate.
* Stage 2 (cycle *c+1*, ``ard_sched_pick``): *X* is now the previous pick, at distance 1. It
  reaches the candidates only through the relation of each candidate's bank to it (same bank,
  same bank group, same rank, other rank: each entry compares its own bank fields with *X*'s)
  and one answer per relation from the distance-1 floor table (tCCD, rank switch,
  turnarounds, tRRD; same-bank and same-rank masks), the four-activate window of the rank for
  ACTs, and the starvation protection per rank and bank group. Two age pickers per queue grant
  one column and one row candidate: the request vector is narrowed to its highest class
  present (starved, then urgent), then one age pick over the queue's age matrix, so the order
  across banks is starved oldest first, then urgent oldest first, then oldest. The pick yields
  the entry index and its bank index (a 6-bit OR over the one-hot grant, for the row/column
  conflict and the bank's attributes); the winner's phase, auto-precharge and row-command kind
  come from the per-bank stage-2 values by that bank index. The result is registered in the
  output register (cycle *c+2*), without the address.
* Output (cycle *c+2*, ``ard_sched_out``): the row and column address of the command are read
  by the registered entry index from the queue's stored line addresses (which do not change
  while the entry is pending) and join the registered command, bank fields and phase on
  ``o_row_cmd`` / ``o_col_cmd``; ``o_row_open_row`` is the ACT's row read the same way. The
  pick never carries an address through its OR trees. This read lies on the joined command
  path into ``ard_cim`` and ``ard_dfi_cmd``, which ``ard_cmd_path_syn`` times in one run
  (doc/units/synthesis.rst).

The per-bank summaries and the candidates come from the queue view of cycle *c* and are used
in *c+1*: an entry issued by *X* still counts as a pending hit in the summaries, which can only
keep a row open one command longer (no auto-precharge, no PRE for a miss); every decision that
legality depends on (bank open, row hit, the entry of *X*, the current pending bit) is taken
from the current view, the bank state or the masks. The pick of cycle *c* (in the output
register in *c+1*) is still its bank's candidate in stage 2 of *c+1* and is masked there, so a
bank gets no column command in two consecutive cycles; with tCCD_L of 5 nCK or more (8 nCK in
the test plan's set) the same bank group cannot take one anyway at the test plan's timing.

A constraint of T nCK from a command on phase pa, d cycles before the target, allows phase
pb >= T - 4d + pa. The values T - 4d of the short constraints (tCCD_S/L, rank switch, read to
write, write to read, tRRD_S/L, the CRC burst) are computed from the timing registers into a
register each cycle (one cycle behind a register write), clipped to -4..4. Constraints of 12
nCK or more always block at distances 1 and 2 and are applied as masks: no row command to the
bank of an in-flight ACT, PRE or column command, no command of any kind to a bank or rank
behind an in-flight rank-level command, no column command to a bank of an in-flight ACT, PRE or
auto-precharge, no rank-level command to a rank with an in-flight command. The in-flight floors
of the data bus are at least the device model's rules (the rank-switch gap is also applied
between a read and a write of the same rank).

The four-activate window is kept by ``ard_sched_bank`` over the scheduler's own ACTs, the one
in the output register included, so stage 2 reads it directly for an ACT of the next cycle.

The bank state (open or closed, hit history, power-down, four-activate window) is registered
from the commands in the output register, one cycle after the pick, and forwarded: the outputs
of ``ard_sched_bank`` apply *X* to the registered state through a few levels of logic. The
row-hit event (``o_row_hit_event``) is taken from the registered state and follows its column
command by one cycle.

The row-hit and bank-open tags of the queues lag one cycle behind; every bank whose state *X*
changes is blocked for every command in stage 1 by the distance-2 masks, so a stale tag never
decides a command. Write entries are also masked by the current ``i_wq_pending`` (the arbiter's
hold), read entries by the current ``i_rq_pending``.

Wait counters and refresh
-------------------------

``ard_sched_rfw`` keeps per rank the refresh window: from the cycle its REF is in the output
register until tRFC (of the programmed refresh mode, ``tim_ref`` at the top level) has passed,
rounded up to whole cycles, and while an urgent maintenance request drains the rank (its column
commands are held). ``o_wait_pause`` (registered) holds the wait counters of the rank's entries
in both queues, so the starvation cap bounds the wait that the test plan measures (insertion
to column command, less the rank's refresh cycles) and the entries of a refreshed rank are not
all starved after the refresh. A held entry keeps its place in the age order.

Eligibility
===========

* Column command: entry pending, not in retry, row hit, bank open, command not blocked, rank not
  blocked, credit available (reads), the batch direction.
* ACT: entry pending (reads: also in retry), bank closed, not blocked, rank not drained.
* PRE: bank open and the entry in retry, or a miss with no pending hit for the bank that could
  be served (hits of the entry's own queue and of the batch direction; hits of the other
  direction do not hold a bank, which could otherwise stay blocked for ever), or a starved miss
  when no starved hit of the bank is pending.
* Early-close PRE (page policy): a bank open with no pending hit, in closed-page mode or in
  adaptive mode with fewer than ``page_hist_thr`` hits in the last 8 column accesses to the bank.
* Auto-precharge on the column command: closed-page mode, or adaptive mode with a low hit
  history, when fewer than two pending hits exist for the bank (the entry itself being one).

Priority and selection
======================

Within a queue, across the banks' candidates: starved (wait above ``starve_cap``) oldest first,
then urgent QoS (AxQOS 8..15) oldest first, then oldest. Within a bank the candidates are its
oldest hit and its oldest miss, so a younger urgent entry does not pass an older one of its bank
and kind (the oldest is the longest waiting and the first to be starved); QoS urgency orders the
banks. Column commands are always row hits, so the row-hit term orders the row slot against the
column slot only. Row slot: maintenance, then the row pick of the batch
direction, then that of the other direction, then an early-close PRE (lowest bank index).
Column slot: the pick of the batch direction.

Starvation protection: a starved entry that is legal in stage 1 can still be blocked in stage 2
by the previous pick (tCCD_L, rank switch, tRRD), and younger picks could repeat that block. While
such an entry exists, commands that are not starved yield: column commands of its rank and bank
group and of other ranks, ACTs of its rank. While a starved entry of the batch direction needs a
new row for its bank, entries of that bank that are not starved get neither an ACT nor a column
command, so the bank serves it within about one row cycle.

Row against column in one cycle: never the same bank, never the same rank for a rank-level
command (the row command is dropped, or the column command for an urgent maintenance command);
never the same phase (the row command moves one phase later, two with gear-down, else the column
command, else one is dropped); a PRE in the row slot turns the column command's auto-precharge
off, so there is one close broadcast per cycle.

Read/write batching
===================

Read mode switches to write mode when writes wait and no read waits, or after ``rd_min_batch``
column commands when the write-queue level reaches ``wr_hi_wm``, or, while the admission
throttle holds, as soon as writes are at least half of the waiting entries, without waiting for
``rd_min_batch`` (unless a read is starved): the throttle keeps the write queue below
``wr_hi_wm`` and keeps new reads out, so such a batch could only run down the reads already
pending, fewer with every command and more of them waiting for their rows, and its last reads
would trickle (the minimum batch sizes amortize the turnarounds only while the batch's queue is
fed). Write mode switches back when reads wait and no write waits, or after ``wr_min_batch``
when the level is at ``wr_lo_wm`` or below. A batch ends by its size, the watermarks or the
throttle only once no open row without a column access holds a pending hit of its direction
(``o_fresh`` of ``ard_sched_bank`` against the bank's hit summary): a batch that ended before
would leave that hit to its direction's next batch, and the other direction's misses could close
the row first, an ACT without a column command, which costs the bank tRC; tRCD bounds the wait.
A row whose ACT is picked in the cycle of the decision, or is in the output register then (the
hit tags follow one cycle later), is not seen. A starved entry of the other direction ends the
batch after 8 column commands or 32 cycles of its being starved in the batch, whichever comes
first, also when the batch direction has starved entries too (the minimum batch sizes then do
not apply), so that neither a long minimum batch nor a batch of slow commands holds a starved
entry far past the cap. Turnarounds come from the timing answers.
In the unit bench's automotive-x8 half (scratch build, seeds 1 to 8) the 32-cycle limit brought
the largest wait with a cap of 48 from 175 to 230 cycles down to 128 to 148 cycles, the run
lengths unchanged; the top-level figures with it were not measured.

Tried and removed (measured in ``perf_starve``, server-rdimm): ending a batch at once for a
starved entry of the other direction, a batch time limit of three quarters of ``starve_cap``,
starved misses of both directions holding their bank, and an admission hold while an entry is
starved. Together they left the largest queue wait at 204 cycles (200 without them) and
lengthened the run from 14,533 to 16,587 cycles for the same 6,000 lines; ``perf_rw_crc``
fell from 75.56 % to 75.02 %. The largest waits therefore do not come from batches holding
starved entries alone. A likely contributor, not yet confirmed by a trace: the queues' wait
counters keep counting while the entry's rank is in refresh (the measurement subtracts that
time), so after a refresh the entries of that rank are starved, go first and make the
starvation protection hold the other ranks' entries, which then wait past the cap.

2:1 read/write mix with write CRC
---------------------------------

``perf_rw_crc`` (target 75 %, test plan, "Performance targets and their measurement") on the
scheduler before the two rules above (tree ``35a69b1``, seeds 1 to 9): 76.99, 77.12, 75.46,
73.17, 74.42, 76.57, 75.36, 74.80, 76.29 %, missed on seeds 4, 5 and 8.

Trace of seed 1 on that tree (a per-cycle probe bound into ``ard_sched`` in a scratch build,
not committed; 19,981 cycles from cycle 3,056): a column command in 76.8 % of the cycles;
141 read batches of 73 commands and 141 write batches of 35 on average; the admission hold
on in 23 % of the cycles. Cycles without a column command: 7.1 % within 12 cycles of a batch
switch (the write-to-read turnaround of one rank: tWTR_S and the CRC adder after the write
burst, about 8 cycles), 5.3 % in write mode with write hits pending (a 10-beat CRC burst
every 5 nCK at most), 5.5 % in read mode with read hits pending and 1.8 % without one, most
of them at the ends of read batches whose last few reads waited for their rows while the
throttle was full with writes (no read entered, and the batch neither reached
``rd_min_batch`` nor ended). The default map puts the rank bits above AXI address bit 33, so
all of this traffic is in rank 0, and the refresh manager postponed rank 0's REFs through the
whole window (REF in cycles 1,574 and 24,200; the known issues, "Weaknesses found by
reasoning"); the other ranks' REFs cost the queues nothing. 814 of the 7,185 ACTs
(11 %) were closed without a column command, most of them rows opened for one direction and
closed by a miss of the other.

Settings changed by plusargs in that scratch build, to locate the loss (seeds 1 / 4; not
forms of the design): an admission limit of 48 instead of 32: 81.96 / 79.30 %, of 64: 81.31 /
76.23 % (the limit bounds the wait that ``perf_starve`` measures, so it is not changed);
``rd_min_batch`` 32 and ``wr_min_batch`` 16 instead of 64 and 32: 79.82 / 76.43 %; open page
76.85 / 73.21 %, ``page_hist_thr`` 1: 76.52 / 73.82 %, a reopened row counted as a hit in the
page history: 76.80 / 73.65 % (the page policy is not the cause).

Forms tried (seeds 1 / 4 where not all seeds were run; scratch forms had their rule behind a
plusarg):

* A write batch that also ends under the throttle when reads are at least the writes: 66.76 /
  65.27 % (that state comes soon after every switch to writes, and the batches thrash). A read
  batch that ends when the pending entries reach the limit less 4 and writes are at least the
  reads, without the hold: 68.19 / 66.18 %. Scratch only.
* First attempt (tree ``ea6fe82``): the read batch ends under the throttle without its minimum
  size, without the wait for open rows. ``perf_rw_crc`` seeds 1 to 8: 79.85, 79.65, 78.98,
  76.61, 76.14, 79.06, 78.58, 77.94 %; ``perf_seq`` 99.62 %, ``perf_rand2r`` 85.26 %, idle 10
  and 18 cycles, ``qos`` passed with the same line counts, ``perf_starve`` 206 cycles. The
  server-rdimm CI list failed ``cim_block_dep`` seed 1: its row-field case changes the 25th
  ACT after the injection is armed, and that ACT, a read's picked as the read batch ended, was
  closed by a write miss in the next write batch before its RD, so no dependent command was
  there to block (seeds 1 to 8 of that test: 1, 2, 3 and 6 failed, 2 and 3 also on the tree
  before). Not kept.
* With the first attempt, scratch: the other direction's ACT only to a bank without a pending
  entry of the batch direction: 79.25 / 76.41 % (no gain); no miss of either direction closes a
  row before its first column access: 66.33 / 67.62 % (write batches without hits; ACTs closed
  without a column command 81 instead of about 700).
* Second attempt (tree ``8a7ddf0``, this tree): the first attempt and the wait for open rows
  without a column access that hold a hit of the batch direction. ``perf_rw_crc`` seeds 1 to
  8: 79.69, 78.84, 78.30, 75.74, 76.39, 78.93, 78.58, 77.18 % (met on every seed; seeds 9 to
  12, run outside the list: 78.04, 77.81, 78.77, 78.76 %); ACTs closed without a column command
  585 of 6,905 (seed 1, scratch form); ``perf_seq``, ``perf_rand2r`` and ``perf_idle_lat``
  unchanged, ``perf_starve`` 217 cycles (245 before), ``cim_block_dep`` seed 1 passes. With a
  60,000-cycle window, which holds rank 0's REFs (scratch copy of the test): 75.24, 73.36,
  72.95, 73.78 % on seeds 1, 4, 5, 8, against 72.51, 70.88, 70.79, 71.25 % on ``35a69b1``
  (known issues, "Weaknesses found by reasoning"). The runs
  and the other tests: test plan, "Performance targets and their measurement".

With the busy rank's refresh in the window
------------------------------------------

Window of these figures: from rank 0's first REF after the traffic began, 7 x tREFI (21,840
cycles), so it holds seven REFs of rank 0 at the steady rate (a scratch copy of the test with
that window behind a plusarg, not committed; the per-cycle probe of the trace above bound into
``ard_sched`` in the same scratch build, printing the batch direction, the admission hold, the
pending and pending-hit counts of both queues, the maintenance request and drain and the
commands of the output register).

Trace of seed 1 on this scheduler (tree ``ae5ee13``): 73.72 %; 10,597
RD and 5,504 WR, 6,390 ACTs (664 closed without a column command), 149 read batches of 71.4
column commands and 149 write batches of 36.5, the hold on in 26.3 % of the cycles with 15.6
reads and 14.5 writes pending on average. Cycles without a column command, in per cent of the
window:

* Refresh, 3.93 %: from the last column command before each urgent REF of rank 0 to the first
  after it, 164 to 179 cycles. The urgent request holds the rank's ACTs and column commands in
  the cycle after its selection; the PREA follows 13 to 18 cycles later (tRAS after the last
  ACT, 13 cycles, or the write recovery after the last WR, WL + 5 + tWR = 45 nCK, 11 cycles,
  and the two pipeline stages), the REF after tRP (5 to 6 cycles), the first ACT after tRFC
  (140 cycles), the first column command after tRCD (5 to 6 cycles). tRP + tRFC + tRCD, about
  151 cycles of every 3,120 (4.8 %), cost every line while all traffic is in one rank; the drain
  adds 13 to 18 cycles. Five of the six drains inside the window came in a write batch.
* Write mode with write hits pending, 7.26 %: the 10-beat CRC burst, 5 nCK per WR, is 6.3 % of
  the window by itself (5,504 x 1/4 cycle); the rest is tCCD_L between two writes of one bank
  group (8 nCK instead of 5).
* Within 12 cycles of a switch to reads, 5.01 %: tWTR_S with the CRC and DM adder (32 nCK from
  the end of the write burst to the read burst), and at a switch most pending reads are misses
  (their rows were closed by write misses during the write batch): the first RD comes 4.3
  cycles after the switch on average, and the next ones wait for PRE, ACT and tRCD. Within 12
  cycles of a switch to writes, 3.36 %.
* Read mode with read hits pending, 3.63 %; read mode with misses only, 1.40 %; write mode with
  misses only, 1.69 %.

The streams conflict in the banks: the default map takes the bank group from AXI bits 6 and 7
and the bank from bits 15 and 16 (hashed with row bits), so each of the eight streams (four
ports, a read and a write region each) holds one bank in every bank group, and eight streams
share four banks per group (row-hit rate of the reads 0.42 over the test plan's window). The
turnarounds and the reopened rows at each switch cost about 9 % and the CRC burst about 6 %;
longer batches spread the first over more lines, but they need more pending entries, which
lengthen the queue wait that ``perf_starve`` bounds.

Forms tried against it (a scratch build of tree ``ae5ee13`` with each rule behind a plusarg,
then two builds of the first form; none is in this tree):

* A service limit of the admission throttle: the hold at the larger of the static limit (a quarter
  of ``starve_cap``, 32) and the column commands of the last whole block of half ``starve_cap``
  cycles (64), Little's law with the rate just served, about 50 entries under this mix. Seed 4:
  74.21 % (72.55 % before); trace: 130 read batches of 82.4 and 130 write batches of 42.0, 4,635
  ACTs, 27.1 reads and 16.9 writes pending on average; refresh 3.81 %, write mode with hits
  8.63 %, switch to writes 4.64 %, to reads 3.95 %, read mode with hits 1.80 %, without 0.78 %,
  write mode with misses only 2.19 %. Seeds 1, 2, 5 and 8: 76.09, 75.27, 73.51 and 73.24 % (73.72,
  not run, 71.35 and 72.36 % before). Over the test plan's window: 81.75 and 78.52 % on seeds 1
  and 4 (79.69 and 75.74 % before); ``perf_seq`` 99.64 %, ``perf_rand2r`` 85.55 %, idle 10 and 18
  cycles; but ``perf_starve`` seed 1 518 cycles from the handshake (530 before) and 245 from the
  queue insertion (217 before): the queue wait got worse, so the form is not kept.
* The same with the service limit at twice the block's count less three eighths of the cap
  (the static limit up to 40 commands in 64 cycles, about 50 entries at this mix's rate):
  ``perf_starve`` seed 1 500 and 248 cycles, the queue wait worse again (how a limit that
  passes 32 only after a block of more than 40 column commands moves this tail was not
  analysed; no trace of that run); seeds of ``perf_rw_crc`` with the refresh window: test
  plan (seeds 1, 4 and 8 75.44, 73.17 and 73.59 %). Not kept.
* Pending row hits counted half in the throttle's sum: 71.25 % on seed 4 (reads waited less,
  1.4 % of the window, but write mode with hits pending rose to 10.2 % and the switches to
  writes to 6.0 %). The service limit over three quarters of the cap (about 75 entries):
  73.86 %. The urgent drain holding the column commands only 8 cycles after the selection
  (ACTs at once), with the service limit: 72.45 %. The figures move by one to two points
  between forms of about equal throughput (the schedule diverges after any change).

Trace of seed 1 on tree ``5856007`` (the same probe; 72.84 %): refresh 5.24 % of the window
(162 to 167 cycles from the last column command before each of the seven REFs to the first
after it), within 12 cycles of a switch to reads 4.62 %, to writes 3.19 %, read mode with read
hits pending 3.43 % (nearly all of them in rows opened and not yet read, waiting for tRCD),
with misses only 1.35 %, write mode with write hits pending 7.99 %, with misses only 1.31 %;
141 read batches of 75.8 reads and 140 write batches of 36.1 writes. The admission hold is on
in 27 % of the cycles but in 16 % of the read-mode cycles (30.1 entries pending on average):
a read batch seldom meets the throttle's end and runs down to 6 pending reads on average
(26 writes), its last cycles waiting for the rows of its last misses.

Forms tried on that tree (a scratch build with each rule behind a plusarg; none is in this
tree; ``perf_rw_crc`` seeds 1, 4, 5 against 72.84, 71.87, 71.07 %):

* Early REF: a busy rank one REF short of its postponement limit asks for its REF, not urgent,
  32 cycles before the tick that would make it urgent, so that the ACT block of the selected
  request lets tRAS pass while the open rows' hits are served. 73.06, 71.20, 71.30 %. The gap
  after a read batch fell to 154 cycles (tRTP, tRP, tRFC, tRCD and the pipeline); after a write
  batch it stayed at 164 to 166 (the write recovery holds the PREA whenever the writes stop).
  The busy rank's debt then never reaches its postponement limit, against the refresh page's
  rule and the ``refresh_limit`` test's check of a busy rank (reasoned, not run). Not kept.
* REF at the switch from writes to reads: a busy rank one REF short of the limit, with its
  tick within 200 cycles, takes its REF as urgent at the next such switch. 72.77, 70.92,
  70.98 %: every REF came at a switch, but 163 to 170 cycles after the last write, since the
  urgent request blocks the rank three cycles after the switch, the reads' ACTs of those
  cycles hold the PREA for tRAS, and the write recovery holds it anyway.
* Batch ends (seeds 5 / 4): once a read batch is to end under the throttle, no new read row
  (the read direction's row commands held) until it ends: 71.77 / 71.57 %; the wait for rows
  opened and not yet read limited to 8 cycles: 71.28 / 71.64 %; a read batch under the
  throttle that ends when no read hit is pending while writes have hits: 71.07 / 71.87 %
  (the rule never applied); a write batch past ``wr_min_batch`` that ends when no write hit
  is pending while reads have hits: 71.67 / 71.81 %; the write batch's end level 12 instead of
  ``wr_lo_wm`` (8): 70.68 % (seed 5); writes at least the reads less 4 for the throttle's end:
  71.07 % (seed 5, the rule never applied).

Trace of seed 5 on tree ``5856007`` (71.07 %; the per-cycle probe in a scratch build, not
committed, classifying every cycle of the window without a column command by the state of its
pick): refresh 5.34 %; write mode with stage-1 write candidates that the previous WR blocks at
distance 1 (the CRC burst) 5.04 %; within 12 cycles of a switch to reads 4.26 %, to writes
3.23 %; write mode with every stage-1 candidate in the bank group of the command in the output
register (tCCD_L) 2.27 %, read mode likewise 2.02 %; write hits pending but none a stage-1
candidate (tRCD after their ACT, the in-flight masks) 1.96 %, reads 1.73 %; write mode without
a write hit 2.23 %, read mode without a read hit 0.86 %.

* The tCCD_L cycles are not an order effect: in 86 % of them a single bank has a column
  candidate, and in 72 % the queue holds three pending hits or fewer, so no pick finds another
  bank group. Forms tried (a scratch build, each behind a plusarg, seeds 5 / 4 against 71.07 /
  71.87 %): a column candidate outside the bank groups of the last two column commands preferred
  below urgency: 71.10 / 71.95 %; the bank group with the most pending hits of the queue (other
  than the last command's) preferred: 71.13 / 71.05 % with exact counts, 72.11 / 71.16 % with
  the count of banks with a hit plus banks with two (the trace of the exact form: tCCD_L cycles
  4.79 % instead of 4.29 %). Not kept.
* Switches to reads are at their floor: the first RD comes 8.0 cycles after the last WR on
  average (1.9 to the switch, 6.1 after it), the write-to-read turnaround with CRC (31 nCK),
  and 145 of the 150 switches find read hits pending (12 on average); the rows that write misses
  closed do not delay the first RD.
* Switches to writes: 102 of 150 come under the throttle with write hits pending, the first WR
  0.8 cycles after the switch; 25 come for a starved write with no write hit pending, the first
  WR 15.6 cycles after the switch (PRE, ACT, tRCD) while read hits wait. A batch that a starved
  entry of the other direction ends after 8 commands ending only once that direction has a
  pending hit (the 32-cycle limit unchanged; a working tree of ``5856007``, ``dv/run_tests.py
  --only top.server_rdimm.perf_``): seeds 1 to 8 72.73, 72.66, 73.40, 72.58, 72.33, 74.54,
  73.87, 73.03 % (before: 71.07 to 73.96 %; 0.46 points more on average, seeds 1 and 2 0.1
  and 0.2 points less), ``perf_seq`` 94.78 %, ``perf_rand2r`` 78.58 %, idle 10 and 18 cycles, but
  ``perf_starve`` 567 cycles from the handshake and 313 from the queue insertion (221 before;
  not traced). With the wait for a hit limited to 8 cycles of the starved entry (scratch):
  seed 5 71.51 %, ``perf_starve`` 599 and 320 cycles, so the longer wait is not the cause.
  Not kept.
* Scratch forms as above: write misses kept from closing a row with pending read hits in the
  last 4 commands of a write batch (below ``wr_min_batch``): 70.98 % on seed 5. The read row
  pick ahead of the write row pick for ACTs in the last 4 commands of a write batch: 65.97 /
  66.92 % (seeds 5 / 4; the write batches lose the row slot). Not kept.

Seeds with the refresh window: test plan, "Performance targets and their measurement". What
limits the figure: with all traffic in one rank the refresh costs about 4.8 % of the cycles
(tRP + tRFC + tRCD), so 75 % with refresh needs about 79 % without it; the switches (8 to
9 %) and the CRC burst (5 to 6 %) are most of the rest, and the tCCD_L and tRCD cycles come
from too few banks with served hits at once (one bank in most of them), which the admission
limit bounds. A refresh rule can remove only the drain and at most one turnaround per REF,
about 10 to 15 cycles of the 3,120 of each tREFI (0.3 to 0.5 % of the window), which the
forms above did not separate from the one to two points by which the schedule moves between
forms; the switches to reads are at the turnaround's floor. None of the forms tried gains the
2 to 5 points that the seeds need without admitting more entries or lengthening the queue
wait that ``perf_starve`` bounds.

Starvation bound under full load
================================

``perf_starve`` at server-rdimm (tree ``e69c2bc``, ``dv/run_tests.py --only
top.server_rdimm.perf_starve``): largest queue wait 286 cycles (reads 242, writes 286)
against 160, 14,879 cycles for 6,000 lines, 5,993 column commands and 5,261 ACTs (0.40 column
commands per cycle, 88 % of them after an ACT of their own).

Trace (the per-cycle probe described in "What was run", same run, same figures): 5,993 column
commands; 65 entries waited 160 cycles or more, 61 of them more than 160 (insertion to the
output register, less the rank's refresh pause; by ten-cycle bins 27 in 160 to 169, 17 in 170 to
179, 10 in 180 to 189, 11 at 190 or more). Cycle numbers below are the trace's. The largest, a
write of 286 cycles, shows the mechanism that dominates the tail: a starved write and a starved
read of the same bank and different rows. Each direction's starved miss may close the bank (a
starved hit of the other direction does not hold a row), and while both directions have starved
entries the batches end every 8 commands or 32 cycles. The write's row was opened (ACT in cycle
3,112) during a read batch, closed again by the read's starved PRE (3,125) before a write batch
came, the read's row opened (3,131) and closed by the write's PRE in the next write batch
(3,144) before the read's column command, and so on: four ACT/PRE round trips of about tRC each,
nothing served in the bank, until the read (3,155) and then the write (3,174) got through. The
next largest waits come in pairs of one bank at the same time: 242 and 222 cycles, two reads of
one bank with different rows; 238 and 216, a write and a read of one bank; 216, the read of the
286-cycle write's bank. Their per-cycle lines were not examined. The budget below shows why even
one such round trip misses 160.

* The budget. The target leaves 32 cycles between the cap (128) and the column command on the
  DFI. The service of a starved miss alone takes most of it: the PRE of its bank waits for
  tRAS after the bank's last ACT (52 nCK, 13 cycles) or write recovery after its last write
  (WL + 4 + tWR = 44 nCK, 11 cycles), then tRP (6 cycles), the ACT, tRCD (6 cycles) and the
  column command, and the two scheduler stages and the DFI output register add about 4
  cycles: 16 to 29 cycles. A batch of the other direction adds its end (up to 8 commands or 32
  cycles) and a turnaround (write to read 32 nCK, 8 cycles).
* The load. The admission limit keeps about 32 entries pending; at 0.40 column commands per
  cycle their mean queue wait is about 80 cycles (Little's law). Half of the requests are urgent
  (AxQOS 8 to 15, drawn at random), and urgent candidates pass the others across banks, so the
  waits of the other half spread past the cap: reaching the cap is a regular event under this
  load, not a rare one.
* The consequence. Starved entries are served oldest first, one after another, each with the
  service above. When a second entry reaches the cap while the first is still being served
  (or needs the same bank, whose row the first has just opened, tRC = 19 cycles), it is past the
  cap by more than 32 cycles before its own PRE can start; a run of starved entries adds one
  service time each. The starvation cap, as the only age signal, starts the protection too
  late for a bound of the cap plus 32 cycles at this load: the protection can only order the
  entries once they are already late.

Forms tried against the bound (built, measured with ``dv/run_tests.py --tier full --only
top.server_rdimm.perf_``, not in this tree):

* Bank owner: a bank with a starved entry gets one owner direction (the first to starve); only
  the owner's starved entries get an ACT or PRE to the bank, and while the owner needs a new row
  no other entry gets a column command to the open row; a starved entry of the other direction
  ends the batch at once (not between a starved ACT and its column command); the row slot takes
  a starved entry's row command first. Largest queue wait 179 cycles; with an aged pick class
  from ``starve_prep`` (reset 96) ahead of urgent QoS 186 cycles (``perf_seq`` 99.62 %,
  ``perf_rw_crc`` 76.92 %, ``perf_rand2r`` 85.26 %, idle 10, corrected 18: met); with the owner,
  the classes and the protection at ``starve_prep`` 214 cycles; on the integration tree with the
  tests' idle-DRAM measurement 184 to 195 cycles. Every form failed the server-rdimm ``qos``
  test (port 0 at AxQOS 15 got fewer lines than port 1 at AxQOS 0: 5,543 against 5,571; 5,601
  against 5,616 with the aged class below urgency and urgency first among starved entries), so
  none is in this tree. The argument for the owner form: a starved entry that owns its bank is
  served within the cap plus about 30 cycles at DDR4 (PRE after tRAS or write recovery, tRP,
  ACT, tRCD, the column command, the pipeline) and about 40 at DDR5; a second starved entry of
  another row of the same bank ahead of it, and the DDR5 write recovery, exceed the 32-cycle
  margin.
* Admission: a limit of an eighth of the cap (16 at 128) instead of a quarter: 151 cycles (met)
  with the bank owner, but ``perf_rw_crc`` 53.78 % and ``perf_seq`` 91.19 %; an eighth only
  while a pending entry is aged: 171 cycles, ``perf_rw_crc`` 71.23 %. A total limit trades the
  bound against the write batches' throughput; a per-bank limit (one bank serves one row miss
  per tRC) is not built.

What would meet the bound (not built, not measured): a starved miss of one direction must not
close a row that a starved entry of the other direction has opened (the older starved entry of
the bank owns it until its column command, and the batch does not end between that entry's
ACT and its column command); and an age signal ahead of the cap, so that the starved class is
rare. Both change the order of service that the other performance targets were measured with
(``perf_rw_crc`` has 2 points of margin) and need the whole set of figures measured again.

Admission throttle
==================

The starvation cap orders the service of entries that have waited long, but it cannot shorten
the wait of an entry that has many entries ahead of it: under full random load the queues fill
to their 128 entries, served at about 0.35 column commands per cycle, so an entry waits about
365 cycles whatever the order. ``ard_sched_adm`` bounds the entries ahead: it counts the pending
(not yet issued) entries of both queues and holds the admission of new line requests (the
queues' allocate-ok towards ``ard_arb``, gated in ``ard_ddrc``) while the sum has reached a
quarter of ``starve_cap`` (clamped to 8 .. both depths; 32 at the reset value of 128). The hold
is registered from registered counts (two cycles behind the pending vectors), so the arbiter's
pipeline may insert a few entries past the limit. Maintenance reads (RMW, scrub) enter the read
queue by their own reservations and are not held. A held request waits in the arbiter and the
port (its AXI wait grows, its queue wait does not); an idle controller never holds.

Maintenance
===========

``ard_sched_mnt`` selects one request (urgent first, then the lowest index). A command that needs
its rank idle (REF, ZQCS, ZQCL, MRS, SRE, PDE) while a bank of the rank is open first gets a PREA
of the rank; while the request waits, no ACT goes to the rank, and for an urgent request no column
command either. PREA, PRE, PDX, SRX and idle-rank commands on an idle rank go directly. The rank
answer of the command (or the PRE answer of the bank) decides legality. ``o_mnt_ack`` pulses with
the command (not with its drain PREA) in ``o_row_cmd``; the requester drops valid in the next
cycle. After PDE or SRE the rank takes no queue command until PDX or SRX. ``i_halt`` stops queue
commands; maintenance is still served. ``i_mnt_en`` (one bit per requester, driven by
``ard_channel``) excludes a requester from the selection and withholds its selected command or
drain PREA from the row slot; its held request waits (``doc/units/refresh.rst``,
"Maintenance enables"). ``i_rank_block`` (one bit per rank, from the refresh manager) stops ACT
and column commands of queue entries to a rank that has left self-refresh and not yet had its
REFs and ZQ (``doc/units/refresh.rst``, "Rank block after a self-refresh exit").

Read credits
============

``RD_RET_CREDITS`` credits; one is spent per RD or RDA entering the output register, one comes
back per ``i_rd_credit_return``; no read is picked without a credit (asserted).

Idle fast path
==============

A port read that enters the read queue in cycle *c* (``i_rq_ins_valid``, its index, address,
and its row-hit bit as the queue's row table gives it in that cycle, ``i_rq_ins_hit``) is
picked straight from the insert when the scheduler is in read mode, the read pick has no
candidate and the bank's stage-2 column eligibility for an entry that is not starved is set
(the same timing answers, masks, credits and halt as a queued entry of that bank). The RD is in
the output register in *c+1*, when the queue first shows the entry pending; the queue update of
that cycle marks it issued and stage 2 masks it as the entry of *X*. Without the fast path the
entry would be picked in *c+1* and be in the output register in *c+2*.

Write mode returns to read mode as soon as no write is waiting, so that an idle read does not
wait for a mode switch.

Latency
=======

Queue view and timing answers of cycle *c* to the output register in *c+2*; a queued entry
visible in cycle *c* is picked in *c* (stage 2 reads the current queue view) and is in the
output register in *c+1*; an idle read row hit through the fast path is in the output
register in the cycle after its insert.

Assertions
==========

A pick with requests grants exactly one requesting entry and a pick without requests none,
a starved requester is never passed over by one that is not, a row candidate is never both
ACT and PRE (clocked, in ``ard_sched_pick``: the age matrices hold a total order, which the
combinational age picker itself does not check); at most one hit and one miss candidate per
bank (``ard_sched_cand``); the entry read by index after the output register has the bank
fields of the register (``ard_sched_out``); column commands only to entries of the bank the
pick named. Row and column command on different phases, even phases in gear-down, fast-path
reads only to entries that the queue shows pending with a row hit in the next cycle, credits
bounded and spent only when available, one queue update per column command, one close
broadcast per cycle, column commands only to pending row hits, maintenance acks one-hot and
requested, bank state (ACT to a closed bank, PRE and column commands to an open bank, row and
column command never to one bank, idle-rank commands only with every bank of the rank closed).
The timing engine asserts that every command respects its answer of two cycles before.

Protocols
=========

One scheduler serves both protocols: the DDR4 configurations and, at server-ddr5, each
subchannel's channel module (``CFG_SERVER_DDR5_CTRL``: two ranks of 32 banks in 8 bank groups,
BL16). ``CFG.PROTO`` selects; at DDR4 the logic is the one described above, bit for bit.

Bank organization. Every bank vector is indexed by the 6-bit global bank index (``gbank_of``
of an entry's line address; the fields {rank, bg, ba} of a command hold it in both protocols,
doc/units/ddr5.rst, "Controller line address and commands at server-ddr5"). The rank of a
bank and its bank group over all ranks come from ``gb_rank(CFG, gb)`` and ``gb_group(gb)``
(``rank_idx`` and ``grp_idx`` of ``ard_sched_pkg`` as array indices), the per-rank bank count
and the per-rank bank-group count from ``CFG.BANKS_PER_RANK`` and ``CFG.NUM_BG``; no block
reads a rank or a bank group from the rank or bg field of an address or a command. A rank
command (REF, PREA, MRS) names bank 0 of its rank (``rank_gb``), so its rank is ``gb_rank`` of
its fields; the PREA broadcast's rank mask, the refresh windows (``ard_sched_rfw``), the
power-down state, the four-activate window and the maintenance drain use that rank. The
same-bank, same-bank-group and same-rank relations of the commands in flight (``inflight``,
``inflight_fl``, ``ard_sched_pick``) compare global bank indices, their ``gb_group`` and their
``gb_rank``.

Commands in flight at DDR5. The timing engine's answers do not include the two commands in
flight, so the scheduler applies their short constraints itself (``kp_table_d5``, from the
DDR5 timing registers ``i_d5_tim``, the rules of the DDR5 timing engine, doc/units/
timing_ddr5.rst): every column command at least one BL16 burst (8 nCK, ``4 x
CFG.BURST_CYCLES``) after the previous one on the data bus, so two column commands are never in
consecutive cycles; tCCD_L/tCCD_S for reads, tCCD_L_WR/tCCD_S_WR for writes, tWTR_L/tWTR_S from
the end of the write burst, read to write RL + 8 + 2 - WL plus the extra gap and the preambles,
the rank switches, tRRD_L/tRRD_S, and tPPD between two precharges of a rank (a floor
``pp_sr`` that is zero at DDR4). tFAW and tRFC (the refresh windows) are the DDR5 registers'.
Gear-down is a DDR4 mode: it is forced off at DDR5 whatever ``gear_down_en`` holds.

Command placement at DDR5. A command takes the CA phases from its first phase: two for ACT,
MRW (the maintenance MRS) and RD, RDA, WR, WRA; one for PRE (PREpb), PREA (PREab) and REF
(REFab), which are one-cycle commands in the DDR5 command truth table (exact, not rounded up to
two). After the picks and the row/column conflict, the two slots' windows must be disjoint:
when they overlap, the row command moves to the phase after the column command's window (when
that is phase 3 or earlier), else the column command moves after the row command's window,
else one is dropped (the column command for an urgent maintenance command, else the row
command), as at DDR4. A two-phase command on phase 3 takes phase 0 of the next cycle: the
scheduler registers that from its own pick (``spill_r``, one flop) and moves both slots of the
next cycle to phase 1 or later. Every move is to a later phase, which the earliest-phase
answers allow. The DFI command stage reports the same thing one cycle later (``i_ph0_busy``,
``o_ph0_busy`` of ``ard_dfi_cmd_ddr5``: phase 0 of the commands presented in this cycle is
taken): it arrives in the cycle of the commands it concerns, too late to steer their
placement, so the scheduler places by its own flop and uses the input only in assertions
(``a_d5_ph0_busy``: the stage's flag is set only where the scheduler's own was, and then phase 0
of both slots is free; it can be clear where the scheduler's is set, when the command integrity
monitor blocked the phase-3 command). At DDR4 the input is tied to 0 (asserted).
The extra logic (a one-bit floor and a 3-bit window compare on the chosen phases) sits after
the picks in the row/column selection, like the DDR4 same-phase move; at DDR4 it is constant
and drops out (no synthesis was run on either form).

One burst per cycle. What counts in lines, not in cycles, is unchanged: read-return credits
(one per RD or RDA, one line in the read return path), the minimum batch sizes and the 8-command
batch end for a starved entry (column commands), the starvation cap and the 32-cycle batch limit
(cycles). The data-bus occupancy of a column command is in the in-flight floors above. The
row-hit and bank-open tags and the row-hit event keep their one-cycle timing (they follow the
commands, not the data). The admission throttle's limit assumes about one column command per
cycle at most; a DDR5 subchannel serves at most one line per two cycles, so the limit is a
quarter of ``starve_cap`` divided by ``CFG.BURST_CYCLES`` (``ard_sched_adm``, ``COL_CYCLES``;
16 pending entries per subchannel at the reset cap of 128), so that the wait of the entries
ahead stays the same number of cycles. The column command also carries bit 31 of the entry's
line address (the subchannel at server-ddr5, always 0 at DDR4), so that ``o_col_cmd.addr`` is
the entry's whole line address in both protocols. The write-data staging lead is the write
path's (doc/units/wrpath.rst), not the scheduler's.

Ports. ``i_d5_tim`` (``d5_tim_cfg_t``, the subchannel's DDR5 timing registers; read at DDR5
only) and ``i_ph0_busy`` (from ``ard_dfi_cmd_ddr5``; 0 at DDR4). The DDR4 channel ties
``i_ph0_busy`` to 0 and passes ``cfg.d5_tim`` (zero, unused there).

Unit testbench
==============

``dv/unit/sched`` (``tb_sched``, both configurations side by side, seeds in ``seeds``): the
read and write queues and the scheduler as in ``ard_ddrc``, with ``sched_env``. A run has three
parts, each ended by a drain in which every entry must be served:

* Random requests: line requests to four rows of every bank (row hits and conflicts; the
  admission throttle respected), random QoS, read returns and credits after 8 to 30 cycles,
  REF requests now and then (a quarter of them urgent), halt windows, and per seed a page
  policy, gear-down and write CRC drawn at random and a starvation cap that follows the seed
  (48, 128 and 4,000 for seeds 0, 1 and 2 modulo 3, one step further in automotive-x8, so that
  any three consecutive seeds have every cap in both configurations); with the cap of 48 the
  early-preparation age ``starve_prep`` is set to 36 (three quarters of the cap, the ratio of
  the reset values), else it keeps its reset value.
* Case A, a starved read and a starved write of one bank on different rows, four times, each
  with a bank and rows drawn anew: a stream of read row hits to one row of the bank (70 % of
  the cycles) keeps that row open and reads waiting, reads (20 %) and a few writes (6 %) to the
  other banks add load; a read miss X to a second row and a write miss Y to a third row of the
  bank, both of QoS 0, enter 16 cycles into the repetition (Y up to 8 cycles later). X waits
  behind the hits and Y behind the read batches until both are starved, the situation in which
  each direction's starved miss can close the other's row across batch switches ("Starvation
  bound under full load"). The stream runs until the cap plus 96 cycles after X; the run
  prints the waits of X and Y of every repetition.
* Case B, every entry of a queue starving together: the read queue, then the write queue, gets
  a request in every cycle in which it and the admission throttle take one, 40 requests, all to
  one bank and each on a row of its own, so that the queue stays at its admission limit with
  row misses of one bank and every entry waits behind all the others (the admission throttle
  must bound the entries of a bank, or in total, so that the last one is served in time).

Both cases run at the seed's cap, or at 128 where the seed's cap is 4,000 (its
``starve_prep`` then at its reset value); REF requests and halt windows go on as in the random
part. Each part prints its entries, its largest wait, how many waited the cap or longer and how
many exceeded the bound (``<configuration>: case A: ...`` lines); the first three violations of
each part are printed whatever came before.

``sched_tim_ref`` is the timing engine and the reference: written from the DDR4 rules (tRCD,
tRP, tRAS, tRC, tRTP, write recovery, tCCD_S/L, tRRD_S/L, tFAW, tWTR_S/L, read-to-write and
rank-switch gaps, tRFC, the bank state), it answers every cycle for the cycle after the next
from the commands up to the previous one, blocks 5 % of the legal answers at random, and checks
every command against the bank state (ACT to a closed bank, PRE and column commands to an open
bank, the column command's row open, REF with the rank's banks closed), every timing rule with
all earlier commands, the answer it gave, one command per phase, never row and column command
to one bank, even phases with gear-down. ``sched_env`` checks, in all three parts, that a
column command names a queued entry of its queue with that entry's address, that a read goes to
an entry only when no older read of its bank and row has been pending for the three cycles
before (the bank's oldest hit first), no queue command after a halt cycle, work conservation
(while only one direction has entries, nothing is starved, no maintenance or halt is pending
and a read credit is free: a legal row hit gets a column command, a legal ACT a row command,
within 8 cycles), the starvation bound and that every request is served by the end of each
drain (case B: every one of its 40 entries, case A: X and Y of every repetition).

The starvation bound is the specification's: with a cap below 1,000, no entry waits more than
the cap plus 32 cycles (``STARVE_SLACK``; 160 with the cap of 128, 80 with the cap of 48). The
wait is the bench's own figure, not the queues' counters: from the cycle of the insert to the
cycle of the column command in the scheduler's output register, less the cycles in which the
entry's rank is in refresh, from the bench's record of the REF commands in the output register
(REF to REF + tRFC, rounded up to whole cycles; the DDR5 run takes tRFC from the DDR5 timing
registers). Halt cycles count in the wait (the specification excludes refresh only); a
violation's message gives the halt cycles and the refresh cycles of that wait.

DDR5 run (``dv/unit/sched5``, ``tb_sched5``; seed 1 in the CI tier, seeds 2 to 8 in the full
list): ``sched_env`` with ``CFG_SERVER_DDR5_CTRL`` (one subchannel: two ranks of 32 banks in 8
bank groups, 32-entry queues, 4,000 random requests, then cases A and B), random lines over all
64 global banks with bit 31 set (the subchannel bit, which the column command must carry), REF
requests naming bank 0 of their rank, the same settings per seed (gear-down drawn as at DDR4:
the scheduler must ignore it) and ``tRFC`` shortened to 120 nCK. ``sched5_tim_ref`` replaces
``sched_tim_ref``: written from the DDR5 rules and the DDR5 page, not from the scheduler, with
the test plan's DDR5-3200 timing set, it plays the DDR5 timing engine (per global bank ACT, PRE,
RD, WR; per rank REF and PREA, every other rank class blocked, as the channel maps them; 5 % of
the legal answers blocked) and the DFI command stage's phase-0 flag (``i_ph0_busy``, set in the
cycle after a two-cycle command on phase 3), and checks every command: bank state and open row,
rank commands only REF and PREA and only as bank 0 of a rank, every DDR5 timing rule against
all earlier commands (tRCD, tRP, tRAS, tRC, tRTP, write recovery, tCCD_S/L, tCCD_S/L_WR,
tWTR_S/L, read-to-write, rank switches, tRRD_S/L, tFAW, tPPD, tRFC, an RDA's auto-precharge
outside the write recovery), the answer it gave, and the CA placement (ACT and the column
commands on two phases, PRE, PREA and REF on one, the two slots' windows disjoint, phase 0 free
after a two-cycle command on phase 3). The checks of ``sched_env`` (entries, addresses, age,
halt, work conservation, starvation bound of the cap plus 32 cycles, drains) apply unchanged,
with the rank of an entry taken as its global bank index divided by 32.

Bench runs
----------

Main's scheduler (tree ``a797038``, the scheduler before the starved-owner change) with a
working version of this bench that differs from the committed one in three settings (the caps
drawn at random rather than by seed; in case A the hit stream on 45 % of the cycles; in case B
each request on another of the bank's four rows than the one before), ``dv/run_tests.py
--build build/t1 --jobs 2 --build-jobs 2 --tier full --only unit.sched``: all 12 runs fail on
the bound (the failure every later change of the scheduler must remove), every other check
passing. Largest waits of case A (cap 128, bound 160): server-rdimm 192, 172, 168, 179 cycles
(seeds 1 to 4), server-ddr5 184, 182, 182, 195, 197, 177 (seeds 1 to 6); in every repetition
at server-rdimm X or Y waited the cap or longer, so the case makes the traced situation. Case B
(writes): server-ddr5 285 to 329 cycles over 160 (seeds 1 to 6, 20 to 26 entries over the bound
of 40), server-rdimm 173 (seeds 3 and 4), automotive-x8 135 against 80 (cap 48, seed 1); case B
(reads) stayed within the bound at DDR4 with four rows per bank (rows repeat inside the queue,
so most entries were row hits), which is why the committed case gives every request a row of its
own. Random part: server-rdimm 189 and 168 cycles with the cap of 128 (seeds 1, 3), server-ddr5
165 to 175 (cap 128) and 122, 97 (cap 48, bound 80), automotive-x8 153 (cap 48). Run time
per seed, measured beside the previous bench under the same host load (the binaries run one
after the other in one slot): seed 1 12.6 s against 11.3 s, seed 2 9.8 s against 10.8 s.

The committed bench (``8c77b3c``: caps by seed, case A's hit stream on 70 % of the cycles, case
B's rows of their own) on the scheduler of trees ``35a69b1`` and ``8a7ddf0`` (``dv/run_tests.py
--tier full --only unit.sched``): every seed of both benches fails on the starvation bound only,
no other check failing; the largest waits of each seed are in the test plan ("Performance
targets and their measurement", the runs on ``8a7ddf0``). Not run on the starved-owner scheduler
(``63fe2c9``). The failing seeds are listed in the known issues.

What was run
============

On the tree that makes the scheduler and the queues take the bank organization from the
configuration and adds the DDR5 placement (``2ade795``; the later commits of this change touch
only the DDR5 bench's reference, comments and pages):

* ``make lint-verilator-server_rdimm``, ``make lint-verilator-automotive_x8``, ``make
  lint-slang-server_rdimm``, ``make lint-slang-automotive_x8``, ``make lint-format``: pass.
  Verilator ``-Wall`` on the DDR5 bench's top (``tb_sched5``, the scheduler and queues at
  ``CFG_SERVER_DDR5_CTRL``): no finding in ``rtl/sched`` or ``rtl/queue``. (No server-ddr5
  top level exists yet, so no ``make lint-*-server_ddr5``.)
* ``make elab`` (yosys, both DDR4 configurations): pass. ``sby -f ard_sched.sby`` (credits, the
  formal wrapper with the two new inputs): proof passes.
* ``dv/run_tests.py --build build/t --jobs 2 --build-jobs 2 --only top.server_rdimm.perf_``:
  ``PERF`` lines sequential 99.62 %, 2:1 with write CRC 76.99 %, random two-rank 85.26 %, idle
  row-hit read 10 cycles, corrected line 18 cycles, largest queue wait 286 cycles (reads 242,
  writes 286; ``perf_starve`` fails as listed in the known issues): every figure the same as
  before the change (README, "Measured results"), and the ``PERF-INFO`` command counts of the
  runs (for example ``perf_seq`` 22,184 RDs and 176 ACTs in 26,014 cycles) likewise.
  ``--only top.server_rdimm.rand_mix`` (seeds 1 and 7) and ``--only top.automotive_x8.smoke``:
  pass.

On ``c11fa34`` (the DDR5 bench's reference with the RDA rule in its read answers):

* ``dv/run_tests.py --build build/u --jobs 2 --build-jobs 2 --only unit.sched5`` (seeds 1 to 8):
  no placement, DDR5 timing, bank-state, rank-command, address, age, halt, work-conservation or
  drain error on any seed; seeds 1, 2, 4, 5, 7 and 8 pass; seeds 3 and 6 (cap 48) exceed the
  bench's starvation bound of the cap plus 64 cycles (largest waits 124 and 145 cycles; listed
  in the known issues). Largest waits: cap 48: 112, 124, 145, 111 cycles (seeds 1, 3, 6, 8); cap
  128: 170 and 165 (seeds 4, 5); cap 4,000: 339 and 335 (seeds 2, 7). The run before the
  reference took the RDA rule into its answers flagged RDAs inside a write recovery that its own
  answers had allowed (a gap of the reference, not of the scheduler: the DDR5 timing engine
  answers RD and RDA alike, doc/units/timing_ddr5.rst).
* ``dv/run_tests.py --build build/u --jobs 2 --build-jobs 2 --only unit.sched.`` (the DDR4
  bench, seeds 1 to 4, both configurations, with the changed ``sched_env``): all pass with the
  same figures as before the change (largest waits server-rdimm 111 cycles with a cap of 48,
  seeds 1 and 3, 160 with a cap of 128, seed 4; automotive-x8 105 cycles with a cap of 48, seed
  2).
* Planted faults in a copy of the tree (``c11fa34``) with the scheduler's own DDR5 assertions
  removed, so that only the bench's reference judges, each selected by a plusarg of that copy,
  ``tb_sched5`` seed 1: the window overlap test reduced to equal first phases (the DDR4 rule)
  fails with the reference's overlap errors (288 errors in all, starvation misses included;
  the first in cycle 70: a row command on phases 0-1 against a column command on 1-2); the
  phase-0 floor after a phase-3 command removed fails with "phase 0 used after a two-cycle
  command on phase 3" (315 errors in all, the first in cycle 61). The unchanged copy passes
  seed 1.

Earlier runs
------------

On tree ``e69c2bc`` (the scheduler and queue files unchanged since the run below):

* ``dv/run_tests.py --only top.server_rdimm.perf_starve`` (default ``-O1`` build): fails as
  listed, largest queue wait 286 cycles (reads 242, writes 286), the same figure as before;
  the figures of the run are in "Starvation bound under full load".
* A per-cycle trace of the scheduler and the queues of the channel (a probe module bound into
  ``ard_channel`` in a scratch build with ``-O0``, outside the suite and not committed,
  printing the batch direction, batch and starvation counters, credits, refresh pauses,
  maintenance blocks, the commands of the output register, and the pending, starved, row-hit
  and candidate vectors of both queues with every insert and issue): the same figures as the
  suite's run (286, reads 242, writes 286); its findings are in "Starvation bound under full
  load". No RTL was changed; no other test was run on this tree.

On the tree that joins this scheduler with the exclusive monitor, secure regions, fail-safe
state and ECC margin policy of the rest of the block (``e6aa073`` and its documentation
commits, no RTL change after it):

* ``make lint`` (Verilator ``-Wall`` and slang on both configurations, the Verible format
  check) and ``make elab`` (both configurations): pass. slang on ``ard_cmd_path_syn`` alone:
  no finding.
* SymbiYosys, the proofs of the blocks this unit owns (``sby -f`` on the ``.sby`` files, not the
  whole ``make formal``): ``ard_age_matrix`` at N 4 and 8 with one and with two insert ports,
  ``ard_rdq`` at 4 and 8 entries, ``ard_sched`` (credits) at 4-entry queues: every task
  passed. A planted fault on a copy (insert 1 made older than insert 0) failed the two-insert
  task at step 3 (``p_ins_youngest``), so that property is not vacuous.
* ``dv/run_tests.py --only unit.sched`` (seeds 1 to 4, both configurations): all pass; largest
  waits of the bench, server-rdimm 111 cycles with a cap of 48 (seeds 1 and 3), 160 with a cap
  of 128 (seed 4); automotive-x8 105 cycles with a cap of 48 (seed 2).
* ``dv/run_tests.py --only top.automotive_x8`` (all 83 runs of the list, tier full): 81 pass;
  ``rand_timing.s2`` and ``refresh_mode.s1`` fail as listed in the known issues (the timing
  engine's RDA inside a write recovery, and the refresh-mode test's REF count), as before the
  rebuild.
* ``dv/run_tests.py --only top.server_rdimm`` (all 88 runs of the list, tier full): 86
  pass; ``perf_starve.s1`` and ``refresh_mode.s1`` fail as listed in the known issues;
  ``refresh_mode.s1``, after its REF-count failure, now also stops on a device-model error
  (more than 8 REFs pulled in after the 4x to 1x change), which the tree before the rebuild did
  not show (README, known issues; not analysed).
  Performance (``PERF`` lines): sequential 99.62 %, 2:1 with write CRC 76.99 %, random two-rank
  85.26 %, idle row-hit read 10 cycles, corrected line 18 cycles: all met; largest queue wait
  286 cycles (reads 242, writes 286) against 160: missed, worse than the 220 cycles before
  the rebuild. The mechanism is not analysed (no trace was taken); the refresh pause of the
  wait counters and the 32-cycle batch limit did not bring the figure down under this load.
* Synthesis, flat, server-rdimm (``ARD_TIMEOUT=7200 syn/run_unit.sh ard_sched server_rdimm
  11afe76``, the same scheduler files): 123,009 cells, worst setup slack +159.2 ps, hold
  +93.7 ps (doc/units/synthesis.rst): the unit's timing and size targets are met.
* Synthesis of the joined command path, server-rdimm (``ARD_TIMEOUT=5400 syn/run_unit.sh
  ard_cmd_path_syn server_rdimm 43a1f58``): 101,118 cells, worst setup slack +349.6 ps, hold
  +97.4 ps; output register through the address read into the monitor's state +817.0 ps.

Earlier, before the join, a scratch build of the unit bench's automotive-x8 half alone
(``sched_env`` with ``CFG_AUTOMOTIVE_X8`` under a scratch top, ``-O0``, not part of the suite)
with other settings per seed: with the 32-cycle batch limit for a starved entry of the other
direction, seeds 1 to 8 passed every legality, bank-state, address, age, halt,
work-conservation and drain check, but seeds 1, 3, 5, 6 and 8 missed the bench's starvation
bound (largest waits 128, 148, 195 with a cap of 128, 131 and 137 cycles against the cap plus
64; every violation a write). Those settings are not among the suite's seeds; the cause was
not analysed.

Before the rebuild, in the integration run of the whole suite (``make test``) at server-rdimm
(README, "Measured results"): sequential 99.62 %, 2:1 with CRC 76.52 %, random two-rank 86.34 %,
idle 10 cycles, corrected line 18 cycles, largest queue wait 220 cycles (missed), and every
other scheduler test passed on both configurations.

Not yet built, simplified, risks
================================

* DDR5: no top level or channel of server-ddr5 runs the scheduler yet; the DDR5 branch is
  checked by the unit bench's DDR5 run only, against its own reference timing engine, not the
  DDR5 timing engine of the channel, the DDR5 DFI command stage or the monitor's DDR5 rules.
  Neither form was synthesized after this change (the DDR4 form has the same behaviour; its
  logic is written over the global bank index now, and its timing was not measured
  again). The admission limit per data-bus cycle of a line and the starvation
  behaviour at DDR5 are not measured against the server-ddr5 targets.
* DDR5: ``i_ph0_busy`` is checked, not used for placement (the scheduler's own flop decides);
  a phase-0 command that some other source adds at the channel (the DFI sequencer's MPR read
  joins the column slot on phase 0 when the scheduler's slots are empty) is not covered by the
  scheduler's flop and must itself avoid phase 0 after a phase-3 command.
* The starvation target (160 cycles with a cap of 128, ``perf_starve``) is missed: 286 cycles.
  The mechanism is in "Starvation bound under full load" (from a trace); the remedy outlined
  there is not built.
  The unit bench's own starvation bound is the cap plus 64 cycles (192 with a cap of 128),
  looser than that target, so the bench does not check the specification's figure.
* The changed queues have no synthesis figure (the joined command path ``ard_cmd_path_syn``
  has: +349.6 ps, doc/units/synthesis.rst); coverage and mutants were not run on the rebuilt
  scheduler.
* Within a bank, entries of one kind are served oldest first, not by QoS; QoS urgency is one
  level (AxQOS 8 and above) and orders the banks' candidates only.
* A read in retry is a miss of its bank like any other and gets the starved class only once
  starved (before the rebuild a retry took the starved row class at once).
* A bank gets no column command in the cycle after one of its own (the picked entry is still
  its bank's candidate in the next stage 2 and is masked): no loss with tCCD_L of 8 nCK, one
  cycle per same-bank pair at tCCD_L of 5 to 7 nCK.
* The row pick of the other batch direction can open rows ahead of a switch but never closes a
  row that holds hits of the batch direction; the batch direction's misses may close a row that
  the other direction opened. Under ``perf_rw_crc``'s traffic 8 to 9 % of the ACTs are closed
  without a column command (11 to 13 % before the batch end waited for just-opened rows).
* The two batch-end rules of the 2:1 mix (the throttle's end, the wait for just-opened rows)
  have no synthesis figure: both end in the mode register, from registered counts and the hold,
  and from the forwarded bank state against the per-bank hit summaries (one 64-bit OR), beside
  the picks rather than after them.
* The address read after the output register lengthens the joined command path into
  ``ard_cim``; ``ard_cmd_path_syn`` times it in one run (doc/units/synthesis.rst).
