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
  received, the rows that the lost commands need are reopened, the lost
  commands are replayed in order, and the event is logged. A write to a line waits until every
  older read of the line is past the alert window, and a rank counts as
  self-refreshing only once its SRE is past it. Repeated failures raise a
  fatal stop.

## Measured results

Every figure below comes from the target named beside it.

| Measure | Target | Result | Target of make |
|---|---|---|---|
| Idle page-hit read, AR to read command | 4 cycles | 4 cycles | `make test` (`idle_latency`) |
| Last DFI data beat to first R beat | 3 cycles | 3 cycles | `make test` (`idle_latency`) |
| Closed-bank read penalty | tRCD in cycles (6) | 6 cycles | `make test` (`idle_latency`) |
| Urgent read, AR to last R, DDR4-3200, refresh on, closed and open pages, three ports writing random lines | 128 cycles outside a refresh | 85 cycles (6 seeds, data bus 19.0% to 19.8% busy, 42.4% to 43.9% with the writes alone) | `make test` (`urgent_bound`) |
| Urgent read across a CA-parity alert recovery, `urgent_bound` load with 8 alerts | 128 cycles | 123 and 119 cycles (seeds 1 and 2), none over 128 (see known issues) | `make ci` (`alert_urgent`) |
| Sequential two-port read occupancy, 20 refresh intervals | 90% | 96.9% in one rank, 93.8% with one stream per rank | `make test` (`seq_bw`) |
| Random 2:1 mix over two ranks, share of ideal look-ahead scheduler | 85% | 90.8% and 90.3% (2 seeds) | `make test` (`rand_bw`) |
| Timing checker never releases a command early | proof | proved by k-induction | `make formal` |
| Read queue loses, duplicates and starves nothing | proof | proved by k-induction, 4 entries | `make formal` |
| RTL line and branch coverage | 90% of lines and of branches | 96.2% of lines and 96.3% of branches over all 110 tests, every plan cover point hit | `make ci` (coverage build of the test list) |
| Full design at 400 MHz, ASAP7 slow corner, before placement | no negative setup slack | best run: 882,357 cells, 115,754 um2, worst slack -594.9 ps, 7,397 failing endpoints; last finished run -896.1 ps, before the registered read offer (see known issues) | `make synth` |
| One-line RTL mutants killed | every row killed, proved equivalent or waived (at most two) | 30 drawn rows: 26 killed, 2 proved equivalent (M19, M28), 2 waived (M14, M21). The directed rows D01 to D03 are killed too | `make ci` (mutant step) |
| M19 and M28 equivalent to the design | proof | proved by eqy on the current RTL | `make mutants` (`mutants/equiv/run.sh`) |
| `make ci` wall time | about half an hour | 62 minutes for one whole `.ci/run` on this 8-core machine while a full synthesis and two layout runs shared it (17 minutes estimated for 8 idle cores, verification section 18) | `make ci` |
| Unit layouts at 400 MHz: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit of `syn/pnr_units.txt` | with the current constraint file `opd_dfi_cmd` passes and `opd_wr_path` fails in global routing; in the earlier run 4 of 17 units passed and `opd_axi_rd_split` failed setup after CTS (see known issues) | `make pnr` |
| Reduced-size netlist (queues, ROB and burst tables at 16) in `smoke`, and reset from X in Icarus with every control output known | both pass, at most 8 GB per process | no result: 778,297 cells after synthesis, and the Icarus compile stops at the 8 GB limit (see known issues) | `make netlist` |

## Known issues

Each line below is a failing test, a missed target or a feature not yet
built, with its reason. The failing tests are listed in
`dv/tests/cases/known_issues.list`, so they run and report without failing
the suite.

