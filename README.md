# Arbor-DDRC

Arbor-DDRC is a DDR4-3200 memory controller IP in SystemVerilog for safety-rated SoCs: AXI4
ports, 72-bit (or 40-bit) ECC channels of up to four ranks, a shortened Reed-Solomon code over
GF(2^8) with the line address folded into it (a read or write of the wrong line is detected
without extra storage or pins), an independent command integrity monitor with CA parity and
ALERT_n recovery, DDR4 write CRC, and a DFI 1:4 PHY interface. A DDR5 configuration of two
subchannels (server-ddr5) is partly built for the next release.

```
                         ard_ddrc (top level, shared units)
 AXI p0..pN-1 --[async FIFOs]--> ard_port (x N) --> ard_arb (QoS, CAM, exclusive monitor)
   ^  R/B        (map, ROB,          ^                  |  one line per cycle, routed to
   |              watchdogs)         |                  v  the channel of its address
   |   +-------------------- ard_channel (x NUM_CH: 1 at DDR4, 2 subchannels at server-ddr5) ---+
   |   |  ard_rdq / ard_wrq --> ard_sched <-- ard_timing (DDR4) | ard_timing_ddr5                |
   |   |                           ^  |   <-- ard_refresh (REF, ZQ, power-down, self-refresh)    |
   +---+- ard_rdret <-- capture    |  v                                                          |
   |   |  (syndromes, decoder,     | ard_cim (monitor, CA parity, ALERT_n replay; DDR5 rules)    |
   |   |   retries)                |  v                                                          |
   |   |  ard_wrpath (write buffer,| ard_dfi_cmd | ard_dfi_cmd_ddr5 --> DFI commands            |
   |   |   RMW, encoder, CRC) -----+----------------------------------> DFI write data         |
   |   |  ard_scrub (patrol, demand write-back, ECC fill)                                        |
   |   +-----------------------------------------------------------------------------------------+
 APB --> ard_regs --(configuration, counters)--> all units
         ard_errlog (records, device counters, marks)   ard_dfi_seq (init list, MRS, updates)
         ard_safety (watchdogs, fault collector, fail-safe) --> o_irq, o_fault_ce/ue/fatal
```

## Features as built

- **AXI4 ports** (`ard_port`): asynchronous FIFOs from each port clock; INCR, WRAP and FIXED
  bursts up to 256 beats, narrow and unaligned transfers, 16-bit IDs, AxQOS; 64 reads and 32
  writes outstanding (8 / 8 at automotive-x8); programmable address map with bank-group, bank
  and rank XOR hashing, DECERR outside the mapped window; byte parity carried end to end to the
  encoder; reorder buffer, same-ID order; per-transaction watchdogs; AxLOCK exclusive access;
  secure regions (8 / 4 of 4 KB, AxPROT[1], port masks, lock until reset).
- **Collision and QoS arbiter** (`ard_arb`): one grant per cycle by AxQOS, aging and per-port
  credits; CAM over both queues: read-after-write forwarding, same-line write merging;
  maintenance writes for scrub and ECC fill; the global exclusive monitor in grant order.
- **Queues** (`ard_rdq`, `ard_wrq`): 64 + 64 entries (8 + 8; 32 + 32 per subchannel at
  server-ddr5) with row-hit tags, age matrices, write watermarks, reserved entries for RMW and
  scrub reads, starvation counters that pause while the entry's rank refreshes.
- **Scheduler** (`ard_sched`): two-stage FR-FCFS over bank groups and ranks, one row and one
  column command per cycle on their earliest legal DFI phases, read/write batching, starvation
  cap with admission throttle, open / closed / adaptive page policy, gear-down, read credits;
  DDR5 two-phase command placement at server-ddr5.
- **Timing engine** (`ard_timing`, `ard_timing_ddr5`): every DDR4 bank, bank-group and rank
  constraint (at DDR5, those of the commands built) from registers, counted in nCK, answers
  registered per bank and phase.
