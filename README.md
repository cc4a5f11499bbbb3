# Arbor-DDRC

Arbor-DDRC is a DDR4-3200 memory controller IP in SystemVerilog for safety-rated SoCs: N AXI4
ports, 72-bit (or 40-bit) ECC channels of up to four ranks, a shortened Reed-Solomon code over
GF(2^8) with the line address folded into it (a read or write of the wrong line is detected
without extra storage or pins), an independent command integrity monitor with CA parity and
ALERT_n recovery, DDR4 write CRC, and a DFI 1:4 PHY interface.

```
 AXI p0..pN-1 --[async FIFOs]--> ard_port (x N) --> ard_arb (QoS, CAM) --> ard_rdq / ard_wrq
   ^  R/B                            | ROB, R/B       | forward / merge          |
   |                                 v                v                          v
   +--------------------------- ard_rdret <----- ard_wrpath (write buffer,  ard_sched <-- ard_timing
                                (capture,          RMW merge, RS encoder,    ^   |   <-- ard_refresh
                                 syndromes,        write CRC, DFI packing)   |   v       (REF, ZQ,
                                 ard_ecc_dec)            |         ard_dfi_seq  ard_cim   power, lp,
                                     |                   |         (init, upd)  (monitor,  quiesce)
 APB --> ard_regs --(configuration)--+--> all units      |                      parity,
                                     v                   |                      replay)
                        ard_scrub / ard_errlog           v                       v
                        ard_safety --> o_irq, o_fault_ce/ue/fatal    DFI 1:4 commands, data
```

## Features as built

- **AXI4 ports** (`ard_port`): gray-pointer asynchronous FIFOs from each port clock; INCR, WRAP
  and FIXED bursts, AxLEN up to 255, narrow and unaligned transfers, 16-bit IDs, AxQOS;
  transaction tables (64 reads / 32 writes server-rdimm, 8 / 8 automotive-x8); programmable
  address map (bit selection per line-address bit, bank-group, bank and rank XOR hashing with
  row-bit masks, mapped window, DECERR outside it in same-ID order); even byte parity on
  AxADDR, WDATA and RDATA carried end to end to the encoder; reorder buffer with a free list and
  the three deadlock-free return rules; posted B responses; per-transaction watchdogs (each
  transaction timed inside the controller, and the responses waiting for their B or R
  handshake timed at the head of the response FIFO); quiesce
  gating at transaction boundaries. 4 KB-crossing and illegal WRAP bursts are answered SLVERR
  without DRAM access. AxLOCK with the AXI exclusive rules (illegal exclusive bursts SLVERR
  without access), exclusive reads answered EXOKAY, exclusive writes answered from the
  arbiter's monitor (EXOKAY and written, or OKAY and nothing written). Secure-region filter
  (`ard_port_sec`) after the window check: 8 / 4 programmable regions of 4 KB granularity with
  secure and non-secure read and write enables (AxPROT[1]) and a port mask, a background rule,
  lock until reset, denied requests answered SLVERR or DECERR without DRAM access (reads zero),
  first and latest denial logged, IRQ_SEC_DENY and the `sec_deny` fault source.
- **Collision and QoS arbiter** (`ard_arb`): one grant per cycle, AxQOS plus port priority,
  aging, per-port credits; four-stage CAM over both queues; read-after-write forwarding,
  same-line write merging, wait vectors, a maintenance-write port for scrub write-backs and the
  ECC initialization fill (oldest-is-weakest: a newer port write always wins); exclusive monitor
  (`ard_arb_excl`, 16 / 4 entries of port, ID, shape and lines, oldest replaced) in the grant
  order: written lines clear entries, a passing exclusive write's lines are locked against
  other ports' writes until its last line, a failing one's lines are dropped; pass and fail
  counters.
- **Queues** (`ard_rdq`, `ard_wrq`): row-hit and bank-open tags, the bank of every entry
  decoded at insertion (one-hot, same-bank age relation), age matrices (one common cell with
  one or two insert ports), starvation counters that hold while the entry's rank is in
  refresh, reserved read entries for RMW and scrub reads, RMW requests for partial lines,
  re-pend of writes of an alert window and retirement after it.