- An urgent read that meets an alert recovery has no exception from the
  128-cycle urgent bound in the specification, but the device rules alone
  (tPAR_ALERT_PW, tRP, tMOD, tRCD and the read latency) keep a lost read
  about 85 cycles from the alert. A lost urgent read that is more than about
  40 cycles old at the alert therefore cannot meet the bound. This follows
  from the timing and is not shown by a failing test. `alert_urgent` passes
  with at most 123 and 119 cycles (seeds 1 and 2), and a run of seed 2 on
  the design before the registered read offer took 132 cycles. In that run
  the reopen ACTs went out lowest bank first, so the bank of the first
  replayed read could be opened last, and opening them in the order of
  first use would save up to 3 cycles.
- A read that waits for an older queued read of its line (of any port and
  ID) lends that read its class, and the promoted read is urgent work that
  the L_U term of the urgent bound (specification section 6.4) does not
  count. `urgent_promote` aims at it with the `urgent_bound` load and one
  or two normal reads ahead of every urgent line. It has not failed: seed 1
  (closed pages) and seed 4 (open pages) kept all 2,410 and 2,419 urgent
  reads within their bounds, at most 183 and 182 cycles from entry, with a
  least margin of 61 and 54 cycles. In 2,341 and 2,355 of those reads a
  normal read of the line was still queued (no read CAS of the line yet)
  when the urgent read entered.
- Under the urgent load of `urgent_bound` the data bus is only 19.0% to
  19.8% busy (21.5% to 22.6% before the per-ID read return), although the same three write ports alone keep it 42.4% to 43.9%
  busy against a tFAW limit of 44.4%, and the design refuses about 93% of their
  W beats while the urgent reads run. The figure is set by the controller
  and does not rise with a heavier write load (2, 24 and 64 writes open per
  port give 21.5% to 22.6%). `urgent_qos` keeps its earlier load of 32
  writes open per port.
- The read-queue proofs run on a four-entry queue, and the starvation bound
  assumes a fair scheduler and a queue of normal and scrub reads only or of
  urgent reads only. No bound is proven for an urgent read queued with aged
  normal reads. The 64-entry queue is covered by simulation only.
- `make ci` took 62 minutes in one whole `.ci/run` (tests, coverage, every
  mutant and the equivalence proofs), on a machine that a full-design
  synthesis and two layout runs shared. The aim of about half an hour is shown
  only as an estimate for an idle machine (17 minutes, from the CPU time of
  the parts in verification section 18), not as a measured run.
- `make synth` misses 400 MHz. The best full-design figure is a worst
  setup slack of -594.9 ps at the slow corner before placement, with 7,397
  failing endpoints (882,357 cells, 115,754 um2), on the design before the
  per-ID read return. The last finished run, on the design with the per-ID
  read return, gave 1,145,180 cells, 147,212 um2, -896.1 ps and 21,151
  failing endpoints. Its worst paths ran from the reorder buffer's R pick
  through the read split and the port arbiter into the read queue
  (13,719 endpoints in the command queue, 742 to 1,106 in each port's read
  split and reorder buffer). Since that run the port builds its read offer
  from registers with one-hot selects (Microarchitecture, section 3.6). In
  ad hoc runs of the units, which are not a make target, the arbiter's
  insertion now leaves at 1,412 ps instead of 2,430 ps, the read side of a
  port has no failing endpoint, and the command queue meets timing at 64
  entries behind an insertion that arrives up to 1,660 ps after the clock
  (section 3.5). A `make synth` of the design with these changes ran
  for 95 minutes on the shared machine and was stopped unfinished, so the
  full-design figure of the change is not known. The scheduler's cancel
  still gates the pick, and the timing-checker paths (-94.1 ps in the best
  run) are not fixed.
