# Oropendola-DMC

Oropendola-DMC is a DDR4-3200 memory controller in SystemVerilog for one
72-bit channel of soldered-down x8 ECC devices. It serves four AXI4 ports and
an APB4 register port, and drives the PHY through DFI at a 1:4 frequency
ratio with a single 400 MHz controller clock.

```
 AXI0..3 ──► opd_axi_port x4 ──► opd_port_arb ──► opd_cmd_queue ──► opd_scheduler ──► opd_dfi_cmd ──► DFI command
   ▲          (split, ROB)      (QoS, regulators,  (64 rd + 64 wr,   (2-stage pick,      (phases, CS_n,
   │                             address map)       CAM, forwarding)  modes, pages)       ODT, CA parity)
   │                                  ▲                  ▲                ▲ ▲
   │                          opd_scrub             opd_bank_timing ──────┘ │    opd_maint (refresh, ZQ, PD/SR)
   │                                                (every timing rule)     └─── opd_init_seq (init, MRS, DFI updates)
   │
   └── R ◄── opd_rd_path (DBI, SECDED, poison) ◄── DFI read data
             opd_wr_path (WDB, RMW merge, ECC, DBI) ──► DFI write data
 APB ──► opd_regs (configuration, status, error log, counters, interrupt)
```

## Features

The items below are built and run in the top-level tests.

- Four AXI4 slave ports (256-bit data, 36-bit address, 8-bit IDs) with INCR,
  WRAP and FIXED bursts, narrow and unaligned transfers, W before AW, DECERR
  for addresses beyond the configured capacity, and read return per ID: reads
  of different IDs on a port complete independently, with up to 8 IDs and 32
  bursts outstanding per port and AR backpressure at the limits.
- Per-port bandwidth regulators (token bucket per port, urgent lines bypass
  it).
- 64-entry read and write queues in age order (reads by the age of their
  burst), write-to-read forwarding, same-line write chains, read-after-read
  and write-after-read ordering, and read-modify-write for partial writes. A
  partial write behind a queued full write of its line merges from that
  write's buffer word with no DRAM read.
- Bank-group-aware FR-FCFS scheduler with a two-stage pick, read and write
  batching on watermarks, open, closed or timer page policy per rank, and an
  urgent class by port or AxQOS. Aged writes, ZQCS and scrub reads get
  bounded slots under a steady urgent stream. Urgent lines pass the normal
  lines of their port, take reserved reorder-buffer slots, lend their class
  to older reads of their ID and to the writes those reads wait for, and may
  take R between two lines of a burst of another ID, normal or a younger
  urgent one, which resumes afterwards. Rows are kept for the queued hits of
  their class, a miss of the direction not in use neither opens nor closes a
  row in a bank where misses of the mode's direction of its class or above
  wait, no row is opened in a rank in the few cycles before its forced REF,
  and a write slot opens only when an aged write can go ahead.
- Timing checker for every rank, bank-group and bank rule loaded from
  registers, proved never early with SymbiYosys at small timing values.
- (72,64) SECDED Hsiao code with correction, SLVERR and RUSER poison on
  uncorrectable beats, poisoned writeback of a merged line, error log, and
  error counters per code word.
- Write and read DBI, CA parity on every command, ODT per rank.
- DFI init, MR3 to MR0 initialization sequence, run-time mode-register
  writes per rank, a channel-wide mode-register write that switches DBI and
  the parity latency on a quiet bus, controller-update, PHY-update and
  low-power handshakes.
- Refresh per rank with postpone and pull-in and 1x, 2x and 4x modes,
  self-refresh entry at a whole REF count, and the extra refreshes after
  self-refresh exit while a REF lost to an alert leaves the device's
  count in doubt. Refresh counts stay within the postpone and pull-in limits
  of every device across lost REF and SRE commands and through
  self-refresh, which carries the refresh debt of either sign, with a fatal
  stop where alerts leave no schedule within both limits
  (Microarchitecture, section 5.1). ZQCS,
  power-down and self-refresh on idle timers, and a patrol scrubber.
