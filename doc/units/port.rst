=====================================
ard_port: AXI4 port front-end
=====================================

``ard_port`` is the AXI4 slave of one port. Its AW, W and AR channels cross from the port
clock into the controller clock through asynchronous FIFOs, and its B and R channels cross back
the same way. Everything else runs in the controller domain: address decode, transaction tables,
address map, burst split into line requests, W-beat assembly, reorder buffer, R and B
generation. The block specification is the architecture page, sections "Ports" and "Request flow
and ordering".

Files
=====

=====================  =========================================================================
module                 function
=====================  =========================================================================
``ard_port``           channel FIFOs, submodule wiring, parity-error pulse, busy
``ard_port_pkg``       channel payload types, burst decode, beat and line address sequencing
``ard_port_map``       the line map of the configuration's protocol: ``ard_port_amap`` (DDR4) or
                       ``ard_port_amap_ddr5`` with the conversion to the controller line address
                       (DDR5), line-address parity
``ard_port_amap``      address map: bit selection, BG and rank XOR hashing, line-address parity
``ard_port_amap_ddr5`` address map of server-ddr5 (``doc/units/ddr5.rst``, "Address map")
``ard_port_freelist``  free list of indices (transaction entries, reorder slots)
``ard_port_rd``        AR decode, read transaction table, same-ID ordering, read splitter with
                       slot allocation, R-start selection
``ard_port_rob``       reorder-buffer RAM (one bank per channel), slot state and links, R beat
                       sequencer, R output
``ard_port_wr``        AW decode, W-beat assembly into lines, write requests, B queue
``ard_port_retire``    B and R entries retired at their AXI handshake, for the watchdog
``ard_port_wdog``      per-transaction watchdog (an age per read table index, a ring of write ages)
``ard_port_sec``       secure-region filter of the AR and AW FIFO heads (combinational)
``ard_port_regs``      secure-region settings and lock, denial log, exclusive counters (one
                       instance for all ports, at the top level)
``ard_port_regs_pkg``  addresses and fields of those registers, the filter settings type
=====================  =========================================================================

Interfaces
==========

* AXI4 slave (port clock ``i_aclk``): AW, W, AR into asynchronous FIFOs, B and R out of them.
  Every AXI output comes from a FIFO head or a FIFO flag, so valid is held until ready and the
  payload is stable (asserted). W beats may arrive before their AW: the W FIFO takes them
  independently and the write side consumes them once the AW is decoded.
* Line requests to ``ard_arb`` (controller clock): ``o_rd_req_*`` and ``o_wr_req_*`` come from
  registers, valid never depends on ready, and the payload is stable while valid and not ready
  (asserted). A read request carries the reorder slot; a write request carries the line data,
  byte mask, byte parity (the AXI W parity bit of each written byte, 0 elsewhere; unwritten
  bytes are zero) and poison.
* Reorder-buffer fills from the read return path (``ard_rdret``) of each channel:
  ``i_rob_wr_*[c]``, at most one line per channel per cycle, always accepted;
  ``i_rob_wr_err[c]`` makes every beat taken from that line SLVERR.
* ``o_par_err``: registered, one pulse per AR or AW address parity error or W data parity error
  (on a write with DRAM access), from the cycle after its detection; errors found in the same
  cycle are counted (saturating at 15) and pulsed in the following cycles. ``o_busy``: registered,
  high while any transaction is held in the controller domain.

Clock domains and FIFOs
=======================

Only the five channel FIFOs (``ard_async_fifo``, storage in flops written in the source domain)
are in the port domain. A pointer crosses in two destination cycles and its answer returns in
two source cycles, so about six source cycles of entries are in flight: W and R have 16 entries
(one beat per cycle at any clock ratio), AW, AR and B have 8. The transaction tables admit from
the FIFO heads, so at the AXI interface up to 8 more ARs (and AWs) than the table size can be
accepted and wait in the FIFO.

Response FIFO heads (``ard_port_retire``). The transaction watchdog (``ard_port_wdog``) must
report a master that withholds BREADY or RREADY, whose handshakes happen in the port domain.
The B and R FIFOs export their read pointer as the write (controller) domain sees it
(``o_wtaken``: the gray pointer of the full flag's two-flop synchronizer, decoded to binary), so
no further crossing is added. Beside each of the two FIFOs a synchronous copy
(``ard_sync_fifo``, FIFO depth + 2 entries) holds the AXI ID of every entry written. One entry is
retired per cycle while the retired count is behind the exported pointer (``o_take``: a
handshake has happened); once every taken entry is retired, the head of the copy is the oldest
response still waiting for its handshake (``o_wait``, ``o_head_id``). The FIFO write waits for
room in the copy, which holds two entries more than the FIFO so that it does not limit the
FIFO's rate (the retirement trails the pointer by at most one cycle when the port clock is
faster and the pointer advances by two).