- **Scheduler** (`ard_sched`): two-stage FR-FCFS over bank groups and ranks: stage 1 registers
  per bank its eligibility classes and its candidates (oldest pending row hit, oldest pending
  miss, found with the queues' same-bank age relation); stage 2 picks across the candidates
  (starved oldest first, then urgent QoS, then age) with the previous command applied as
  per-relation answers; the picks give entry and bank indices and the addresses are read by
  index after the output register. One row and one column command per cycle on their earliest
  legal DFI phases, idle fast path from the read-queue insert, read/write batching with
  watermarks and minimum batch sizes, starvation cap with an admission throttle and refresh
  windows that pause the wait counters, open / closed / adaptive page policy, gear-down, read
  credits, maintenance requests with drain (refresh, DFI sequencer, recovery) and a
  per-requester enable (the sequencer owns the bus during updates, the recovery during its
  replay).
- **Timing engine** (`ard_timing`): nCK counters advanced by four per cycle for every DDR4
  constraint, all values from registers, tRFC1, tRFC2 or tRFC4 after a REF by the refresh
  mode (the longer of two while a mode change is pending); reads of a bank wait after a WR
  until an RDA's auto-precharge could no longer start inside the write recovery.
- **Refresh and power manager** (`ard_refresh`): per-rank refresh with staggering,
  postponement and pull-in up to the DDR4 limits (8, 16 and 32 REFs of 1x, 2x and 4x, from
  registers), refresh debt, urgent refresh, fine-granularity 1x/2x/4x and
  the temperature double rate; a run-time change of the refresh mode (ranks pay, align their
  REF count of the mode and hold while software writes MR3, debt converted to the new mode);
  periodic ZQCS; precharge power-down and self-refresh on idle timers or a software request
  (optional DRAM clock stop, ZQ after exit, debt kept across self-refresh, the extra REFs of
  2x / 4x after an exit, one REF between an exit and the next entry, no ACT or column command
  to a rank between its self-refresh exit and both its ZQ and tXSDLL, from REF_XSDLL); DFI
  low-power handshake with timeouts on both edges of the acknowledge; quiesce handshake
  (ports stop at transaction boundaries and report quiet once every accepted transaction is
  answered) with its timeout.
- **Command integrity monitor** (`ard_cim`): shadow bank and rank state machines and its own
  nCK timing counters fed only from the outgoing command stream and its own parity-protected
  copy of the timing registers (the refresh mode's tRFC included); flags every checked rule with rule, rank, bank, phase and
  command, and optionally blocks (a command dependent on a blocked ACT is blocked too); the
  refresh sequence around self-refresh (a REF between an exit and the next entry, the extra
  REFs of the 2x / 4x mode after an exit), tXSDLL before a read after an exit, tMOD before a
  power-down entry, an RDA whose auto-precharge would fall inside an earlier WR's write
  recovery (tWR), and tRP from every PRE or PREA, also to a closed or precharging bank (which
  is not flagged once its auto-precharge has started); an MPR
  mode per rank from the MRS to MR3 on the bus, so that the DFI sequencer's MPR read passes
  through the checks like every other command (a software MRS to MR3 with A2 = 1 is refused by
  the sequencer: INIT_STATUS[15], no command); CA
  parity on the final command; ALERT_n recovery (halt, wait for ALERT_n with a timeout, PREA,
  re-pend of the writes of the window from a 16-entry history, REF/MRS replay, release),
  write-CRC re-issue, alert and replay counters, consecutive-alert limit; diagnostic injection.
- **ECC** (`ard_ecc_enc`, `ard_ecc_syn`, `ard_ecc_dec`): shortened RS over GF(2^8) with the
  32-bit line address folded into four symbols; syndromes in the capture stage (a clean line
  adds no cycle); erasure path for marked devices at one line per cycle; errors-and-erasures
  slow path (Berlekamp-Massey from the erasure locator, parallel Chien search over the
  shortened code, Forney with inverse tables) accepting a line every 4 cycles; classes CLEAN,
  CE, ADDR (received address reconstructed), POISON, UE, in DRAM return order.
- **DDR5 codeword cells** for the next release's server-ddr5 (`ard_ddr5_pkg`,
  `ard_ecc_enc_ddr5`, `ard_ecc_syn_ddr5`, `ard_ecc_dec_ddr5`): a BL16 line of a 40-bit
  subchannel as two codewords of the 32-pin code (beats 0-7, 8-15), the line address folded
  into both with the subchannel bit and the half index (swapped halves and the other
  subchannel's line are address errors); encoder and syndrome unit time-shared over the two
  halves, two decoders in parallel, the line's class the worse of its two; unit-tested
  (`unit.ecc_ddr5`) and inside the read return path and write path at server-ddr5.
- **server-ddr5 top level** (`ard_ddrc_server_ddr5`, `rtl/ard_server_ddr5.f`; configuration
  `CFG_SERVER_DDR5_CTRL`, one `cfg_t` with `PROTO` = DDR5; `doc/units/ddr5.rst`): four 256-bit
  AXI ports, two 40-bit subchannels of x4 devices, each its own channel module and DFI
  interface (14-bit CA per phase, chip selects per rank, 320-bit data), two ranks of 32 banks
  in 8 bank groups, BL16. Ports map lines with `ard_port_amap_ddr5` (hashed subchannel bit,
  DECERR outside the window) into the controller line address (subchannel in bit 31, the 6-bit
  global bank index where DDR4 has it) and keep one reorder-buffer RAM bank per channel; the
  arbiter routes each line by its subchannel and its CAM spans both. In each channel: the
  queues and scheduler with the bank organization from the configuration and DDR5 two-phase
  command placement (ACT, RD, RDA, WR, WRA, MRW on two phases; PREpb, PREab, REFab on one;
  phase 3 spills into the next cycle), the DDR5 timing engine `ard_timing_ddr5`, the monitor
  `ard_cim` with the DDR5 rules of `ard_cim_ddr5` and its own timing copy, history, ALERT_n
  and block recovery (PREab, replay), the DDR5 DFI command stage with CA parity toward the
  registering clock driver, BL16 read data enables, the write path with the two-codeword stage
  and the read return path with the two-codeword capture and decoders (retries, RMW, scrub and
  reorder actions as at DDR4), the refresh manager issuing REFab, the scrub walker over the
  subchannel. Shared units per channel: registers (DDR5 timing and map registers, a channel
  select for the unit registers, events summed), error log (records name the channel, device
  counters and marks per channel), DFI sequencer (list commands to every channel, MRW,
  updates per channel, one initialization handshake), supervisor (watchdogs per channel).
  The DDR5 units each keep their own unit bench (`unit.timing5`, `unit.cim5`, `unit.cim5_rec`,
  `unit.dpath5`, `unit.wrrd5`, `unit.amap5`, `unit.arb_ch2`, `unit.sched5`, `unit.chan5`).
  Not built at server-ddr5 (the next step of the DDR5 work): same-bank refresh (REFsb),
  refresh management (RFM), power-down and self-refresh by command, ZQ calibration (ZQCal
  Start/Latch), MRR, DDR5 write CRC, the DDR5 postponement and pull-in rules (the DDR4 refresh
  manager's limits apply), a DDR5 reset value of the initialization list (tests use
  init_skip).
- **DDR5 RDIMM device model** of the DFI agent (`ard_ddr5_model`, one per subchannel on
  `ard_dfi5_if`, `ard_ddr5_rdimm` for both; `doc/units/ddr5_model.rst`): DDR5 command decode,
  bank state and every timing rule of `d5_tim_cfg_t` but the refresh-management and same-bank
  refresh ones, data-bus turnarounds and rank switches, sparse BL16 storage, DFI data enables,
  CA parity with ALERT_n and dropped commands, data faults on reads (pins and x4 devices,
  flipped or stuck, per half; address fault, swapped halves, missing or extra valid); unit
  bench `unit.ddr5_model` on the DDR5 DFI command stage. The C++ model has the server-ddr5
  address map and the two-codeword line (`Ddr5Map`, `Ddr5Codec`, DPI `ard_model_ddr5_*`).
- **Write path** (`ard_wrpath`): write buffer in a 1R1W RAM with SEC-DED per 64-bit word,
  merges and RMW merge, forwarding reads, parity checks at the encoder, DDR4 write CRC, DFI
  write-data packing, diagnostic injection (pin, device, folded address, CRC, write-buffer bits,
  address match and skip count).
- **Read return path** (`ard_rdret`): capture at the programmed DFI read latency checked
  against dfi_rddata_valid, holding FIFO with read credits, decoder, retries of ADDR, UE and
  missing-valid lines up to the programmed count, then SLVERR; POISON answered at once; a report
  of every decoded line to the error log, the scrub unit and the fault collector.
- **Scrub and error log** (`ard_scrub`, `ard_errlog`): patrol scrub over a programmed range
  and rate, demand-scrub write-back, ECC initialization fill; first and latest error record
  (class, source, expected and reconstructed address, syndromes, device, positions, retry,
  time), overflow, per-class interrupts; per-rank device CE counters with threshold and leak,
  device marking (two at x4, one at x8) to the decoder's erasure path, software marks; margin
  policy: a mark set that erases all 8 check symbols only with software's enable, threshold
  marking stops at the last mark that leaves margin and reports the refusal, a degraded status,
  interrupt and fault source while such a set is in force.
- **DFI sequencer and safety supervisor** (`ard_dfi_seq`, `ard_safety`): 16-step
  initialization list in registers with the DDR4 power-up sequence as reset value (or skipped
  with init_skip), DFI training handoff, run-time MRS, MPR read (page 0, data in registers),
  RDIMM control words, PHY and controller updates; timeouts on
  the handshakes, port transaction watchdogs, refresh-overdue and forward-progress watchdogs;
  fault collector with status, enable and severity per source driving `o_fault_ce`,
  `o_fault_ue`, `o_fault_fatal` and the fault interrupt, optional halt on fatal, self-test;
  fail-safe state after a fatal fault (on from reset): issue stops, the refresh manager keeps
  the DRAM refreshed, and after a programmed drain time every accepted, unanswered AXI
  transaction and every new one is answered SLVERR without DRAM access, until reset or the
  documented software re-initialization (back-end soft reset, initialization list, release;
  `ard_failsafe_reinit` in the driver), with FAILSAFE status registers and IRQ_FAILSAFE.
- **Channel module** (`ard_channel`): the back end of one channel (queues, scheduler, timing
  engine, refresh manager, monitor, DFI command stage, write path, read return path, scrub
  walker) as one structural unit, instantiated once per channel (`cfg_t.NUM_CH`: 1 in both
  DDR4 configurations, 2 at server-ddr5) by the top level, which holds the shared units; the
  protocol (`cfg_t.PROTO`) selects the DDR4 or DDR5 timing engine, rules, command stage and
  codeword stages in generate blocks (`doc/units/channel.rst`).
- **Registers** (`ard_regs`): APB4 slave with PSTRB, PPROT and PSLVERR, request/acknowledge
  crossing, configuration registers, unit-owned registers read through one read bus, 32
  interrupt status bits (20 in use), performance counters (`doc/registers.rst`, `sw/ard_regs.h`,
  `sw/ard_driver.c`).
- **Software** (`sw/`): register header, a small driver (initialization with the test plan's
  timing set, address map, DRAM initialization list, run-time MRS, MPR read, counters, error
  log, device marks, fault and interrupt service) and its register-access layer `sw/ard_io.c`
  (memory-mapped; a platform links its own `ard_read` / `ard_write` instead). The `sw_driver`
  test runs the driver against the RTL in a thread of the simulator, its accesses on the APB
  agent (`dv/sw`), with the DRAM initialization checked by the device model, and compares the
  header's constants with the RTL register packages (`doc/testplan.rst`, "Software driver").

## Configurations

| parameter | server-rdimm | automotive-x8 | server-ddr5 (next release, partial) |
|---|---|---|---|
| AXI ports x data width | 4 x 256 | 2 x 128 | 4 x 256 |
| channel (data + check pins), device width | 72 (64+8), x4 | 40 (32+8), x8 | 2 subchannels x 40 (32+8), x4 |
| ranks, banks, bank groups | 4, 16, 4 | 1, 16, 4 | 2, 32, 8 |
| line, RS code length | 64 B, 76 | 32 B, 44 | 64 B (BL16), 2 codewords x 44 |
| read / write queue entries | 64 / 64 | 8 / 8 | 32 / 32 per subchannel |
| reads / writes outstanding per port | 64 / 32 | 8 / 8 | 64 / 32 |

Top modules: `ard_ddrc_server_rdimm`, `ard_ddrc_automotive_x8`, `ard_ddrc_server_ddr5` (file
lists `rtl/ard_server_rdimm.f`, `rtl/ard_automotive_x8.f`, `rtl/ard_server_ddr5.f`). Lint, elab
and the tests run on all three; server-ddr5 lacks the features listed under "server-ddr5 top
level" above.

## Layout

- `rtl/`: one folder per unit, `rtl/pkg` shared definitions, `rtl/common` common cells (with
  simulation models of the ASAP7 RAM macros in `rtl/common/macros`), `.f` file lists.
- `dv/`: agents (AXI, APB, DFI with a DDR4 device model), C++ reference model over DPI with its
  own RS codec and errors-and-erasures decoder, scoreboards (data, error log), coverage, unit
  tests (codec, decoder, DDR5 codeword, DDR5 command stage, arbiter CAM, command monitor,
  scheduler, device-model self-check) and top-level
  tests; `dv/formal` SymbiYosys proofs with their properties bound into every test build;
  `dv/mutants` the table of planted test bugs and its runner; `dv/tests/cases` holds the codec and decoder vectors that `dv/model/gen_rs_vectors.py`
  and `dv/model/gen_dec_vectors.py` (DDR5 codeword: `dv/model/gen_ddr5_vectors.py`) generate
  with the galois package (generated files,
  committed with their generators).
- `doc/`: architecture, unit microarchitecture (`doc/units/`), registers, integration, test
  plan (reStructuredText).
- `syn/` (SDC, flow settings, unit synthesis script), `lint/` (waivers with reasons, Verible
  settings), `sw/` (register header, driver and its register-access layer; `dv/sw` holds the
  testbench's register-access layer and the driver flow of the `sw_driver` test).


## Build and test

Requirements: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys with
yosys-abc, Python 3.11 with the galois package (installed by `.ci/run` into `build/venv`), g++.

```
bash .ci/run          # what CI runs: creates the Python venv, then make lint test elab formal
make lint             # Verilator -Wall and slang on each configuration, Verible format check,
                      # C99 compile check of the register header and driver (sw/)
make test             # codec and decoder vectors regenerated and compared, then the CI tier
                      # of the unit and top-level tests; ends with 'N passed, N failed'
make regress          # every test and seed of the lists, then make coverage (outside CI)
make elab             # Yosys: no latch, combinational loop, undriven or multiply driven net
make formal           # SymbiYosys proofs of the common cells and the control blocks
make coverage         # the suite again with line and branch coverage, merged, 90 % check
make mutants          # the 30 planted test bugs of dv/mutants/mutants.txt against their tests
make synth            # release check: unit-by-unit synthesis and timing on ASAP7 (see below)
make pnr UNIT=<unit>  # release check: OpenROAD flow of one automotive-x8 unit, then the
                      # routed check (nets, DRC, setup and hold at WC and BC)
make xcheck           # release check: automotive-x8 netlist from X in Icarus, control
                      # outputs known after reset
```

The test command is `make lint test elab formal` (with `PYTHON` pointing at a Python that has
galois; `.ci/run` sets it). Tests listed in `dv/tests/known_issues.txt` run and are reported;
only an unexpected result fails the run. `make test` runs the CI tier of the test lists and
`make regress` (outside CI) every test and seed, then `make coverage` (`doc/testplan.rst`, "CI
and regression"). CI's budget is 30 minutes on an idle 8-core host (120 minutes on 2 cores),
judged by CPU time (at most 14,400 CPU s) because the shared host's wall times depend on the
other users; `dv/run_tests.py` and `.ci/run` print both. Earlier, `bash .ci/run` from a clean
clone (tree `58f1ce0`) ran lint and the 171 tests in 55 minutes on the 8-core host, two thirds
of the simulation CPU in the constraint solver that `randomize()` starts (automotive-x8: 2,073
of 3,080 CPU s); the testbench now draws with `$urandom`, and the automotive-x8 list takes 939
CPU s. A clean-clone `bash .ci/run` of tree `f923607` (`JOBS=8`, empty HOME, on the 8-core host
while a second CI run and other builds shared it): lint, test, elab and formal passed; 201 of
202 test runs passed and `perf_starve` failed as listed; 9,767 CPU s in all (test 9,236 CPU s,
builds 2,417 CPU s of it for the command monitor's unit bench and 1,553 CPU s for the
server-rdimm top level), 37 minutes of wall time on the shared host; by its CPU time 20 minutes
on 8 idle cores and 81 minutes on 2 (CPU / 2), within CI's budget. The command monitor's unit
bench, which before ran every seed into the 1800 s guard, takes 57 to 80 CPU s a seed. The same
run of tree `3d461dc` (with the rebuilt scheduler and its unit bench, started beside the first):
204 of 206 test runs passed; `perf_starve` failed as listed and server-rdimm `wr_recovery` seed 1
failed its own coverage minimum (4 RDAs inside a write recovery, at least 8 needed; no rule was
violated), after which the test's rounds per port went from 200 to 600 (then all four
`wr_recovery` runs passed, `dv/run_tests.py --only wr_recovery`: 27 and 44 RDAs inside a write
recovery at server-rdimm); test stage 11,559 CPU s
(builds 7,035, of it 1,026 for the scheduler's unit bench); lint, elab and formal passed; in all
12,272 CPU s, 102 minutes on 2 cores by CPU time (within the 120-minute limit, with little
margin). Since then the builds compile Verilator's run-once (`__Slow`) files and the monitor
bench's initial-process files at `-O0` (the rest stays `-O1`), Verilator's own step holds one
slot of the runner instead of a whole build's, the costliest build starts first, lint runs its
parts side by side and `.ci/run` runs lint, elab and formal side by side before test
(`doc/testplan.rst`, "CI and regression"). The CI tier of that tree (`de7e37d`, one machine slot
over 4 cores, `dv/run_tests.py --build build --jobs 4 --build-jobs 4 --tier ci`, shared host):
205 of 206 runs passed and `perf_starve` failed as listed; 8,137 CPU s (11,559 at
`3d461dc`): builds 4,679 (`unit_cim` 820 instead of 2,517, server-rdimm 1,732 instead of
1,982, `unit_sched` 745 instead of 1,026), simulations 3,459; with lint (250 CPU s), elab
(162), formal (124) and the vector check (90), measured apart on the same tree, CI takes about
8,760 CPU s, 73 minutes on 2 cores by CPU time. A clean-clone `bash .ci/run` of tree
`8251320` (these CI changes with the DDR5 unit benches `unit.timing5`, `unit.cim5`,
`unit.dpath5`, `unit.amap5`, `unit.arb_ch2` and `unit.ddr5_model` added; `JOBS=8`, empty HOME,
on the 8-core host while a synthesis, a layout and a top-level synthesis shared it): lint,
test, elab and formal passed; 228 of 229 test runs passed and `perf_starve` failed as listed;
lint 254 CPU s (201 s wall), test 8,682 (2,197), elab 165 (161), formal 145 (140); in all
9,246 CPU s and 2,399 s (40 minutes) of wall time on the shared host, 77 minutes on 2 cores by
CPU time; the runner's estimate on 8 idle cores 17.8 minutes (the longest build and its test).
The clean-clone `bash .ci/run` of tree `3f82d73` (server-ddr5 added: its lint, elab, top-level
build and 10 CI runs, and the unit benches `unit.sched5`, `unit.cim5_rec`, `unit.chan5`,
`unit.wrrd5`; empty HOME, `JOBS=8`, on the 8-core host while other unit runs shared it):
lint, elab, formal and test passed; 244 of 247 test runs passed, and `perf_starve`,
`ddr5_perf_seq` and `unit.wrrd5` seed 1 failed as listed then (the last was a bench fault,
fixed since, `doc/units/rdret.rst`); lint 412 CPU s, test 11,607 (builds 7,039: server-ddr5
1,656, server-rdimm 1,492), elab 359, formal 138; in all 12,516 CPU s and 2,618 s (44 minutes)
of wall time, 104 minutes on 2 cores by CPU time (within the 120-minute limit, with little
margin); the runner's estimate on 8 idle cores 24.0 minutes.

## Measured results

Performance, server-rdimm, the test plan's DDR4-3200 timing set, refresh on, measured by
`make test` (tests `perf_*` in `dv/tests/top_tests.txt`, printed as `PERF` lines), with the
rebuilt scheduler (tree `e6aa073`, `dv/run_tests.py --only top.server_rdimm`; before the
rebuild: 99.62 %, 76.52 %, 86.34 %, 10, 18 and 220 cycles):

| figure | target | measured | test |
|---|---|---|---|
| sequential reads from four ports, data-bus use | >= 90 % | 99.62 % (met) | perf_seq |
| 2:1 read/write with write CRC, data-bus use | >= 75 % | 76.99 % (met) | perf_rw_crc |
| random reads over two ranks, < 10 % row hits, data-bus use | >= 50 % | 85.26 % (met) | perf_rand2r |
| idle row-hit clean read beyond the PHY read latency | <= 12 cycles | 10 cycles (met) | perf_idle_lat |
| corrected line (one symbol error) beyond the PHY read latency | <= 20 cycles | 18 cycles (met) | perf_idle_lat |
| largest request wait (queue insertion to column command), cap 128, full load | <= 160 cycles | 286 cycles (missed) | perf_starve |

Formal (`make formal JOBS=2`, tree `d2392fd`, through the flow slot on the shared host): every
task passed, the refresh-debt proof `ard_refresh_rank` included. Proof times per task (sby's
elapsed clock), seconds: ard_age_matrix N 4 / 8: 2 / 7; ard_queue_age2 4 / 8: 2 / 7;
ard_cim_hist 35; ard_rdq 4 / 8 entries: 5 / 14; ard_rdret_hold 2 / 4; ard_refresh_rank 2;
ard_sched 17; ard_port_freelist 10; ard_rr_arb 2 / 2 / 3; ard_sync_fifo 2 / 25. The whole
target took 2 min 12 s of wall time. An earlier run of the target (tree `c6035cd`, load average
30 to 40) took 38 min 43 s, most of it in reading the design under that load.

Mutants (`make mutants JOBS=2`, the 30 planted test bugs of `dv/mutants/mutants.txt`, run
whole on a clean working tree at commit `c56f39e`, then again at `0f7438a` with the table's
results, where it exited 0): 30 killed, 0 survived, 0 waived, 0 not judged in each run (every
test passed without its fault); 39 and 47 minutes of wall time with 2 jobs on the shared host,
1239 s and 1978 s of it the server-rdimm schema build.

Decoder (unit test `unit.ecc_dec`, one line into an empty decoder): clean line 0 added cycles,
erasures only 6, slow path 7 to 8; erasure-only lines one per cycle, slow-path lines at most 4
cycles apart.

Timing, unit synthesis on ASAP7 at the slow corner and 2500 ps before placement
(`syn/run_unit.sh <unit> server_rdimm [commit]`; figures, commits and paths in
`doc/units/synthesis.rst`): positive setup and hold slack for `ard_port` (144,075 cells,
+916.4 ps, the reorder buffer in macros, `58f1ce0`), `ard_rdret` with the decoder (137,137 cells,
+629.3 ps), `ard_wrpath` (69,319 cells, +975.3 ps), `ard_ecc_dec` (+1117 ps), `ard_dfi_seq`
split, with the MPR read (9,343 cells, +1028.2 ps), `ard_safety` (4,616 cells, +1119.0 ps,
`58f1ce0`), `ard_refresh` with tXSDLL, the 2x / 4x self-refresh rules, the mode change and the
2x / 4x limits (13,755 cells, +607.7 ps setup, +75.0 ps hold, `1d9245d`), `ard_scrub`,
`ard_errlog`, `ard_arb` and the units measured before. `ard_sched`, rebuilt, flat
(`ARD_TIMEOUT=7200 syn/run_unit.sh ard_sched server_rdimm 11afe76`, the same scheduler files as
`e6aa073`): 123,009 cells, worst setup slack +159.2 ps, hold +93.7 ps, so its target (no
negative slack, at most 130,000 cells) is met; before the rebuild -103.1 ps and 257,929 cells
(hierarchical, `019de52`). The joined command path (`ard_cmd_path_syn`: the scheduler's output
register with its address read, `ard_cim`, `ard_dfi_cmd`; `ARD_TIMEOUT=5400 syn/run_unit.sh
ard_cmd_path_syn server_rdimm 43a1f58`): 101,118 cells, worst setup slack +349.6 ps, hold
+97.4 ps. The command monitor `ard_cim`: 83,562 cells, worst setup slack +311.3 ps, hold
+96.9 ps with the self-refresh and 2x / 4x refresh rules and the WR-to-RDA counters (tree
`9020b6f`, flat, `ARD_TIMEOUT=9000 syn/run_unit.sh ard_cim server_rdimm 9020b6f`, 36 minutes;
the block decision into the violation interrupt is its worst path; `doc/units/synthesis.rst`).
`make synth` (every unit of the top level, server-rdimm, `SYNTH_JOBS=2 SYNTH_TIMEOUT=7200`)
was run whole on tree `9c973c3`: all 16 units finished with status ok, no negative setup or
hold slack at 2500 ps before placement: ard_regs 15,532 cells (+1706.1 ps setup, +96.6 ps
hold), ard_port 132,711 (+482.6, +76.1), ard_arb 37,738 (+516.9, +103.2), ard_rdq 99,591
(+817.6, +102.1), ard_wrq 120,646 (+940.9, +94.5), ard_refresh 13,755 (+607.7, +75.0),
ard_sched 123,009 (+159.2, +93.7), ard_timing 53,954 (+789.0, +100.6), ard_cim 85,000
(+324.9, +97.6), ard_dfi_cmd 4,787 (+1136.7, +101.0), ard_wrpath 69,319 (+975.3, +48.9),
ard_rdret 134,305 (+691.3, +48.4), ard_errlog 13,092 (+1058.9, +102.7), ard_scrub 21,088
(+1144.8, +98.9), ard_dfi_seq 9,294 (+1036.6, +101.9), ard_safety 5,721 (+1064.4, +97.0)
(`doc/units/synthesis.rst`, "make synth"; its area table by unit beside it). Later trees (the
two-channel top level and the DDR5 channel) have not been synthesized whole. The
automotive-x8 top level synthesized flat (`ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8
f3ea78b`, 67 minutes): 455,022 cells, +676.1 ps setup, +48.4 ps hold before placement.

Layout (`make pnr UNIT=<unit>`, automotive-x8, unit by unit from `syn/config.mk` and `syn/ard.sdc`;
table and paths in `doc/units/synthesis.rst`, "Layout (make pnr)"): four of the 16 units are laid
out. `ard_scrub` (tree `099f9a2`, default 40 %): every net routed, 0 DRC violations, worst setup
slack +845.3 ps at WC and +1227.0 ps at BC, worst hold slack +87.8 ps at WC and +43.3 ps at BC,
13,485 cells, 1,979 um^2 at 43 %, 88 minutes; `make xcheck UNIT=ard_scrub` on its routed netlist
passed (7 control outputs known after reset, 6 unknown without it). `ard_dfi_cmd` (tree `41a1895`, default 40 %): every net routed, 0 DRC violations, worst setup
slack +1177.5 ps at WC and +1634.8 ps at BC, worst hold slack +90.8 ps at WC and +44.8 ps at BC,
2,216 cells, 314 um^2 at 43 %. `ard_safety` (tree `0ff0115`, default 40 % utilization): every net
routed, 0 DRC violations, worst setup slack +873.6 ps at WC and +1223.0 ps at BC, worst hold slack
+98.0 ps at WC and +49.0 ps at BC, 4,060 cells, 597 um^2 at 42 %. `ard_timing` (tree `82798be`,
`ARD_UTIL=30`): routed, 0 DRC violations, +571.1 ps setup at WC, +51.3 ps hold at BC (its setup at
BC and hold at WC were not recorded), 31 %. `ard_errlog` (tree `9020b6f`, default 40 %, 5,562 cells
after synthesis): two attempts, both stopped in detailed routing when the shared host's available
memory fell below 3 GB; best figure 1,309 violations left in the router's second iteration, no
routed slack. `ard_scrub` (13,096 cells after synthesis, default 40 %): stopped in the detailed
router's first iteration when the time for layouts ended, no routed figure. On tree `099f9a2`
(one layout at a time on the shared host, a layout stopped when the host's available memory
stayed below 3 GB): `ard_refresh` (`ARD_UTIL=30`) was ended by the kernel's out-of-memory
killer in detailed routing (418 violations at 80 % of the first optimization iteration),
`ard_errlog` was stopped in placement, `ard_dfi_seq` twice (the second time in the detailed
router's first pass, 1,200 violations at 80 %), and `ard_scrub` was started after them; none
has a routed figure (`doc/units/synthesis.rst`, "Layout (make pnr)"). Not laid out:
ard_dfi_seq,
ard_refresh, ard_regs, ard_rdq, ard_wrq, ard_arb, ard_sched, ard_cim, ard_wrpath, ard_rdret,
ard_port, so `make pnr` does not pass for the release yet. The netlist top-level test of the
release list (`make gls`: the top-level testbench in Verilator around the synthesized
automotive-x8 netlist with the ASAP7 cell models; Icarus cannot compile the testbench, whose
reference model is called over DPI-C) has no result: its Verilator build of the 455,912-cell
netlist of `5f905e8` ran over 60 minutes in a sim slot and did not finish. `make xcheck` (the
Icarus start-from-X check of the top level) passes on tree `c343cfa` (456,082 cells,
`ARD_TIMEOUT=6600 make xcheck`): all 31 control outputs known for 2,000 cycles after reset,
31 of 31 unknown in the run without reset. The failure of the trees before it (10 of 31
outputs unknown from 75 ns after reset on `ca71ea3` and `5f905e8`) was the DFI sequencer's
initialization list: its step operation, wait flag, argument and wait counter had no reset,
and the wait counter's load logic combined its unknown old value with its inverse; they are
now reset (`doc/units/synthesis.rst`, "Start from X"). A start-from-X bench of the arbiter
(`make xcheck UNIT=ard_arb` on its synthesized netlist) passes. Its unit step `make xcheck
UNIT=ard_safety` passed on the routed `ard_safety` netlist (all 12 control outputs known for
2,000 cycles after reset, and the run without reset found 5 unknown); the benches of
`ard_errlog`, `ard_scrub`, `ard_dfi_seq` and `ard_refresh` passed on the units' synthesized
netlists (`XCHECK_NETLIST=`, not routed).

## Known issues

Targets missed:

- Largest request wait (target 160 with a cap of 128, perf_starve): 286 cycles with the rebuilt
  scheduler (reads 242, writes 286; tree `e6aa073`, `dv/run_tests.py --only top.server_rdimm`),
  220 cycles before the rebuild. The rebuild's queues hold the wait counters while the entry's
  rank is in refresh and its batches end within 8 commands or 32 cycles for a starved entry of
  the other direction; before it, two attempts (ending batches at once for starved entries, a
  batch time limit, starved rows holding their bank, an admission hold while an entry is
  starved) gave 204 cycles and were removed (scheduler page). Measured again at tree `e69c2bc`
  (`dv/run_tests.py --only top.server_rdimm.perf_starve`): 286 cycles. A per-cycle trace
  (scheduler page, "Starvation bound under full load") shows the largest wait's mechanism: a
  starved write and a starved read of one bank and different rows close each other's row
  (a starved miss may close a bank that a starved entry of the other direction opened, and
  the batches end every 8 commands while both directions are starved), four ACT/PRE round
  trips with nothing served; the service after the cap (16 to 29 cycles) leaves no room for
  one. The remedy outlined there is not built; the test stays listed.
- CI's 30 minutes on an idle 8-core host are not shown: no run was made on an idle host, and
  the shared host's wall times were 37 and 50 minutes (trees `f923607` and `3d461dc`, 9,767
  and 12,272 CPU s, "Build and test"). By CPU time the budget (14,400 CPU s) holds, but the
  aim of about 8,000 CPU s for today's content is missed:
  tree `de7e37d` takes about 8,760 CPU s (test 8,137 of it, measured on 4 cores of the shared
  host, 4,545 s of wall time), and the clean-clone `.ci/run` of `8251320`, with six DDR5 unit
  benches more, 9,246 CPU s and 40 minutes of wall time on the shared 8-core host (77 minutes
  on 2 cores by CPU time). The longest steps are the server-rdimm build (1,732 CPU s, of
  it 223 in Verilator's own step) and its simulations. With server-ddr5 (tree `3f82d73`) the run takes 12,516 CPU s
  (104 minutes on 2 cores by CPU time), 44 minutes of wall time on the shared 8-core host.
- Coverage and mutants are not in CI: a coverage build of one top-level configuration takes
  about 25 minutes of Verilator alone; coverage measured on the automotive-x8 tests only (lines
  93.1 %, branches 91.3 %, `make coverage` on an earlier tree; server-rdimm and unit tests not
  included). `make coverage` now also checks the 90 % figure in every module of `rtl/` (a
  module without a coverage point fails) and reports the functional bins sampled inside the
  units (`dv/cov/ard_cov_bind.sv`: alert recovery, refresh, low-power, scrub, error-log and
  fault-source bins); it has not been run whole with them, so no per-module table exists yet.
  A scratch run of 13 automotive-x8 tests (not the suite) left bins missed that those tests do
  not aim at (for example a PREA from the refresh manager, the replay gap, power-down in 2x
  and 4x, write-buffer and encoder faults at the error log). Mutants (`dv/mutants/mutants.txt`): `make mutants JOBS=2`, run whole on clean
  working trees at commits `c56f39e` and `0f7438a`, killed all 30 each time (0 survived,
  0 waived, 0 not judged; figures in "Measured results"); the target takes 39 to 47 minutes
  with 2 jobs, about half of it the server-rdimm schema build, for M21 alone. Four drawn
  lines (M13, M19, M27, M29) had changed since the draw and are restated in the table at their
  current place with the same fault; a later change to a mutated line makes its old text
  vanish again, which the target reports.
  The scoreboard accepts the data of a write whose AW precedes a read's response, so it cannot
  see a write that overtakes an older read of its line; `war_hazard` checks that case itself.
- The per-port tables stay flops at server-rdimm (about 22,000 flop bits per port, half of them
  the asynchronous FIFOs): every array read one entry at a time other than the reorder buffer
  is below the 4,096-bit macro threshold (`doc/units/port.rst`).

Open defects and failing tests (each listed in `dv/tests/known_issues.txt`):

- The monitor's REF count for the 2x / 4x rule follows the commands it lets pass: a REF that
  the DRAM ignored after a CA parity error and the recovery re-issued is counted twice, so in
  2x / 4x a later self-refresh exit can ask for extra REFs that the DRAM does not need (an ACT
  after it would be flagged). Not tested.
- After the consecutive-alert limit or the ALERT_n timeout the limit's trigger is not replayed;
  the fail-safe state then answers every outstanding transaction (doc/units/safety.rst).
- The fail-safe state keeps the refresh manager running rather than putting the ranks into
  self-refresh (no input of the refresh manager requests self-refresh); the DRAM's contents
  are undefined after it, and the re-initialization resets the DRAM.
- With 8 erasures (two marked x4 devices, or the marked x8 device) any error outside the marks,
  a wrong-line read or a poisoned line decodes as a correctable error into the marked positions
  and is answered OKAY with wrong data: the code has no redundancy left to detect it. The block
  enters this state only with software's enable (DEV_MARK_CTRL), reports it while in force
  (DEV_MARK_MARGIN, IRQ_DEGRADED, fault source `dev_degraded`), and threshold marking refuses
  such a mark (automotive-x8: every threshold mark), so a dying x8 device is answered SLVERR
  (or escapes with a small share) until software marks it; coverage by marking state in
  `doc/units/safety.rst`, "Diagnostic coverage and device marking".
- An undetected CA error (two pins, which CA parity cannot see) can leave a device bank in
  another state than the controller's; the `ca_err` test counts such cases and sets the device
  model's banks back (`resync_banks`) after each window, and fails if it is needed after
  one-pin errors.

Not tested or weak:
- server-ddr5, first top-level runs (tree of this README, `dv/run_tests.py --tier full --only
  top.server_ddr5`): 18 of 19 runs pass (smoke, ddr5_rand_mix, decerr, backpressure, reset,
  ddr5_dev_fault, ddr5_addr_half, ddr5_swap, regs_ddr5); `ddr5_perf_seq` misses its target
  (53.79 % of cycles with data over both subchannels, 0.538 each, target >= 90 %; listed):
  the device model counts about one ACT and one PRE per 8.8 RDs, so the four ports' streams
  meet in the same banks on different rows (the DDR5 default map hashes no bank bits, the
  DDR4 default does); not confirmed, no attempt at the figure yet. Not tested at server-ddr5: ALERT_n, CA parity errors and the recovery at the
  top level (the test PHY raises no ALERT_n; `unit.cim5_rec` covers the monitor alone), PHY
  updates, the other perf figures (2:1 with CRC: DDR5 write CRC is not built; random reads;
  REFsb against REFab: REFsb is not built; idle latency, target 13 cycles), scrub and error-log
  paths, exclusive access, secure regions. `smoke` seed 2 at server-ddr5 passes while the
  monitor prints RULE5_RANK violations for REF, ACT and WR (a command to a rank it takes as
  not populated) and the test does not fail on monitor violations: the monitor's rank view
  or the test's rank setting is wrong (not analysed), and the DDR5 tests do not check the
  monitor's fault output. `unit.sched5` seeds 3 and 6 exceed the bench's starvation bound
  (124 and 145 cycles against 112 with a cap of 48; listed), and `unit.cim5_rec` seed 2 (full
  list only) misses its own coverage minimum of blocked dependents with no failed check
  (listed; it passed before the merge of the DDR5 work). The DDR5 read data enable exists
  twice (`ard_channel_ddr5_dfi` in the channel, `ard_rdret_rden_ddr5` used by `unit.wrrd5`).
  The ports' reorder buffer has one 64 x 512 RAM bank per channel at server-ddr5 (two per
  port). Diagnostic injection's codeword select at DDR5 is `inject.pin[6]` (no register field
  of its own). Not synthesized at server-ddr5: the top level, the channel, `ard_wrpath` and
  `ard_rdret`; `ard_cim` at server-ddr5: 71,444 cells, +193.2 ps setup, +100.6 ps hold
  (`syn/run_unit.sh ard_cim server_ddr5 af5ca2b` with `ARD_MAKE_ARGS=
  "ARD_CFG_server_ddr5=ard_ddr5_pkg::CFG_SERVER_DDR5_CTRL"`, `doc/units/cim.rst`).
- Channel module at two channels (`doc/units/channel.rst`): a full queue of one subchannel
  stalls the arbiter's shared grant pipeline for both (head-of-line blocking).
- `ard_port_regs` (top level) is not in `SYNTH_UNITS` and has not been synthesized.
- Exclusive monitor and secure regions: `excl` (seeds 1 and 2), `sec` and `unit.excl` (seeds 1
  to 4) run in CI on both configurations; the in-flight count of the scrub unit's quiesce drain
  did not end a failing exclusive write's dropped line at first (its assertion stopped `excl`),
  fixed in the tree that adds this line (`excl` seeds 1 and 2 pass on it at both configurations, with `seq_upd` and the `scrub`
  tests).

- Fail-safe state after a fatal fault (`doc/units/safety.rst`, "Fail-safe"): the sixteen
  `failsafe_*` runs (one per fatal source, both configurations) pass in CI. Not covered by any
  test: the fail-safe after `tmo_init`, `tmo_lp` and `tmo_quiesce`, FAILSAFE_DRAIN = 0, a
  refused release, a quiesce request during the fail-safe (its drain never ends: the queues
  keep their halted entries until the soft reset).

- Formal proofs run at small sizes: the age matrices at N = 4 and 8 (N = 16 did not finish in
  5 minutes), the read queue at 4 and 8 entries, the scheduler's credits at one rank and
  4-entry queues; the server-rdimm sizes are checked only by the same properties in
  simulation. The refresh-rank and read-queue checkers guard some properties by settings that
  stayed unchanged (refresh enabled since reset; reservations not changed while an entry is
  held). The read queue's own `a_rsv_kept` assertion compares a setting with itself in its
  `$past` term, so the exemption it means for a run-time change of the reservations never
  applies (not changed).

- Scheduler unit bench (`unit.sched`): the suite's seeds 1 to 4 pass on both configurations
  (largest waits in the bench: server-rdimm 111 cycles with a cap of 48, 160 with a cap of 128;
  automotive-x8 105 with a cap of 48). An earlier scratch build of the automotive-x8 half alone,
  with other settings per seed, missed the bench's bound (the cap plus 64 cycles) in seeds 5, 6
  and 8 (every violation a write, seed 5 with a cap of 128: 195 cycles against 192); those
  settings are not among the suite's seeds and the cause was not analysed.

- The rebuilt scheduler: the automotive-x8 and server-rdimm top-level lists and `unit.sched`
  ran on tree `e6aa073` (scheduler page, "What was run"). Not run on it: coverage, mutants,
  `make formal` whole (only the age-matrix, read-queue and scheduler-credit proofs). The
  changed queues (`ard_rdq`, `ard_wrq`: bank decode at insertion, wait-counter pause) have not
  been synthesized.

- Release sign-off: `make pnr` has laid out 4 of the 16 automotive-x8 units (`ard_timing`,
  `ard_safety`, `ard_dfi_cmd`, `ard_scrub`); the other 12 have no routed figure, so routing, DRC
  and post-route slack of the configuration are not demonstrated. `ard_errlog` was ended by the
  kernel's out-of-memory killer in detailed routing again on tree `9c973c3` (245 violations
  after the router's first optimization iteration) while the shared host ran eight other
  builds; `ard_dfi_seq` (tree `5f905e8`) reached detailed routing with 0 violations at 10 % and
  was stopped for the top-level synthesis, then started again (no result in this tree). On the
  shared host a unit of about 4,000 cells took 99 minutes, 80 of them in detailed routing.
  The synthesized-netlist top-level test (`make gls`) has no result (its build did not finish
  in over 60 minutes). `make xcheck` of the top level passes on `c343cfa` ("Measured
  results"); other counters without reset that are loaded before use (for example the MPR
  read engine's wait counter) were not examined, and the check covers an idle window only.
- The release waits: layouts, `make gls`, coverage whole and the server-ddr5 features above.
- A run-time change of REF_CTRL.temp_2x clamps the refresh interval counters to the shorter
  interval without recomputing the ranks' stagger lead (refresh page, "Mode change at run
  time"); by reasoning, at server-rdimm rank 0's count can then lead the DRAM's by up to two
  intervals, one more than the pull-in limit allows for. Not tested (`refresh_fgr` +TEMP2X=1
  sets it before the first interval ends).
- `ard_refresh_set_limits` (driver, REF_LIMIT) is not called by any test (`refresh_limit`
  writes the register directly).
- `refresh_mode`'s traffic phases last 8 intervals of the mode, less than a rank needs to reach
  the raised postponement limit of 2x / 4x (16 / 32): in those modes no REF falls in them, so
  their REF-count check meets only the limit's own bound; the busy rank at the 2x / 4x limits is
  checked by `refresh_limit`, and `refresh_fgr` runs 2x / 4x traffic at REF_LIMIT = 8.
- A refresh mode change holds the quiesce and the low-power entries until it is applied, and
  waits while software holds a rank in self-refresh; an MRS to MR3 that software sends outside
  the mode-change procedure is not seen by the refresh manager.
- tXSDLL after a self-refresh exit is kept by the rank block, which also holds ACTs until then
  (the standard allows an ACT after tXS); the device model checks tXSDLL for reads only.
- Quiesce and scrub: write-backs already scheduled are written before the acknowledge (the
  drain counts the scrub unit as busy until the arbiter has put them in the write queue), and an ECC
  initialization started during a quiesce waits for the release. `quiesce_scrub` has corrected
  reads in flight at every request and checks both, but the write-backs of port reads are
  already written when the ports report quiet (a read's report comes before its RLAST), so no
  test makes the drain wait on the scrub unit alone (a patrol write-back racing the drain's
  last cycles would).
- The margin policy's test `ecc_margin` passes on both configurations in CI. The driver's
  `ARD_IRQ_ERRORS` enables neither IRQ_MARK_REFUSED nor IRQ_DEGRADED; a refusal reaches the
  interrupt through IRQ_ELOG (record class 14) and the no-margin entry through IRQ_FAULT
  (`dev_degraded`).
- The scrub unit's busy term counts the writes in the arbiter's pipeline from their grants to
  the decide stage's insert, merge or drop, relying on the arbiter's in-order completion and on
  those three outcomes being every write's completion (`doc/units/scrub.rst`, "Quiesce").
- The port watchdog keeps a read's age by its read table index (the ID comes from the table)
  and a write's in a ring in AW order, and times the responses waiting in the B and R FIFOs at
  the FIFO heads: alone it is 7,551 cells per port at server-rdimm, +1173.2 ps setup and
  +98.9 ps hold at 2500 ps before placement (`syn/run_unit.sh ard_port_wdog server_rdimm
  f3ea78b`), from 21,075 cells with an {ID, age} entry per transaction freed by an ID match. The
  write IDs (32 x 16 bits per port) stay in the watchdog: the write side has no transaction
  table. A response behind the FIFO head is not timed alone: a master that takes at least one
  response per limit is not reported (`doc/units/safety.rst`). `ard_port` as a whole was not
  synthesized with the rebuilt watchdog (145,253 cells, +730.6 ps with the earlier one, tree
  `099f9a2`, `make synth`).
- The AR and AW FIFOs in the port clock domain accept up to 8 transactions more than the
  transaction tables hold; the table limit is enforced on the controller side.
- A partial write to a line that was never written (and not ECC-initialized) is merged with an
  uncorrectable old line and is therefore written poisoned, as the specification requires.
- The driver's MPR read runs on page 0 only (`sw_driver`).
- `verilator -Wall` is run on the RTL only; the testbench classes still have lint warnings.
- The exclusive monitor (`ard_arb_excl`) and the region filter (`ard_port_sec`) are not
  synthesized: the monitor's write hold is a 32-bit compare in front of the grant, the filter's
  lookup two 28-bit compares per region in the AR and AW decode paths.
- A read of another port between the lines of a passing multi-line exclusive write can see part
  of it (the lock holds other ports' writes only, as the specification asks); maintenance writes
  are not held by the lock (the ECC fill runs with the ports held; patrol write-backs are weak).
- The scoreboard adds an exclusive write's bytes to the model at its B; a read that returned
  them before the B would be reported as wrong data (not seen in the runs).
- `ard_port_wr`'s first-line flag of an exclusive write has no reset (set by every AW decode
  before it is used).
- No test drives exclusive accesses or secure-region denials into the fail-safe: the fail-safe
  tests issue neither AxLOCK nor denied requests, and the excl and sec tests raise no fatal
  fault. The handling of an exclusive B waiting for the monitor's answer and of a denial in the
  fail-safe (`doc/units/port.rst`, "Fail-safe with exclusive accesses and secure regions") is
  therefore not exercised; it rests on reasoning and on two assertions of `ard_port_wr` that
  run in every top-level test but meet the fail-safe case in none.
- The command monitor's MPR mode checks neither tCCD_L between MPR reads of pages 1 to 3 (the
  sequencer sends one RD per MPR entry) nor the 1x refresh mode that the standard requires for
  a REF in MPR mode. MPR mode entered through `MRS_CMD` (a software MRS to MR3 with A2 = 1) is
  refused by the sequencer (INIT_STATUS[15], no command; `seq_mrs`); an initialization-list
  step that writes MR3 with A2 = 1 is not refused.
- The monitor, the timing engine and the device model take a power-down entry inside tRFC as a
  violation, where the DDR4 standard allows it after tREFPDEN.
- DDR5 codeword cells: they run in the server-ddr5 read return path and write path; whether
  the syndrome unit's capture order fault (`o_order_err`) reaches the missing-valid handling
  of the read return path there was not checked.
- DDR5 line-address layout: 17 row bits (R16..R0) and one rank bit fit the 32 folded bits with
  the subchannel bit and the half index, so devices with R17 (64 Gb x4) cannot be addressed at
  server-ddr5 (the architecture page, "DDR5 line and codewords").
- `ard_ecc_dec_ddr5` holds two full decoders per subchannel (four at server-ddr5; 152,359
  cells per pair, +1216.1 ps setup at 2500 ps before placement, `syn/run_unit.sh
  ard_ecc_dec_ddr5 server_ddr5` as `doc/units/ecc.rst` describes), chosen for the slow-path
  figures when a failed device hits both codewords of a line; a time-shared decoder would
  halve that area at the cost of the slow-path figures.
- The DDR5 DFI command stage (`ard_dfi_cmd_ddr5`, `doc/units/dfi_cmd_ddr5.rst`) and its
  encoding package `ard_ddr5_cmd_pkg` pass their unit bench (`unit.dfi5`), but no top level
  instantiates the stage yet (server-ddr5 is not built): `make lint` and `make elab` read the
  files without elaborating the stage. Not built in it: the read data enable over a BL16
  burst, ODT, DDR5 write CRC, and the encodings of RFM, SRE, PDE, MPC and VrefCA.
- The DDR5 timing engine (`ard_timing_ddr5`, `doc/units/timing_ddr5.rst`) is unit-tested only
  (`unit.timing5`); no server-ddr5 channel or scheduler instantiates it yet. Not built in it:
  same-bank refresh (REFsb and PREsb answers, tRFCsb, tREFSBRD), RFM, MRR (tMRR), power-down,
  self-refresh, ZQ calibration, DDR5 write CRC and the second same-bank-group write-to-write
  value (tCCD_L_WR2); it asserts that no REFsb or MRR reaches it. Its reference in the bench
  and the engine come from one reading of the DDR5 rules; the DDR5-3200 set's figures were not
  compared with a copy of the standard's tables (none in the searched material).
- The DDR5 CA pin assignments of `ard_ddr5_cmd_pkg` and of the DFI agent's DDR5 decoder
  (`ard_ddr5_decode`) come from one reading of the DDR5 standard's command truth table and
  were not compared with a second source: a misread pin (for example AP, taken as low for
  auto-precharge) would be in both and pass `unit.dfi5`. The CA parity (even parity over the 14
  CA bits of every phase) is the stage's own choice, not compared with the registering clock
  driver's definition.
- DDR5 device model (`doc/units/ddr5_model.rst`, "Not modelled"): REFsb, RFM, MPC, VrefCA,
  self-refresh and power-down commands and MRR are decoded and reported as `UNMODELED`, not
  checked (tRFCsb, tREFSBRD, RFM counters, power-down timings, tREFI and postponement are not
  built); no write CRC, ODT, mode-register contents, initialization sequence, CA pin faults
  other than parity or write-side data faults. The data-bus gaps (`RTW`, `RTR_RD`, `RTR_WR`,
  `WTR_RANK`) follow the model's reading of the comments of `d5_tim_cfg_t`; they were not
  compared with the DDR5 timing engine's or the DDR5 monitor's, which were built beside the
  model from the same struct: the three units' readings of the turnaround and preamble rules
  have not been run against each other (no test drives one's stream into another). The model runs only in its unit
  bench, on the DFI command stage: no top level of server-ddr5 exists yet. The unit bench's
  generator keeps its own conservative timing, so legal streams at the minimum gaps of every
  rule are covered only by the planted sequences' neighbours (each plant misses one rule by
  1 nCK and meets the others, many at their minimum), not by random traffic. A precharge of
  an idle bank does not restart that bank's tRP in the model (the DDR5 standard's rule for
  it was not looked up). The unit bench runs traffic on one subchannel only (the RDIMM's
  second model sees an idle bus) and plants no `ILLEGAL` encoding (the DFI command stage
  cannot produce one; the decoder's rejections are checked by `unit.dfi5`, the model's
  report of them is not tested).
- DDR5 rules of the command integrity monitor (`ard_cim_ddr5`, `doc/units/cim_ddr5.rst`):
  built and checked by its unit bench (`unit.cim5`) only; no server-ddr5 channel instantiates
  it yet, so `make lint` and `make elab` read its files without elaborating it. Not built: the
  rules of REFab, REFsb and RFM, of power-down and self-refresh, of MRR, MPC and ZQ
  calibration, and whether an MRW needs its banks idle (those commands are recognised and
  change no shadow state); the DDR5 ALERT_n recovery with command history and replay; the
  monitor's command-field injection and CA parity inversion for DDR5 (CA parity is formed by
  `ard_dfi_cmd_ddr5`); DDR5 register addresses of its status, record and counters (ports).
- `ard_cim_ddr5` adds the timing set's preamble flags where `ard_ddr5_tim_pkg` says (`rd_pre2`
  to the read-to-write gap, `wr_pre2` to the write-to-read gap); the second burst's preamble
  would be the physical reason for each gap, so both flags' placement should be confirmed
  against the DDR5 standard's turnaround table together with the timing engine.
- The unit bench `unit.cim5` plants single violations only: the rule priority among several
  rules violated by one command is not checked.
