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
``ard_sched_own``       starved owner of every bank (direction of its oldest starved entry)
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
  blocked, credit available (reads), the batch direction; while the bank's starved owner (below)
  needs a new row, only starved entries of the owner direction (its starved hits).
* ACT: entry pending (reads: also in retry), bank closed, not blocked, rank not drained; in an
  owned bank only starved entries (or reads in retry) of the owner direction.
* PRE: in a bank without an owner, the entry in retry, or a miss with no pending hit for the
  bank that could be served (hits of the entry's own queue and of the batch direction; hits of
  the other direction do not hold a bank, which could otherwise stay blocked for ever); in an
  owned bank only a starved miss (or a read in retry) of the owner direction, when no starved
  hit of the owner direction is pending.
* Early-close PRE (page policy): a bank open with no pending hit, in closed-page mode or in
  adaptive mode with fewer than ``page_hist_thr`` hits in the last 8 column accesses to the bank.
* Auto-precharge on the column command: closed-page mode, or adaptive mode with a low hit
  history, when fewer than two pending hits exist for the bank (the entry itself being one).

Bank owner
----------

``ard_sched_own`` gives every bank with a starved entry one owner direction, read or write: the
direction whose entry of the bank starved first. Entries of one bank belong to one rank, whose
wait counters pause together, so the first to starve is the oldest entry of the bank; when both
directions starve in the same cycle, the batch direction takes it. The owner's starved entries
own the bank until their column commands: no other entry gets an ACT or a PRE for it, and while
the owner needs a new row (a starved miss of the owner direction and no starved hit of it) no
other entry gets a column command to the open row, so nothing starts a new row streak or pushes
the owner's precharge later (tRTP, write recovery). Same-row hits of the owner's row stay
allowed (the owner then has a starved hit and needs no row). The bank passes to the other
direction when the owner direction has no starved entry left in the bank, or when it has had a
starved column command to the bank and only starved misses remain while the other direction has
a starved entry of the bank: starved entries of one bank of different rows are served one after
the other, alternating between the directions, and never close each other's row. The owner is
registered from the per-bank summaries (``ard_sched_bsum``) and reaches stage 1 as three
per-bank bits (owned by this queue, by the other queue, owner needs a row): one AND-OR level per
bank beside the existing summaries, no search and no chain.

Priority and selection
======================

