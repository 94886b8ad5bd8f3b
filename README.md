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
   | + patrol scrub requester   |    |   and lag hold      +-------^-------+
   +-------------+--------------+    |   (accounting)              |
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
  at a window boundary. A partition more than ACCT_LAG ahead of the smallest virtual time among the partitions with
  work in the current direction gets an ACT or PRE only when no partition within the lag could use the row lane,
  and none beyond 2 x ACCT_LAG. A backlogged partition that drops out of the contending set for a while keeps its
  place, down to 2 x ACCT_LAG behind. Every accepted request of a capped or ACT-limited partition completes, and a
  fill that another partition's read waits on is never held by the writer's cap or ACT limit. A request that the
  cap or ACT limit holds keeps no write batch from starting, ends no other partition's hit streak and postpones no
  refresh.
- Scheduler with one column and two row picks per cycle, first-ready oldest-first within the partition order, read
  and write batching with watermarks counted in picked commands, open page with idle timeout or auto-precharge, and
  a row-hit streak cap counted in picks. A row miss is granted whole: a request's PRE reserves the bank's next ACT
  for that request, and its ACT keeps the row open until a column command goes to it, each for at most 64 cycles.
  Every write batch sends a minimum of WRs before an urgent read can end it, and an urgent read may open its row
  during a batch.
- Timing checker with 64 bank machines enforcing every programmed constraint in DRAM clocks at slot resolution.
- Refresh per rank (all-bank) or per bank set (same-bank), postponed under load up to POSTPONE_MAX, pulled in when
  idle up to PULLIN_MAX, and urgent at its budget. Sequences of different ranks and bank sets overlap, a closed set
  goes straight to REFsb or REFab, and a set is blocked only until its refresh issues.
- Row-hammer tracker with a 16-entry space-saving table per bank in one 32 x 480 RAM per rank, and RFMsb or RFMab
  when a row reaches RH_THRESHOLD.
- RS(10,8) chipkill ECC over GF(2^8), correcting any single-device failure, with poisoning of uncorrectable fills.
- Error log with CE and UE counts, the last corrected and first uncorrectable line with device, syndrome and source,
  and a CE threshold interrupt.
- Patrol scrub as a requester of its own at the lowest priority, outside every partition's limits, that walks every
  line of the configured capacity and writes corrected lines back through a zero-mask partial write, so newer host
  bytes always win. No host read waits for the write-back's fill.
- Five 48-bit counters per partition (reads, writes, charged DRAM time, ACTs, capped cycles) and the maximum read
  latency, read over APB with a snapshot. The five counters can be preset, for example to restore a saved value.
- CTRL.ENABLE can be cleared under traffic. The ready outputs fall in the cycle the core sees it, every accepted
  request completes, and refresh keeps running until ENABLE is set again.
- Sticky fatal PHY error handling, under which every request still completes.
- APB4 register file across a four-phase clock crossing with a phase bit, so a reset of either side never replays,
  loses or invents an access, and a C header in `sw/qdc_regs.h`.

The specification is `doc/interface.rst`. The microarchitecture is described in `doc/architecture.rst`, the
review findings in `doc/design_review.rst`, the ordering model in `doc/order_model.rst` and the tests in
`doc/test_plan.rst`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `qdc_ddrc.f` (simulation and lint) and `qdc_ddrc_asap7.f` (synthesis build) |
| `rtl/checkers/` | bound assertion modules |
| `dv/` | Python device, transaction-level and partition models, cocotb top-level tests, unit testbenches, gate-level tests |
| `formal/` | SymbiYosys wrappers and tasks, one wrapper per unit |
| `model/` | Murphi models of the queue ordering protocol |
| `mutants/` | the table of deliberate one-line test bugs and the unit each belongs to |
| `syn/` | OpenROAD flow configuration, constraints and layout scripts for ASAP7 |
| `sw/` | register header |
| `scripts/` | lint, elaboration, coverage and mutant scripts |

## Running the checks

