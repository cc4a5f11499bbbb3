=====================================
ard_rdq, ard_wrq: transaction queues
=====================================

The read queue and the write queue hold the line requests between the arbiter and the
scheduler, in flops. The block specification is the architecture page, sections "Queues" and
"Command path".

Files
=====

======================  ========================================================================
module                  function
======================  ========================================================================
``ard_rdq``             read entries, states, reservations, wait counters, lookup port
``ard_wrq``             write entries, states, wait vectors, RMW requests, retirement
``ard_queue_rowtag``    per-bank open-row table, per-entry row-hit and bank-open tags (both
                        queues)
``ard_queue_bank``      per-entry one-hot bank and the same-bank age relation (both queues)
======================  ========================================================================

Both queues use the common ``ard_age_matrix`` (the read queue with two inserts per cycle,
``NINS = 2``, the write queue with one), the write queue also ``ard_age_pick`` (RMW request
order) and ``ard_ffs`` (free entry, retire pick).

Entries and states
==================

Every entry holds its line address, address parity, QoS and a state; datapath fields are
written on insert (enable, no reset), states and flags are reset.

Read queue: free -> pending (insert) -> issued (``i_issue``) -> free (``i_retire``) or
retry (``i_retry``). A retry entry returns to pending when an ACT of its own row is broadcast
after the retry pulse (the forced reopen); an ACT in the cycle of the retry pulse does not
count. ``o_pending`` is pending or retry, ``o_retry`` is retry. The entry also holds the port,
the reorder slot, the kind (port, RMW, scrub) and, for RMW reads, the write-queue index; the
lookup port multiplexes them by ``i_lookup_idx`` (combinational).

Write queue: free -> pending (insert) -> issued (``i_issue``; a counter loaded with
``wr_retire_dly`` counts down) -> retiring (count over) -> free (retire pulse). ``o_pending``
is pending and whole and ``rd_wait`` = 0 and ``wr_wait`` = 0 and not ``i_hold``.
``o_issued`` is issued or retiring or the ``i_issue`` of this cycle. ``o_count`` counts pending
entries (not yet issued), kept as a counter. ``i_merge`` changes no state (asserted to name an
unissued entry). ``i_whole_set`` sets whole; ``i_ins_supersede_*`` clears the youngest flag of
the older entry.

Wait vectors: ``rd_wait`` bits clear on ``i_rd_retire``; ``wr_wait`` bits clear on this queue's
own retire pulse. The wait vector of an insert is masked with the retire of the same cycle and,
for writes, with the valid entries, so an insert never waits for an entry that is already gone.

Timing of every output
======================

* ``o_alloc_ok``, ``o_alloc_idx``, ``o_mnt_rmw_ok``, ``o_mnt_scrub_ok``: combinational from
  registered state, used by an insert in the same cycle.
* Inserts, issues, retires, broadcasts in cycle *c* are visible in every other output from
  *c+1*.
* ``o_retire_*`` (write queue): combinational from the registered states and ``i_fwd_pending``
  (the lowest retiring entry without a pending forward), one per cycle; the entry is free from
  the next cycle, so the pulse and the free write-buffer line coincide with the CAM view.
* ``o_rmw_*``: registered request, held until ``i_rmw_ready`` (asserted stable).

Reservations
============

Reservations left: ``R = max(0, rsv_rmw - RMW reads held)``, ``S = max(0, rsv_scrub - scrub
reads held)`` (counters of the held kinds, updated on insert and retire). A port read needs more
than ``R + S`` free entries. An RMW read needs more than ``S`` free entries, plus one when its
own reservation is used up (``R`` = 0); a scrub read symmetrically. The extra entry makes the
two inserts of one cycle safe: both together never break a reservation, and both are allowed
only with at least two free entries (port read: lowest free index, maintenance read: highest
free index). The queues do not check that ``rsv_rmw`` and ``rsv_scrub`` are at least one; the
register file owns that limit.

Row-hit tags
============

``ard_queue_rowtag`` keeps, per bank, open/closed and the open row from the scheduler's
broadcasts. An ACT broadcast sets the hit bit of every entry of that bank to (entry row ==
opened row); a PRE or auto-precharge broadcast clears the bank's hit bits; a PREA broadcast
clears every bank of the ranks in the mask. An insert takes its hit bit from the table, or from
a broadcast of its bank in the same cycle. All of it in one cycle: per entry a bank compare and
an 18-bit row compare against the broadcast.

