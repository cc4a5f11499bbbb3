=====================================
ard_arb: collision and QoS arbiter
=====================================

``ard_arb`` grants one line request per controller cycle over the read and write line requests
of all ports (``2 x NUM_PORTS`` requesters), looks every granted line up in a CAM over the read
and write queues and over its own pipeline, and then inserts it into a queue, merges it into a
queued write, or turns it into a forwarding request from the write buffer. Its grant order is
the memory order for overlapping lines. The block specification is the architecture page,
sections "Request flow and ordering", "Arbiter and CAM" and "Queues".

Files
=====

===================  ===========================================================================
module               function
===================  ===========================================================================
``ard_arb``          pipeline stages, bypass, decisions, hold and forward-pending vectors,
                     routing to the channels, maintenance-write selection
``ard_arb_opcred``   write-buffer operation credits and outstanding operations of one channel
``ard_arb_grant``    effective QoS, aging, per-port bandwidth credits, round robin, grant
``ard_arb_cam``      compare of one line address against all read- and write-queue entries of
                     every channel
``ard_arb_fwd``      forward wait slots, forward issue, forwarding credits, outstanding forwards
                     (one instance per channel)
``ard_arb_excl``     exclusive monitor: entries, write clears, pass check, lock of a passing
                     write's lines, answers to the ports
===================  ===========================================================================

Interfaces
==========

* Port requests (``i_rd_*``, ``i_wr_*``): valid/ready per port. ``o_rd_ready[p]`` /
  ``o_wr_ready[p]`` is high in the grant cycle only; at most one of all ready bits is high in a
  cycle. The request payload must stay stable while valid is high and ready low (asserted).
  A write is accepted only while a write-buffer operation credit is free (see Credits).
* Read queue: ``o_rq_ins_*`` is driven in the cycle of the insert, only while
  ``i_rq_alloc_ok`` is high, at ``i_rq_alloc_idx`` of the same cycle (combinational).
* Write queue: ``o_wq_ins_*`` likewise with ``i_wq_alloc_ok`` / ``i_wq_alloc_idx``;
  ``o_wq_merge_*`` in the cycle of a merge; ``o_wq_hold`` and ``o_wq_fwd_pending`` are
  registered.
* Write buffer: ``o_wb_op_*`` in the same cycle as the queue insert or merge it belongs to;
  ``i_wb_op_done`` pulses once per operation, in the order the operations were sent.
* Forwarding: ``o_fwd_*`` registered, one request per pulse; ``i_fwd_done`` pulses once per
  request, in request order. ``o_fwd_event`` pulses with every ``o_fwd_valid``.

* Maintenance writes (``i_mw_*``, ``o_mw_ready``): one whole line per grant from the scrub
  unit (write-backs, ECC initialization fill), with byte parity, address parity and poison.
  ``o_mw_ready`` is the grant (one cycle). It is granted instead of the ports when no port
  request is eligible, while ``i_port_hold`` is high (the ports then get no grant at all), or
  once it has waited 15 cycles; it takes a write-buffer operation credit like a port write.
  A weak write (``i_mw_weak``, the scrub write-back) yields to every write it meets: in stage D
  a weak write whose ``wr_cand`` is not empty (a same-line write in the queue or completed in
  stage D ahead of it) is dropped (``o_mw_drop``), its credit returns in the same cycle and it
  holds no candidate. A strong write (the fill) is a write like any port write.
* Write snoop (``o_wr_snoop_valid``, ``o_wr_snoop_addr``): every insert or merge of stage D,
  with its line address, combinational; the scrub unit compares it with its pending
  write-backs (doc/units/scrub.rst, "Write-back ordering").
* Write completion (``o_wr_done``, combinational): ``dec_is_wr && dec_done``, the one point
  where every granted write line (port or maintenance) leaves the pipeline, whatever its fate:
  a new write-queue entry, a merge, a weak-write drop or a failing-exclusive drop. One per
  cycle at most, in grant order. The scrub unit counts the writes in the pipeline with it
  (grants less completions) for its quiesce busy term; a new drop reason of stage D is part of
  ``dec_done`` and so of this output. An assertion checks that it equals insert or merge or
  drop.

