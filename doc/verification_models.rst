9. Models
=========

The PHY and the DRAM devices are behavioral models in ``dv/models``. The
module ``tb_dfi_phy`` connects to the DFI ports of ``opd_top`` and holds one
``tb_ddr4_rank`` per rank. Every DFI phase is decoded into a DRAM command at
clock ``4c + p`` and handed to the rank or ranks whose CS_n is low. The ranks
store the data, track every bank and check every timing rule in nCK against
the configuration. Any violation is reported with ``$error``, which names the
clock, the rank and the command, and increments an error counter that the
test reads at the end.

The files are listed below.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_dram_pkg.sv``
     - Configuration struct, presets, command and rule types, mode-register
       encoding, DBI helpers. Includes the classes below
   * - ``tb_dram_timing.svh``
     - Class ``tb_dram_timing``, the timing rules of both ranks and the
       channel
   * - ``tb_ddr4_rank.svh``
     - Class ``tb_ddr4_rank``, one rank of nine x8 devices
   * - ``tb_dfi_phy_model.svh``
     - Class ``tb_dfi_phy_model``, the PHY behaviour for one controller
       cycle
   * - ``tb_dfi_phy.sv``
     - Module ``tb_dfi_phy``, ports and test interface
   * - ``tb_models_test.sv``, ``run.sh``
     - Self-test of the models
   * - ``models.f``
     - File list

The PHY behaviour lives in a class because Verilator inlines module
functions at every call, which multiplied the C++ build time of the
testbench.

9.1 Configuration
-----------------

``tb_dram_cfg_t`` holds every timing in nCK, the PHY latencies and phases,
the geometry, the feature enables, the CA parity timing of the device and
the model options. ``ddr4_3200()`` returns the register reset values of the
Interface Specification, section 7. ``ddr4_1600()`` returns the DDR4-1600
set. ``with_rd_dbi()`` enables read DBI and adds the JEDEC CL adder to the
read latency, the read enable and ``rtw``. ``mr_values()`` returns the MR0
to MR6 opcodes of a configuration, and for the DDR4-3200 preset these equal
the reset values of the MR registers.

The two presets differ in the values below. Both describe 8 Gb x8 devices
with CA parity on and 1x refresh.

.. list-table::
   :header-rows: 1

   * - Field
     - DDR4-3200
     - DDR4-1600
   * - tCK
     - 0.625 ns
     - 1.25 ns
   * - CL, CWL, PL
     - 22, 16, 6
     - 11, 9, 4
   * - WL, RL
     - 22, 28
     - 13, 15
   * - ``phy_wrlat``, ``rddata_en``, ``phy_rdlat``
     - 17, 23, 2
     - 8, 10, 2
   * - ``rd_phase``, ``wr_phase``, ``act_phase``, ``pre_phase``
     - 1, 3, 0, 2
     - 2, 0, 1, 3
   * - tRCD, tRP, tRAS, tRC
     - 22, 22, 52, 74
     - 11, 11, 28, 39
   * - tRRD_S/L, tFAW, tCCD_S/L, tWTR_S/L
     - 4/8, 34, 4/8, 4/12
     - 4/5, 20, 4/5, 2/6
   * - ``rtw``, ``rtr_rank``, ``wtw_rank``, ``wtr_rank``
     - 14, 6, 6, 4
     - 8, 6, 6, 4
   * - tPAR_UNKNOWN, tPAR_ALERT_ON
     - 6, 16
     - 4, 9
   * - tPAR_ALERT_PW min and max
     - 96, 192
     - 48, 96
   * - ``init_reset_ck``, ``init_cke_ck``
     - 320000, 800000
     - 160000, 400000

tPAR_ALERT_ON is PL plus 6 ns, rounded up. ``init_reset_ck`` and
``init_cke_ck`` are the shortest RESET_n low and CKE low times that the
device accepts at power-up, so a test that shortens ``INIT_WAIT`` must lower
them to match. ``check_refresh`` is 0 in both presets and is set by the
refresh tests.

9.2 PHY model
-------------