- **Refresh and power manager** (`ard_refresh`): per-rank refresh with postponement and pull-in
  to the DDR4 limits, fine-granularity 1x / 2x / 4x and temperature double rate with run-time
  mode change, periodic ZQCS, precharge power-down and self-refresh on idle timers or request,
  DFI low-power and quiesce handshakes with timeouts. At DDR5 it issues REFab only (see the
  known issues).
- **Command integrity monitor** (`ard_cim`): shadow bank and rank state and its own timing
  counters on the outgoing command stream, with a parity-protected copy of the timing
  registers; flags, and optionally blocks, every checked rule (with the dependents of a blocked
  ACT); CA parity; ALERT_n recovery (halt, PREA, replay from a 16-entry history, write-CRC
  re-issue, consecutive-alert limit); the DDR5 rules of `ard_cim_ddr5` at server-ddr5. The
  DDR4 shadow state is one block per bank and per rank (`ard_cim_state_bank`,
  `ard_cim_state_rank`).
- **ECC codec** (`ard_ecc_enc`, `ard_ecc_syn`, `ard_ecc_dec`): syndromes in the capture stage
  (a clean line adds no cycle); erasure path for marked devices at one line per cycle;
  errors-and-erasures slow path (Berlekamp-Massey, Chien, Forney); classes CLEAN, CE, ADDR
  (received address reconstructed), POISON, UE, in return order. At DDR5 a BL16 line is two
  codewords of the 32-pin code with the subchannel bit and half index folded in
  (`ard_*_ddr5` cells, two decoders per subchannel); the line's class is the worse of the two;
  a capture order fault of the two halves is handled as a missing read-data valid (retry, then
  SLVERR).
- **Write path** (`ard_wrpath`): write buffer in a 1R1W RAM with SEC-DED, byte-strobe RMW
  merge and re-encode, DDR4 write CRC, diagnostic injection.
- **Read return path** (`ard_rdret`): capture at the programmed read latency checked against
  `dfi_rddata_valid`, holding FIFO with read credits, retries of ADDR, UE and missing-valid
  lines up to the programmed count, then SLVERR; reports to the error log and scrub unit.
- **Scrub and error log** (`ard_scrub`, `ard_errlog`): patrol scrub, demand-scrub write-back
  ordered behind newer writes, ECC initialization fill; first and latest error record;
  per-device CE counters with threshold and leak, device marking (two at x4, one at x8) into
  the erasure path, margin policy for mark sets without redundancy.
- **DFI sequencer and safety supervisor** (`ard_dfi_seq`, `ard_safety`): 16-step
  initialization list (DDR4 power-up as reset value), training handoff, run-time MRS, MPR read,
  RDIMM control words, PHY and controller updates; handshake timeouts, port, refresh-overdue
  and forward-progress watchdogs; fault collector driving `o_fault_ce/ue/fatal`; fail-safe
  state after a fatal fault with documented re-initialization.
- **Registers and software** (`ard_regs`, `sw/`): APB4 slave with a clock-domain crossing,
  interrupts, performance counters (`doc/registers.rst`); register header and a small C99
  driver, run against the RTL by the `sw_driver` test.
- **server-ddr5** (`ard_ddrc_server_ddr5`): two channel modules, one per 40-bit subchannel,
  each with its DFI interface (14-bit CA, BL16), the DDR5 timing engine, monitor rules and DFI
  command stage with CA parity, REFab refresh; ports and arbiter route lines by a hashed
  subchannel bit, the default map hashes bank group and bank with row bits; the DDR5 write
  stage drops a line of the other subchannel (fault source `wr_subch`) (`doc/units/ddr5.rst`,
  `doc/units/channel.rst`). Not built at server-ddr5:
  REFsb, RFM, power-down, self-refresh, ZQ calibration, MRR, DDR5 write CRC
  (`doc/known_issues.rst`).

Verification: a class-based SystemVerilog testbench without UVM (AXI and APB agents, a DFI
agent with DDR4 and DDR5 RDIMM device models, scoreboards against a C++ transaction model over
DPI with its own RS codec, covergroups), unit benches for the hardest units, SymbiYosys proofs
of control blocks with the same properties bound into every simulation, and a mutant table
(`doc/testplan.rst`).

