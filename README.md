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
- 64-entry read and write queues with age order, write-to-read forwarding,
  same-line write chains, read-after-read and write-after-read ordering, and
  read-modify-write for partial writes. A partial write behind a queued full
  write of its line merges from that write's buffer word with no DRAM read.
- Bank-group-aware FR-FCFS scheduler with a two-stage pick, read and write
  batching on watermarks, open, closed or timer page policy per rank, and an
  urgent class by port or AxQOS. Aged writes, ZQCS and scrub reads get
  bounded slots under a steady urgent stream. Urgent lines pass the normal
  lines of their port, take reserved reorder-buffer slots, lend their class
  to older reads of their ID and to the writes those reads wait for, and may
  take R from a normal burst between two of its lines.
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
- Refresh per rank with postpone and pull-in and 1x, 2x and 4x modes, the
  extra refreshes after self-refresh exit in 2x and 4x modes (also after a
  replayed REF, which the device may have counted twice), ZQCS,
  power-down and self-refresh on idle timers, and a patrol scrubber.
- CA-parity alert recovery: issue halts on the alert, the commands in the
  programmed window (2 to 18 cycles) are marked lost, the ranks are
  precharged, MR5 clears the parity error with the value each rank last
  received, the rows that the lost commands need are reopened in the order
  of their first use, the lost commands are replayed in order, and the
  event is logged. A write to a line waits until every older read of the
  line is past the alert window, and a rank counts as self-refreshing only
  once its SRE is past it. Repeated failures raise a fatal stop.

## Measured results

Every figure below comes from the target named beside it.

| Measure | Target | Result | Target of make |
|---|---|---|---|
| Idle page-hit read, AR to read command | 4 cycles | 4 cycles | `make test` (`idle_latency`) |
| Last DFI data beat to first R beat | 3 cycles | 3 cycles | `make test` (`idle_latency`) |
| Closed-bank read penalty | tRCD in cycles (6) | 6 cycles | `make test` (`idle_latency`) |
| Urgent read, AR to last R, DDR4-3200, refresh on, closed and open pages, three ports writing random lines | 128 cycles outside a refresh | 85 cycles (6 seeds, data bus 19.0% to 19.8% busy, 42.4% to 43.9% with the writes alone) | `make test` (`urgent_bound`) |
| Urgent read across a CA-parity alert recovery, `urgent_bound` load with 8 alerts | 128 cycles plus the recovery term of specification section 6.4 (95 cycles at `ALERT.window` 8) | 122 and 132 cycles (seeds 1 and 2), least margin 101 and 91 cycles against each read's bound | `make ci` (`alert_urgent`) |
| Sequential two-port read occupancy, 20 refresh intervals | 90% | 96.9% in one rank, 93.8% with one stream per rank | `make test` (`seq_bw`) |
| Random 2:1 mix over two ranks, share of ideal look-ahead scheduler | 85% | 90.8% and 90.3% (2 seeds) | `make test` (`rand_bw`) |
| Timing checker never releases a command early | proof | proved by k-induction | `make formal` |
| Read queue loses, duplicates and starves nothing | proof | proved by k-induction, 4 entries | `make formal` |
| RTL line and branch coverage | 90% of lines and of branches | 96.2% of lines and 96.3% of branches over 110 tests, every plan cover point hit, on the RTL before the module splits | `make ci` (coverage build of the test list) |
| Full design at 400 MHz, ASAP7 slow corner, before placement | no negative setup slack | +3.9 ps, 0 failing endpoints, 1,168,211 cells, 149,031 um2, on the RTL before the module splits (see known issues) | `make synth` |
| Paths between units, slow corner, before placement | the slack drop from synthesis to routed timing of the units (276.5 ps in `opd_dfi_cmd`) | +3.9 ps, against +382.6 ps for the worst path inside one unit (see known issues) | `make synth` |
| One-line RTL mutants killed | every row killed, proved equivalent or waived (at most two) | 30 drawn rows: 26 killed, 2 proved equivalent (M19, M28), 2 waived (M14, M21). The directed rows D01 to D04 are killed too, each run alone | `make ci` (mutant step) |
| M19 and M28 equivalent to the design | proof | proved by eqy on the current RTL | `make mutants` (`mutants/equiv/run.sh`) |
| `.ci/run` wall time on 2 cores (`taskset -c 0,1`), clean clone, empty HOME | 90 minutes (CI stops at 120) | 73.7 minutes, with the other six cores loaded (verification section 18.4) | `make ci` |
| `.ci/run` wall time on 8 cores | about half an hour | not measured on an idle machine, about 39 minutes estimated from the CPU time of the parts | `make ci` |
| Unit layouts at 400 MHz: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit of `syn/pnr_units.txt` | on the current constraint file `opd_dfi_cmd` passes and `opd_wr_path` fails in global routing, the other 15 units have no result on it (see known issues) | `make pnr` |
| Unit netlists in place of their RTL in `smoke`, and each unit reset from X in Icarus with every control output known | every unit of `dv/netlist/units.txt` passes both | X check: all 21 netlists of the 15 units pass on the current RTL. Smoke: passes in each of the three builds (`core`, `port`, `queue`) with all of their units in place, at most 5.3 GB per build, on the RTL before the module splits, and in the `core` build with the split `opd_alert_replay` and `opd_regs`. The whole `opd_top` netlist is not simulated | `make netlist` |