- `make pnr` fails. The full design has 1,145,180 cells in `make synth`, so
  the units are laid out one at a time from the one configuration and SDC,
  the larger ones at reduced sizes (Microarchitecture, section 8.3). The
  port front end is laid out as its read split, write split and reorder
  buffer, the reorder buffer with 8 burst records, the two queues with 8
  entries each and the scheduler and the timing checker with one rank. The
  command queue stays past 40,000 cells at the smallest sizes that
  `opd_top` accepts (44,933 cells), so its logic outside the two queues is
  not laid out, nor are the 70 cells of `opd_top` itself. In the earlier
  layout run, with the port delays counted from the clock at `clk_i`,
  `opd_dfi_cmd`, `opd_scrub` and `opd_init_seq` passed on RTL that has not
  changed since, before the repair budget was added to the configuration,
  and `opd_maint` passed on the current RTL (table in section 8.3).
  `opd_axi_rd_split` failed setup at WC by 123.0 ps after CTS on its
  `rd_line_o` outputs, on the RTL before the registered read offer, which
  is on that path. `opd_wr_path` and `opd_rd_path` stopped in CTS on hold
  repair, because the fast-corner insertion delay plus uncertainty exceeded
  the 150 ps minimum input delay. The port delays now count from the clock
  pin of one register of the unit (Microarchitecture, section 8.1), and with
  that `opd_wr_path` has no port path near a hold failure after CTS. Its
  layout on the current constraints stopped in global routing: with the
  overflow left to the detailed router, the hold repair after global
  routing met -233.5 ps at BC on the address and data pins of one write
  buffer macro, whose clock wire from its leaf buffer takes 369 ps after
  global routing. The repair stopped at -187.7 ps, and the incremental
  global route after it failed on congestion.
  `opd_dfi_cmd` passes with the current constraint file, and no other unit
  was laid out with it. The router of
  `opd_port_arb` reached 20% of its first pass in 16 minutes at 6.7 GB in
  the earlier run, and the router of `opd_bank_timing` was stopped by the
  kernel at 9.6 GB in its third pass, while `make ci` ran beside it.
  `opd_regs`, `opd_alert_replay` and `opd_rd_queue` met setup and hold in
  CTS, but their routing was stopped with the run. `opd_axi_wr_split`,
  `opd_rob`, `opd_wr_queue` and `opd_scheduler` have not been laid out.
- `make netlist` fails. It synthesizes `opd_top` at the sizes of the small
  testbench build (16 for `RdqEntries`, `WrqEntries`, `RobEntries` and
  `ReadBursts`), but that netlist is still 778,297 cells against 882,357 in
  the full-size run. At 16 lines each ROB half holds exactly the 4,096 bits that the
  RAM wrapper keeps in flops, so the eight halves take 191,102 cells instead
  of register-file macros. Flattening the Liberty cell functions into that
  netlist was stopped by the kernel at 8.1 GB after 8.6 minutes. With the
  cells kept as modules, the Icarus compile of the whole netlist reached the
  8 GB limit of each step after 1.5 minutes and stopped, and a Verilator
  conversion of one ROB (72,346 cells) alone took 5.7 GB, so the Verilator
  build of the whole netlist was not tried. Neither check has a result. These figures come from steps run by hand on a netlist
  made with the four package depths lowered to 16, before the size parameters
  existed. `make netlist` itself has not been run to completion.

## Using it

The test command is `make ci`, which runs the lint, test, coverage, elab,
formal and mutants targets. `.ci/run` installs what it needs and calls it.
The mutants run beside the test list, three rows at a time
(`MUTANT_JOBS`).
`make synth` synthesizes the full design for ASAP7, times it at the slow
corner and reports area and failing endpoints per unit. `make pnr` lays out
each unit listed in `syn/pnr_units.txt` with the one flow configuration and
SDC, because the full design is far past 40,000 cells, and checks routing,
router DRC and setup and hold slack at the WC and BC corners. `make netlist`
synthesizes `opd_top` at the sizes of the small testbench build and runs the
netlist in one top-level test and from X in Icarus, or takes the synthesis
folder that `SYNTH_DIR` names.
`TB_SIZES=small dv/run_tests.sh` builds the testbench with the reduced
queue and table sizes of section 2.1 of the Oropendola-DMC Microarchitecture.
`make model` runs the Murphi models of ordering and
replay (it needs the `rumur` package). The documents are in `doc/`, the
register header is `sw/include/opd_regs.h`.