An entry is *aged* when its wait is above ``starve_prep`` (the queues' ``o_prep``, reset 96)
or it is starved (wait above ``starve_cap``). Within a queue, across the banks' candidates, both
picks take starved entries oldest first, then aged entries oldest first, then urgent QoS (AxQOS
8..15) oldest first, then the oldest: an entry about to starve gets its row and column commands
ahead of younger urgent ones, so fewer entries reach the cap. The three class tests are OR trees
side by side; only the selection among them is a priority multiplexer before the age pick.
Within a bank the candidates are its oldest hit and its oldest miss, so a younger urgent entry
does not pass an older one of its bank and kind (the oldest is the longest waiting and the first
to be aged or starved); QoS urgency orders the banks. Column commands are always row hits, so
the row-hit term orders the row slot against the column slot only. Row slot: maintenance, then a
starved entry's row command of either direction, then the row pick of the batch direction, then
that of the other direction, then an early-close PRE (lowest bank index). Column slot: the pick
of the batch direction.

Starvation protection: a starved entry that is legal in stage 1 can still be blocked in stage 2
by the previous pick (tCCD_L, rank switch, tRRD), and younger picks could repeat that block. While
such an entry exists, commands that are not starved yield: column commands of its rank and bank
group and of other ranks, ACTs of its rank.

Tried and measured, not kept: the bank owner, the stage-1 classes and the stage-2 protection
taken at the preparation age (an aged entry owning its bank from ``starve_prep`` on, with the
early precharge). Under ``perf_starve``'s load most entries pass 96 cycles, so the owner and the
protection engaged for most banks and held row hits back: largest wait 214 cycles against 179
with the owner at the cap, ``perf_rw_crc`` 75.65 % ("What was run").

Row against column in one cycle: never the same bank, never the same rank for a rank-level
command (the row command is dropped, or the column command for an urgent maintenance command);
never the same phase (the row command moves one phase later, two with gear-down, else the column
command, else one is dropped); a PRE in the row slot turns the column command's auto-precharge
off, so there is one close broadcast per cycle.

Read/write batching
===================

Read mode switches to write mode when writes wait and no read waits, or, while no read is
starved, after ``rd_min_batch`` column commands when the write-queue level reaches
``wr_hi_wm`` (or, while the admission throttle holds, when writes are at least half of the
waiting entries: the throttle keeps the write queue below ``wr_hi_wm``). Write mode switches
back when reads wait and no write waits, or, while no write is starved, after
``wr_min_batch`` when the level is at ``wr_lo_wm`` or below. Turnarounds come from the timing
answers.

Starved entries. A direction *holds* the batch while it has a starved pending row hit that its
bank lets it take (not in a bank that the other direction owns and needs a new row for), or
while a starved entry's ACT of that direction is in the output register or was there in the
cycle before (its row-hit tag follows one cycle later): no batch ends between a starved entry's
ACT and its column command. A starved entry of the other direction ends the batch at once (the
column commands already placed complete) when the batch direction does not hold it and either
has no starved entry or the other direction holds (its starved entry can be served): starved
misses of both directions are prepared side by side by the row slot, which takes either
direction's row commands, and the batch goes to the first that can be served, so batches do not
alternate while neither can. A held batch ends once the hold is gone: a starved hit of the batch
direction is picked first (starved class) and leaves the hold with its column command.

Earlier forms (measured in ``perf_starve``, server-rdimm, before the bank owner): a batch end
after 8 column commands or 32 cycles of a starved entry of the other direction (largest wait
286 cycles, the form the owner replaced), and, tried and removed before that, an immediate
batch end without a bank owner, a batch time limit of three quarters of ``starve_cap``,
starved misses of both directions holding their bank and an admission hold while an entry is
starved (204 cycles).

Starvation bound under full load
================================

The target: with a starvation cap of 128, no request waits more than 160 cycles under full load
(queue insertion to the DFI column command, less the cycles its rank spends in refresh, which
the wait counters skip too: "Wait counters and refresh").

The mechanism that missed it (per-cycle trace of ``perf_starve`` on ``e69c2bc``, before the bank
owner; 286 cycles, reads 242, writes 286): a starved write and a starved read of one bank and
different rows. Each direction's starved miss could close the bank (a starved hit of the other
direction did not hold a row), and while both directions had starved entries the batches ended
every 8 commands or 32 cycles: the write's row was opened during a read batch and closed again
by the read's starved PRE before a write batch came, the read's row opened and closed by the
write's PRE in the next write batch, four ACT/PRE round trips of about tRC each before the read
and then the write were served. The other large waits came in pairs of one bank at the same
time. The bank owner removes that mechanism: one direction owns the bank, and the other cannot
close its row.

Argument. Times in controller cycles of 4 nCK, at the test plan's timing sets (DDR4-3200: tRCD
= tRP = 22, tRAS 52, tRTP 12, write recovery WL + 4 + tWR = 44 nCK (50 with write CRC),
write to read WL + 4 + tWTR_L = 32 nCK, tRRD_S/L 4/8, tFAW 16 nCK (x4), rank switch 2 nCK;
DDR5-3200: tRCD = tRP = 26, tRAS 52, tRTP 12, write recovery CWL + 8 + tWR = 80 nCK, tCCD_L_WR
32, tFAW 32 nCK, a BL16 line two cycles on the data bus).

* Pipeline: the queue's flag of cycle *c* is in the owner register at the end of *c*, in the
  stage-1 classes at the end of *c+1*, in the pick of *c+2* and in the output register in *c+3*;
  the command path to the DFI adds about one more: about 4 cycles from the flag to the DFI.