The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and the synthesis build), `make elab` (Yosys
checks for latches, loops, undriven and multiply driven nets) and `make formal` at once, and then `make coverage` and
`make mutants` at once, so that the mutants use the cores that the coverage run leaves idle. A last step checks that
the unit tests which kill mutants passed in the coverage run (see Mutants). `make coverage` runs
every unit bench and top-level test of `make test` once, with assertions and coverage on, and then reports coverage,
so CI runs each test once. `make test` runs the same tests without coverage. Job counts come from `nproc`, which
follows `taskset`: one pytest worker and one proof per core, and half as many mutants as cores, at least two and at
most four (`JOBS`, `COVERAGE_JOBS`, `FORMAL_JOBS` and `MUTANT_JOBS` override them). Unit benches and top-level tests
share one pytest run, longest first after `scripts/test_times.tsv`, and the top-level model is built by a test of its
own, which starts while the unit benches fill the other workers. `python3 scripts/longest_first.py
build/coverage/times.xml > scripts/test_times.tsv` refreshes that table after a coverage run. The present table
comes from a `make test` run on seven jobs, without coverage, and a fresh top-level build, made before
`test_fairness_one_bank_group_on_weight_1` and the five `test_limits` tests of held requests were added. A test
missing from the table starts first. The
models are compiled
at -O1, and the top-level model shows cocotb only its ports and the scrub state listed in `dv/top_access.vlt`.
`.ci/run` installs the Python packages of `dv/requirements.txt` and the rumur and ccache packages first. A test
listed as a known issue runs as an expected failure and does not fail CI. The top-level tests run with random initial
values from one Verilator seed. `test_init_state_mix` and `test_init_state_events` run their traffic from three seeds
on the same build, and each fails unless every run issues the same commands in the same cycles and gives the same B
and R responses and data (see Known issues for what they leave out). The second adds all-bank refresh, `phy_ready`
drops, a CTRL.ENABLE clear and set, an APB reset, a core reset and a fatal PHY error to the first's traffic. `make
model` runs the ordering models with rumur, `make synth` runs synthesis on ASAP7, `make pnr` runs layout and `make
gate` the gate-level tests. None of these is part of CI.

On a clean clone `make mutants MUTANT_JOBS=2` grew `build/` to a peak of 0.86 GB, and `make ci` left about 1.8 GB
in `build/coverage`. `make ci`, `make coverage` and `make mutants` stop at once when the file system of `build/` has
less than 5, 2.5 or 2 GB free, which leaves room for four mutant jobs (about 0.3 GB more each) and a margin.

The final `.ci/run` of this release passed on a clean clone in 12 minutes (744 s) on all eight cores of an otherwise
idle machine, and its coverage run's 251 tests (249 passed, 2 known issues) took 11 minutes. An earlier run, before
a test helper was shared and some documents changed, passed in 17 minutes (996 s) on six cores (`taskset -c 2-7`)
beside a two-core run on the other cores. On two cores (`taskset -c
0,1`) a run of a clean clone passed in 47 minutes (2,791 s), with the proofs in 136 s, `make mutants` done after
about 30 minutes and the coverage run's tests in 44 minutes. That run took the state before the last corrections of
`test_limits_held_partitions_random`, which was then still listed as a known issue, and before a test helper was
shared and the specification's paragraphs wrapped again. The previous state passed in 42 minutes on six shared cores,
and its two-core run was stopped after 94 minutes.

Two changes cut the two-core time. Top-level mutants take the objects of the unchanged build from ccache, because
their Verilator output is not grouped and the two precompiled headers have their own cache keys, so the 11 top-level
mutants took 1,186 CPU seconds instead of 1,809 on two cores. `make ci` also takes the unit killers' runs on the
unchanged design from the coverage run (586 CPU seconds less). The CPU times of the steps, measured on two cores
(`taskset -c 4,5`) on clean clones with an empty ccache, are below.

| step | CPU time |
|---|---|
| `make lint elab formal` | 330 s |
| `make coverage`, top-level model build included (about 475 s) | 3,536 s |
| `make mutants` | 2,956 s |
| part of `make mutants` that `make ci` leaves to the coverage run (unit killers on the unchanged design) | 586 s |

## Measured results

Every figure below comes from the command trace at the slot interface on seed 1, taken from the `make test` run of
the final RTL (`dv/test_runner.py` without coverage, which gives the same cycle counts as the coverage run). A test
fails when its figure misses the target, except the tests listed under known issues.

The throughput tests (`test_throughput_*`) count data-bus bursts over a 3,000-cycle window after 600 cycles of
warm-up, with all-bank refresh at the reference tREFI and a postponement budget of one. Each also counts the REFabs
of each rank inside the window and requires the two that the window owes at these settings.
`test_throughput_random_partitions` gives every read a random AxUSER partition and runs three traffic seeds back to
back (27, 92 and 118), the lowest that a sweep of 300 seeds found on the RTL before the lag-hold changes, where
they gave 73.4%, 78.6% and 77.9%. No seed of that sweep fell below 70%.

| traffic | target | measured |
|---|---|---|
| uniformly random 64-byte reads over both ranks, refresh included | 70% of peak data-bus beats | 81.1% |
| the same with a random partition per read, three traffic seeds | 70% on each | 74.4%, 81.8%, 80.2% |
| sequential reads on one ID | 90% | 92.4% |
| random 2:1 read-to-write | 60% | 67.5% |

The fairness tests run four saturating partitions and compute each partition's DRAM time from the trace over
20,000-cycle spans after warm-up, with ACCT_LAG at its reset value of 512, and cross-check it against the DRAM_TIME
counters. `test_fairness_conflict_on_weight_4` and `_on_weight_1` weight the partitions 4:3:2:1 and spread one
partition's row conflicts over bank group 3 of both ranks (two spans each). `test_fairness_one_bank_group_on_weight_4`
confines the weight-4 partition's conflicts to the four banks of one bank group of one rank with 75% reads, and
`test_fairness_one_bank_group_misses_reads_only` does so with reads only and every request of that partition a row
miss. `test_fairness_weights_6_2_2_2` weights four partitions with equal reserves of 15 and no conflicting partition.

`test_fairness_one_bank_group_on_weight_1` puts the conflicts on the weight-1 partition, in bank group 6 of rank 0,
with 75% reads, and runs traffic seeds 29, 3 and 22 back to back, separated by a core reset and a new bring-up.
These seeds gave the weight-1 partition its lowest shares (0.0978 to 0.0980) in a sweep of seeds 0 to 29 while
idle-timeout precharges could close rows for queued misses. That sweep stayed in band, with the weight-1 partition
below 0.100 on 24 of the 30 seeds.

| test | target | measured |
|---|---|---|
| conflicts on the weight-4 partition (spans 1, 2) | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.398/0.400, 0.303/0.301, 0.199/0.200, 0.100/0.099 |
| conflicts on the weight-1 partition (spans 1, 2) | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.400/0.402, 0.300/0.301, 0.199/0.199, 0.101/0.098 |
| conflicts of the weight-4 partition in one bank group of one rank, 75% reads | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.389, 0.306, 0.203, 0.101 |
| the same, reads only and all row misses | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.398, 0.301, 0.201, 0.100 |
| conflicts of the weight-1 partition in one bank group of one rank (seeds 29, 3, 22) | 0.40, 0.30, 0.20, 0.10, each within 5% | 0.400/0.399/0.399, 0.299/0.300/0.300, 0.200/0.200/0.200, 0.101/0.102/0.101 |
| weights 6:2:2:2 | 0.500, 0.167, 0.167, 0.167, each within 5% | 0.492, 0.169, 0.169, 0.169 |

The isolation tests measure the 99th percentile read latency of a partition reading random lines at 10% of peak
while the other 15 saturate, one of them hammering two rows, against three times its mean latency with the others
idle. The reader's FLOOR_PCT is 30, sized from its own demand by the rule of the specification's Partition
accounting section, and each test logs what every read above the 99th percentile waited for.
`test_isolation_same_bank_refresh` and `_all_bank_refresh` give the reader weight 4 and a reserve of 8 beside 2:1
mixes. The `test_isolation_priority_reader_*` tests follow the traffic of the requirement more closely: every
reserve is 0, the reader presents each read ahead of the others while its bit is set, and the others send 70% reads
and full-line writes (reads only in `_reads_only`).

A scratch variant of `test_isolation_priority_reader_same_bank` (not part of `make test`, traffic seeds 1 to 6, the
RTL before held requests stopped counting as waiting work) served the partitions with a read waiting in turn instead
of presenting the reader first. With RESERVE 0
the p99 from the AR handshake stayed within the bound (72 to 81 cycles against 86.4 to 88.8), but the reader's ARs
were taken at only 36 to 42% of its rate, so its reads fell up to 27,000 cycles behind at the master. With the
reader's RESERVE at 8 it kept to its schedule, at most 14 cycles late, with a p99 of 68 to 77. The specification's
Partition accounting section therefore asks a latency-sensitive tenant for a reserve that covers its reads in flight
as well as a floor.

| test | refresh | target (3 x idle mean) | measured |
|---|---|---|---|
| `test_isolation_same_bank_refresh` | same-bank | 83.5 cycles | 69 |
| `test_isolation_priority_reader_same_bank` | same-bank | 87.8 | 71 |
| `test_isolation_priority_reader_reads_only` | same-bank | 86.4 | 69 |
| `test_isolation_all_bank_refresh` | all-bank | 96.2 | 124 (missed) |
| `test_isolation_priority_reader_all_bank` | all-bank | 94.8 | 141 (missed) |

In `test_isolation_priority_reader_same_bank` each of the 14 reads above the 99th percentile waited through a write
batch, 9 of them also through a refresh or RFM of their bank and 10 behind another partition's row in it. A batch sends its minimum of WRs before an urgent read can end it. An urgent read opens its row during a
batch, and it may close a row protected for another partition's read when that partition is not urgent. In all-bank mode about one read in ten meets a REFab of its rank, which closes every bank of
the rank for tRFC (767 clocks, 96 cycles, at the reset timing), so more than 1% of the reads wait out most of a
refresh.

`test_floor` gives its 50% floor partition 10,248 and 10,408 DRAM clocks in the two windows it measures, against the
9,856 that the rule promises. In `test_floor_reads_beside_write_stream` the slowest of 2,661 floor reads took 282
cycles (bound 1,800).

### Formal proofs

`make formal` runs each SymbiYosys property of `formal/` as its own task, and prints one line per property with its
result and run time. Each property is an immediate assertion in a wrapper of its unit, and the same property is
concurrent SVA in a bound checker, so it also runs in every simulation. A property that is not proved or bounded
fails the target, except those listed as known issues of `formal/run_formal.py` (none at present). The times below
are from the `make formal` step of the final `.ci/run` of this release, with six jobs beside lint and elaboration,
in which the 28 properties took 73 s of wall time.

| property | unit and size | result | time |
|---|---|---|---|
| a read index is handed out only while free | `qdc_fe_read`, full size | proved | 4 s |
| read-queue install and return-buffer allocation carry the same index | `qdc_fe_read`, full size | proved | 9 s |
| no B without an accepted write | `qdc_fe_write`, full size | proved | 3 s |
| B responses in AW order, one per write | `qdc_fe_write`, full size | proved | 3 s |
| a taken write gets its B within BFIFO_DEPTH + 4 cycles (fair host and write queue) | `qdc_fe_write`, full size | bounded, depth 28 | 6 s |
| every virtual time lies within VT_SPAN of the last Vmin, above or below | `qdc_part_acct`, full size, 24-bit virtual times | proved | 34 s |
| occupancy never exceeds the entry count | `qdc_part_credit`, 4 entries, 2 partitions, 3-bit reserves | proved | 1 s |
| occupancy counts match the requests held | `qdc_part_credit`, 4 entries, 2 partitions, 3-bit reserves | proved | 1 s |
| shared pool never negative, apart from a reserve commit | `qdc_part_credit`, 4 entries, 2 partitions, 3-bit reserves | proved | 2 s |
| the lag hold never holds every contending partition | `qdc_part_order`, 16 partitions, 8-bit virtual times | proved | 2 s |
| a partition is stopped only while it is also held | `qdc_part_order`, 16 partitions, 8-bit virtual times | proved | 2 s |
| a read-queue entry is allocated only while free | `qdc_read_queue`, full size | proved | 35 s |
| a read-queue entry is released once per allocation, fill withdrawal included | `qdc_read_queue`, full size | proved | 43 s |
| no access is taken twice by the core | `qdc_regs`, full size, any clock ratio | proved | 40 s |
| a core access carries the fields of its own request | `qdc_regs`, full size, any clock ratio | proved | 15 s |
| OKAY only after the transfer's own access | `qdc_regs`, full size, any clock ratio | proved | 16 s |
| an entry is released once, after its completion | `qdc_return_buffer`, 4 entries, 2 IDs, 2-bit beat count | proved | 4 s |
| each release follows its last R beat, with its ID | `qdc_return_buffer`, 4 entries, 2 IDs, 2-bit beat count | proved | 4 s |
| every entry is released within 13 cycles of its allocation (fair host, completions within 2 cycles) | `qdc_return_buffer`, 3 entries, 2 IDs, 1-bit beat count | bounded, depth 28 | 18 s |
| releases of one ID in AR order | `qdc_return_buffer`, 3 entries, 2 IDs, 2-bit beat count | proved | 33 s |
| at most WM_HIGH - WM_LOW WRs in write mode while a read waits | `qdc_sched_drain`, full size | proved | 1 s |
| a write batch sends a WR before it ends, unless no write is left or it ends at WM_LOW with a read waiting | `qdc_sched_drain`, full size | proved | 2 s |
| with a read waiting, write mode ends within 3 x (WM_HIGH - WM_LOW) + 3 cycles (every offered WR picked) | `qdc_sched_drain`, full size | bounded, depth 32 | 12 s |
| the oldest column candidate of the first partition is picked in the S1b of its S1a cycle or the next | `qdc_sched_pick`, 4 read entries, 16 partitions | proved | 21 s |
| reads waiting on one write entry are forwarded in lookup (AR) order | `qdc_wq_forward`, full size | proved | 28 s |
| a write-queue entry is allocated only while free | `qdc_write_queue`, reduced build, 16 entries | proved | 9 s |
| a write-queue entry is freed once and every install credit returned once | `qdc_write_queue`, reduced build, 16 entries | proved | 9 s |
| a WR never issues while an older read of its line has not sent its RD | `qdc_write_queue`, reduced build, 16 entries | proved | 19 s |

Every assumption of a wrapper constrains only the unit's environment and gives its reason. The ones that the
proofs above rest on are:

- RDs and WRs reach `tc_issue` three cycles after S1a saw their entry exported, never twice within three cycles,
  and no column command issues once the PHY error has gated the lane (read queue, write-queue order).
- A WR is picked only two cycles after S1a offered WR candidates, and issues only in the cycle after its pick
  (write-batch bound). The scrub write-back's WR is picked without the write hold, so the wrapper also lets one
  WR a write mode issue without an offer, picked as often as S2 drops it. The next write-back needs a scrub RD,
  and scrub RDs go only in read mode.
- SCHED_WM holds only legal values, as the register file refuses others (write-batch bound).
- The read queue's age matrix orders every two valid entries of one partition, and an entry keeps its partition
  in the cycle after it was valid, as a new read goes only into an entry free for a cycle (oldest-first pick).
- Virtual times lie within half their range above the smallest. The accounting unit's clamp keeps them within
  VT_SPAN of the last Vmin, which its own proof shows.
- The bounded progress properties assume a fair environment: R and B always taken, installs always taken, every
  read completed within two cycles of its allocation, every offered WR picked and issued. Their checkers count
  only the cycles in which the same holds in simulation. A write is timed from its take, so the wait for partition
  credit before it is not covered, and an error burst from its last W beat.

The register-crossing proofs found a fault in the crossing as it was: after a reset, the APB side could link up on a
stale ready and abort a transfer that the core still performed, so the next transfer was acknowledged without its own
access or was performed twice. The crossing now carries a phase bit with the link state (review row RV-9), and all
three properties are proved. The write-queue proofs use the reduced build (`QDC_REDUCED`, 16 entries), where all
three properties are proved by induction. The induction step of the WR order needs four more invariants, which the
same run proves as assertions of the wrapper:

- `wq_older_read_waits` keeps the tracked read in the tracked entry's wait row while the read waits for its RD.
- `wq_wr_pick_ready` holds for an exported entry and for one picked in the three cycles before its WR. Such an
  entry is live, has neither sent its WR nor had its data read, has an empty wait row, and is full or filled.
- `wq_wr_sent_state` says that data is read only after the WR, that a WR goes only from a full or filled entry, and
  that a dropped scrub write-back never sends its WR.
- `wq_order_model` ties the wrapper's own models to the queue. The PHY model reads data only of an entry whose WR
  is sent, and a tracked entry is live and of the tracked read's line.

The first three are also concurrent SVA in the write queue's checker (`a_older_read_waits`, for every entry and
every older read of its line, `a_wr_pick_ready` and `a_wr_sent_state`), so they run in every simulation. The fourth
speaks only of the wrapper's registers, so it has no checker twin. With the wait-row check taken out of the export,
on a copy of the RTL, the induction step fails `wq_wr_pick_ready`, and a bounded run fails it at step 4.

The pick proof wraps `qdc_sched_select` and `qdc_sched_pick` with a copy of the scheduler's read-queue column path
(partition order flop, both partition choices and the S2 flop), so it does not cover the write queue, the scrub
pick or the bank unit's own column bounds, which arrive as inputs. Its checker on `qdc_scheduler` takes read mode
only, where the write queue has no column candidate.

### Coverage

`make coverage` builds every unit bench and the top level with line and user coverage (`QDC_COVERAGE=1`, under
`build/coverage`): the queues, the timing checker, the tracker and its smoke bench, the accounting unit and its smoke
bench, the ECC, PHY and refresh bench, the register bench at three APB clock ratios and the RAM wrapper in five
builds. It merges the coverage files with `verilator_coverage` and reports line and branch coverage of `rtl/` per
unit and file with the uncovered blocks and branches, and counts every cover property of the bound checkers.
Checkers and macro models are left out. The target is 90% of lines and of branches after the waivers in
`dv/coverage_waivers.tsv`, each with its reason, and every test of the test plan run. A missing or unreadable
coverage file, an unreached cover property, a test-plan entry that did not run or a waiver that removes nothing
fails the target. `make coverage-report` reports an earlier run.

| measure | target | measured |
|---|---|---|
| RTL lines, after waivers | 90% | 99.8% (3,591 of 3,599) |
| RTL branches, after waivers | 90% | 99.3% (1,038 of 1,045) |
| cover properties of the checkers | every one | 51 of 51 |
| test-plan entries run | every one | 119 of 119 |

The figures come from the `make coverage` step of the final `.ci/run` of this release. The cover properties of
the row-miss grant are among the 51, and the two that counted a grant ended by the cap or the ACT limit went with
that release cause. The remaining holes are the
ROW_BITS clamp of the address map and of the scrub unit, the scrub unit's default state arm, the accounting unit's
upper virtual-time clamp, the saturation of the accounting sums and the refresh owed counts, two ACTs to one rank in
one cycle, a phase counter at its top and WM_HIGH at or below WM_LOW.

### Mutants

`make mutants` applies each one-line fault of `mutants/table.tsv` (deliberate test bugs, drawn with `shuf` by
`scripts/mutants.py`) to a copy of `rtl/` and runs the row's test against it. Unit benches and top-level simulators
are built at -O0 through ccache, whose cache is kept in `build/mutants/ccache` and limited to 1 GB, with the
Verilator flags and defines of their runners. Their generated C++ files are not grouped (`--output-groups 0`), so a
top-level mutant compiles only the two to four files that its line changes and takes the rest from the build of the
unchanged design. Every killer, unit and top-level, must first pass on the unchanged design. `make mutants` runs each
killer there itself. `make ci` takes the unit killers' runs from its coverage run, which runs the same benches on the
unchanged design, and `scripts/mutants.py bases build/coverage/times.xml` then fails unless every one of them passed
there. A mutant's cocotb run stops at its first failed test. A mutant counts as killed only when its results show a
failed check: a testbench assert or model mismatch, a cocotb or APB PREADY watchdog, the APB host's PSLVERR check or
a bound assertion. A build error, a missing file, a testbench crash or a wall-clock time-out fails the run and is
never a kill. Once a row's verdict is decided, its folder in `build/mutants` keeps only its command, its output and
its cocotb logs and results. After RTL edits, `make relocate` moves each row to the line where its text now stands
when that text appears exactly once in its file, and replaces a row whose line is gone with one row of the same
class drawn in its unit. `make mutants` fails on a row whose text is neither at its line nor unique in its file.

The table holds 41 rows, and every row runs in CI. 39 are killed, one is proved equivalent and one is waived:

- M03 makes the address map clamp a row count equal to ROW_BITS_MIN to ROW_BITS_MIN, which it already is. eqy
  proves the mutated `qdc_addr_map` equivalent to the original (`mutants/eqy/M03.eqy`), and `make mutants` runs
  the proof every time.
- M38 moves the accounting unit's upper virtual-time clamp by one unit, which changes the order only on an exact tie
  at that value, so no port-level test can see it. The same carry feeds both lower clamps, to Vmin and to the
  2 x LAG floor, which then also clamp a sum that lies exactly on their bound, to that same value.

The observability rows M42 to M44 are killed by the register unit bench, whose build is a fraction of the top
level's. M36's line in the accounting unit's ACT window went with this release's change to the window boundary,
so `make relocate` drew M51 in the same unit in its place. The `make mutants` step of the final `.ci/run` gave 39
killed, 1 equivalent (M03) and 1 waived (M38), and every row was run against the final RTL.

### Synthesis

Synthesis runs outside CI. `make synth TOP=<unit>` synthesizes one unit from the whole design's file list with the
stock OpenROAD flow (settings in `syn/`) and times it at the ASAP7 slow corner against the 3,077 ps clock, data pins
only, before placement, with ideal clocks and no wire load. It needs `FLOW_HOME`. Modules above about 1,500 gate
equivalents keep their hierarchy through synthesis, and OpenSTA times the flattened netlist end to end. The bank
machines fall below that size and are flattened into the timing checker. A unit's inputs arrive 615 ps (20% of the
cycle) after the clock, about 560 ps later than a flop's output would. Besides the worst path, the report gives the
worst path into the registers of each pipeline stage (`STAGE` lines).

| unit | RTL | cells | macros | worst setup slack (ps) | logic depth | worst path |
|---|---|---|---|---|---|---|
| `qdc_ddrc`, `make synth` | the previous release's final RTL, before this release's fixes | 1,022,253 | 32 | +652 | 49 | `ref_sched_init_done_o` to `tc_bank_state_o` |
| `qdc_scheduler` | final | 436,082 | 0 | +252 | 46 | `wq_sched_entry_i` to `sched_row_pick_o` |
| `qdc_part_acct` | previous release | 76,373 | 0 | +1,044 | 28 | `tc_issue_i` to `usage100_q` |
| `qdc_perf_counters` | previous release | 46,277 | 0 | +1,491 | 19 | `regs_perf_load_i` to `count_q` |
| `qdc_read_queue` | previous release | 82,582 | 0 | +1,601 | 19 | `wq_rq_fill_req_i` to `u_row_hit/hit_o` |
| `qdc_write_queue` | previous release | 162,873 | 8 | +985 | 30 | `fe_wq_install_i` to `u_age_matrix/older_same_part_o` |
| `qdc_timing_checker` | previous release | 103,568 | 0 | +495 | 44 | `ref_tc_maint_i` to `tc_bank_state_o` |
| `qdc_refresh` | previous release | 29,265 | 0 | +1,449 | 21 | `cfg_i` to `ref_sched_block_o` |
| `qdc_ecc_enc` | previous release | 6,729 | 0 | +2,030 | 10 | `wq_enc_data_i` to `check_x_s1_q` |
| `qdc_ecc_dec` | previous release | 10,452 | 0 | +1,956 | 10 | `phy_dec_burst_i` to `syndrome2_s1_q` |
| `qdc_axi_frontend` | previous release | 57,001 | 8 | +547 | 2 | `cfg_i` to `rd_part_ready_o`, port to port |
| `qdc_rh_tracker` | previous release | 17,571 | 16 | +1,482 | 16 | `tc_issue_i` to `u_table/rfm_pending_o` |
| `qdc_scrub` | previous release | 1,133 | 0 | +1,791 | 2 | `phy_fatal_i` to `scrub_rq_valid_o` |
| `qdc_rd_latency` | previous release | 6,816 | 0 | +1,996 | 10 | `r_done_idx_i` to `done_epochs_s1_q` |
| `qdc_regs` with `qdc_regs_cfg` and `qdc_regs_obs` | previous release | 9,109 | 0 | +1,834 | 14 | `init_done_i` to `u_cfg/part_staged_q` |

The whole design (`make synth`, 2 hours 25 minutes on a machine shared with eight simulation jobs) meets 325 MHz at
the slow corner with +652 ps and no failing endpoint. The run took the final RTL of the previous release, so none of
this release's fixes is in it. Its worst path is S2, from the refresh unit's init-done flop into the timing checker's
bank state. The scheduler's own run is of this release's final RTL (43 minutes on a shared machine). An earlier run, on the RTL at the start of the previous release, failed by 1,255 ps on
`phy_ready`. That input reached 16 gates of the timing checker, and one OR3 cell drove 438 loads across the
boundaries of the 64 bank machines, which that run kept as modules, so synthesis put no buffer on the net. Two
changes fixed it. The timing checker now resolves its lanes without `phy_ready` and gates only the chosen slots with
it, and `syn/config.mk` keeps modules only above 1,500 gate equivalents, so the bank machines are flattened into the
checker and their shared nets are buffered. In the timing checker's own run `phy_ready_i` now has +1,346 ps at depth
23 (a `report_checks` from that input on the unit's netlist).

| stage | make target | slack (ps) | logic depth | worst path |
|---|---|---|---|---|
| S1a candidates and oldest per partition | `make synth TOP=qdc_scheduler` | +784 | 38 | `tc_issue_i` to `col_second_s1a_o` |
| S1b partition choice and winner mux | `make synth TOP=qdc_scheduler` | +252 | 46 | `wq_sched_entry_i` to `sched_row_pick_o` |
| S1a, whole design | `make synth` | +1,110 | 38 | `sched_col_pick_o` to `col_second_s1a_o` |
| S1b, whole design | `make synth` | +660 | 47 | `sched_row_pick_o` to `sched_row_pick_o` |
| S2 issue loop and bank state | `make synth TOP=qdc_timing_checker` | +495 | 44 | `ref_tc_maint_i` to `tc_bank_state_o` |
| S2 issue loop and bank state, whole design | `make synth` | +652 | 49 | `ref_sched_init_done_o` to `tc_bank_state_o` |
| row hits, read queue, whole design | `make synth` | +2,116 | 21 | |
| row hits, write queue, whole design | `make synth` | +1,708 | 28 | |
| accounting order, unit | `make synth TOP=qdc_part_acct` | +1,609 | 18 | `ref_acct_block_i` to `vmin_member_q` |
| accounting, other registers, whole design | `make synth` | +1,329 | 33 | |
| ECC encoder, syndrome and burst stages, whole design | `make synth` | +2,430, +2,774 | 9, 5 | |
| ECC decoder, syndrome and correction stages, whole design | `make synth` | +2,507, +2,055 | 10, 17 | |

### Layout and gate level

Every layout figure in this section is of the previous release's RTL except the two stopped runs of
`qdc_sched_select`. The gate-level netlist was synthesized from the final RTL.

Layout runs outside CI. `make pnr` lays out one unit per run with the stock OpenROAD flow on ASAP7 from
`syn/config.mk` and `syn/constraints.sdc`, timed at the WC and BC corners with separate minimum and maximum delays
on every port, and `make pnr-summary` prints each run's cells, macros, area, worst setup and hold slack at each
corner, routed nets and DRC count. It fails on a missing report or section, an unparsed line, an unrouted net, a
DRC violation or negative slack. A run must stay near 40,000 cells, so the runs use the reduced sizes that
`QDC_REDUCED` selects in `qdc_pkg` (16-entry read and write queues, 12 host reads and a 12-line return buffer). In
that build software sees 12 read and 15 write host entries, reserves that add up to at most 12, and WM_HIGH from 1 to
15, so the SCHED_WM reset value (WM_HIGH 40) can never be reached and firmware must write SCHED_WM. The full sizes
stay the default. Even reduced, the scheduler is about 72,000 cells, and the timing checker and the
accounting unit do not shrink with the queue depths (103,568 and 76,373 cells at full size in `make synth
TOP=qdc_timing_checker` and `make synth TOP=qdc_part_acct`), so `make pnr` lays out the scheduler's select, pick
and bank units and the timing checker's bank machines and rank and bus timers instead. `qdc_sched_pick` has no
clock port, so it is timed from port to port against a virtual clock with the same port delays.

| run | RTL | cells | macros | area (um^2) | setup WC / BC (ps) | hold WC / BC (ps) | nets routed | DRC | run time |
|---|---|---|---|---|---|---|---|---|---|
| `qdc_bank_machine`, `make pnr` | previous release | 836 | 0 | 90.9 | +1,343 / +1,619 | +74 / +38 | 955 of 955 | 0 | 51 min |
| `qdc_sched_pick`, `make pnr` | start of the previous release | 5,989 | 0 | 613.0 | +892 / +1,401 | +135 / +114 | 6,797 of 6,797 | 0 | 49 min |
| `qdc_rank_timer`, `make pnr` | start of the previous release | 9,911 | 0 | 1,134.6 | +628 / +1,302 | +32 / +37 | 10,114 of 10,114 | 0 | 77 min |
| `qdc_bus_timer`, `make pnr` | start of the previous release | 3,959 | 0 | 432.0 | +513 / +1,275 | +81 / +38 | 4,039 of 4,039 | 0 | 22 min |
| `qdc_read_queue`, `make pnr` | previous release | 17,822 | 0 | 1,997.1 | +991 / +1,728 | +35 / +36 | 19,123 of 19,123 | 0 | 112 min |
| `qdc_scrub`, `make pnr` | previous release | 1,484 | 0 | 179.6 | +1,747 / +1,802 | +26 / +37 | 1,638 of 1,638 | 0 | 11 min |
| `qdc_ecc_log`, `make pnr` | previous release | 1,081 | 0 | 128.8 | +1,918 / +2,222 | +55 / +37 | 1,148 of 1,148 | 0 | 11 min |
| `qdc_ecc_enc`, `make pnr`, port delays from a flop's clock | the previous release, before the GF sum moved into `qdc_gf_dot` | 8,138 | 0 | 1,269.3 | +1,796 / +2,125 | +62 / -2.3 | 8,589 of 8,589 | 0 | 64 min |

No run needed repair settings beyond the flow's defaults. The read queue's worst setup path is the row-hit stage,
from `wq_rq_fill_req_i` to `u_row_hit` (depth 20). Its layout still has 794 maximum-slew violations at WC, on nets
of the age matrix such as one AND4x1 output with 46 loads at 720 ps against the 320 ps limit. The flow's
`repair_design` step left them unbuffered, and the slacks above are timed with those slews. Its detailed route took
83 minutes and peaked at 6.6 GB, on a machine loaded with other runs.

Port delays are taken from the clock at one of the unit's own flops (`-reference_pin` in `syn/constraints.sdc`). At
the top level the flops on the far side of a unit's ports hang off the same clock tree, so once clocks are
propagated the tree's insertion delay belongs at both ends of a port path. The runs in the table above the encoder
took their port delays from the clock port, which makes input paths optimistic and output paths pessimistic by the
insertion delay (145 ps in the refresh unit's tree of three buffer levels) and leaves every port-fed flop short of
hold by about as much. Those runs met hold anyway. The front end did not: its first run of the previous release stopped in
clock-tree synthesis with 3,478 hold endpoints down to -218 ps, mostly the return buffer's RAM data inputs and the
write path's registers fed straight from ports, after the resizer had added 8,156 buffers and reached its buffer
limit. With port delays from a flop's clock, the same run met hold after 602 buffers on 550 endpoints.

The encoder routed with every net and no DRC violation, and met setup at both corners, but one path misses hold at
BC by 2.3 ps, from the `enc_phy_burst_o[331]` register to its output port. Taken from a flop's clock, the output's
minimum delay of -2% of the cycle asks every register-to-port path for about 62 ps beyond the edge, and the flow's
hold repair left this one short at BC. The miss is listed under known issues. eqy proved the encoder's RTL before
and after the GF sum moved (see Known issues), so the layout stands for the final RTL.

No other unit reached the end of detailed routing in the previous release's last layout runs. Each was stopped to free
memory and cores for the other runs and the final check, and none had a failing path after global route.

| run | instances after global route | area (um^2) | WC setup slack after global route (ps) | where it stopped |
|---|---|---|---|---|
| `qdc_axi_frontend`, `make pnr` | 41,411 | 7,189.5 | +350 | router's first pass, 50%, 1,571 violations, 9.9 GB |
| `qdc_write_queue`, `make pnr` | 43,468 | 7,066.5 | +521 | router's first pass, 10%, no violation yet |
| `qdc_sched_select`, `make pnr`, utilization 30% | 26,825 | 2,654.4 | +1,275 | second pass, after 16,940 violations at the end of the first, 8.4 GB |
| `qdc_refresh`, `make pnr` | 11,150 | 1,180.5 | +1,388 | second pass, 7,271 violations, after 8,422 at the end of the first |
| `qdc_sched_select`, final RTL, `make pnr`, utilization 30%, density 0.40 | 31,128 | 3,065.0 | +1,057 | second pass, after 15,614 violations at the end of the first, 9.4 GB |
| `qdc_sched_select`, final RTL, as above with layer adjustment 0.5 | 31,082 | 3,061.6 | +1,011 | second pass at 20%, after 10,580 violations at the end of the first, 9.4 GB |

`qdc_sched_select` has now been stopped in detailed routing five times, and its layout is a listed miss. The runs
of the previous release ended the router's first pass with 16,630 violations at a utilization of 40% and 16,940 at
30% (`QDC_PNR_UTILIZATION=30`), at the placer's density of 0.60 from `syn/config.mk`. The final RTL was laid out with
the density lowered to 0.40 (`QDC_PNR_PLACE_DENSITY=0.40`, which needs the utilization at 30%, because the placer
refuses a density below the core's cell density), and then also with the global router's capacity adjustment raised
from the platform's 0.25 to 0.5 on M2 to M7 (`QDC_PNR_LAYER_ADJUSTMENT=0.5`). Global route showed no overflow in
either run. The first pass ended with 15,614 and 10,580 violations, most of them end-of-line keep-out on M2, after
29 to 30 minutes and 9.2 GB on two cores, and both runs were stopped in the second pass to keep the machine's memory
for other runs. The density mattered little and the layer adjustment more, so local pin access on M2 rather than
cell density limits this unit. Whether the router clears the rest in later passes has not been seen. The refresh
unit's violations are of the same kind, and its 3,453 port bits set its utilization to 13%. The write queue's
floorplan took 31% for its 5,382 port bits, and an earlier run of it had stopped in placement.

`qdc_sched_bank` was stopped in floorplanning after synthesis gave it 35,645 cells, and `qdc_part_order` (21,395
instances with the tap cells, +1,477 ps of WC setup slack after global route) was stopped 6 minutes into the
router's first pass with 1,326 violations at 30% of that pass, both in the layout runs before the previous release's last
ones. The timing checker's bank machine and timers, the read queue, `qdc_sched_pick`, scrub and the ECC error log
are the only units laid out to the end.

`make gate` synthesizes the reduced top level (`make gate-synth`, hierarchy kept down to 100 gate equivalents), or
takes the netlist that `QDC_GATE_NETLIST` names, and runs `test_random_mix_reduced` with the scoreboard on the
reduced RTL (Verilator) and on the netlist (Icarus with the ASAP7 cell models read from the flow's platform). A reset
test on the netlist fails on any X or Z on a valid, ready, PREADY, PSLVERR or irq output in the 200 cycles after a
reset from X. RLAST, RID, RRESP, BID and BRESP are checked only while their valid is high, as they are payload. The
RTL runs from two random initial states. Every flop that steers the controller is reset, so `test_rtl_initial_state`
requires both RTL runs to issue the same commands at the PHY in the same cycles, and `test_netlist_matches_rtl`
requires the same of the netlist.

| run | RTL | reads | writes | bursts | last cycle | simulation time | result |
|---|---|---|---|---|---|---|---|
| reduced RTL, two initial states, `make gate` | final | 748 | 364 | 1,151 | 3,293 | 10 s each | pass, same commands |
| netlist of 526,508 cells, `make gate` | final | 748 | 364 | 1,151 | 3,293 | 15 min | pass, same commands as the RTL |
| netlist of 523,614 cells, `make gate` | this release, before the idle timer waited on row misses | 748 | 364 | 1,149 | 3,395 | 24 min | pass, same commands as that RTL |
| reduced RTL, two initial states, `make gate` | previous release | 748 | 364 | 1,150 | 3,219 | 13 s each | pass, same commands |
| netlist of 513,604 cells, `make gate` | the previous release, before urgent write batches left the lag hold | 748 | 364 | 1,150 | 3,219 | 22 min | pass, same commands as the RTL |
| netlist of 517,676 cells, `make gate` | the previous release, before the floor's row-miss urgency was removed | 748 | 364 | 1,150 | 3,219 | 28 min | pass, same commands as the RTL |
| netlist of 462,360 cells, `make gate` | start of the previous release | 748 | 364 | 1,159 | not logged | 31 min | pass |
| reduced RTL, `make gate` | start of the previous release | 748 | 364 | 1,170 | 3,977 | 15 s | pass |

The final RTL's netlist was synthesized by `make gate-synth` in 39 minutes on a machine shared with simulation,
synthesis and layout runs, and `make gate` passed all six tests in 17 minutes. The netlist issued the same commands
in the same cycles as both RTL runs, and the reset test saw every control output known (46 s). The AXI sources of the
testbench put X on every payload input until their first transfer. In this netlist the X of WSTRB reached the B
slots' done bits through the write path's no-op compare while WVALID was low, which the RTL masks, and the first run
stopped on an unknown BVALID in cycle 435. The gate-level test therefore sets the payload inputs to zero after reset.
An earlier netlist of this release, synthesized before the idle timer waited on queued row misses, passed in 33
minutes with the same commands as its RTL. The timing report of the final synthesis, with hierarchy kept down to
100 gate equivalents, gives -754 ps at WC on 1,808 endpoints, from `ref_sched_init_done_o` into the timing
checker's refresh counters (depth 35). It stands for a netlist whose module boundaries keep synthesis from
buffering that net, not for the sign-off build of `make synth`.

The netlist of the previous release was synthesized by `make gate-synth` in 1 hour 15 minutes on a shared machine, from the
RTL before urgent write batches were exempted from the lag hold, and `make gate` then ran in 44 minutes. All six
tests passed. The netlist issued the same commands in the same cycles as both RTL runs (`test_netlist_matches_rtl`),
and the reset test saw every control output known (85 s). The RTL half of `make gate` (`test_reduced_rtl`, both
initial states) was then run on the final RTL, and its command logs are identical to the netlist's, so the exemption
changed no command of this traffic. An earlier netlist of the previous release, synthesized before the floor's row-miss
urgency was removed from the accounting unit, had already matched the final RTL in every cycle, so that rule changed
no command of this traffic. The netlist of the start of the previous release passed the same tests except the two
comparisons, which did not exist then. Icarus needs about 4.5 GB to compile a netlist of this size.

The difference between the netlist's 1,159 bursts and its RTL's 1,170 lies in the RTL, which gave no single burst
count. The unused nibbles of the write queue's progress count were not held at zero in the reduced build, so the
count of writes that can make progress, and with it the start of write batches, followed the initial state. We ran
the RTL half of `make gate` on a scratch checkout of the start of the previous release from nine initial states (seven
random, all zeros and all ones). Every run had the same 748 reads and 364 writes and ended bring-up in the same
cycle, but the runs issued 1,158 to 1,176 bursts and their last command fell between cycles 3,485 and 4,285. The
first difference is in cycle 523, where one initial state starts a write batch and another keeps reading. Because
bring-up does not move, the 1,560 ns by which the netlist was recorded as earlier were most likely measured at the
end of its run. The same checkout with the unused nibbles held at zero, as in the previous release, gave the same commands
in every cycle from four initial states (1,158 bursts). The old netlist was not simulated again, so its 1,159
bursts have not been traced to a particular value of those nibbles.

## Known issues

Targets:

- Isolation with all-bank refresh is missed: the 10% reader's p99 is 124 cycles against 96.2 in
  `test_isolation_all_bank_refresh` and 141 against 94.8 in `test_isolation_priority_reader_all_bank`. About one read
  in ten meets a REFab of its rank, which closes the rank for tRFC (96 cycles at the reset timing), so the slowest
  reads wait out most of a refresh whatever the scheduling. Same-bank refresh meets the target in all three
  same-bank tests. Two attempts at the scheduler moved the all-bank figures (149 to 133 with urgent reads opening
  their rows during write batches, then 141 with urgent reads closing rows protected for non-urgent partitions, on
  the branch before the lag-hold changes). The idle timer's wait on queued row misses moved them from 116 and 140 to
  124 and 141. Both tests are listed in `KNOWN_ISSUES` of `dv/test_runner.py`.
- With same-bank refresh, every reserve 0 and the masters served in turn, with 24 reads and 24 writes waiting at
  the masters and each new request going to a random partition, a p99 of 85 to 99 cycles against bounds of 83.8 to
  85.5 has been reported on 15 of 24 traffic seeds. The same traffic met the target with the reader presented first
  or with its RESERVE at 8. The testbench's own variant, with one waiting request per partition, met the target on
  six seeds with RESERVE 0 but admitted the reader's reads late (see Measured results), and the reported traffic has
  not been run here. The condition that meets the target in every case is the one the specification gives, a
  reserve that covers the tenant's reads in flight.
- The one-bank-group fairness target is met by holding the other partitions to the pace of the partition whose
  conflicts share four banks. In `test_fairness_one_bank_group_on_weight_4` the data bus is then 44% busy, against
  63% before the lag-hold changes, when the shares missed (0.256 for the weight-4 partition).
- The random-read case of 68.1% with a random partition per read was not reproduced. Sweeps of 300 and 60 traffic
  seeds on the RTL before the lag-hold changes gave 71.6% at the lowest, and `test_throughput_random_partitions`
  keeps the three lowest seeds.
- The whole design's `make synth` run (+652 ps, 1,022,253 cells) took the final RTL of the previous release. Of the
  units changed since, only the scheduler was synthesized again at full size (`make synth TOP=qdc_scheduler`, +252
  ps), so the figures of the accounting unit, queues, refresh unit, front end and register crossing under Synthesis
  are of the earlier RTL. Two `make synth` runs of this release's RTL gave no figure. The first was stopped after 3
  hours 9 minutes and the second, of the final RTL, after 1 hour 19 minutes to free memory, both in ABC's mapping of
  the timing checker on a machine shared with simulation, layout and gate-level runs. The accounting unit's 2 x LAG
  stop and floor compare add logic to the accounting clamp that no full-size synthesis run has timed.
- Many paths that met timing in `make synth` are well past the budget of about 18 gate levels a cycle (S1b 49 and
  S2 48 in the whole design, S2 44 in the timing checker's run, S1b 49 in the scheduler's, S1a 38 to 42, the
  accounting unit 28 to 30, the write queue 27 to 30), fanout buffers included, and every synthesis figure is before
  placement. The timing checker's 44 levels run from `ref_tc_maint_i` to `tc_bank_state_o` with the 64 bank
  machines flattened into it.
- The only layout runs of this release's RTL are two of `qdc_sched_select`, both stopped in detailed routing. On
  the previous release's RTL, layout (`make pnr`)
  finished the bank machine, `qdc_sched_pick`, the rank timer, the bus timer, the read
  queue, the scrub unit and the ECC error log, all with port delays from the clock port, and the ECC encoder with
  port delays from a flop's clock, which misses hold at BC by 2.3 ps on one output path. The front end, the write
  queue, `qdc_sched_select`, `qdc_sched_bank`, `qdc_part_order`, the refresh unit and the smaller units have not
  been laid out to the end, so S1b and the accounting order have not been timed with wires. `qdc_sched_select`
  ended the router's first pass with 10,580 violations at best (final RTL, density 0.40, layer adjustment 0.5, see
  Layout and gate level), against about 16,900 at the default settings, and the refresh unit with 8,422. The front end and write queue were stopped in the
  router's first pass with +350 and +521 ps after global route. The read queue's layout keeps 794 maximum-slew
  violations that the flow's repair step did not buffer. The scheduler, timing checker and accounting unit are too
  large for one run even at the reduced sizes.
- Random 2:1 read-to-write throughput is 67.5% (target 60%), against 74.6% before the lag hold and exact write
  batches were built, which cost about 6 and 2 points.

Design:

- A refresh or RFM ends a reservation, and a grant lapses 48 to 64 cycles after it starts, so in those cases the
  PRE's partition can still pay for a row miss that another partition then uses (review row RM-10).
- The grant's cover properties count a release only when one cause alone ended it. `test_rowmiss_forced_write_*` and
  `test_rowmiss_write_batch_keeps_read_row` never let a PRE close a protected row there, so only the directed
  `test_rowmiss_locked_write_closes_read_row` and `test_rowmiss_writes_all_on_protected_bank` reach the forced
  write mode and all-protected exceptions.
- A PRE for a non-urgent partition waits for any pending hit of the current direction, not only hits of partitions
  earlier in the order. An exact rule needs a bank by partition hit summary per queue, estimated at 40,000 to 60,000
  cells each.
- Findings of the lag hold's review not fixed (rows LR-3, LR-6, LR-9 and LR-10 in part of the design review): a
  partition at the smallest virtual time that is limited by its own bank timing holds the others to its pace, a
  partition whose requests are all row hits is never held, and partial writes and forced write mode let a held
  partition open rows. A held partition's ACT or PRE also goes in a cycle after one in which no unheld partition had
  a candidate of that kind, so the hold reorders row commands without leaving a row lane idle. Only a partition more
  than 2 x LAG ahead gets none.
- A write allocated behind a DRAM read of its line from a capped or ACT-limited partition keeps its entry until that
  read's RD, up to the end of the window, and a read with the same ID as an earlier read of a capped partition waits
  for it in AR order (review row RV-17). A write of another partition that merges into a capped partition's entry
  reaches the DRAM only after that partition's window, although its B response has gone.
- A batch forced because a read waits on an unsent write does not yield to urgent reads. By reasoning, not by a
  test: if that write belongs to a capped partition, the waiting reads can be held until its window ends.
- An urgent read may close a row protected for a non-urgent partition's read, which then pays its PRE and ACT again.
- A write batch entered at WM_HIGH can start between an urgent read's ACT and its RD. The RD then waits for the
  batch's minimum and the write-to-read turnaround, 17 to 34 cycles from ACT to RD instead of about 7. Of 83 reads
  above three times the idle latency in 17 runs of the priority-reader stimulus (the RTL before the idle-timer
  change), about 40 met this. A rule that holds such batches while an urgent read's row is open moved the p99 only
  within the spread between traffic seeds and raised `test_isolation_all_bank_refresh` from 116 to 127, so the
  design does not have it.
- An urgent read whose row opens during a write batch, or just before a refresh, loses the row to the refresh's PRE
  when the 32 cycles that refresh gives urgent reads run out before the batch ends, and then waits for tRFCsb and a
  second ACT. The slowest reads of those runs (126 and 138 cycles) were such cases.
- A request accepted in the 6 cycles before an idle-timeout PRE does not keep the row open, so a row miss among
  them gets that PRE uncharged (a few per 20,000 cycles in the fairness tests).
- A grant survives its partition's cap and ACT limit, so usage can pass the ceiling, and ACTs the limit, by the
  grants and exempt fills in flight (the bounds are in the specification's Partition accounting section).
- The refresh unit's queued banks and the write queue's count of writes that can make progress take the cap and
  ACT-limit flags without the exceptions of Partition accounting. A held partition's grant owner or exempt fill
  therefore postpones no refresh, and a capped partition's write whose WR has been picked, or an ACT-limited
  partition's write that owns a grant, counts toward no watermark. This can move a refresh or a batch start but
  stops no command (from a reading of the RTL, not tested).
- A host write that arrives while the scrub write-back's WR has been picked and dropped by S2 waits for that WR at
  scrub priority, and so do reads of the line behind a partial host write. `test_phy_ready_scrub_write_back_dropped`
  forces the drop with eight low cycles of `phy_ready` where the WR goes, and a host write in one of those cycles.
  In all 22 trials that met the dropped WR (seed 1, `make test-top`), the write-back landed first and the host bytes
  after it, and reads returned the host data. On an idle controller the host write's WR went 7 to 14 cycles after
  its handshake for a full line and 31 to 38 cycles for a partial one, whose fill waits for the write-back, and a
  read behind the partial write took 32 to 39 cycles. Beside a stream of reads the write-back's WR once went 137
  cycles after the host write's handshake, and the WRs of partial host writes went 134 to 141 cycles after theirs,
  most of it after their own fill had returned, while the reads held read mode.
- Under a steady stream of hits to its bank, a PRE of the scrub requester waits for a gap. Scrub RDs go only in read
  mode and count in the read-phase RD count of the write-batch rule.
- The per-partition counters share one high-half snapshot and one staged preset half, so reading or presetting
  another counter between the two halves of one counter breaks its consistency. Events within two cycles of a
  counter clear may be lost.
- The maximum read latency depends on two front-end timings (allocation exactly one cycle after the take, and no AR
  accepted while one is held). Both are asserted, but a front-end change that breaks them gives wrong latencies.

Verification:

- `.ci/run` took 42 minutes on six cores shared with other runs (32 minutes for the previous state), against the aim
  of half an hour on eight cores. The two-core run of this state was stopped after 94 minutes, past the aim of about
  90, with the coverage run about half done, on cores that a gate-level build also used. The previous state took 85
  minutes on two cores. Eight cores were not measured (see Running the checks).
- Formal: the progress bounds are bounded under a fair environment. The oldest-first pick is proved for the read
  queue's column path only, through a copy of the scheduler's glue between the select and pick units, with the
  grant inputs free.
- The tracker's order among entries that share the smallest count cannot be seen at its ports. A row's count is
  its entry's count when it is in the table and the smallest count otherwise, whichever entry was replaced, and the
  tracker bench's model check over every reachable pair of small tables confirms it. A fault that only reverses the
  order passes the whole tracker bench, and no mutant row reverses it. eqy cannot prove such a fault equivalent,
  because the two tables hold different rows.
- No top-level run counts a counter past bit 31. `test_counter_preset_crosses_halves` presets counters just under
  2^32 and 2^48 through their registers and drives traffic across both, and counting there from zero would take
  about ten hours of simulation.
- The device model's refresh-block check allows 80 DRAM clocks after the boundary at which a refresh falls due at
  its budget, for commands picked before the block, and the specification states the same bound. How late such
  commands actually land was not measured.
- `test_ecc_ce_count_saturates` simulates 67,245 cycles and `test_max_read_latency_saturates` 66,313. The latter
  needs at least 65,536 cycles for a stamp to saturate, and its Python already sleeps through them.
- A decoder result in the cycle of an ECC_LOG_CLEAR cannot be aimed at from the ports.
- `test_progress_dropped_write_pick_then_capped` passes, but the ports cannot show that a dropped WR pick lands just
  before the cap, so TR-2 has no test that is known to reach it.
- The row-miss tests cannot show at the ports that a fill was withdrawn, that CTRL.ENABLE fell, or that write mode
  was forced between a PRE and its ACT, so `test_rowmiss_fill_withdrawn`, `test_rowmiss_enable_cleared` and the two
  forced-write tests check completion and data only. Their trace checks count a stolen ACT within 48 cycles of the
  PRE and a row closed unused within 48 cycles of its ACT.
- The scrub smoke tests (`test_scrub_smoke`) read the scrub unit's state register by name, which `dv/top_access.vlt`
  makes public.
- DRAM_TIME in `test_counters_against_traffic` runs with one partition per bank. `test_rowmiss_stolen_pre` checks it
  against the charge model with PREs forced on other partitions' rows. CAPPED is checked within 4 cycles per window,
  and the counts after a clear under traffic within a 4-cycle margin.
- The scrub interval is checked loosely (consecutive scrub reads more than INTERVAL and at most INTERVAL + 200
  cycles apart), the lowest priority of scrub is not checked at the ports, and a SCRUB_POS move allows up to two
  reads of the old walk, because the cycle in which the write lands in the core cannot be seen.
- Line coverage counts procedural blocks only, so continuous assignments are outside the figure, and there is no
  condition or expression coverage. Three coverage waivers hide arms that Verilator does not measure (arms of a
  function that end in `return`), not unreachable code. Coverage is merged per module, so one of the 64 bank
  machines reaching a line counts for all of them.
- The ordering models leave out the fatal PHY error and the scrub write-back in write-queue entry 63. The rules for
  entry 63 rest on the argument in the ordering note and on queue unit tests.
- `test_limits_held_partitions_random` gives its unlimited partitions the reset ACT_LIMIT of 255, which they can
  reach in an ACT window of 2,000 to 5,000 cycles. The ports do not show an ACT's partition, so the test counts each
  ACT for every partition that had a request open when it issued and then got a RD or WR from its row, and an ACT
  with no such partition for every partition at ACT_LIMIT 255. The window start is bracketed from the bring-up, and
  the test counts from the earliest possible start and holds until the latest possible end. A partition can
  therefore be taken as held a little before it reaches its limit. While it is held, its requests and the writes of
  other partitions behind them on a line (review row RV-17) are left out of the gap check, and their latency bound
  starts again when the hold ends.
- The write queue checker's `a_forward_bounded` gives a read that waits on a write entry 4,096 cycles, counting
  only the cycles in which that entry's fill is not held by its partition's cap or ACT limit. A read of a capped or
  ACT-limited partition that waits on its own partial write may wait until the window ends, and an ACT window can be
  1,048,575 cycles long, so that part of its wait is not bounded by the checker. Reads of other partitions keep the
  full bound, because a fill they wait on is never held.
- The bound checkers start checking after the first reset they see, so a test that never resets is not checked.
- Only `test_init_state_mix` and `test_init_state_events` compare initial states on the full-size build, and
  every other top-level test runs from one initial state. We ran the two on seed 1 with the runner of `make
  coverage` (`QDC_COVERAGE=1`, `dv/test_runner.py::test_top_initial_state` alone), and both passed:

  | test | commands, the same in every run | B and R handshakes, the same in every run | last cycle |
  |---|---|---|---|
  | `test_init_state_mix` | 22,440, of them 732 REFsb and 44 RFMsb | 5,204 reads and 2,773 writes (970 partial) | 19,183 |
  | `test_init_state_events` | 10,316, of them 83 REFab and 9 RFMab | 2,473 R and 1,535 B | 11,298 |

  The mix runs same-bank refresh with none of the events. The events case runs the mix's traffic with all-bank
  refresh and RFMab and `phy_ready` low in 2,016 cycles (720 commands went in the first cycle after a low burst).
  ENABLE is cleared by cycle 3,454 with 60 requests open and set again after 11 REFab on the idle controller. The
  APB side is reset during a STATUS read and released by cycle 4,621. A core reset with 16 requests open ends in
  cycle 5,692, and the controller is brought up again. A read burst due in cycle 11,159 goes missing with 15
  requests open, and the 80 requests that follow get SLVERR.
  Each event comes once and at one point of the traffic. The fatal error is only a missing burst, no reset or
  ENABLE clear falls inside a bring-up, and same-bank refresh never meets the events, so a dependence on power-up
  values that only those cases reach would not be seen. The mix's figures differ from the 23,014 commands recorded
  on the RTL before the floor's row-miss urgency was removed. Its test file as it stood before the events case was
  added gives the same command and response logs as the present one on the final RTL, so the difference does not
  come from the test.
- The start-of-checks flop (`checks_on`, set by the first clock edge in reset) is written out in each of the 27
  bound checkers, twice in `qdc_regs_checker` for its two clocks. We left it repeated, because a shared module
  would shorten each checker by only about five lines, three of them the comment, and every unit bench that lists
  its checker files (eight of them) would have to list the module too. A macro would hide a declaration.
- The GF(2^8) weighted sum of the encoder and the decoder is shared in `qdc_gf_dot`, with its weights from
  `qdc_gf256`. eqy proved both units equivalent to their RTL before the move, with gold and gate read by
  `read_slang`, run through `prep` and `flatten`, and matched by the `sat` strategy at depth 1 (`eqy -f -d
  <folder> ecc_enc.eqy` and `eqy -j 2 -f -d <folder> ecc_dec.eqy`). All 1,206 partitions of the encoder and 1,514
  of the decoder were proved. The two eqy scripts are not kept in the repository. The synthesis figures of
  `qdc_ecc_enc` and `qdc_ecc_dec` were taken before the move and were not run again.
- `make mutants` builds unit benches at -O0, so the register suite's base run and M29, whose killer runs the whole
  register suite before the RAM test that kills it, take the longest. Top-level mutant builds gain little from
  ccache, because each mutant's copy of the RTL has its own path.