Assumptions on the neighbours (the unit testbench models them so): a queue insert or merge is
visible in ``i_rq_*`` / ``i_wq_*`` in the next cycle; ``i_wq_issued`` includes the issue in the
scheduler's output register; the write queue clears ``i_wq_youngest`` of the superseded entry
when it inserts the new one; the write queue never retires an entry whose
``o_wq_fwd_pending`` bit is high (asserted); ``o_wq_hold`` masks only the write issue of an
entry; a merge that completes a line, and an RMW merge, set ``i_wq_whole`` only once the line is
in the write buffer.

Pipeline
========

Four stages; every stage holds one request or a bubble; the stages behind the decide stage
advance together.

``G`` grant (cycle *g*)
  ``ard_arb_grant`` picks one requester; its payload is registered into the compare stage.
  Grants stop while the compare stage cannot move on (stall, see Hazards).

``C`` compare (*g+1*)
  ``ard_arb_cam`` compares the line address with every valid read- and write-queue entry
  (32-bit equality, 64 + 64 comparators in server-rdimm). Registered into the reduce stage:
  ``rd_hits`` (same-line read entries), ``wr_hits`` (same-line write entries) and
  ``wr_cand``, the youngest same-line write entry (``wr_hits & i_wq_youngest``), one-hot.

``R`` reduce (*g+2*)
  ``wr_cand`` is encoded to an index; registered into the decide stage.

``D`` decide (*g+3*)
  The decision below; queue insert or merge, write-buffer operation, or entry into a forward
  wait slot.

Bypass: a request in stage C or R does not yet see the requests ahead of it in the queues. In
every cycle in which stage D completes a request, the requests in C and R compare their line
with it: a same-line write that was inserted at entry *X* sets ``wr_cand = {X}`` and adds *X* to
``wr_hits``; a merge into *X* sets ``wr_cand = {X}``; a read inserted at entry *Y* adds *Y* to
``rd_hits``. Every cycle, a retire pulse clears the retired entry from ``rd_hits``, ``wr_hits``
and ``wr_cand`` in stages C, R and D, so no in-flight state names a freed entry.

Idle bypass: a read granted while the write queue has no valid entry, no write is in the
pipeline and stages R and D are empty (and C is empty or holds another such read) skips the
CAM: it is inserted into the read queue from stage C in cycle *g+1*, one cycle after the grant.
No hazard is possible then, because forwarding and merging need a write entry.

Decisions (stage D)
===================

=================================  ===========================================================
request and CAM result             action
=================================  ===========================================================
read, ``wr_cand`` = {k}            forward from entry *k*: enter a forward wait slot
read, no same-line write           insert into the read queue
write, ``wr_cand`` = {k}, *k* not  merge: ``o_wq_merge_idx = k``, write-buffer operation with
issued, no forward from *k*        ``o_wb_op_merge = 1`` (newer bytes win)
committed, merge not given up
write, otherwise                   new entry at ``i_wq_alloc_idx``: ``o_wq_ins_rd_wait =
                                   rd_hits``, ``o_wq_ins_wr_wait = wr_hits``, supersede *k* if
                                   ``wr_cand`` = {k}, ``o_wq_ins_whole`` = all mask bits set,
                                   write-buffer operation with ``o_wb_op_merge = 0``
=================================  ===========================================================

"Forward committed" means held in a forward wait slot or sent and not yet done; reads still in
the pipeline behind the write are younger and do not stop its merge. Stage D stalls (and with it
stages C, R and the grant) while a read insert finds ``i_rq_alloc_ok`` low, a new write entry
finds ``i_wq_alloc_ok`` low, or a forward finds every wait slot full. Nothing accepted is
dropped.

Hold protocol
=============

``o_wq_hold`` is registered. A write in stage C (compare in cycle *c*) adds its ``wr_cand``
*k* to the hold of cycle *c+1*; in stage R it keeps it (with the bypass applied), so the hold is
visible in *c+1* and in the write's first cycle in stage D. There the write either merges or
gives the merge up for good (``dec_nomerge``: the candidate was issued, was forward-committed,
or retired) and waits only for ``i_wq_alloc_ok``; a stalled write therefore holds nothing. A
merge in cycle *t* thus always has the hold visible in *t* and *t-1*, so the scheduler pick that
could still issue *k* is already visible in ``i_wq_issued`` in *t*. The one exception is an
entry inserted by the request ahead in *t-1*: it is not in the queue before *t*, so the
scheduler cannot have picked it, and the hold is visible from *t* on.