## Configurations

| parameter | server-rdimm | automotive-x8 | server-ddr5 (next release, partial) |
|---|---|---|---|
| AXI ports x data width | 4 x 256 | 2 x 128 | 4 x 256 |
| channel (data + check pins), device width | 72 (64+8), x4 | 40 (32+8), x8 | 2 subchannels x 40 (32+8), x4 |
| ranks, banks, bank groups | 4, 16, 4 | 1, 16, 4 | 2, 32, 8 |
| line, RS code length | 64 B, 76 | 32 B, 44 | 64 B (BL16), 2 codewords x 44 |
| read / write queue entries | 64 / 64 | 8 / 8 | 32 / 32 per subchannel |
| reads / writes outstanding per port | 64 / 32 | 8 / 8 | 64 / 32 |

Top modules `ard_ddrc_server_rdimm`, `ard_ddrc_automotive_x8`, `ard_ddrc_server_ddr5`, file
lists `rtl/ard_server_rdimm.f`, `rtl/ard_automotive_x8.f`, `rtl/ard_server_ddr5.f`; clocks,
resets, ports and RAM macros in `doc/integration.rst`. Lint, elab and tests run on all three.
Resets: every domain's reset (`i_aresetn[p]`, `i_rst_n`, `i_presetn`) is asserted together
with the others, glitch-free, each held for at least three cycles of its running clock;
assertion is asynchronous, release synchronous; a reset of one domain alone is not supported.

## Repository

- `rtl/`: a folder per unit, `rtl/pkg` shared definitions, `rtl/common` common cells (RAM,
  clock-gate and synchronizer wrappers; models of the ASAP7 RAM macros in `rtl/common/macros`).
- `dv/`: agents, C++ reference model, scoreboards, coverage, unit benches (`dv/unit`),
  top-level tests (`dv/tests`, lists `dv/tests/top_tests.txt` and `dv/tests/known_issues.txt`),
  formal proofs (`dv/formal`), mutant table (`dv/mutants`); `dv/tests/cases` holds the codec
  vectors generated with the galois package by `dv/model/gen_*_vectors.py` (committed with
  their generators).
- `doc/`: architecture, unit pages (`doc/units/`), registers, integration, test plan, known
  issues (reStructuredText). `syn/`: SDC and flow settings. `lint/`: waivers with reasons,
  Verible settings. `sw/`: register header and driver.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys, g++, Python 3.11.