- CA-parity alert recovery: issue halts on the alert, the commands in the
  programmed window (2 to 18 cycles) are marked lost, the ranks are
  precharged, MR5 clears the parity error with the value each rank last
  received, the rows that the lost commands need are reopened in the order
  of their first use, the lost commands other than REF are replayed in
  order (a lost REF is owed again instead), and the
  event is logged. A write to a line waits until every older read of the
  line is past the alert window, and a rank counts as self-refreshing only
  once its SRE is past it. Repeated failures raise a fatal stop, and so
  does a run of alerts that would leave a device past its postpone limit
  or bring more REF of uncertain execution than a reset allows.

## Measured results

Every figure below comes from the target named beside it. The targets are
those of the default queue and table sizes (Microarchitecture, section 2.1).
The layouts, the synthesis and the netlist checks are from the commits that
their rows name (see the
known issues).

| Measure | Target | Result | Target of make |
|---|---|---|---|
| Idle page-hit read, AR to read command | 4 cycles | 4 cycles | `make test` (`idle_latency`) |
| Last DFI data beat to first R beat | 3 cycles | 3 cycles | `make test` (`idle_latency`) |
| Closed-bank read penalty | tRCD in cycles (6) | 6 cycles | `make test` (`idle_latency`) |
| Urgent read, AR to last R, DDR4-3200, refresh on, closed and open pages, three ports writing random lines | 128 cycles outside a refresh | 91 cycles (6 seeds, at most 69, 70, 74, 75, 91 and 73; data bus 17.1% to 19.2% busy, 42.6% to 43.8% with the writes alone) | `make test` (`urgent_bound`) |
| Urgent read across a CA-parity alert recovery, `urgent_bound` load with 8 alerts | 128 cycles plus the recovery term of specification section 6.4 (95 cycles at `ALERT.window` 8) | 117 and 152 cycles on seeds 1 and 2, least margin 106 and 71 cycles against each read's bound | `make test` (`alert_urgent`) |
| Sequential two-port read occupancy, 20 refresh intervals | 90% | 96.9% in one rank, 92.2% with one stream per rank | `make test` (`seq_bw`) |
| Random 2:1 mix over two ranks, share of ideal look-ahead scheduler | 85% | 91.7% and 91.6% (2 seeds) | `make test` (`rand_bw`) |
| Timing checker never releases a command early | proof | proved by k-induction | `make formal` |
| Read queue loses, duplicates and starves nothing, picks in burst-age order | proof | proved by k-induction, 4 entries, with the assumptions of the known issues; the age matrix's insertion and move rules proved on 6 entries | `make formal` |
| Top-level test list (`dv/tests/cases/top.list`, 296 runs), assertions on | every run passes but the known issues below | On the current RTL at `-O2`, five runs at a time beside `make synth`: 289 passed and the 7 known failures failed (`urgent_mix` seed 27, `bound_mix_rand` seeds 4, 5, 7, 17 and 19, which then drew `SCHED.drain_min` 1 or 2, and `urgent_preempt_refresh` seed 1). With `SCHED.drain_min` limited to 4 or more (Interface Specification, section 7.2), those five seeds, `write_bound_urgent` and `read_bound_urgent` seeds 1 and 2 and `alert_war` seeds 1 to 3 pass on the current RTL (14 runs). The 28 `lost_sre_*` runs and `urgent_preempt_refresh` seed 1 ran again on the current testbench, the others on the testbench before the restart of `lost_sre_worst`, which no other test uses. A run fails on a `%Error` or `%Fatal` line of the simulator as well as on its exit code and result line. `urgent_lent_late` passes, and passed on the RTL before the burst-age order as well (worst margins 33 to 67 cycles on a testbench build of its own branch), so it does not show that fault; `urgent_mix` seed 11 does (it failed before). The unit benches passed on the current RTL (`bank_timing` 16 runs, `cmd_queue` 36, `maint` 32, `axi_port` 12). The coverage build of the `.ci/run` below on commit d1c02d8 gave the same 289 passes and 7 known failures, and the unit benches passed there again | `make test`, `make unit` |
| RTL line and branch coverage | 90% of lines and of branches | 98.6% of lines and 98.5% of branches over the 296 runs of the test list, every cover point of the test plan reached (one point excluded), on commit d1c02d8 (the current RTL), in the `.ci/run` below | `make ci` (coverage build of the test list) |
| Full design at 400 MHz, ASAP7 slow corner, before placement | no negative setup slack | +291.3 ps, 0 failing endpoints, 1,296,225 cells, 162,939 um2, on commit 3c31dfa (the current RTL), 59 minutes of synthesis with six threads beside a run of the test list and testbench builds, peak 5.2 GB | `make synth` |
| Paths between units, slow corner, before placement | the slack drop from synthesis to routed timing of the units (277.8 ps in `opd_dfi_cmd`) | Worst path between two units +367.8 ps, from `opd_scheduler` to `opd_cmd_queue`, so none below 280 ps. Worst path inside one unit +291.3 ps, in the read queue of `opd_cmd_queue`, on commit 3c31dfa (the current RTL) | `make synth` |
| One-line RTL mutants killed | every row killed, proved equivalent or waived (at most two) | On commit d1c02d8 (the current RTL), in the `.ci/run` below, 41 rows: 37 killed, M19 and M28 survived and are proved equivalent by eqy (next row), M14 and M21 waived | `make ci` (mutant step) |
| M19 and M28 equivalent to the design | proof | proved by eqy with the configuration copies on commit d1c02d8, in the mutant step of the `.ci/run` below | `make mutants` (`mutants/equiv/run.sh`) |
| `.ci/run` wall time on 2 cores (`taskset -c 0,1`), clean clone, empty HOME | 90 minutes (CI stops at 120) | 3,764 s (62.7 minutes) on a clean clone of commit 7dcb4ea, before the row guards and the park stack, exit 0. Not run here on 2 cores since. On a clean clone of commit d1c02d8 (the current RTL and testbench) with an empty HOME, on eight cores beside three small layouts, exit 0 in 2,726 s (test build and list 1,735 s: 289 passed and the 7 known failures failed) | `make ci` |
| Unit layouts at 400 MHz: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit of `syn/pnr_units.txt` | All 17 units laid out and passing with zero unrouted nets and zero router violations, all on the RTL of the current commit, from several runs (no single `syn/check_pnr.py` run covers all 17). Laid out on the current settings, one unit at a time with eight threads and nothing else on the machine, and collected in one build folder: `opd_cmd_queue` (synthesized flat to 37,797 cells, +231.5 ps at WC, hold +10.2 ps at WC and +7.6 ps at BC, 18.5 GB, 69 minutes), `opd_maint` (+471.8 ps, hold +44.8 and +18.1 ps, 5.1 GB), `opd_rd_queue` (+57.7 ps, hold +21.5 and +7.9 ps, 14.3 GB), `opd_wr_queue` (+185.0 ps, hold +40.0 and +10.2 ps, 18.4 GB) and `opd_rd_path` at 35% core utilization (+356.0 ps, hold +31.9 and +14.8 ps, 17.5 GB without swap, 70 minutes, on a copy of commit 800859a with the same RTL, beside short synthesis runs). `opd_scheduler` on commit 326f352 (the current RTL), in the same way in 48.5 minutes: +26.7 ps at WC, hold +36.7 ps at WC and +17.6 ps at BC, drop 293.4 ps, 12.8 GB. `opd_rob` on commit 2774ab9 (+89.5 ps, hold +9.6 and +12.3 ps, 12.7 GB) with six threads, beside testbench runs and a short Verilator build in its first nine minutes. `opd_dfi_cmd` (+1273.8 ps at WC), `opd_scrub` (+1312.8 ps) and `opd_init_seq` (+1130.7 ps) again by `make pnr` on commit d1c02d8 in the same folder, beside a CI run, with the figures of their runs on 1550bb2. On commit 1550bb2, one unit at a time with eight threads and nothing else on the machine: `opd_port_arb` (+179.6 ps, hold +7.4 ps at WC, 14.5 GB), `opd_alert_replay` (+148.0 ps), `opd_regs` (+554.9 ps) and `opd_bank_timing` (synthesized flat, +1124.3 ps). On commit a6a1582, with six threads, beside testbench builds: `opd_axi_wr_split` (+784.9 ps at WC, hold +28.3 ps at WC and +16.1 ps at BC, peak 11.2 GB) and `opd_wr_path` (+911.9 ps, hold +29.8 and +0.2 ps, 17.8 GB). On commit df2920c, beside testbench builds and a CI run: `opd_axi_rd_split` (+73.7 ps, hold +36.8 and +6.7 ps, 15.6 GB). Microarchitecture, section 8.3, gives the table | `make pnr` |
| Unit netlists in place of their RTL in `smoke`, and each unit reset from X in Icarus with every control output known | every unit of `dv/netlist/units.txt` passes both | On commit 7dcb4ea, before the row guards and the park stack (not run on the current RTL), all 21 unit netlists (15 units) pass the X check and the `core`, `port` and `queue` smoke builds pass, in two runs: the whole target, which reused the synthesis of every unit but `opd_rob` from a run on the same RTL of those units, and in which the `port` build stopped on the unpacked age-matrix port, then the `port` units alone with the wrapper that packs such ports (Microarchitecture, section 8.4). Both ran with `NETLIST_MEM_GB=16`, not at the 10 GB default. The whole `opd_top` netlist is not simulated | `make netlist` (`dv/netlist/run.sh`) |