``o_wq_hold[k]`` also stays set while any write-buffer operation for *k* is outstanding (merge
or new line, from the cycle after the operation is sent up to and including its
``i_wb_op_done``), so the scheduler never issues a line before its data is in the write buffer.
Held entries are at most the candidates of the two writes in stages C and R plus the entries of
``WBUF_OP_CREDITS`` outstanding operations, so a full write queue always drains.

Forwarding
==========

A forwarded read waits in one of ``FWD_WAIT_SLOTS`` (8) slots (entry, port, reorder slot). A
slot may send its request when entry *k* is whole (``i_wq_whole[k]``), no write-buffer
operation for *k* is outstanding and a forwarding credit is free; among ready slots the pick is
round robin, one request per cycle, registered onto ``o_fwd_*``. Slots are independent, so a
read waiting for a partial write (for its RMW merge) does not block forwards from other lines;
only when all slots wait does a further forwarded read stall the pipeline, until an RMW merge
completes. Later reads of the same line also find the write entry and forward from it (or from
a younger write), so they stay behind it. ``o_wq_fwd_pending[k]`` (registered) is set in the
cycle after a read in stage C finds *k* as ``wr_cand``, while the read is in stages R and D,
while a wait slot holds *k*, and while a sent forward from *k* has not seen its
``i_fwd_done``. A retire of *k* in the compare cycle itself is masked by the CAM, so the read
then goes to the read queue (the write has reached the DRAM).

Exclusive monitor
=================

``ard_arb_excl`` (architecture page, section "Ports: exclusive access and secure regions")
sees every grant, port or maintenance, in the cycle after it (stage M, the request's first
cycle in stage C), so it works in the memory order, one request per cycle. It holds
``EXCL_ENTRIES`` entries (server-rdimm 16, automotive-x8 4, a field of ``cfg_t`` checked by
``cfg_ok``) of {port, AxID, AxADDR[6:0], AxSIZE, AxLEN, up to 128 / line bytes line addresses,
number of lines recorded} and an age order (an antisymmetric matrix written at allocation).

* Exclusive read, first line: the entry of its port and ID is replaced; else the lowest free
  entry; else the oldest. The line is recorded; the port remembers the entry, and the read's
  later lines are appended while the entry still belongs to that port and ID.
* Written line (a port write, a line of a passing exclusive write, a strong maintenance write;
  not a weak scrub write-back, which writes back what the line holds): every entry that has
  recorded that line ends. The line address is the mapped one, so aliases of a line meet.
* Exclusive write, first line: it passes when the entry of its port and ID exists, has all the
  lines of the shape recorded, the same AxADDR[6:0], AxSIZE and AxLEN, and the first line
  equals the write's. The entry ends either way. A passing write's lines are written like any
  write; a failing one's lines are flagged in stage M (``o_drop``), carried through stages C, R
  and D and dropped in stage D like a weak write (no queue insert, merge, snoop or write-buffer
  operation; its credit returns at once), so none of its bytes is written. Later lines of the
  write follow the first one's decision.