The read queue also gives the port insert's hit bit in its own cycle (``o_ins_hit``, from the
same lookup), for the scheduler's idle fast path, which may issue the read from the insert.

Wait counters and starvation
============================

A 12-bit saturating counter per entry starts at insertion and holds while ``i_wait_pause`` of
the entry's rank is set (the scheduler's refresh window of the rank: REF to the end of tRFC,
and an urgent refresh's drain). ``o_starved`` is set while the entry is pending (reads: pending
or retry) and the counter exceeds ``starve_cap``. A read keeps its count through a retry.

Bank of every entry
===================

Decoded once at insertion, for the scheduler, which reads no bank through a multiplexer:

* ``o_bank_oh``: the one-hot global bank (rank, bank group, bank) of every entry, written on
  insert (datapath, no reset: a free entry's bank is never used).
* ``o_same_older`` [j][i]: entries j and i share a bank and j is older. The same-bank relation
  is stored for the pairs i < j (reset, set on insert by one compare of the inserted bank
  against every entry's one-hot bank, and between the two inserts of one cycle) and combined
  with the age order; the scheduler finds each bank's oldest candidate with it.
* ``o_open``: the entry's bank is open, a tag like the row-hit tag (ACT of the bank sets it,
  a close clears it, an insert takes it from the table and the broadcasts of its cycle); an
  entry that misses in an open bank needs a PRE, in a closed bank an ACT.

The bank fields themselves are the line address's (``o_addr``).

Protocols
=========

The queues serve both protocols with the same logic. An entry's bank is its global bank index
(``gbank_of`` of the line address: bits 30:25, {rank, bg, ba} at DDR4 and {rank, bg[2:0],
ba[1:0]} in the controller line address of server-ddr5, doc/units/ddr5.rst, "Controller line
address and commands at server-ddr5"), so the one-hot bank, the same-bank relation, the open-row
table and the row-hit and bank-open tags are indexed by it unchanged (64 banks of two DDR5
ranks or four DDR4 ranks, 16 of one DDR4 rank). Where a queue needs the rank of an entry (the
wait-counter pause of the rank in refresh) or of a table bank (the PREA broadcast's rank mask),
it takes ``gb_rank(CFG, gb)`` of the global bank index, never the rank field of the address,
which at DDR5 holds bank-index bits. The row compare of the tags stays 18 bits (the DDR5 row is
17 bits with bit 24 zero). Nothing in the queues counts data cycles: a BL16 line of DDR5 is one
entry, one issue and one retire like a BL8 line. Bit 31 of the line address (the subchannel at
server-ddr5) is stored with the entry and read out with it; the queues do not interpret it.
Both queues run at ``CFG_SERVER_DDR5_CTRL`` (32 entries each, 64 banks of two ranks) under the
scheduler in the DDR5 run of the scheduler's unit bench (``unit.sched5``, doc/units/sched.rst,
"Unit testbench" and "What was run").

RMW requests
============

A write entry that is pending, not whole, has ``wr_wait`` = 0 and has not yet had its RMW read
accepted is a candidate; the oldest candidate (age matrix) is registered into ``o_rmw_*`` and
held until ``i_rmw_ready``; the entry is then marked, and the next candidate is chosen.

Assertions
==========

Inserts only into free entries, allocation indices free, the two inserts distinct, insert and
maintenance-insert allowed by the ok outputs, legal transitions (issue of pending, retire and
retry of issued, no retire and retry of one entry in one cycle), maintenance kinds, free counter
equal to the free entries, one retire per cycle and only of a retiring entry without a pending
forward, RMW request stable until accepted, merges and whole-sets of pending entries only, row
table: no open and close of one bank in one cycle, ACT only to a closed bank.

Decisions where the specification is silent
===========================================

* The read queue takes a port read and a maintenance read in one cycle: the common
  ``ard_age_matrix`` has a parameter for one or two insert ports (the port read is the older
  of the two), so both queues share one cell with one upper-triangle storage.
* A retired write is removed at once; the write buffer line is free in the cycle of the pulse.
* The port of a write is not stored (B is posted by the arbiter).

Verification
============

No unit testbench (the test plan gives the queues none). A scratch bench (not in the
repository) drives both queues with random traffic, partial writes with RMW reads, random holds
and forward pendings, retries, and the real scheduler and timing engine, and checks every issued
command against its queue entry; all assertions above ran in it for both configurations.