The PHY samples the DFI outputs of cycle ``c`` at the following rising edge
and drives its own outputs for cycle ``c + 1``. Its checks are listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Write enable
     - ``dfi_wrdata_en`` on all four phases of the cycle that holds
       ``4c + wr_phase + phy_wrlat``, and in no other cycle
   * - Read enable
     - ``dfi_rddata_en`` on all four phases of the cycle that holds
       ``4c + rd_phase + rddata_en``, and in no other cycle
   * - Burst alignment
     - Both sums above are multiples of four
   * - ODT
     - Each rank selected by ``ODT.wrN`` or ``ODT.rdN`` is high for exactly
       6 nCK from a CAS to rank N, and low otherwise
   * - Write DBI
     - When MR5 enables write DBI, DBI_n of a byte is low exactly when the
       restored byte has more than four zeros
   * - Command encoding
     - A12 high on every CAS, no ACT or CAS to both ranks, no CS_n of rank 1
       with one rank configured, parity bit zero on a deselected phase
   * - Initialization
     - No command before ``dfi_init_complete``
   * - Updates
     - No command or data enable and no change of CKE of either rank from
       the rise of ``dfi_ctrlupd_req`` to its fall, nor from the rise of
       ``dfi_phyupd_ack`` to its fall, nor while the model's own
       ``dfi_ctrlupd_ack`` is high. CKE in the first cycle is compared with
       the last phase before it. No data transfer outstanding when either
       acknowledge rises
   * - Controller update request
     - ``dfi_ctrlupd_req`` does not fall while ``dfi_ctrlupd_ack`` is high.
       The check is off while a test forces the acknowledge
   * - PHY update response
     - ``dfi_phyupd_ack`` within 4096 cycles of the request, and held until
       the request falls

The PHY delays of the configuration (WL less ``phy_wrlat`` and RL less
``rddata_en``) are fixed, so the expected enables move with the WL and RL
that the rank takes from its MR5.

The read burst is returned ``phy_rdlat`` cycles after the read enable, with
``dfi_rddata_valid`` high on all four phases and read DBI applied when MR5
enables it. ``dfi_init_complete`` rises 50 cycles after ``dfi_init_start``
(parameter ``TrainCycles``). A controller update is acknowledged after two
cycles of request and held for 4 to 16 cycles. The low-power request is
acknowledged after three cycles. The plusarg ``+PHYUPD``, or
``enable_phyupd(min, max)``, starts PHY update requests separated by random
gaps, and ``request_phyupd()`` raises a single one. Each request is held
until acknowledged, then for 4 to 16 more cycles, and dropped.
``set_update_hold`` replaces both ranges of 4 to 16 cycles, so a test can
hold either update for thousands of cycles.

A test that drives ``dfi_ctrlupd_ack`` itself by ``force`` calls
``set_ctrlupd_forced(1)`` first and ``set_ctrlupd_forced(0)`` after the
release. The model then keeps its own acknowledge low and does not check the
request against it, because the acknowledge on the bus is not its own. The
checks of the update windows stay on.

While ``rst_n`` is low the PHY does not check the DFI outputs, because they
are random until the first clock edge applies the reset, and the ranks see
RESET_n low.

9.3 Device model
----------------

A rank stores each written burst as eight 72-bit beats, keyed by bank group,
bank, row and column. A line that was never written reads as zero. RESET_n
low clears the storage, the mode registers and every bank.

The rank checks the power-up sequence in the order below.

1. RESET_n low for at least ``init_reset_ck``, with CKE low when it rises.
2. CKE low for at least ``init_cke_ck`` after RESET_n rises.
3. The first MRS at least tXPR after CKE rises.
4. MR3, MR6, MR5, MR4, MR2, MR1 and MR0 in this order, then ZQCL.

At the ZQCL the decoded mode registers are compared with the configuration
(BL8, CL, WR, RTP, AL, CWL, refresh mode, PL, write and read DBI, tCCD_L,
DLL on, no write CRC and no data mask).

The timing rules are checked for every command in nCK, and the table below
gives the distance between the two commands. WL is AL + CWL + PL and RL is
AL + CL + PL, plus the read DBI adder when read DBI is on. PL and read DBI are
taken from the rank's own MR5 from its first MRS to MR5 on, so a run-time MRS
changes them. The read DBI adder is 2 nCK up to DDR4-2133 and 3 nCK above.