## Known issues

Each line below is a failing test, a missed target or a weakness, with its
reason. Failing tests are listed in `dv/tests/cases/known_issues.list`, so
they run and report without failing the suite.

- Under the `urgent_bound` load the data bus is 17.4% to 19.1% busy against
  42.6% to 43.8% for the writes alone, because a queued urgent read stops a
  write drain while it waits for its row. Two forms of a just-in-time
  preemption reached at best 23.0% to 23.5%, below the 30% aim, and each
  lengthened the scheduler's pick, so neither is in the design
  (Microarchitecture, section 4.4).
- For some reads the testbench takes the entry into the port tables 13 to
  42 cycles after the cycle in which the RTL enters the burst, which makes
  the bound of those reads longer than the specification's.
- `urgent_mix` seed 27 fails the urgent bound of section 6.4 by 23 cycles
  (the urgent read 267 cycles from its entry against 244, B_old 96). The
  seed comes from a scan of 30 further seeds on the first form of the burst-
  age order, in which seeds 27 and 29 failed. On the RTL before the burst-
  age order seed 27 failed by 116 cycles. The listed seeds pass with margins
  of 5 to 57 cycles (seed 17 5 cycles). Traced on seeds 27, 15, 17 and 12
  with scratch prints of the port: the older reads of the urgent read's ID,
  lent the urgent class, get only the 12 reorder-buffer lines kept for
  urgent lines, because the normal lines of other IDs hold the other 20, and
  a line comes back only when it leaves on R in order. From the grant of a
  line to its slot coming free took 40 to 82 cycles at the median (in seed
  27, 28 cycles to its data at the median and 61 at most), so the lent lines
  pass at about 4 cycles a line while B_old counts 2, and with closed pages
  every group of lines opens its row again. Section 6.4 sizes the reserve on
  the urgent round trip to keep R at its rate, which these round trips do
  not meet, so in such a load the bound can be missed when the older reads
  hold many more than 12 lines. The design has not been changed for it.
  A further gap was found by reading the bound and the RTL, not by a test.
  The write slots that may cut in while urgent reads wait stretch the L_U
  term of section 6.4 but not B_old, which counts 2 cycles a line, so a long
  B_old stream can lose R time to write slots even when every line hits its
  row. No test sets up such a stream.
