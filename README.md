# Quakertown-DDRC

Quakertown-DDRC is a DDR5 RDIMM subchannel controller in SystemVerilog. One instance drives one 40-bit subchannel
(32 data bits and 8 check bits from ten x4 devices per rank) with two ranks of 32 banks. It takes 64-byte lines from
a 512-bit AXI4 port, one per cycle, shares the DRAM among 16 partitions with weights, floors and ceilings, and drives
the PHY's digital command interface through a four-lane slot interface. The core clock runs at 325 MHz, exactly 1:8
to the 2,600 MHz DDR5-5200 command clock, so one BL16 burst fills one core cycle.

```
            AXI4 (512 b)                                  APB4 (pclk)
                 |                                             |
   +-------------v-------------+                      +--------v--------+
   | host front end            |                      | APB slave       |
   |  hold registers, checks,  |<-------- cfg --------| + crossing      |
   |  address map, B FIFO,     |                      | register file,  |
   |  partition ready bits,    |                      | error log,      |
   |  return buffer (64 x 512) |                      | counters        |
   +---+-----------------^-----+                      +-----------------+
       | install          | data / forward
   +---v------+   +-------+------+        +-----------+    +---------------+
   | read     |<->| write queue  |------->| ECC enc   |--->|               |
   | queue 64 |   | 64 + data buf|        +-----------+    |  PHY slot     |
   +---+------+   +------+-------+        +-----------+    |  interface    |<--> PHY
       |  entries        | entries   +--->| ECC dec   |<---|  4 lanes,     |
   +---v-----------------v------+    |    +-----------+    |  write launch,|
   | scheduler (S1a, S1b)       |<---+-- partition order   |  read capture |
   +-------------+--------------+    |   (accounting)      +-------^-------+
                 | picks             |                             |
   +-------------v--------------+    |    +---------------------+  |
   | timing checker (S2, S3)    |----+----| refresh, row-hammer |  |
   | 64 bank machines, ranks,   |<--------| tracker, RFM        |  |
   | data bus                   |-----------------------------------+
   +----------------------------+  commands
```

## Features

- AXI4 slave with 512-bit data and single-line bursts. ARREADY, AWREADY and WREADY come from flops, and a request
  whose partition has no room waits in a one-entry hold register per channel.
- Posted writes with B responses in acceptance order, partial writes merged and completed by read-modify-write, and
  the AXI error cases with the right beat counts.
- Address map to rank, bank group, bank, row and column with programmable row-bit XOR hashing.
- 64-entry read queue and 64-entry write queue with read-after-write forwarding, same-line merging, predecessor
  ordering and a 64 x 512 write data buffer. Return buffer of 64 lines with per-ID read order at one beat per cycle.
- 16 partitions with per-partition reserves and a signed shared pool behind registered ready bits. The accounting
  unit charges every command in DRAM clocks, orders partitions by weighted virtual time with urgent floors first,
  caps a partition at its ceiling per window, limits ACTs per partition, and applies staged configuration together
  at a window boundary.
- Scheduler with one column and two row picks per cycle, first-ready oldest-first within the partition order, read
  and write batching with watermarks, open page with idle timeout or auto-precharge, and a row-hit streak cap.
- Timing checker with 64 bank machines enforcing every programmed constraint in DRAM clocks at slot resolution.
- Refresh per rank (all-bank) or per bank set (same-bank), postponed under load up to POSTPONE_MAX, pulled in when
  idle up to PULLIN_MAX, and urgent at its budget.
- Row-hammer tracker with a 16-entry space-saving table per bank in one 32 x 480 RAM per rank, and RFMsb or RFMab
  when a row reaches RH_THRESHOLD.
- RS(10,8) chipkill ECC over GF(2^8), correcting any single-device failure, with poisoning of uncorrectable fills.
- Error log with CE and UE counts, the last corrected and first uncorrectable line with device, syndrome and source,
  and a CE threshold interrupt.