.. list-table::
   :header-rows: 1

   * - Scope
     - Rules
   * - Bank
     - ACT to ACT tRC, ACT to CAS tRCD - AL, ACT to PRE tRAS, RD to PRE
       AL + tRTP, WR to PRE WL + 4 + tWR, PRE to ACT tRP
   * - Bank group
     - ACT to ACT tRRD_L, CAS to CAS tCCD_L, WR to RD WL + 4 + tWTR_L
   * - Rank
     - ACT to ACT tRRD_S, fifth ACT tFAW after the first, CAS to CAS tCCD_S,
       WR to RD WL + 4 + tWTR_S
   * - Rank, maintenance
     - REF to any command tRFC of the refresh mode, MRS to MRS tMRD, MRS to
       other commands tMOD, ZQCS tZQCS, first ZQCL tZQinit and later ones
       tZQoper, PRE to REF, MRS, ZQ or SRE tRP
   * - Rank, power
     - PDX to any command tXP, SRX to a read tXSDLL and to others tXS, MR0
       with DLL reset to a read tXSDLL, PDE to PDX tCKE, SRE to SRX tCKESR,
       CKE high tCKE before PDE or SRE, RD to PDE or SRE RL + 5, WR to PDE or
       SRE WL + 4 + tWR (WRA one more)
   * - Channel
     - RD to WR ``rtw`` on either rank, RD to RD of the other rank
       ``rtr_rank``, WR to WR of the other rank ``wtw_rank``, WR to RD of the
       other rank ``wtr_rank``

An RDA precharges the bank at the later of RD + AL + tRTP and ACT + tRAS, and
a WRA at the later of WR + WL + 4 + tWR and ACT + tRAS. Both also wait for
the write recovery of an earlier WR to the same row, as an explicit PRE
would. The next ACT to the bank follows tRP after that. A PRE or PREA to an idle bank restarts its
precharge period, as JEDEC states that the last PRE to a bank sets it.

The protocol errors are a CAS to a closed bank or to a bank with an
auto-precharge pending, an ACT to an open bank or beyond the configured row
bits, REF, MRS, ZQ or SRE with a bank open, any command in self-refresh or
power-down other than its exit, SRE without a REF since the last SRX, a CKE
edge together with a command other than SRE, an MRS to MR7 or with BG1 set,
a CAS column that is not burst aligned, a reserved command code, and any
command while RESET_n is low or before CKE has risen.

When ``check_refresh`` is set, the rank keeps the refresh account of
Oropendola-DMC Verification, section 12.3, and reports a refresh postponed or
pulled in beyond the limit of its mode.
A test that provokes a postponed refresh on purpose sets ``late_allowed`` of
the rank to the number of reports it expects. Each such report is then
printed and counted in ``late_taken`` instead of as an error, and any
further one is an error as usual. The rank also keeps in ``pulled_in_max``
the most refreshes it had pulled in at any REF since RESET_n last fell,
counted as for the check above. Tests read it and never write it.

The rank keeps both its postponed and its pulled-in refreshes through
self-refresh, as the JEDEC DDR4 SDRAM standard has it and the controller
takes it (Oropendola-DMC Microarchitecture, section 5.4). Its interval count
stops at SRE and resumes at SRX, and the SRX leaves the REF count as it was.
The plusarg ``+SR_FORGETS_CREDIT`` sets ``sr_forgets_credit`` in both ranks,
and the SRX then cuts a REF count above the intervals completed down to
them, which models a device that forgets pulled-in refreshes in
self-refresh. The option is not part of any test list.

In the fixed 2x and 4x modes the rank counts the REF commands since the last
SRX or MRS to MR3, and it notes every SRE that follows a count that is not a
multiple of the mode. After the SRX of such an entry the rank owes two extra
REF2x or four extra REF4x, as JEDEC DDR4 requires for self-refresh entry and
exit with fine-granularity refresh. The first REFs after that SRX are taken
as the extras and are not counted for the refresh deadline. An error is
reported when an SRE arrives with extras still owed, and when extras are
still owed at the deadline of section 9.6. This check is independent of
``check_refresh``. A REF dropped after a parity error is returned to the
count it was taken from.

Both counts hold what the device executed. An SRE that the rank ignores,
because it carries a parity error or falls in the tPAR_UNKNOWN window of one,
leaves the REF count and the pulled-in credit as they were, and the rank
takes the CKE rise that follows as PDX. A lost REF that the rank executed
before the alert counts, and so does the REF that the controller issues again
for it. Extra REFs that the rank does not owe are regular refreshes and
count toward the pull-in limit.

9.4 CA parity
-------------

Once MR5 holds a non-zero parity latency, every command is checked for even
parity over ACT_n, A17 to A0, BG1:0 and BA1:0. A command with a parity error
is handled as a DDR4 device does with the persistent error mode off, in the
steps below.

1. The command is ignored. Each command received in the tPAR_UNKNOWN window
   before it is dropped or kept at random (seeded). A dropped write stores no
   data, a dropped read returns random data, and a dropped MRS restores the
   old mode register. A dropped SRE leaves the rank in power-down.
2. ALERT_n goes low at a random clock within tPAR_ALERT_ON and stays low for a
   random width between the minimum and maximum tPAR_ALERT_PW. ALERT_n of
   both ranks is combined on ``dfi_alert_n``.