- Across `urgent_mix` 8.2% to 11.4% of the rows opened are closed again
  without a CAS, and 8.6% and 9.1% in `rand_bw` (11.6% and 11.9% before the
  bank restraint). Rows closed by a PREA without a CAS fell from 26 to 60
  per `urgent_mix` seed to 7 to 25 with the REF fence. The tests report
  these counts and the row audit of the testbench gives their causes, and
  neither fails a test on them unless `+ROW_AUDIT_CHECK` is given (the
  audit's check of the row rule is not exact, as Verification, section 1.5,
  states). About 70% of those in `urgent_mix` seed 10, counted before the
  REF fence, are a row opened for one direction and closed by the other
  after the mode turned between its ACT and its CAS. In `rand_bw` 31 and 24
  rows are closed and then opened again for the same row, for example a
  write of the idle direction opens a row in read mode, a read miss that
  arrives afterwards closes it, and the write opens it again once write mode
  begins.
- Inside one class, the hits of an open row go before a miss of the same
  bank, because each takes one CAS slot (Microarchitecture, section 4.4).
  Younger urgent or lent lines that hit the row can therefore delay an
  older urgent miss of that bank by one CAS each, and L_U does not count
  them. The rule was chosen over an age compare per bank, which would need
  the age of the oldest hit of every bank in each queue. No miss of the test
  list has been traced to it, and no test sets up such a stream. Counted on
  a scratch build of nine `urgent_mix` seeds, 3,776 misses above the normal
  class were passed by younger hits of their bank of at least their class,
  aged normal misses by up to 22 hits over up to 474 cycles and urgent
  misses by at most 3. A hold of such hits behind an older miss, formed a
  cycle ahead, was tried on a copy and stalled 8 of those 9 seeds on the
  testbench watchdog, so it is not in the design.