The watchdog splits a transaction's time in two. Inside the controller a read is timed from
its AR leaving the AR FIFO until the read table frees its entry (its last beat leaves the R
sequencer), by the table index: the port hands the watchdog the entry that the AR takes
(``ard_port_rd``'s free-list head) and the entry that the sequencer frees, and the watchdog
keeps a valid bit and a 4-bit age per entry (MAX_RD_TXN of them) and reads the report's ID from
the table's ID flops. A freed index is handed out again one cycle later at the earliest, so an
entry never starts and ends in the same cycle. A write is timed from its AW leaving the AW FIFO
until its B enters the B FIFO: writes are decoded one at a time and answered in AW order (the B
queue is a FIFO), so the watchdog keeps a ring of MAX_WR_TXN {valid, age, ID} positions, a start
taking the tail and a B push ending the head; the ring cannot overflow because the write side
admits no more than MAX_WR_TXN writes between AW and B push. No ID is compared. In the FIFOs,
one head timer per FIFO restarts at every handshake and ages while a
response waits at the head: a master that takes no response for the limit is reported with the
ID of the waiting response, however few transactions it has open. A read's last beat waits in
the output register after its entry is freed only while the R FIFO is full, that is while the R
head timer runs. Responses behind the head
are not timed one by one: a master that takes responses slowly but steadily (at least one per
limit) is not reported, however long a response waits behind the others. Before this, every
response waiting in the FIFOs held its own watchdog entry (server-rdimm 86 read and 46 write
entries per port, 30,103 cells for the watchdog alone), and then every transaction inside the
controller held an {ID, age} entry freed by an ID match (68 read and 36 write entries, 21,075
cells); keeping the age by table index and in AW order removed the 104 16-bit compares and the
oldest-of-ID search (7,551 cells, ``doc/units/synthesis.rst``).

Burst decode
============

The AR or AW at the FIFO head is decoded in the cycle it leaves the FIFO (``ard_port_pkg``):

AR address parity error (even parity per byte of AxADDR)
  SLVERR on every beat, no DRAM access.
Protocol error
  AxBURST reserved, AxSIZE wider than the bus, an INCR crossing a 4 KiB boundary, a WRAP whose
  length is not 2, 4, 8 or 16 beats or whose start is not aligned to AxSIZE, an exclusive
  access (AxLOCK) that breaks the AXI exclusive rules (see "Exclusive accesses"): SLVERR on
  every beat (read) or on B (write), no DRAM access; a write's W beats are taken and dropped.
AxADDR[39:20] outside ``win_base`` .. ``win_limit``
  DECERR on every beat or on B, no DRAM access, W beats dropped.
Denied by the secure-region filter
  SLVERR or DECERR (SEC_CTRL) on every beat with zero data or on B, no DRAM access, W beats
  dropped (see "Secure regions").
AW address parity error
  Every line written poisoned, B = SLVERR; the write is not exclusive.

The priority is the order of this list. Such transactions still take their place in the same-ID
order. FIXED bursts of any length up to 256 beats are accepted. AxCACHE is read only by the
exclusive rules, AxPROT only by the filter. WLAST is not used: the beat count comes from AWLEN
(a mismatch is asserted).

Exclusive accesses
==================

AxLOCK, AxCACHE and AxPROT cross the AR and AW FIFOs with the other address fields. The AXI
exclusive rules (the AXI specification's exclusive-access section) are checked in the decode
(``excl_rule_err``): (AxLEN + 1) << AxSIZE bytes, a power of two of at most 128; AxADDR aligned
to that number; at most 16 beats; AxCACHE[3:2] = 0 (an exclusive access must not be of a
cacheable memory type: only Device and Normal Non-cacheable, AxCACHE 0000 to 0011). The
specification does not say what a FIXED burst of several beats covers; this design answers an
exclusive FIXED burst of more than one beat as a rule break. A legal exclusive burst covers one
aligned block of at most 128 bytes, so it never starts a WRAP inside a line and its visits are
its lines in address order: 1 or 2 at server-rdimm, 1 to 4 at automotive-x8.

Every line request of a legal exclusive access carries ``excl_req_t`` (exclusive, first and
last line, AxID, AxADDR[6:0], AxSIZE, AxLEN) to the arbiter's exclusive monitor
(``doc/units/arb.rst``, "Exclusive monitor"); the fields of a normal request are zero.

Reads: the transaction table keeps an exclusive flag per entry; the R sequencer answers the
clean beats of an exclusive read EXOKAY (a line returned with an error stays SLVERR). The
monitor records the read at its grant, before any of its data can return, so EXOKAY is never
ahead of the record.

Writes: the monitor answers the first line of an exclusive write two cycles after its grant
(``i_excl_resp_valid``, ``i_excl_resp_ok``); a failing write's lines are still sent and are
dropped by the arbiter. The accept of the last line of an exclusive write does not free the
request register for the next line: ``xb_wait`` holds it until the answer is in and the B
is queued (EXOKAY, or OKAY for a failed write; a W parity error keeps SLVERR), so B stays in
write order and at most one answer is outstanding (asserted). The cost is two to three idle
cycles of the port's write requests after each exclusive write.

Secure regions
==============

``ard_port_sec`` checks the AR and the AW at the heads of their FIFOs in the decode cycle, in
parallel with the window compare (the burst decode is where the address map's window is
applied; the line-address bit selection needs no input from it). A burst never crosses a 4 KB
page, so one lookup of AxADDR[39:12] covers it: the lowest-numbered enabled region of the
configuration (8 at server-rdimm, 4 at automotive-x8) whose port mask has this port and whose
base .. limit holds the page gives the permission, else the background of SEC_CTRL;
AxPROT[1] = 1 selects the non-secure read or write permission. With SEC_CTRL.EN = 0 every
request is allowed. A denied request becomes a SLVERR or DECERR transaction without DRAM access
(the DECERR path: same-ID order kept, reads answered with zero data, W beats dropped).

The port registers one denial event per direction and cycle (AxID, AxADDR, AxPROT) for
``ard_port_regs``, which holds the settings in the controller domain like every register
(SEC_LOCK makes them ignore writes until reset), logs the first and the latest denial with
port, ID, address, AxPROT and direction, counts denials and pulses IRQ_SEC_DENY and the fault
source ``sec_deny``. Register fields: ``doc/registers.rst``, "Secure regions and exclusive
monitor".

Timing: the lookup adds two 28-bit magnitude compares per region, a priority pick over the
regions and a 4:1 select to the AR and AW decode paths, in parallel with the 20-bit window
compare; the kind then feeds the table and splitter enables as before. Not yet synthesized.

A *visit* is a maximal run of consecutive beats of a burst that fall into one line. INCR visits
consecutive lines; FIXED has one visit; a WRAP no larger than a line has one visit; a larger
WRAP visits every line of its wrap window, and when it starts inside a line it visits that line
a second time at the end (two line requests for the two parts). Each read visit takes one
reorder slot and one line request, each write visit one line request. The address map is
applied to the line's base address (``ard_port_amap``): line-address bit *i* = AXI bit
``sel[i]`` (0 for a selector of 40 or more), then the BG and rank XOR hashing with the selected
row bits; the line-address byte parity is generated after the map.

Read side (``ard_port_rd``)
===========================

Read transaction table: ``MAX_RD_TXN`` entries, allocated from a free list
(``ard_port_freelist``: a counter hands out 0..N-1 after reset, freed indices are reused in the
order they were freed). An AR leaves the FIFO only while an entry is free and, for a DRAM
access, while the splitter is idle, a slot is free and the request register can load: its first
line request is then registered in the same cycle (decode, map, slot allocation). Further
visits follow one per cycle while a slot is free and the request register is free or accepted.
So an idle port issues the first line request one cycle after the AR appears at the FIFO head.

Same-ID order: each entry has a ``tail`` flag (youngest of its ID) and a predecessor index. A new
AR compares its ID with every tail entry (one 16-bit comparator per entry); if that entry has not
started its R stream, the new one is ``blocked`` on it. An entry is unblocked when its
predecessor sends its first beat: the R sequencer runs one transaction at a time to RLAST, so
once the predecessor has started, anything picked after it returns after it. A predecessor that
starts in the very cycle of the decode is caught one cycle later by a check of its started flag.

R-start rules (deadlock freedom). Slots are allocated in transaction order, one transaction at a
time. An entry may start its R stream when it is unblocked and (a) it has no DRAM access, or
(b) every visit has been allocated a slot, or (c) it is the transaction being split and it holds
every slot in use (``slot_used == spl_cnt``). Rule (c) replaces "the port's oldest" of the
architecture page: it is weaker than "oldest" only in ignoring older transactions that hold no
slot, which cannot block allocation. Argument: if allocation is stuck, every slot is held by
transactions that have all their slots (they may start by (b); their same-ID predecessors are
older, hence also fully allocated or without DRAM access) or by the transaction being split,
which then holds every used slot and may start by (c); a started stream frees each slot as its
last beat leaves, and the splitter gives the freed slots to the same stream. Every line request
that holds a slot is eventually answered (the read return path never drops a line).

Offer (registered): in every cycle ``ard_port_rd`` picks the transaction offered to the R
sequencer in the next cycle, from every eligible entry except the sequencer's own transaction
and, when the sequencer takes the offer in this cycle, except that offer too (two picks in
parallel, the sequencer's late take signal selects). Entries whose first line is already in its
slot (or that need no data) come first; among equals a round robin from the last started
entry. The same-ID successor of the sequencer's transaction is offered as well, flagged: the
sequencer takes it only after its own last beat, so back-to-back transactions of one ID start
without a bubble once they have two beats or more. After the sequencer switches to another
unstarted transaction the offer is empty for one cycle. Every offer names a valid, unstarted
entry that is not the sequencer's (asserted), because only the sequencer starts or finishes
transactions.

Reorder buffer and R sequencer (``ard_port_rob``)
=================================================

Slots: ``ROB_SLOTS`` lines in ``ard_ram_1r1w`` (server-rdimm 64 x 512 bits, automotive-x8
16 x 256 bits); per slot ``full``, ``err`` and ``link`` (the slot of the next visit of the same
transaction, written when that visit is allocated; ``link_ok`` is cleared when a slot is
allocated).

Sequencer: holds one transaction. It takes the offer when it is empty and with its last beat;
before its first beat it moves to the offer if the offer's first line has arrived and its own
has not (never to its own same-ID successor); from the first beat on it keeps the transaction
to RLAST. A beat is sent when the R output register is free or being emptied and
the visit's line is in its slot, or is written into it in this cycle (reorder bypass). Each
beat reads the whole line from the RAM (one read per beat, registered), or takes it from the
fill input in the bypass case (held in a line register while the R FIFO is full). The beat
address follows the AXI sequence (``beat_next``); a visit ends when the next beat's line
differs or at the last beat, and its slot is released with that beat. The next visit's slot
comes from ``link``, or from an allocation of the same transaction in that very cycle, or, if
the stream caught up with the splitter, from the next allocation of its transaction.

Output stage (one register): R ID, the beat's bus-width part of the line (the line part that
holds the beat's address; narrow beats carry the whole part), even parity per byte generated
from that data, RRESP (OKAY; SLVERR from the line's error flag; SLVERR or DECERR for
transactions without DRAM access, data zero) and RLAST, into the R FIFO.

Write side (``ard_port_wr``)
============================

AWs are decoded one at a time in AW order (AXI4 has no write interleaving, so W beats arrive
in AW order). Per W beat: the active byte lanes follow the AXI rule for narrow and unaligned
transfers (from the beat address up to the end of its AxSIZE container); WSTRB outside them is
ignored. The W parity of every strobed byte is checked; an error poisons the line of that beat
and makes the B SLVERR. Bytes are merged into a line buffer (bytes not written in the visit are
zero with zero parity; later beats of a FIXED burst overwrite earlier ones); the last beat of a
visit is merged straight into the request register, so a line request is valid the cycle after
its last beat. One W beat per cycle.

B: written into a B queue (``ard_sync_fifo``, ``MAX_WR_TXN`` entries) when the last line of the
write is accepted (``o_wr_req_valid && i_wr_req_ready``), or, for a write without DRAM access,
when its last beat is taken and no older line waits in the request register. Writes complete in
AW order, so B follows AW order, which keeps same-ID order. An AW is decoded only while the B
queue entries plus the writes in progress are fewer than ``MAX_WR_TXN``, so the queue never
overflows (asserted).

Fail-safe
=========

``i_fs`` (the fail-safe state after a fatal fault, ``doc/units/safety.rst``, "Fail-safe"):
fills are no longer taken (``rob_fill``); a new AR or AW is decoded as SLVERR without DRAM
access; the reorder buffer keeps a ``held`` flag per slot (allocation to release) and marks
every held slot without its line full with the error and fail-safe flags, so the R sequencer
answers it SLVERR with zero data, in its usual order; the read being split allocates its
remaining slots without requests; the write being assembled takes its remaining beats and is
answered SLVERR at its last beat, the write whose last line waits in the request register is
answered SLVERR at once (its request is then dead, ``wq_dead_r``). Registered line requests
stay valid and stable towards the arbiter (which grants no port in the fail-safe) and are
dropped by ``i_fs_clr`` (the back end's soft reset). ``o_fs_rd`` / ``o_fs_wr`` pulse once per
transaction the fail-safe answers (read: with its last beat). ``o_busy`` leaves the dead
requests out.

Fail-safe with exclusive accesses and secure regions
----------------------------------------------------

An exclusive write whose B waits for the monitor's answer (``xb_wait``) when ``i_fs`` rises
gets its B queued SLVERR in that cycle without the answer (``o_fs_wr`` pulses); the answer,
if it still arrives from a grant before the fatal fault, is dropped, and so is an answer
already held for an exclusive write whose last line is frozen in the request register
(``xres_have`` is cleared in the fail-safe and by ``i_fs_clr``), so no stale answer meets an
exclusive write after the software re-initialization (the monitor's entries are reset with the
arbiter by the soft reset). An exclusive write whose last line is frozen is answered SLVERR at
once like any frozen last line; one still being assembled takes its remaining beats and is
answered SLVERR with its last beat. Each gets exactly one B and nothing waits for an answer
that may not come (asserted: no exclusive B waits while a request is registered, and none
waits in the fail-safe beyond its first cycle). No line is written to the DRAM after the fatal
fault (no grant, no issue); lines of the write granted before it may already be written, as for
any write accepted before the end of the drain. Exclusive reads in the fail-safe are answered
SLVERR like every read (the new ones are decoded SLVERR and get no monitor record). A request
that the secure-region filter denies while the fail-safe is active is answered SLVERR by the
fail-safe whatever SEC_CTRL.DECERR selects, counted as a fail-safe answer (FAILSAFE_COUNT), and
still logged as a denial (log, count, IRQ_SEC_DENY), since the filter's lookup does not depend
on the back end; a request denied before the fail-safe keeps its programmed error. ``o_busy``
combines both features' terms: the fail-safe's frozen requests are left out, a waiting
exclusive B and a held monitor answer count (both are gone one cycle into the fail-safe, so
FAILSAFE.ports_idle is reached). Response muxing keeps same-ID order: the B queue is one FIFO
in write order, filled from one source per cycle (the exclusive B, a frozen last line, a line
accept, the last beat of a burst without DRAM access; the last waits for no registered request
and no waiting exclusive B); a read's kind is set once at decode (the fail-safe's SLVERR over
the filter's error) and the reorder buffer picks each beat's response from kind, line error
(which the fail-safe sets) and exclusive flag, in the R sequencer's unchanged order.

Decisions where the specification was silent
=============================================

* Error priority and handling as in "Burst decode"; FIXED bursts up to 256 beats are legal and
  read their line once per visit (one visit for the whole burst).
* Rule (c) of the R-start rules in place of "oldest" (argument above).
* Same-ID successors are released when the predecessor sends its first beat, not its last.
* A narrow R beat carries the whole bus-width part of its line; bytes of a write line that no
  beat wrote are zero with zero parity and mask 0.
* WLAST is not used; the table limit is applied at the FIFO heads (controller domain).
* A W parity error on a write without DRAM access (DECERR, protocol error) is not reported:
  its data is dropped.
* An exclusive FIXED burst of more than one beat breaks the exclusive rules (SLVERR).
* An exclusive write with an AW address parity error is a normal poisoned write (SLVERR).
* A denial comes after the window check (DECERR for unmapped addresses wins) and before the
  AW address-parity poison (a denied write with an address parity error is not written).
* Overlapping regions: the lowest-numbered one decides.
* Fail-safe against exclusive accesses and denials: section "Fail-safe with exclusive accesses
  and secure regions".

Latency
=======

* AR at the FIFO head to read line request valid: 1 cycle (plus the FIFO crossing, 3 cycles):
  measured 3.7 to 4.1 controller cycles from ARVALID at 500/400 MHz in the scratch bench.
* An AR enters the table in cycle *d*; it is offered to the sequencer in *d+2* and held by it
  from *d+3*, long before its line can return.
* Fill of the slot the sequencer waits for in cycle *c*: R FIFO write in *c+1*, then the R FIFO
  crossing (measured 8.5 to 9.5 ns from the fill to RVALID at 500/400 MHz).
* Last W beat of a visit (taken from the W FIFO) to write line request valid: 1 cycle.

Assertions
==========

Request stability on both line-request interfaces; AXI B and R outputs held until ready with a
stable payload; free lists: no index handed out twice, freed twice, or freed when not held, and
the count of held indices is consistent; table entry allocated only when free, commit and done
only for valid entries; pick one-hot; fill only into a slot that is not full; slot release only
of a full slot; B queue never full at a push; writes in progress within ``MAX_WR_TXN``; WLAST
at the expected beat.

Verification done
=================

A scratch bench (not part of the repository) with an AXI master, a reference model of the AXI
beat addressing and byte lanes written from the AXI specification, an independent address-map
model, and a controller-side model that checks every line request (address, parity, mask,
data, byte parity, poison) in order, keeps line memory and returns lines out of order after a
latency. Both configurations, seeds 1..8, at four clock ratios (port 500/400, 200/400, 400/400
and 667/250 MHz): random INCR (unaligned, lengths up to 256), WRAP and FIXED bursts of every
size, 4 IDs; DECERR, 4 KiB crossing, illegal WRAP, reserved burst, AR and AW address parity
and W parity errors; returned line errors; heavy backpressure on every interface; W before
AW; the outstanding-read limit (64 line reads held with the DRAM stopped in server-rdimm, 8 in
automotive-x8); streaming of 256-beat INCR bursts (64 and 128 visits, more than the slots);
AxSIZE wider than the bus; the number of ``o_par_err`` pulses; reset in the middle of
traffic; latency and throughput (200 two-beat reads of one ID: 400 beats in about 430
controller cycles, including start and drain; the same for writes; 200 one-beat reads of one
ID: 200 beats in about 430 cycles). All pass with assertions on. Lint (Verilator ``-Wall``,
slang) is clean in both configurations, and the Yosys elaboration check (no latch, loop,
undriven or multiply driven net, no initial value) passes for ``ard_port`` in both.

After the read table's burst fields moved into the table RAM (commit ``78c1da8``), the
top-level tests smoke (seeds 1, 2), bursts, backpressure, clocks (seeds 1, 3, 4), decerr, qos,
reset, rand_mix (seeds 1, 7), perf_seq, perf_idle_lat, perf_rand2r, par_err, rd_fault and
wr_fault at server-rdimm and smoke, bursts, backpressure, clocks, decerr, reset, rand_mix,
par_err, rd_fault and rank_mix at automotive-x8 pass; perf_seq measures 99.62 % as before and
perf_idle_lat 10 cycles (corrected line 18).

Synthesis
=========

``syn/run_unit.sh ard_port automotive_x8`` (ASAP7, slow corner, 2500 ps controller clock, 2000
ps port clock): 76,501 cells, 13,194 registers (the 16 x 256-bit reorder buffer is in flops),
worst setup slack +1,127 ps, worst hold slack +100 ps. Worst register-to-register path
+1,387 ps, 24 logic levels, from the AR FIFO read pointer through the burst decode to the
table; worst input path +1,127 ps, 18 levels, from the address-map configuration to the
line-address parity of the request register.

``syn/run_unit.sh ard_port server_rdimm 57a240b`` (RAM macros, no mock; the transaction
watchdog inside): 135,670 cells, 21,862 registers, 8 ``fakeregfile_64x64`` for the reorder
buffer, worst setup slack +1,046.7 ps (register to register, 24 levels, the watchdog's ID match
into its entry valid), worst input to register +1,054.9 ps (20 levels, ``i_rob_wr_slot`` through
the fill compare, the offer pick and the table RAM's read multiplexer into its read register),
worst register to output +1,141.4 ps (the R FIFO read multiplexer), worst hold +82.9 ps.
Synthesis only (no placement or routing). The earlier mock run (commit ``a2613db``, without the
watchdog and the table RAM): 115,936 cells, 20,642 registers, +931.8 ps.

Storage
=======

Where each array of the port lives, and why. A field goes into an ``ard_ram_1r1w`` when it is
read one entry at a time through a registered read that can be planned one cycle ahead; it stays
in flops when logic reads it for many entries in one cycle (a search, a compare with every
entry, a per-entry eligibility term) or when its value is needed in the cycle it is addressed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - array (server-rdimm size)
     - storage
     - reason
   * - reorder buffer, 64 x 512
     - RAM, 8 ``fakeregfile_64x64``
     - one line per fill, one line per R beat; the read is issued with the beat and its registered
       data go into the output stage
   * - read table burst fields (first-beat address, length, size, burst type), 64 x 25
     - RAM (flops inside the wrapper: 1,600 bits)
     - read only by the R sequencer, one entry at a time; read in the cycle the offer is picked, at
       the offer's index, so the data come with the offer register and no cycle is added
   * - read table ID, 64 x 16
     - flops
     - same-ID search: every tail entry is compared with the new AR's ID in the decode cycle
   * - read table kind, first slot, predecessor, flags, 64 x 20
     - flops
     - read for every entry in every cycle: the start rules (kind), the fill compare that marks the
       first line arrived (slot), the unblock and successor compares (predecessor)
   * - slot flags and links, 64 x 9
     - flops
     - ``full`` and ``link`` of the sequencer's slot are needed in the cycle its visit ends (the
       next beat's slot); ``full`` of the fill slot for the fill check
   * - free lists, 2 x 64 x 6
     - flops
     - the head index is used in the cycle of the allocation (decode, slot and first request in one
       cycle)
   * - channel FIFOs (AW, W, AR, B, R)
     - flops
     - asynchronous FIFOs: storage written in the source domain and read through a multiplexer in
       the destination domain, no two-clock RAM (architecture, section "RAMs")
   * - B queue, 32 x 18
     - flops
     - 576 bits, below the macro size
   * - line buffer, request registers, R output and bypass registers
     - flops
     - one line each, not tables

Register count of one server-rdimm port, after Yosys ``proc`` on the working tree (a scratch
count, not a flow figure; memories counted at their size, the macros' simulation models left
out): about 21,970 flop bits, of which 11,440 are the channel FIFOs' storage (W 5,136, R 4,912,
AW and AR 624 each, B 144), 2,118 the transaction watchdog (``ard_port_wdog``; 1,110 registers after its rebuild by table
index, flow synthesis of ``f3ea78b``), 3,990 the read
table (1,600 of them the burst fields in the table RAM's flops, 1,024 the IDs), 824 the two free
lists, 588 the B queue, about 1,370 the write side's line buffer and request register and about
1,150 the reorder buffer's flags, links, bypass line and output stage. The reorder buffer's
32,768 bits are in the macros.

So the arrays that are read one entry at a time and could go into RAM are all below the
wrappers' 4,096-bit macro threshold except the reorder buffer, which already uses the macros:
the table RAM holds 1,600 bits and is built from flops by the wrapper, and the per-port flop
count is essentially unchanged by the move. More than half of the port's flops are the
asynchronous FIFOs, which the architecture keeps in flops; their depth (16 for W and R, chosen
for full rate at every clock ratio, see "Clock domains and FIFOs") is what sets the count.

server-ddr5
===========

At server-ddr5 (architecture page, "Next release: DDR5 with two subchannels and same-bank
refresh") the configuration has two channels, one per subchannel, and the port differs in
two places: the line map and the reorder-buffer fills. Everything else (decode, tables, burst
split, W assembly, same-ID order, R and B generation, watchdogs, fail-safe) is the same logic
at both protocols.

Address map
-----------

``ard_port_map`` (instantiated by ``ard_port_rd`` and ``ard_port_wr`` where ``ard_port_amap``
was) selects the map by ``CFG.PROTO``. At DDR5 it is ``ard_port_amap_ddr5`` with the settings
``i_d5_amap`` (``csr_cfg_t.d5_amap``; register fields and default layout in
``doc/units/ddr5.rst``, "Address map"): per-bit selectors, the subchannel bit (a selected AXI
bit XOR the parity of the line index under the hash mask) and the bank hashing with the row.
The mapped line (the fold layout ``ddr5_line_addr_t``) is converted with ``d5_ctrl_addr`` into
the controller line address (``doc/units/ddr5.rst``, "Controller line address and commands at
server-ddr5": subchannel in bit 31, ``CH_SEL_BIT``, global bank index in bits 30:25, row,
column), and the byte parity of the line address is generated after the conversion, so the
parity that travels to the encoder is that of the address the arbiter, the queues and the
write buffer carry. The conversion is wiring; the map path is the DDR4 one in depth (a 40:1
multiplexer per bit and XOR trees, then the request register).

The mapped window: the burst decode (``ax_decode``) compares the window per transaction at
both protocols; at DDR5 ``ard_port`` hands it the window fields of the DDR5 map
(``win_base``, ``win_limit``, 1 MiB units of AXI bits 39:20 as at DDR4). A transaction outside
it answers DECERR without DRAM access and takes its place in the same-ID order like any other,
as at DDR4. The DDR5 map's own window output (``o_unmapped``) is not used.

Reorder buffer: one fill per channel per cycle
----------------------------------------------

The arbiter routes each line to its subchannel, so the lines of one read come back from both
read return paths, and both may fill the same port's reorder buffer in the same cycle. DFI read
data is never backpressured, and neither are the fills. A fill rate of one line every
``BURST_CYCLES`` (2) cycles per channel holds for the DFI data, but not for the fills of a
channel: its read return path writes the reorder buffer in consecutive cycles when the
holding FIFO drains behind a line that took the slow path, and a forwarded line (write-buffer
copy) fills in any cycle without a decoded line. A per-channel staging FIFO in front of a single
write port is therefore bounded only by every read line in flight in the channel (its read
queue, capture stage, holding FIFO and forward slots: up to the 32 read-queue entries plus the
return path), which is as large as the reorder buffer itself and adds latency when both
channels fill one port.

The design instead gives ``ard_port_rob`` one ``ard_ram_1r1w`` line bank per channel (the
1R1W RAM macro of the reorder buffer, once per channel): the bank of channel *c* is written
only by channel *c*'s fills, in the cycle they arrive, so no fill is ever held and no bound is
needed. A flop per slot (``bank_r``) records the channel of the slot's line when it is filled;
a beat reads the slot's bank (the read enable goes to that bank only) and the output stage
selects that bank's read data with the bank index registered with the beat. The reorder
bypass (a fill into the slot the sequencer waits for) compares each channel's fill slot with
the current visit's slot; a slot holds one line of one channel, so at most one channel
matches. The slot flags (full, error, fail-safe) take every channel's fill in the same cycle;
the read table's "first line arrived" state (``ard_port_rd``) likewise.

Assertions (``ard_port_rob``): every fill goes into a held, empty slot (per channel); two
channels never fill the same slot in one cycle (``a_fill_distinct``); the bypass match is
one-hot or zero (``a_byp_onehot``); no fill in the fail-safe.

Cost and latency: at server-ddr5 each port has two banks of 64 x 512 bits (16
``fakeregfile_64x64`` per port instead of 8) and 64 bank flops; a 2:1 multiplexer on the 512-bit
read data after the RAM. At one channel (both DDR4 configurations) there is one bank and no
bank flop (``g_bank_one``), the same RAM, bypass and output stage as before: the same
latency (the idle row-hit read figure of server-rdimm, ``top.server_rdimm.perf_idle_lat``, see
"Verification at server-ddr5" below).

Same-ID order across subchannels
--------------------------------

Nothing in the back end orders lines across the two channels; the reorder buffer does. Slots
are allocated in transaction order and, within a transaction, in visit order (the link of each
slot names the next visit's slot), before the line request leaves the port, whichever channel
the line goes to. The R sequencer walks a transaction's visits along the links and sends a
beat only when its visit's slot is full (or filled in that cycle), so lines that return out of
order from the two subchannels wait in their slots. A same-ID successor is offered only after
its predecessor committed its first beat (the table's predecessor link and ``blocked`` flag),
and a committed transaction runs to RLAST without interleaving, so same-ID reads return in AR
order regardless of the subchannels of their lines. The three deadlock-free return rules of
the architecture page are unchanged: they concern slot allocation and stream start, not where
a line comes from. Writes: the B queue is in AW order per port; a B is posted when all lines
of its transaction were granted by the one arbiter, whose grant order is the memory order for
both channels.

Verification at server-ddr5
---------------------------

Lint (Verilator ``-Wall``, slang) and elaboration (Yosys) of ``ard_ddrc_server_ddr5`` include
the DDR5 map and the two-bank reorder buffer. No test drives a port at server-ddr5 in this tree
(the server-ddr5 top-level bench is separate work); the two-bank reorder buffer is exercised at
one channel only, by the DDR4 top-level tests. Run on tree ``69fb7bb``
(``dv/run_tests.py --jobs 2 --only <name>``): ``top.automotive_x8.smoke``, ``.decerr`` and
``.sec`` pass. Not run on that tree: the server-rdimm tests (``perf_idle_lat`` included, so the
idle row-hit figure is not re-measured there) and ``excl``.

Not yet built or weak
=====================

* Exclusive accesses and secure regions: ``excl`` (seeds 1, 2) and ``sec`` pass on both
  configurations and ``unit.excl`` (seeds 1 to 4) passes, in the clean-clone ``bash .ci/run`` of
  tree ``f923607``. Not synthesized since they were added.

* The stream-catches-up paths of the sequencer (next visit allocated in the same cycle, or
  after the slot was released) were not reached by the bench; by the allocation order they only
  occur with single-beat visits and an empty free list.
* Single-beat read transactions of one ID return at one beat per two cycles (the successor is
  offered one cycle after its predecessor is taken); longer ones run back to back.
* Outstanding transactions are limited in the controller domain; the AR and AW FIFOs accept up
  to 8 more at the AXI interface.