3. Every bank is precharged internally, with tRP met by the end of
   tPAR_ALERT_ON plus the maximum tPAR_ALERT_PW.
4. Commands in that window are ignored. A command after ALERT_n has risen
   but inside the window is an error.
5. MR5 A4 reads as set, and parity is not checked again until an MRS to MR5
   with A4 clear. With MR5 A9 set, checking continues.

``corrupt_parity_next(kind, skip)`` flips the parity bit of the command of
that kind (``CmdAny`` for any) that follows ``skip`` others, before the rank
sees it. ``corrupt_parity_from(kind, t)`` flips it for the first command of
that kind at or after DRAM clock ``t``. Only the testbench corrupts parity.

9.5 Test interface
------------------

The test reaches the models through the functions of ``tb_dfi_phy`` listed
below.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``error_count()``
     - Errors of the PHY and both ranks, zero in a passing test
   * - ``parity_error_count()``
     - Parity errors detected by the ranks
   * - ``report()``
     - Command counts and errors per rank
   * - ``corrupt_parity_next(kind, skip)``, ``corrupt_parity_from(kind, t)``
     - Parity corruption, section 9.4
   * - ``extra_refresh_owed(r)``, ``owing_entries(r)``
     - Extra REFs still owed after the last SRX, and the number of SREs that
       followed a REF count owing extras
   * - ``enable_phyupd(min, max)``, ``disable_phyupd()``
     - PHY update requests with gaps of ``min`` to ``max`` cycles
   * - ``request_phyupd()``, ``phyupd_idle()``
     - One PHY update request, and whether the last one has ended
   * - ``set_update_hold(phy_min, phy_max, ctrl_min, ctrl_max)``
     - Cycles that the PHY holds its request after ``dfi_phyupd_ack``, and
       its ``dfi_ctrlupd_ack``
   * - ``set_ctrlupd_forced(on)``
     - Marks ``dfi_ctrlupd_ack`` as forced by the test
   * - ``read_line(r, bg, ba, row, col)``, ``write_line(...)``
     - Backdoor access to one burst (``tb_line_t``, beat b at index b)
   * - ``inject_bit_error(r, bg, ba, row, col, beat, bit)``
     - Flips one stored bit
   * - ``cmd_count(r, kind)``
     - Executed commands of a kind
   * - ``cas_gap_min(r, bg)``, ``cas_gap_other_bg(r)``
     - Smallest CAS to CAS distance within a bank group and between bank
       groups, in nCK
   * - ``clear_counters()``, ``set_verbose(on)``
     - Counter reset and command trace

Verilator stops at the first ``$error`` unless the run has
``+verilator+error+limit+N``. A test that raises the limit must read
``error_count()``, and the test runner fails any run whose log holds a
``%Error`` line.

9.6 Interpretations
-------------------

The points below are not fixed by the Interface Specification, and the
models follow the JEDEC DDR4 reading given here.

* The ``TURN`` fields are CAS to CAS distances in nCK, and ``rtw`` applies
  to a RD and a later WR on any rank.
* WL in the write recovery and write-to-read rules includes PL, as JEDEC
  defines WL with CA parity on, although the parity delay applies to both
  commands.
* Power-down and self-refresh entry after SRX wait tXS, and self-refresh
  entry needs the data bursts of the rank finished.
* The ODT window of 6 nCK starts at the clock of the CAS, on every rank that
  the ``ODT`` register selects.
* JEDEC asks for the extra refreshes "upon self-refresh exit" without a
  time. The model requires them before the next SRE and by a deadline of
  tXS, plus tRFC of the mode for each extra, plus one refresh interval of the
  mode. The deadline runs from the later of the SRX and the last CA parity
  alert that the rank raised. An extra lost to an alert may wait for the
  next interval tick of the controller (Oropendola-DMC Microarchitecture,
  section 5.4), and a lost extra always comes with an alert of the rank, so
  an extra that is never sent is still reported. Without a deadline a
  controller that treats the extras as regular refreshes could not be told
  apart.

9.7 Model self-test
-------------------