- A queued urgent read ends a write drain from the next bundle. The
  narrower rule, in which writes go on until the urgent read's first
  command, is not in this release. `urgent_preempt_refresh`,
  `urgent_preempt_load` and `urgent_preempt_aged` check that no write picked
  after the urgent read's first pick delays its RD. `urgent_preempt_refresh`
  seed 1 fails since the REF fence moved its schedule. Traced: write mode
  is entered in bundle 7904 for an aged write, the urgent read's ACT is
  picked in 7905, and in 7906 a normal write is picked, because the hold of
  normal writes behind an urgent read (`urgent_rd` of the read queue) rises
  only two cycles after the urgent read's ACT and the write level still
  counts the aged write picked before. The write moves the urgent RD from
  7911 to 7914. The same check failed on seed 3 (not in the list) on the RTL
  before the fence. A hold of the rank's normal writes in the cycle after an
  urgent ACT or PRE, tried on a copy, passes seeds 1 to 7 but makes
  `urgent_preempt_aged` seed 1 fail its check of normal ACTs, which does not
  exempt the aged write ACTs that the design lets through, and on that copy
  `urgent_mix` seeds 15 and 17 missed the urgent bound by 4 and 21 cycles.
  It has not been synthesized or run over the list and is not in the
  design.
- Release 1.0 is not declared. The urgent read bound miss of `urgent_mix`
  seed 27 is a missed target. `make netlist` has not run here on the current RTL. No single
  run of `make pnr` covers all 17 units. Eight were laid out on the current
  settings and share one build folder, and the other nine come from runs on
  earlier commits with the same RTL (Microarchitecture, section 8.3).
  `make pnr` lays out one unit at a time by default, and the layouts of
  `opd_cmd_queue`, `opd_maint`, `opd_rd_queue`, `opd_wr_queue`,
  `opd_rd_path` and `opd_scheduler` alone took 5.2 hours, so a full run
  takes most of a working day on this machine. `opd_rob`,
  `opd_axi_wr_split`, `opd_wr_path` and `opd_axi_rd_split` were laid out
  beside top-level testbench builds or runs, not alone on the machine. The
  drop from floorplan to routed setup slack is above the 280 ps margin of
  the paths between units in `make synth` in 13 of the 17 units (293.4 ps
  in `opd_scheduler` to 645.2 ps in `opd_wr_path`; below it only
  `opd_dfi_cmd`, `opd_scrub`, `opd_init_seq` and `opd_alert_replay`);
  whether it falls on paths that leave the unit was not checked. The `port`
  and `queue` smoke builds of `make netlist` needed more than the 10 GB
  address space per process that the target allows by default, with an
  earlier testbench build; with the current one they passed at
  `NETLIST_MEM_GB=16` (6.1 and 2.3 GB resident) and were not run at 10 GB.