* Service of one starved entry whose bank it owns: a hit needs its column command, behind at
  most a batch turnaround when it is of the other direction (write to read 8 cycles, read to
  write 3): at most 4 + 8 = 12 cycles. A miss needs the PRE (at most 13 cycles after the bank's
  last ACT or write at DDR4, tRAS or write recovery with CRC; 20 at DDR5, write recovery), tRP
  (6; DDR5 7), the ACT, tRCD (6; DDR5 7) and the column command; the turnaround overlaps the
  PRE and ACT, as the row slot takes either direction's row commands and the batch switches only
  when the entry's hit is ready: at most 4 + 13 + 6 + 6 + 1 = 30 cycles at DDR4, 4 + 20 + 7 + 7
  + 2 = 40 at DDR5. tRRD and tFAW (4 ACTs in 4 cycles at x4) add a cycle or two when other
  starved entries of the rank activate in the same window.
* At DDR4 a starved entry that owns its bank is therefore served within 128 + 30 = 158 cycles
  of its insertion, inside the 160 of the target, with 2 cycles to spare for the slots (below).
  At DDR5 the same case takes up to 128 + 40 = 168 cycles: the margin of 32 cycles is shorter
  than the DDR5 service of a miss behind a write's recovery (80 nCK). Meeting 160 there needs
  the preparation to start before the cap (the precharge at ``starve_prep``); the form of that
  tried at DDR4 ("Priority and selection") cost more than it gave under full load, and a
  DDR5-only form was not built.
* Entries ahead in its bank: an older starved entry of another row owns the bank first and is
  served first; the entry's service follows, up to a second service time (the owner passes the
  bank on at once). That case exceeds 160 at both protocols. Same-row entries ahead cost one
  column command each (tCCD_L, 2 cycles). Preventing it would need the bank's entries of other
  rows ahead of an entry to be served before the entry reaches the cap; the aged class of the
  picks (wait above ``starve_prep``) moves them ahead of younger urgent entries, which makes
  the case rarer, not impossible.
* Entries ahead across banks: the column slot serves one column command per cycle, the row slot
  one row command; starved entries go first in both (the row slot takes a starved entry's row
  command of either direction), so each starved entry of another bank ahead can delay a ready
  entry by one slot, at most the number of starved entries, which the admission limit bounds
  (below: at most about 32 pending entries of both queues at the reset cap, 16 per subchannel
  at DDR5).

So the bound of the cap plus 32 cycles follows, at DDR4, for a starved entry with no starved
entry of another row ahead in its bank and few starved entries ahead across banks; it does not
follow at DDR5 for a miss behind a write's recovery, nor at either protocol for a second
other-row entry of the same bank. The measured figures are in "What was run"; where they miss
160, the known-issues list carries the figure.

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