``dv/models/run.sh [build folder]`` runs ``tb_models_test``, which drives the
DFI directly. It covers initialization of two ranks, writes and reads with
backdoor and bit-error checks, write and read DBI, and the recovery from a
parity error. It also provokes a CAS to a closed bank, an ACT to an open
bank, tCCD_L, tRCD, tFAW and tRAS violations, a missing write enable, a
broken DBI rule, a missing ODT, an unanswered PHY update, a missed refresh
deadline, an eleventh REF in the second refresh interval, a REF count nine
below the intervals completed at the end of an interval, extra REF2x missing
one interval after SRX, an extra REF2x lost to a parity error and never sent,
a command during RESET_n and mode registers out of order, and checks that
each one raises the error count. The update cases are a controller request
dropped under the acknowledge, a PRE in the first cycle of a controller
request, a PRE while ``dfi_phyupd_ack`` is still high after the PHY dropped
its request, an acknowledge dropped under the PHY request, a power-down
entry of rank 1 in the first cycle of a controller request and its exit
while ``dfi_phyupd_ack`` is high. The same controller request dropped with
the acknowledge marked as forced, a complete handshake of each update, and
a power-down entry outside an update or in the cycle in which the controller
request falls, raise no error. In 2x mode it also ignores an SRE with a
parity error after an odd REF count and checks that the next SRE still owes
the extras. Nine REF in the first interval, a tenth
on the first clock of the second, a count eight below the intervals
completed at the end of an interval, two extras sent after SRX and an extra
lost to a parity error and sent after the deadline of the SRX but before that
of the alert raise no error (Oropendola-DMC Verification, section 12.3).

The credit case pulls in eight REF, enters self-refresh for three intervals
and sends one REF after SRX, all within one interval of the device grid. A
device that keeps its credit must report that REF as a ninth pulled in, and
one that forgets it must raise no error. ``run.sh`` runs the self-test twice,
the second time with ``+SR_FORGETS_CREDIT``. Each run checks that the plusarg
reached both ranks, then takes the credit case first with the reading it
selects and then with the other.

9.8 Timing checker testbench
----------------------------

``dv/unit/bank_timing`` holds the unit testbench of ``opd_bank_timing``. A
random generator drives ``pick_i`` with commands that ``ready_o`` allows, at
most one CAS, one ACT and one PRE or rank command per cycle on different
banks. A rank is held from time to time, so it closes its banks and receives
PREA, REF, MRS, ZQCS, ZQCL, PDE, PDX, SRE and SRX. A command picked in cycle
N is placed at clock ``4N`` plus its class phase.

The reference is ``tb_bt_checker``, which keeps a history of past commands
with their clocks and evaluates each rule pairwise against it. Every
readiness bit of every bank and rank is checked in every cycle as listed
below.

.. list-table::
   :header-rows: 1

   * - Check
     - Failure
   * - Never early
     - A set bit for a command that breaks a state rule or is not yet legal
       at its clock
   * - Liveness
     - A clear bit two or more cycles after the first cycle in which the
       command is legal. PRE is checked for open banks only
   * - Open rows
     - ``rows_o`` differs from the open-row table of the checker
   * - Second implementation
     - The earliest clock of ``tb_bt_checker`` differs from that of
       ``tb_dram_timing``, the rule set of the device model

Two rules are timed as the controller uses them. Every ZQCL takes tZQoper,
because the initialization sequencer waits tZQinit itself, and the REF that
JEDEC requires between SRX and SRE is left to the refresh logic.

Each run prints, per class, the number of commands issued, how many cycles
after the first legal cycle the readiness bit rose (0, 1, 2, 3 or more), and
the largest distance in nCK from the earliest legal clock to the clock of the
first ready cycle. ``dv/unit/bank_timing/run.sh [build folder]`` runs the
DDR4-3200 and DDR4-1600 presets and a random configuration of small timings
(drawn from the seed, with random phases), three seeds each, for 10,000
cycles (``CYCLES``). It then checks that the testbench catches a DUT whose
tRCD, tRP, tFAW, tCCD_L, tWTR_L, ``rtw`` or tRFC1 is 4 nCK shorter than the
checker's, and ends with ``N passed, N failed``.

9.9 Results
-----------

The results of the last runs are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Measured
   * - ``dv/models/run.sh``, default and ``+SR_FORGETS_CREDIT``
     - Pass
     - 48 checks in each run, every provoked error detected
   * - ``dv/unit/bank_timing/run.sh``, 9 random runs
     - Pass
     - No early readiness and no open-row mismatch in any run. Every class,
       PDE and SRE included, is ready in the first legal cycle, at most
       3 nCK after the earliest legal clock
   * - ``dv/unit/bank_timing/run.sh``, 7 shortened timings
     - Pass
     - Every shortened rule detected as early readiness

An earlier version of the checker held ``ready.pde`` for tRFC after a REF and
for tXP after a PDX, where JEDEC allows power-down entry 1 nCK after a REF
(tREFPDEN). The random runs found it, and the checker now follows the JEDEC
entry times.