- The test list is not run at the reduced sizes (`TB_SIZES=small`). A
  probe of 81 of its runs (the `admit_*`, `urgent_*`, `lend_*`, `rob_*`,
  `read_bound_*`, `write_bound_*`, `bound_mix_*`, `rand_4port`, `rand_ids`
  and `same_id_order` runs) at those sizes on the RTL before the burst-age
  order of the read queue gave 43 passes and 38 failures, with no assertion failure and no read that the
  reference model rejected. 20 miss a read or write bound, which the
  Interface Specification, section 6.4, states for the product sizes only;
  13 find their load too light or the write share below their floor, or
  run past their cycle limit (`lend_bursts_full` 1, 145,597 reads done);
  4 fail the `urgent_preempt_*` rule above (`urgent_preempt_aged` among
  them, which passes at the product sizes). `same_id_order` seed 3 expects
  the first read of a line to return the data from before two later writes,
  but that read entered the read queue in cycle 3008, after both writes
  entered the write queue (2923 and 2967), so section 6.2 gives it the
  second write's data, which it returned; the test expects more than the
  specification promises when a read waits for a queue entry.
- With `REF.enable` clear, which is possible only before init, a second
  self-refresh has no REF between SRX and SRE, which the device forbids.
  This debug setting is not tested. Two REF of one rank inside one alert
  window would count as one lost REF; this needs tRFC of `ALERT.window` + 1
  cycles or less, which no listed speed bin has, and `a_one_ref_per_window`
  checks it.
- No test starts an update on a rank that holds REF of uncertain
  execution, which then tolerates a shorter handshake (Interface
  Specification, section 7.6).
- The hold check of the layouts keeps 20 ps of the 50 ps clock uncertainty,
  because the cycle jitter cancels between launch and capture of one edge.
- A REF lost to an alert is not replayed, because the controller cannot
  tell whether the device executed it. It is owed again and counted as
  possibly executed in a spare count (Microarchitecture, section 5.1). No
  command reads the refresh count of a device and self-refresh keeps it, so
  only a reset lowers the spare count, and a reset allows 15, 31 or 63 REF
  of uncertain execution (1x, 2x, 4x). Each lost REF counts one and each
  extra REF after SRX one. Lost SREs count one for each refresh interval
  that the sum of their windows, from each SRE to the end of its recovery,
  reaches into, which is one for the first lost SRE after reset. A run-time
  MRS to MR3 counts none. One more, or a run of alerts that keeps every
  forced REF of a rank from its device for a whole interval, causes a
  refresh overrun and the fatal stop, which needs a reset (Design review,
  D29). `alert_ref_storm_1x` and `alert_ref_storm_4x` reach the stop.
  `alert_ref_budget_1x` and `alert_ref_budget_4x`, which go past the
  allowance, pass on the current RTL with the fatal stop (`make test`). No
  budget test runs in 2x mode, where `alert_ref_no_sr_2x` and
  `alert_ref_pull_worst_2x` reach the stop at the 32nd lost REF of a rank.