- Patrol scrub that walks every line of the configured capacity at the lowest priority and writes corrected lines
  back through a zero-mask partial write, so newer host bytes always win.
- Five 48-bit counters per partition (reads, writes, charged DRAM time, ACTs, capped cycles) and the maximum read
  latency, read over APB with a snapshot.
- Sticky fatal PHY error handling, under which every request still completes.
- APB4 register file across a four-phase clock crossing, and a C header in `sw/qdc_regs.h`.

The specification is `doc/interface.rst`. The microarchitecture is described in `doc/architecture.rst`, the
review findings in `doc/design_review.rst`, the ordering model in `doc/order_model.rst` and the tests in
`doc/test_plan.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `qdc_ddrc.f` (simulation and lint) and `qdc_ddrc_asap7.f` (synthesis build) |
| `rtl/checkers/` | bound assertion modules |
| `dv/` | Python device, transaction-level and partition models, cocotb top-level tests, unit testbenches |
| `model/` | Murphi models of the queue ordering protocol |
| `mutants/` | the table of deliberate one-line test bugs and the unit each belongs to |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | register header |
| `scripts/` | lint, elaboration and mutant scripts |

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and the synthesis build), `make elab` (Yosys
checks for latches, loops, undriven and multiply driven nets), `make test` (unit and top-level tests with
assertions on) and `make mutants`. `.ci/run` installs the Python packages listed in `dv/requirements.txt` and the
rumur and ccache packages first. A test listed as a known issue runs as an expected failure and does not fail CI.
`make model` runs the ordering models with rumur, `make coverage` measures code coverage and `make synth` runs
synthesis on ASAP7. None of the three is part of CI. `.ci/run` on a clean clone took 28.5 minutes on this machine
(8 cores), of which the unit tests took 4 minutes and the top-level tests 9, and the mutants most of the rest.

## Measured results

Every figure below was measured by `make test-top` on seed 1, from the command trace at the slot interface. A test
fails when its figure misses the target, except the tests listed under known issues.

The throughput tests (`test_throughput_*`) count data-bus bursts over a 3,000-cycle window after 600 cycles of
warm-up, with all-bank refresh at the reference tREFI and a postponement budget of one, so that the window carries
the refreshes owed in it.

| traffic | target | measured |
|---|---|---|
| uniformly random 64-byte reads over both ranks, refresh included | 70% of peak data-bus beats | 81.2% |
| sequential reads on one ID | 90% | 92.5% |
| random 2:1 read-to-write | 60% | 74.6% |

The fairness tests (`test_fairness_conflict_on_weight_4` and `_on_weight_1`) run four saturating partitions
weighted 4:3:2:1, one of which issues only row conflicts into one bank group, and compute each partition's DRAM time
from the trace over two 20,000-cycle spans after warm-up. The isolation tests (`test_isolation_*`) measure the 99th
percentile read latency of a partition reading at 10% of peak while the other 15 saturate, one of them hammering
two rows, against three times its mean latency with the others idle. Both targets are missed.

| test | target | measured (span 1, span 2) |
|---|---|---|
| row conflicts on the weight-4 partition | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.359/0.357, 0.282/0.294, 0.201/0.205, 0.158/0.145 |
| row conflicts on the weight-1 partition | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.367/0.367, 0.318/0.322, 0.213/0.210, 0.103/0.101 |
| isolation, same-bank refresh | p99 within 3 x idle (83 cycles) | 98 cycles |
| isolation, all-bank refresh (reported, not a target) | 93.8 cycles | 144 cycles |

`make coverage` runs the unit benches of the queues, the timing checker, the tracker and the accounting unit, and
every top-level test, on Verilator with line and user coverage (`QDC_COVERAGE=1`, built under `build/coverage`). It
merges the coverage files with `verilator_coverage`, reports line and branch coverage of `rtl/` per unit and file
with the uncovered blocks and branches, and counts every cover property of the bound checkers. Checkers and macro
models are left out. The target is 90% of lines and of branches after the waivers in `dv/coverage_waivers.tsv`, each
with its reason. A missing or unreadable coverage file, an unreached cover property or a waiver that removes nothing
fails the target.

| measure | target | measured |
|---|---|---|
| RTL lines, after waivers | 90% | 99.7% (3,159 of 3,170) |
| RTL branches, after waivers | 90% | 98.7% (907 of 919) |
| cover properties of the checkers | every one | 32 of 32 |

The run took 26 minutes with three jobs, and its simulations run about 1.8 times slower than in `make test-top`.
`test_scrub_read_auto_precharge` was added during that run and was run with coverage on its own before the report.
The remaining holes are the ROW_BITS clamp of the address map and of the scrub unit, APB accesses refused for a
strobe error or a core in reset, the scrub unit's default state arm, saturation of the error-log counts, the
refresh owed counts and the accounting sums, two ACTs to one rank in one cycle, a write launch at wheel offset 0
and WM_HIGH at or below WM_LOW.

`make mutants` applies each one-line fault of `mutants/table.tsv` (deliberate test bugs, drawn with `shuf` by
`scripts/mutants.py`) to a copy of `rtl/` and runs the row's test against it. A front-end or scheduler mutant needs
a top-level simulator of its own. It is built with the Verilator flags and defines of `dv/test_runner.py` and
compiled at -O0 through ccache, so a mutant recompiles only the generated files its line changes. The unchanged
design is built the same way first, and every top-level killer must pass on it, because a killer that failed there
would count every mutant as killed. A build error or a wall-clock time-out fails the run and is never a kill.

The table holds 41 rows, and every row runs in CI. 39 are killed, one is proved equivalent and one is waived:

- M03 makes the address map clamp a row count equal to ROW_BITS_MIN to ROW_BITS_MIN, which it already is. eqy
  proves the mutated `qdc_addr_map` equivalent to the original (`mutants/eqy/M03.eqy`, result in
  `mutants/eqy/M03.log`), and `make mutants` runs the proof again.
- M38 moves the accounting unit's upper virtual-time clamp by one unit, which changes the order only on an exact tie
  at that value, so no port-level test can see it.

The front-end and scheduler rows are killed by short directed tests in `dv/tests/test_kill.py` whose watchdogs are
a few hundred cycles, so a mutant that stops traffic fails quickly. The observability and scrub rows are killed by
top-level tests of the error log, the counters and patrol scrub. Four rows whose lines were rewritten left the
table and four rows were drawn in their units in their place, nine rows were drawn for the accounting, tracker and
observability units, and two for the scrub unit. Rows whose lines only moved keep their text with the new line
number.

Synthesis runs outside CI. `make synth TOP=<unit>` synthesizes one unit from the whole design's file list with the
stock OpenROAD flow (settings in `syn/`) and times it at the ASAP7 slow corner against the 3,077 ps clock, data pins
only, before placement, with ideal clocks and no wire load. It needs `FLOW_HOME`. Modules above about 1,000 gate
equivalents keep their hierarchy through synthesis, and OpenSTA times the flattened netlist end to end. A unit's
inputs arrive 615 ps (20% of the cycle) after the clock, about 560 ps later than a flop's output would. Besides the
worst path, the report gives the worst path into the registers of each pipeline stage (`STAGE` lines).

| unit | RTL | cells | macros | worst setup slack (ps) | logic depth | worst path |
|---|---|---|---|---|---|---|
| `qdc_read_queue` | this release, before patrol scrub | 81,272 | 0 | +1,697 | 17 | `tc_issue_i` to `rq_rb_cpl_o` |
| `qdc_write_queue` | this release, before patrol scrub | 164,840 | 8 | +1,133 | 30 | `part_capped_i` to `wq_rq_fill_req_o` |
| `qdc_scheduler` | this release, before patrol scrub | 318,555 | 0 | +379 | 45 | `wq_sched_entry_i` to `sched_row_pick_o` |
| `qdc_timing_checker` | this release | 93,680 | 0 | +689 | 38 | `sched_row_pick_i` to `tc_bank_state_o` |
| `qdc_part_acct` | this release, before patrol scrub | 65,798 | 0 | +999 | 30 | `tc_issue_i` to `usage100_q` |
| `qdc_refresh` | this release | 18,094 | 0 | +1,645 | 16 | `cfg_i` to `last_unit_q` |
| `qdc_ecc_enc` | this release | 6,729 | 0 | +2,030 | 10 | `wq_enc_data_i` to `check_x_s1_q` |
| `qdc_ecc_dec` | this release | 10,452 | 0 | +1,956 | 10 | `phy_dec_burst_i` to `syndrome2_s1_q` |
| `qdc_axi_frontend` | this release, before the error-read reserve change | 50,005 | 8 | +1,124 | 18 | |
| `qdc_rh_tracker` | this release | 18,081 | 16 | +1,707 | 13 | |
| `qdc_phy_if` | previous release | 5,920 | 0 | +1,825 | 1 | |
| `qdc_regs` | previous release | 7,811 | 0 | +2,129 | 8 | |

The first eight rows were run with the hierarchy kept and the last four flattened. Patrol scrub changed the queues,
the scheduler and the accounting unit's charge rule after their runs, and the scrub unit itself, the read-latency
stamps and the split register file have not been synthesized. The stages of the design review
(DR-10 and DR-11) measure as below. Each figure is the worst setup slack into the stage's registers from the
`STAGE` line of the unit's run, and "from flops" is the worst path that starts at a register of the unit.

| stage | make target | slack (ps) | logic depth | worst path |
|---|---|---|---|---|
| S1a candidates and oldest per partition | `make synth TOP=qdc_scheduler` | +1,146 | 29 | `tc_issue_i` to `col_second_s1a_o` |
| S1b partition choice and winner mux | `make synth TOP=qdc_scheduler` | +379 | 45 | `wq_sched_entry_i` to `sched_row_pick_o` |
| S1b, from flops | `make synth TOP=qdc_scheduler` | +680 | 47 | `sched_col_pick_o` to `sched_row_pick_o` |
| S2 issue loop and bank state | `make synth TOP=qdc_timing_checker` | +689 | 38 | `sched_row_pick_i` to `tc_bank_state_o` |
| S2, from flops | `make synth TOP=qdc_timing_checker` | +1,238 | 38 | rank busy timer to `tc_bank_state_o` |
| row hits, read queue | `make synth TOP=qdc_read_queue` | +1,781 | 14 | `fe_rq_install_i` to `hit_o` |
| row hits, write queue | `make synth TOP=qdc_write_queue` | +1,359 | 23 | `fe_wq_install_i` to `hit_o` |
| accounting order | `make synth TOP=qdc_part_acct` | +2,277 | 15 | `vt_q` to `goes_before_q` |
| ECC encoder, syndrome stage | `make synth TOP=qdc_ecc_enc` | +2,030 | 10 | `wq_enc_data_i` to `check_x_s1_q` |
| ECC encoder, burst stage | `make synth TOP=qdc_ecc_enc` | +2,774 | 5 | `valid_s1_q` to `enc_phy_burst_o` |
| ECC decoder, syndrome stage | `make synth TOP=qdc_ecc_dec` | +1,956 | 10 | `phy_dec_burst_i` to `syndrome2_s1_q` |
| ECC decoder, correction stage | `make synth TOP=qdc_ecc_dec` | +2,145 | 16 | `syndrome1_s1_q` to `dec_data_q` |

The whole design (`make synth`) does not finish within an hour on this machine. Flattened, ABC ran for over two and
a half hours on about 718,000 gates without finishing. With the hierarchy kept, Yosys finished this release's RTL
before patrol scrub, the read-latency maximum and the register-file split in 2 hours 25 minutes (8,225 s of CPU) at
872,450 cells, 32 of them macros, and 112,645 square microns. It took six minutes for the coarse passes, 70 minutes
to map every module alphabetically ahead of the timing checker, 57 minutes of ABC on the timing checker's own logic
(about 82,000 gates with the 64 bank machines flattened into it) and about 20 minutes on the write queue's own
logic. At the slow corner the whole design meets 325 MHz with a worst setup slack of +583 ps at no failing endpoint,
on a path of logic depth 40 from the `phy_ready` port to the timing checker's bank state. The stage figures above
come from the unit runs, whose ports carry 20% of the cycle on each side.

Keeping the 64 bank machines as modules of their own cut the timing checker's unit run from about 90 to 26 minutes,
but S2 then failed by 912 ps at 924 endpoints (worst path `ref_tc_maint_i` to `tc_bank_state_o`, logic depth 31), so
the bank machines stay flattened.

## Known issues

Targets:

- The fairness target is missed (figures above). Two attempts were made. The second held partitions far ahead in
  virtual time from ACTs and PREs, which brought every share within about 1% of total DRAM time, but it hung
  `test_random_mix` and `test_throughput_read_write` and was taken out. Ordering by virtual time alone cannot give
  weighted shares when most requests are row misses and each partition is limited by its queue entries.
- The isolation target is missed in same-bank refresh mode, 98 cycles against 83.
- `test_floor`: a 50% floor on reads of one row reaches 9,776 of the 9,856 DRAM clocks the rule promises in some
  windows. A refresh near a window's end blocks the bank for longer than the partition can recover.
- The whole-design synthesis takes about two and a half hours, not one. ABC maps the timing checker's own logic in
  about an hour and the write queue's in about 20 minutes. The stage slacks of DR-10 and DR-11 come from the unit
  runs of the scheduler and the timing checker.
- The scheduler maps to about 319,000 cells, about 130,000 of them in each of the two S1a units
  (`qdc_sched_select`), and S1b from the scheduler's ports has the least slack of any unit (+379 ps at a logic
  depth of 45).
- Many paths that meet timing are well past the budget of about 18 gate levels a cycle (S1b 45 to 47, S2 38, the
  whole design 40, the accounting unit and the write queue 30, fanout buffers included). Every synthesis figure is
  before placement, with ideal clocks and no wire load, so placement may take the S1b margin.

Design:

- A locked write entry whose WR pick was dropped and whose partition is then capped is not picked again before the
  window ends, and a read waiting on its successor forces write mode until then (third review, TR-2).
- A commit with FLOOR_PCT above CEIL_PCT is not refused (TR-8, second half).
- `test_hit_streak_cap_urgent`: 8 hits go to the reopened row per opening with HIT_CAP 6, because column picks already
  in the pipeline still issue.
- `test_write_batches` and `test_min_write_batch`: write batches run three to four WRs past their end.
- `test_auto_precharge`: the last of two reads of one row goes without auto-precharge, and the idle timeout closes
  the row.
- A PRE for a non-urgent partition waits for any pending hit of the current direction, not only hits of partitions
  earlier in the order.
- A fill request is not withdrawn once the read queue has taken it, so up to four fills (three while a scrub read
  waits) of a capped or ACT-limited partition keep their read indexes until the cap lifts, and a read waiting on
  such a partition's partial entry waits as long. A fill is also not withdrawn when later writes fill the entry's mask first, so one DRAM read is wasted.
- Timing checker (`dv/unit/timing` known issues): a maintenance command waits one cycle after any command of its
  rank; REFab and RFMab wait for ACT + tRC of every bank rather than tRP after its precharge; a PRE requested on the
  maintenance port goes out on lane 3. The refresh unit never sends PRE there.
- The refresh unit runs one refresh or RFM sequence at a time, waits three cycles before each and always sends PREab
  or PREsb, even to closed banks. It blocks a whole rank after eight busy cycles in a row because of the timing
  checker's one-cycle hold above.
- The ready outputs stay high for one cycle after CTRL.ENABLE is cleared in the core. Clearing ENABLE under traffic
  is not supported.
- The per-partition counters share one high-half snapshot, so reading another counter's low half between the two
  halves of one counter breaks its consistency. Events within two cycles of a counter clear may be lost.
- The maximum read latency depends on two front-end timings (allocation exactly one cycle after the take, and no AR
  accepted while one is held). Both are asserted, but a front-end change that breaks them gives wrong latencies.
- The scrub write-back in write-queue entry 63 is scheduled as a write of partition 0. While partition 0 is capped
  or ACT-limited it requests no fill and gets no WR, and a host read of that line waits with it. The refresh unit
  also counts a waiting scrub read as queued work on its bank, and as an urgent read while partition 0 is urgent.
- A scrub read is left out of the scheduler's row-hit summaries, so the idle timeout or another read's
  auto-precharge can close its row before its RD, and under a steady stream of hits to its bank its PRE waits for
  a gap. Scrub RDs go only in read mode and count in the read-phase RD count of the write-batch rule. The scrub
  column pick uses the previous cycle's candidates, so it can miss a cycle whose only candidate was already picked.
- After enable or a write batch, a batch at WM_HIGH starts only after a read phase of WM_HIGH - WM_LOW RDs. The
  Scheduling section of the specification does not give this rule.

Verification:

- The error-log counts are not driven to saturation (65,535) at the top level, and a decoder result in the cycle
  of an ECC_LOG_CLEAR cannot be aimed at from the ports. `dv/qdc_tb/ecc_checks.py` reaches into private methods of
  the device model.
- The scrub smoke tests (`test_scrub_smoke`) read the scrub unit's state register by name.
- The tracker's tie-break among equal counts and its rule that empty entries match no row cannot be seen at its
  port, so faults there survive every test.
- A clean CI run takes 28.5 minutes, within the half hour of the requirements but past the aim of about 20 minutes
  set when the front-end and scheduler mutants joined. One attempt was made (top-level mutants at -O0 through
  ccache, four at a time, with short directed killers). The unit rows of the timing checker take the longest.
- A unit-level mutant counts as killed on any failing exit of its test, with no check that a testbench check or
  assertion caused it. Top-level mutants must show such a failure.
- The top-level build passes `-MAKEFLAGS OPT_SLOW=-O0`, which has no effect because cocotb runs make itself, and
  `--build-jobs` set to the machine's core count, which also sets how Verilator groups the generated C++.
- The top-level tests see only zero high halves of the counters, because no run takes a counter past bit 31. The
  high-half latch across counters and the wrap at 2^48 are tested only in the register unit testbench.
- DRAM_TIME is tested with one partition per bank only, so a PRE forced on another partition's open row is not
  covered. CAPPED is checked within 4 cycles per window, and the counts after a clear under traffic within a
  4-cycle margin. `test_max_read_latency_saturates` simulates 65,700 cycles and takes about three minutes.
- The scrub interval is checked loosely (consecutive scrub reads more than INTERVAL and at most INTERVAL + 200
  cycles apart), the lowest priority of scrub is not checked at the ports, and a SCRUB_POS move allows up to two
  reads of the old walk, because the cycle in which the write lands in the core cannot be seen.
- Line coverage counts procedural blocks only, so the 606 continuous assignments are outside the figure, and
  there is no condition or expression coverage. Three coverage waivers hide arms that Verilator does not measure
  (arms of a function that end in `return`), not unreachable code. Coverage is merged per module, so one of the 64
  bank machines reaching a line counts for all of them. The ECC and PHY and register unit benches are not built
  with coverage.
- The ordering models leave out the fatal PHY error, so the write-side drain after it is shown only by tests.
- The bound checkers start checking after the first reset they see, so a test that never resets is not checked.
- The non-mesh path of the top-level environment can present a request against a ready bit one cycle old. The
  partition tests use the mesh model, which does not.