The Python package galois (the requirements' codec reference) is installed from PyPI into
`build/venv` by `.ci/run` (`dv/requirements.txt`); no package named in the requirements is
replaced.

```
bash .ci/run          # CI: creates the venv, then make lint test elab formal (works with an
                      # empty HOME; prints each target's wall and CPU time)
make lint             # Verilator -Wall and slang on each configuration, Verible format check,
                      # C99 check of sw/
make test             # codec vectors regenerated with galois and compared, then the CI tier
                      # of the unit and top-level tests; ends with 'N passed, N failed'
make elab             # Yosys: no latch, combinational loop, undriven or multiply driven net
make formal           # SymbiYosys proofs (every task must end PASS)
make regress          # every test and seed of the lists, then make coverage (outside CI)
make coverage         # the full list with line and branch coverage, 90 % check, cover bins
make mutants          # the 30 planted faults of dv/mutants/mutants.txt against their tests
make synth            # release: unit-by-unit synthesis and timing of server-rdimm on ASAP7
make pnr UNIT=<unit>  # release: OpenROAD flow of one automotive-x8 unit and the routed check
make xcheck           # release: automotive-x8 netlist from X in Icarus, outputs known
```

The test command is `make lint test elab formal` (with `PYTHON` pointing at a Python that has
galois; `.ci/run` sets it). One test: `python3 dv/run_tests.py --only <substring>` (for
example `top.server_rdimm.perf_seq`, `unit.sched`). `make test` runs the CI tier of the test
lists and `make regress` every line and seed; tests listed in `dv/tests/known_issues.txt` run
in both and are reported, and only an unexpected result fails the run (`doc/testplan.rst`,
"CI and regression", which also holds CI's budget, its measured times and the run history).

## Measured results

Performance at server-rdimm, the test plan's DDR4-3200 timing set, refresh on, over the
test plan's window, which holds the refresh of the ranks that carry the traffic at its steady
rate (7 x tREFI with exactly 7 REFs of each busy rank; `perf_*` tests, `PERF` lines;
`dv/run_tests.py --tier full --only top.server_rdimm.perf_`, tree `caaa6d0`; the missed
figures over seeds 1 to 24 on tree `5856007`, below):

| figure | target | measured | test |
|---|---|---|---|
| sequential reads from four ports, data-bus use | >= 90 % | 94.70 to 94.78 % over seeds 1 to 4 (met) | perf_seq |
| 2:1 read/write with write CRC, data-bus use | >= 75 % | at least 68 % (bound for any draw; missed) | perf_rw_crc |
| random reads over two ranks, < 10 % row hits | >= 50 % | 78.14 to 78.58 % over seeds 1 to 3 (met) | perf_rand2r |
| idle row-hit clean read beyond the PHY read latency | <= 12 cycles | 10 cycles (met) | perf_idle_lat |
| corrected line beyond the PHY read latency | <= 20 cycles | 18 cycles (met) | perf_idle_lat |
| largest request wait, AXI handshake to column command, cap 128 | <= 160 cycles | at most 810 cycles (bound for any draw; missed) | perf_starve |
| beside it: largest wait, queue insertion to column command | <= 160 cycles | at most 520 cycles (bound for any draw; missed) | perf_starve |

The traffic rows of the test plan ("Performance targets and their measurement") pin what the
figures depend on (AXI IDs, transactions outstanding, the starvation load's address span and
read share). The 2:1 figure with write CRC met 75 % over the earlier window, which held no REF
of the busy rank (75.74 to 79.69 %); the scheduler forms tried against the refresh-holding window
are on the scheduler page.

At server-ddr5, data over both subchannels, the test plan's DDR5-3200 set, refresh on, the same
window (13 x tREFI; `dv/run_tests.py --tier full --only top.server_ddr5.ddr5_perf`, tree
`caaa6d0`, the bank-hashed map; the missed figures over seeds 1 to 24 on tree `5856007`):

| figure | target | measured | test |
|---|---|---|---|
| sequential reads from four ports | >= 90 % | 90.90 % over seeds 1 to 5 (met) | ddr5_perf_seq |
| random reads over two ranks, < 10 % row hits | >= 50 % | 78.03 to 78.93 % over seeds 1 to 5 (met) | ddr5_perf_rand2r |
| 2:1 read/write, without write CRC (not built) | >= 75 % | at least 70 % (bound for any draw; missed) | ddr5_perf_rw |
| idle row-hit clean read beyond the PHY read latency | <= 13 cycles | 12 cycles (met) | ddr5_perf_idle_lat |
| corrected line beyond the PHY read latency | <= 21 cycles | 20 cycles (met) | ddr5_perf_idle_lat |
| largest request wait, AXI handshake to column command, cap 128 | <= 160 cycles | at most 560 cycles (bound for any draw; missed) | ddr5_perf_starve |
| beside it: largest wait, queue insertion to column command | <= 160 cycles | at most 230 cycles (bound for any draw; missed) | ddr5_perf_starve |

A bound for any draw is the lowest (for a wait, the largest) figure of seeds 1 to 24 less
(plus) twice the standard deviation of those 24 figures, rounded outward to a whole per cent
or ten cycles; it is derived from the seeds, not proved, and a draw outside it is a new
finding. The seeds' figures, their means and deviations are in the test plan ("Runs of the
missed figures over 24 seeds"). Seeds beyond a test's lines in `dv/tests/top_tests.txt` were
run by the same build's `tb_top` with the runner's arguments and `+TEST=<test> +SEED=<n>`.

Decoder (`unit.ecc_dec`, one line into an empty decoder): clean line 0 added cycles, erasures
only 6, slow path 7 to 8; erasure-only lines one per cycle, slow-path lines at most 4 cycles
apart.

Checks (each on the tree named; `doc/testplan.rst`, "CI and regression"):

- `bash .ci/run` from a clean clone of tree `986a9b9` (empty HOME, `JOBS=4`, 8-core host, no
  layout or synthesis running; later commits change documents and the reasons of
  `dv/tests/known_issues.txt` only): lint, test, elab and
  formal passed (307 of 319 test verdicts, the 12 others listed); 13,366 CPU s against CI's
  budget of 14,400 (at least 111 minutes on 2 cores by CPU time), 67 minutes of wall time. The
  same targets took about 1.5 times the CPU time of the earlier run of `1e74a2a` on another
  host (lint 411 against 285 s), so the margin to the budget is small (`doc/known_issues.rst`).
- `make formal` (tree `986a9b9`, in the CI run above): 20 of 20 tasks PASS.
- `make mutants` (tree `b967ad6`, clean): 30 killed, 0 survived, 0 waived; not run since (M21's
  test now fails without its fault: `doc/known_issues.rst`).
- `make coverage`: not run whole on the current tree (`doc/known_issues.rst`).

Synthesis and layout on ASAP7 (`doc/units/synthesis.rst`), with `syn/ard.sdc`'s minimum port
delays of 0: `make synth` (server-rdimm, every unit of the top level, `SYNTH_JOBS=4`, tree
`d39cf61`; `ard_refresh` and `ard_cim` again on the present RTL, trees `5346506` and
`f398140`): setup met in all 16 units at 2500 ps before placement (tightest `ard_cim` +89.5 ps,
`ard_sched` +208.9 ps); the target fails on hold before placement in `ard_port` (-50.0 ps),
`ard_sched` and `ard_cim` (-17.4 ps) and `ard_dfi_cmd` (-7.5 ps), inputs captured through at
most one gate, for which the layout's hold repair adds delay. The automotive-x8 top level flat
(`ARD_TIMEOUT=6600 syn/run_unit.sh top automotive_x8 f3ea78b`, earlier constraints): 455,022
cells, +676.1 ps setup. `make pnr` with the present constraints (all but the first three units
with the flow's hold repair allowed past its buffer limit; `ard_arb` with the repair's setup
margin of 50 ps): `ard_safety`, `ard_rdq`, `ard_wrq`, `ard_errlog`, `ard_scrub`, `ard_timing`,
`ard_dfi_cmd`, `ard_dfi_seq`, `ard_regs`, `ard_arb` and `ard_refresh` (11 of 16) routed with no
DRC violation and positive setup and hold slack at both corners; `ard_cim` and `ard_sched` have
no routed figure, and `ard_wrpath`, `ard_rdret` and `ard_port` are past 50,000 cells with no
sub-unit split defined. `make xcheck` of the routed `ard_dfi_seq`, `ard_arb` and `ard_refresh`
passed (trees `ae5ee13` and `5346506`).
`make xcheck` of the top level (tree `c343cfa`, not run since): all 31 control outputs known for
2,000 cycles after reset, 31 unknown without reset. The two-channel top level and the DDR5
channel have not been synthesized.

## Known issues

`doc/known_issues.rst` is the one list: failing tests (each entry of
`dv/tests/known_issues.txt`), missed targets, features not built, weaknesses found by
reasoning, and checks not run, a line and a reason each. In short: the starvation bound is
missed at server-rdimm and server-ddr5 (the scheduler benches check the cap plus 32 cycles and
miss it); the 2:1 read/write figures are missed at server-rdimm (with write CRC) and at
server-ddr5 over the window that holds the refresh; server-ddr5 lacks same-bank
refresh, RFM, power-down, self-refresh, ZQ calibration, MRR and write CRC; coverage has not been
measured on the whole suite;
`make synth` fails on hold before placement in four units; the
release layout is not complete (11 of 16 units routed with status ok under the present constraints)
and `make gls` has no result, so release 1.0 waits.