## Known issues

Each line below is a failing test, a missed target or a weakness, with its
reason. Failing tests are listed in `dv/tests/cases/known_issues.list`, so
they run and report without failing the suite.

- Under the `urgent_bound` load the data bus is 19.0% to 19.8% busy against
  42.4% to 43.9% for the writes alone, because any queued urgent read stops a
  write drain while it waits for its row. A just-in-time preemption raised it
  to 23.0% to 23.5% but missed 400 MHz in `make synth` (-72.2 ps, 90
  endpoints), so it was not kept (Microarchitecture, section 8.2).
- The paths between units have +3.9 ps of slack before placement, less than
  the 276.5 ps that `opd_dfi_cmd` lost from synthesis to routed timing,
  because the hold of `opd_maint` feeds the scheduler's pick and the read
  queue in one cycle (Microarchitecture, section 8.2).
- The module splits of `opd_alert_replay`, `opd_rob`, `opd_axi_rd_split` and
  `opd_regs` are proved equal to the modules they replace, but `make synth`
  and `make ci` have not run on exactly this RTL, only lint and nine
  top-level tests. Both ran on it with the preemption added (above), and
  `make ci` failed there only on the line of one mutant row that the
  preemption had moved.
- `make pnr` fails: on the current constraint file only `opd_dfi_cmd` passes,
  `opd_wr_path` stops in global routing on congestion and a late macro clock
  wire, and 15 units have no result (Microarchitecture, section 8.3).
- `opd_cmd_queue` has no layout size below 40,000 cells, so its own logic
  outside the two queues is not laid out.
- The whole `opd_top` netlist is never simulated, only each unit netlist in
  place of its RTL, because the whole netlist does not fit in memory. The
  command queue netlist is checked at 16 entries per queue.
- `irq_counters` fails. It now keeps its urgent classes on across its
  alerts, and its 14 urgent reads within the recovery term of an alert all
  met their bound (at most 177 cycles against 231). Three urgent reads of
  the alert traffic that completed before the first alert took 140 to 148
  cycles from entry against bounds of 132 to 136. Their cause has not been
  traced. That traffic also carries urgent writes of port 2 and puts 512
  lines into four rows of every bank.
- `urgent_preempt_aged`, `urgent_preempt_refresh` and both seeds of
  `urgent_preempt_load` fail on this design, because they check the urgent
  preemption rule that it does not have. Writes picked after an urgent
  read's first command still delay its RD by 2 to 4 cycles.
- `opd_regs_cfg`, the combinational register decode split from `opd_regs`,
  carries no assertions.
- The read-queue proofs run on a four-entry queue, and the starvation bound
  assumes a fair scheduler and a queue of normal and scrub reads only or of
  urgent reads only. The 64-entry queue is covered by simulation only.

## Using it

The test command is `make ci`, which runs the lint, test, coverage, elab,
formal and mutants targets. `.ci/run` installs what it needs and calls it.
The mutants run after the test list, up to three rows at a time
(`MUTANT_JOBS`), and take the verdicts of their reference tests from its
logs.
`make synth` synthesizes the full design for ASAP7, times it at the slow
corner and reports area and failing endpoints per unit, and the worst slack
of the paths inside one unit and between two units. `make pnr` lays out
each unit listed in `syn/pnr_units.txt` with the one flow configuration and
SDC, because the full design is far past 40,000 cells, and checks routing,
router DRC and setup and hold slack at the WC and BC corners. `make netlist`
synthesizes each unit listed in `dv/netlist/units.txt` alone, starts its
netlist from X in Icarus and runs `smoke` with the netlists in place of
their RTL in the top-level testbench.
`TB_SIZES=small dv/run_tests.sh` builds the testbench with the reduced
queue and table sizes of section 2.1 of the Oropendola-DMC Microarchitecture.
`make model` runs the Murphi models of ordering and
replay (it needs the `rumur` package). The documents are in `doc/`, the
register header is `sw/include/opd_regs.h`.