- REF of uncertain execution that bring the spare count of a rank to 15 in
  1x mode, or in 2x and 4x mode to 29 or 59 while its REF count is in doubt
  (for example one lost REF and 14 SREs lost in a row in 2x mode, whose
  windows add up to one interval or less) and to 31 or 63 otherwise, keep
  the rank out of self-refresh until reset (`REF` is locked after
  `CTRL.init_start`). The rank stays refreshed within both limits.
  `lost_sre_worst_2x` and `lost_sre_worst_4x` reached the withheld state on
  the RTL before the debt was carried through self-refresh, at the earlier
  thresholds, and reach it on the current RTL after 14 lost SREs, in 4x
  mode in two runs because one SRE settled in self-refresh (`make test`).
- The design relies on the statement of the JEDEC DDR4 standard that
  self-refresh changes neither the postponed nor the pulled-in count of a
  device, which was not read from a stored copy of the standard. A device
  that forgot its pulled-in refreshes would fall behind by up to the pull-in
  limit at each self-refresh entry (Design review, D28).
- `REF` is locked from `CTRL.init_start` on, which `ref_enable_locked`
  confirms, so a rank that stays out of self-refresh until `REF.enable` is
  cleared leaves that state only by a reset.
- The whole `opd_top` netlist is never simulated, only each unit netlist in
  place of its RTL, because the whole netlist does not fit in memory. The
  command queue netlist is checked at 16 entries per queue.
- The read-queue proofs run on a four-entry queue, and the starvation bound
  assumes a fair scheduler and a queue of normal and scrub reads only or of
  urgent reads only. It also assumes that a line reaches the queue at most 8
  cycles after its AR and is never older than a held DRAM read of its line
  other than the one it waits for. The 64-entry queue is covered by
  simulation only.
- The alert recovery reopens its rows strictly in first-use order, so a
  ready bank never passes a bank that waits on tRRD_L.

## Using it

The test command is `make ci`, which runs the lint, test, coverage, elab,
formal and mutants targets. `.ci/run` installs what it needs and calls it.
The mutants run after the test list, up to three rows at a time
(`MUTANT_JOBS`), and take the verdicts of their reference tests from its
logs. A mutant build stopped by a signal is made once more with two compile
jobs and no other mutant building beside it.
`make synth` synthesizes the full design for ASAP7, times it at the slow
corner and reports area and failing endpoints per unit, the worst slack
of the paths inside one unit and of each pair of units, and every path
between two units within 400 ps of the clock (`crossing.txt`). `make pnr` lays out
each unit listed in `syn/pnr_units.txt` with the one flow configuration and
SDC, because the full design is far past 40,000 cells, and checks routing,
router DRC and setup and hold slack at the WC and BC corners. It needs
`FLOW_HOME` to name the OpenROAD flow, and it runs one unit at a time,
because the larger units need up to 19 GB to route. `PNR_JOBS` runs more
at once on a machine with more memory, and `PNR_UNITS` lays out only the
units it names, while the check still reads all of them from the build
folder. `make netlist`
synthesizes each unit listed in `dv/netlist/units.txt` alone, starts its
netlist from X in Icarus and runs `smoke` with the netlists in place of
their RTL in the top-level testbench.
`TB_SIZES=small dv/run_tests.sh` builds the testbench with the reduced
queue and table sizes of section 2.1 of the Oropendola-DMC Microarchitecture.
`make model` runs the Murphi models of ordering and
replay (it needs the `rumur` package). The documents are in `doc/`, the
register header is `sw/include/opd_regs.h`.