For the starvation bound the limit is the number of entries that can be ahead of a starved
entry: every entry ahead of it is pending, so at most the limit (and the few that the arbiter's
pipeline adds) are ahead, in total over both queues and all banks, however many are starved
together. It is a total, not a per-bank limit: the arbiter's allocate-ok is one signal for all
banks, and a per-bank hold would stop every port behind one busy bank. Entries of one bank
with different rows ahead of a starved entry are what the bound is sensitive to ("Starvation
bound under full load"); under random addresses over 64 banks with about 32 entries pending,
two or more such entries ahead of one entry are rare, not excluded.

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
A bank without a starved entry has no owner in the next cycle, and only an owned bank records
that its owner was served (``ard_sched_own``).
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

Not yet run: the committed bench (``8c77b3c``: caps by seed, case A's hit stream on 70 % of the
cycles, case B's rows of their own) on any scheduler, including the starved-owner scheduler
(the tree that merges it, ``63fe2c9``); its sources passed the Verible format check. The
failing seeds are listed in the known issues with the figures above.

What was run
============

Bank owner and starved batches (commits ``f67ba07`` to ``634c5a8`` of this change; the unit
benches of the tree are those before their cap-plus-32 bound):

* ``dv/run_tests.py --build build --jobs 2 --build-jobs 2 --tier full --only
  top.server_rdimm.perf_starve`` on ``f67ba07`` (bank owner at the cap, immediate batch end,
  starved row command first in the row slot): largest queue wait 179 cycles (reads 172, writes
  179) against 160, 14,654 cycles for the 6,000 lines (14,879 before), 5,133 ACTs.
* ``--only top.server_rdimm.perf_`` on ``4d93598`` (owner, classes and protection at the
  preparation age 96, early precharge): largest queue wait 214 cycles (reads 205, writes 214),
  15,314 cycles; ``perf_seq`` 99.62 %, ``perf_rw_crc`` 75.65 %, ``perf_rand2r`` 85.08 %, idle
  row-hit read 10 cycles, corrected line 18 cycles. Not kept (see "Priority and selection").
* SymbiYosys on ``4d93598`` (``sby -f`` of ``ard_sched.sby``, ``ard_rdq.sby``,
  ``ard_age_matrix.sby``): every task passed (the scheduler's credit proof, the read queue at 8
  entries, the age matrix at 8 entries).
* ``--only top.server_rdimm.perf_`` on ``634c5a8`` (the tree of this page: owner, classes,
  protection and batches at the cap, the aged class in both picks): largest queue wait 186
  cycles (reads 170, writes 186) against 160, missed; 14,692 cycles for the 6,000 lines, 5,265
  ACTs; ``perf_seq`` 99.62 %, ``perf_rw_crc`` 76.92 %, ``perf_rand2r`` 85.26 %, idle row-hit
  read 10 cycles, corrected line 18 cycles: met. The best figure of the three forms is
  ``f67ba07``'s 179 cycles, whose other figures were not measured.
* On ``634c5a8``: ``verilator --lint-only -Wall`` on ``ard_ddrc_server_rdimm``,
  ``ard_ddrc_server_ddr5`` and ``ard_ddrc_automotive_x8``, ``slang`` on server-rdimm: no
  finding. ``sby -f ard_sched.sby`` and ``sby -f ard_rdq.sby``: pass. Verible's format check
  of the changed files: pass after a format-only change of ``ard_sched.sv``.
* Not run on this tree: the whole top-level lists of the three configurations, the unit benches
  (``unit.sched``, ``unit.sched5``, ``unit.chan5``), synthesis (``syn/run_unit.sh ard_sched
  server_rdimm``); no per-cycle trace of the remaining misses was taken.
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
* The starvation target (160 cycles with a cap of 128, ``perf_starve``) is missed: 186 cycles
  on this tree (179 with the owner alone, 286 before it; "What was run"); the argument in "Starvation bound under full load" covers a
  starved entry that owns its bank at DDR4, not a second other-row entry of the same bank
  ahead of it, nor a miss behind a write's recovery at DDR5 (40 cycles of service against a
  margin of 32). No per-cycle trace was taken of the runs with the owner.
* Starved entries are served oldest first within a queue (the age matrix) and within a bank
  (the owner); across the two queues there is no age relation: the batch goes to the direction
  whose starved entry can be served first, not to the older of the two queues' oldest starved
  entries. A registered global owner found with a cross-queue age relation was not built.
* ``i_rq_prep`` and ``i_wq_prep`` have default values (0: no aged class) so that a bench that
  does not connect them still builds; ``ard_channel`` connects them. The unit benches'
  environment (``dv/unit/sched``) did not connect them when this was written, so the benches
  run without the aged class.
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
  row that holds hits of the batch direction.
* The address read after the output register lengthens the joined command path into
  ``ard_cim``; ``ard_cmd_path_syn`` times it in one run (doc/units/synthesis.rst).