* Atomicity: in stage M of an exclusive write's first line every other port's write is held
  out of the grant (the lock is not yet registered); from the next cycle, while a passing
  write is in progress (up to stage M of its last line), other ports' writes to its recorded
  lines are held (``o_wr_block``, a compare of each port's write-request address with the other
  ports' locked lines, in front of the grant). Reads are not held: a read between the lines of
  an exclusive write may see some of its lines, as with any multi-line write.
* Answer: two cycles after the first line's grant, to the port's write side (``o_resp_*``),
  and the pass and fail counter events (EXCL_PASS_COUNT, EXCL_FAIL_COUNT).

The later lines of a passing write are the lines its read recorded, because the address map is
the same function of the AXI address for both (asserted). A misbehaving master that sends the
write before its read's lines are all granted fails (the entry is incomplete). Maintenance
writes are not held by the lock: the ECC initialization fill runs while the ports are held, and
patrol write-backs are weak.

Timing: stage M compares the line address with every recorded line (server-rdimm 16 x 2, at
automotive-x8 4 x 4 32-bit compares) and the port and ID with every entry, in parallel, into
the entry valid bits and ``o_drop``; ``o_wr_block`` adds a 32-bit compare and an OR over the
other ports' locked lines (server-rdimm 3 x 2 per port) in front of the grant's eligibility.
Not yet synthesized.

Credits
=======

``WBUF_OP_CREDITS`` operation credits: a write is granted only while a credit is free; the
credit is taken at the grant (so stage D never waits for one) and returns with
``i_wb_op_done``. ``FWD_CREDITS`` forwarding credits: taken when a slot sends, returned with
``i_fwd_done``.

QoS
===

Per requester: ``eff = min(15, AxQOS + port_prio[p] + age)``, where ``age`` counts one step per
``aging_step`` cycles waited (saturating at 15, cleared at the grant; ``aging_step = 0``
disables aging). With ``credit_en``, each port has a credit counter that gains
``credit_rate[p]`` every 16 cycles up to ``credit_max[p]`` and loses one per line granted; a
port at zero credit competes at a level below every credited requester and is served only when
no credited requester waits. Among the requesters of the highest level, a round robin picks.

Latency
=======

* Read through the idle bypass: grant in *g*, read-queue insert in *g+1*; one read per cycle
  sustained while no write is present.
* Other requests without stall: decision in *g+3* (insert, merge or wait-slot entry); a
  forward is on ``o_fwd_*`` at the earliest in *g+5* (slot written in *g+3*, picked in *g+4*).
* Throughput: one grant per cycle. Writes are limited by the operation credits: at most
  ``WBUF_OP_CREDITS`` (4) writes between grant and ``i_wb_op_done``, that is 4 writes per
  (4 + write-buffer operation latency) cycles.

Timing
======

Longest paths (estimates; the measured figures are in doc/units/synthesis.rst): the grant (one 4-bit saturating add, an
all-pairs 5-bit compare over 8 requesters, the round robin) in parallel with the stall chain
``i_wq_issued`` / ``i_*_alloc_ok`` -> decision -> ``advance`` -> grant enable -> ready and
payload select; the compare stage (address fan-out to 128 comparators, 32-bit equality, bypass
multiplexer, OR into the hold and forward-pending vectors); the queue insert outputs, which are
combinational from ``i_*_alloc_ok`` by the interface contract.

Verification
============

The unit testbench (CAM and hazards, both configurations) is written from this page by another
member. During design the RTL was run in a scratch bench (not in the repository): random reads
and writes from all ports to six lines (heavy collisions), full and partial masks, queue models
with random retire delays and random ``alloc_ok`` drops, a scheduler model with the two-cycle
pick-to-issue latency that issues any unheld eligible entry, a write-buffer model with in-order
done pulses and an RMW model; read data (DRAM or forwarded) and the final DRAM contents are
checked against a memory updated in grant order, with all assertions on. 16 seeds x 5 traffic
mixes (one of them reads only, checking the insert in *g+1* after every grant that did not
meet a full read queue) passed in each configuration. Removing the bypass, the candidate hold,
the forward-commit check of the merge or the write-queue-empty condition of the idle bypass each
made it fail. A directed scratch run of ``ard_arb_grant`` checked the AxQOS order, equal round
robin shares, aging, credit shares, work conservation and credit over AxQOS. Yosys (``proc;
check -assert``) finds no latch, loop, undriven or multiply driven net in either configuration.

The exclusive monitor has its own unit bench (``dv/unit/excl``, ``tb_excl``): both
configurations side by side, random exclusive reads of every legal shape over three 128-byte
blocks, exclusive writes that repeat the port's last read or take a random shape, normal reads
and writes of the same lines, weak and strong maintenance writes, one grant per cycle among the
requests the monitor does not hold back; every cycle ``o_wr_block`` of every port, ``o_drop``
and the answers are compared with a reference written from this page (``excl_ref``). The bench
also compares the port's exclusive-rule check with an implementation of the AXI rules
(``excl_rules``): every AxLEN of 0 to 31, AxSIZE, offset 0 to 255, burst type, with random
AxCACHE, and 20,000 random bursts.

Channels (server-ddr5)
======================

With ``CFG.NUM_CH = 2`` (the two subchannels of server-ddr5; ``with_ch_cfg`` of ``ard_pkg``,
and ``ddr5_shared_cfg`` of ``ard_ddr5_pkg`` gives the shared units' ``cfg_t`` of server-ddr5)
the arbiter serves the read queue, write queue and write buffer of each channel. The DDR4
configurations have ``NUM_CH = 1``, and every channel-indexed port is then an array of one
element, bit for bit the interface and the behaviour of before.

* Channel of a line: bit 31 of the controller line address, ``CH_SEL_BIT`` of ``ard_pkg``
  (``doc/units/ddr5.rst``, "Controller line address and commands at server-ddr5"): the
  subchannel, set by the port's DDR5 map and its conversion ``d5_ctrl_addr``
  (``ard_port_map``). With one channel bit 31 is the reserved bit (always 0) and every line
  goes to channel 0.
* Interfaces: every queue, write-buffer, forwarding and maintenance-write signal, the port hold,
  ``o_mw_drop``, ``o_wr_done`` and the write snoop are arrays over ``NUM_CH`` (index *c* is
  channel *c*). An insert, merge or write-buffer operation drives the payload to every channel
  and the valid to the line's channel only; ``o_wr_done[c]`` and ``o_wr_snoop_valid[c]`` report
  the writes of channel *c*, so a channel's scrub unit counts only its own completions.
  ``o_fwd_event`` is the OR of the channels' forwarding requests (one count when both forward in
  one cycle).
* One pipeline, one grant per cycle for both channels: the grant order stays the memory order
  over all lines. A read-queue or write-queue insert waits for ``i_rq_alloc_ok`` /
  ``i_wq_alloc_ok`` of its own channel, a forwarded read for a wait slot of its own channel.
  While stage D waits, the pipeline stalls for both channels (a full queue of one subchannel
  holds back the requests of the other; see "Not yet built or weak").
* CAM: the compare covers the entries of both channels side by side (entry *i* of channel *c*
  is element ``c * depth + i`` of the hit, candidate, hold and forward vectors). Each entry of
  channel *c* holds channel-select bit *c* (asserted), so a same-line conflict can only lie within
  one channel: the CAM compares the other 31 bits of each entry and qualifies the entries of a
  channel with one channel-match bit. The compare count at server-ddr5 (2 x 32 read and 2 x 32
  write entries) equals that of server-rdimm's 64-entry queues, and the hit vectors of the other
  channel are zero, so the decision, hold and forward-pending logic never crosses channels
  (asserted in stage D).
* Forwarding and merging: a read forwards from the write buffer of its own channel (one
  ``ard_arb_fwd`` with its wait slots and ``FWD_CREDITS`` per channel); a write merges into an
  entry of its own channel's write queue. Hazard (wait) vectors go to the write queue of the
  line's channel and name only its entries.
* Credits: ``WBUF_OP_CREDITS`` operation credits per channel (``ard_arb_opcred``); a port write
  is eligible only while its channel has a free credit, so a channel without credits does not
  stop the writes of the other.
* Maintenance writes: one requester per channel (that channel's scrub unit and ECC
  initialization fill; the line address must be of that channel, asserted). A maintenance write
  is urgent when its channel holds the ports or when it has waited ``2**MW_AGE_W - 1`` cycles;
  urgent requesters go before the ports, others take cycles in which no port request is
  eligible; between two requesters of the same kind the channel not served last goes first. The
  ports are held while any channel holds them.
* Same-ID order across channels: the arbiter keeps the grant order within each channel only;
  the ports' reorder buffers return the lines of a transaction in order whatever channel
  delivers them, so the AXI same-ID order does not depend on the arbiter (architecture page,
  "Request flow and ordering"; ``doc/units/port.rst``, "Same-ID order across subchannels"). The
  reorder buffers take one line write per channel per cycle (one RAM bank per channel,
  ``doc/units/port.rst``, "Reorder buffer: one fill per channel per cycle").
* Scrub write counting: the scrub unit of channel *c* counts the writes in flight to its
  channel (``i_port_wr_grant`` of ``ard_channel``): the top level gives it the port writes
  granted in that cycle whose line has channel-select bit *c* (the grant is the port's
  ``o_wr_ready``), beside its own maintenance writes and ``o_wr_done[c]``.

Verification at two channels: ``unit.arb_ch2`` (``dv/unit/arb_ch2``), the bench of
``dv/unit/arb`` with its queue, write-path and scheduler models once per channel, at
``ddr5_shared_cfg(CFG_SERVER_DDR5)``. Its lines are controller line addresses of server-ddr5
(channel bit 31, global bank index {rank, bg[2:0], ba[1:0]} in bits 30:25, bit 24 zero) and its
hot lines come in pairs that differ only in the channel bit, so a compare across channels would
show as false hazards, merges into the other line or forwards of the other line's data. Checked
on every cycle: each insert lands in the queue of its line's channel, wait vectors equal the
same-line entries of that channel, merges go into an unissued entry of the same line, forwards
come from a whole entry of the read's line, reads return the data of the newest older write, one
insert or write-buffer operation per cycle over both channels, and every channel must see
inserts, merges and forwards.

Runs of the channel change (tree ``1248d73``; the DDR4 runs on a copy of its working tree whose
only difference is the then unused ``ddr5_shared_cfg``), each through ``dv/run_tests.py --jobs 2
--only <name>``: ``unit.arb`` seeds 1 to 8 and ``unit.arb_ch2`` seeds 1 to 8 pass (at two
channels about 2,100 DRAM reads, 1,000 to 1,900 write entries, 250 to 1,500 merges and 1,400
to 2,300 forwards per channel and seed); automotive-x8 ``rand_mix``, ``war_hazard``, ``excl``
(seeds 1, 2), ``bursts``, ``backpressure``, ``smoke``, ``scrub_race``, ``scrub_demand``,
``scrub_init``, ``scrub_init_pw``, ``decerr`` and ``sec`` pass; server-rdimm ``rand_mix`` (seeds
1, 7), ``smoke`` (1, 2), ``excl`` (1, 2), ``bursts``, ``backpressure``, ``scrub_race``,
``scrub_demand``, ``perf_seq`` (99.62 %, the figure of the tree before) and ``war_hazard``
(seed 1, run from the built binary, then added to the test list) pass. The whole suite was not
run. ``make lint`` and ``make elab`` pass on both configurations. The logs of ``unit.arb``
seeds 1 to 8 (both DDR4 configurations, every count of grants, inserts, forwards, merges and
RMW fills) are identical, line for line apart from the simulator's run-time lines, to those of
the tree before the change (``e69c2bc``), run the same way.

Planted faults in copies of the RTL, each built with ``tb_arb_ch2`` and run on seed 1: the
CAM's channel match forced true (entries of the other channel compared on 31 bits) stops the
run at the arbiter's assertion that stage D's hits lie in its channel; the write-queue insert
valid driven by the channel of the grant stage instead of stage D fails the bench's checks
(a line inserted into the other channel's write queue, an insert without its write-buffer
operation).

Not yet built or weak
=====================

* Two channels: a full queue or full forward slots of one channel stall the shared pipeline
  for both (the grant does not look at the channels' queue room); the second reorder-buffer
  write port of the ports, per-channel counter events and the server-ddr5 top level are not
  built (``ard_ddrc`` still stops unless ``NUM_CH`` is 1). The two-channel arbiter runs only in
  ``unit.arb_ch2``; ``ard_arb`` at two channels is not synthesized. The maintenance-write
  selection between two channels is not exercised by any bench (``unit.arb_ch2`` ties the
  maintenance writes off).

* Exclusive accesses and secure regions: ``excl`` (seeds 1, 2) and ``sec`` pass on both
  configurations and ``unit.excl`` (seeds 1 to 4) passes, in the clean-clone ``bash .ci/run`` of
  tree ``f923607``. Not synthesized since they were added.
* The scratch benches are not in the repository; the project's regression runs the unit
  testbench (``dv/unit/arb``) and the assertions.
* Reset under traffic was not exercised (all control state has a synchronous reset).
* A read-queue entry inserted by the RMW or scrub path after a write's compare is not added to
  that write's ``rd_wait`` (the write already waits for the older write that owns the RMW read;
  scrub ordering is the scrub unit's: a write-back is dropped on any same-line write).
* The maintenance-write port was added after the scratch benches ran; it is exercised by the
  top-level scrub test only.
* Synthesis figures: doc/units/synthesis.rst.
