=====================================
Oropendola-DMC Microarchitecture
=====================================

1. Overview
===========

Oropendola-DMC controls one 72-bit DDR4 channel of x8 devices, with one or two
ranks of 16 banks in four bank groups. Nine devices form a rank, eight for data
and one for the check byte. The block runs on one clock, ``clk_i``, at 400 MHz,
which is the 1,600 MHz DRAM clock divided by four, and reaches the PHY through
DFI at a 1:4 frequency ratio. One reset, ``rst_ni``, is asserted
asynchronously and released synchronously to ``clk_i`` by the integrator.

The unit of work below the port front ends is the 64-byte line. A line is one
BL8 burst of 576 bits with ECC and fills exactly one DFI data cycle, so the
channel moves at most one line per controller cycle and the scheduler issues
at most one CAS per cycle. Back-to-back CAS commands to different bank groups
meet tCCD_S (4 nCK, one cycle), and tCCD_L allows the same bank group every
second cycle at DDR4-3200.

2. Units
========

The design is divided into the units below. Shared types, the configuration
struct ``opd_cfg_t`` and every struct passed between units are defined in
``opd_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``opd_axi_port`` (four instances)
     - AXI4 slave, burst split to lines, DECERR, write-data buffer, read
       reorder buffer (ROB)
   * - ``opd_port_arb``, ``opd_addr_map``
     - One read line and one write line granted per cycle, urgent class,
       bandwidth regulators, line address to DRAM address
   * - ``opd_cmd_queue``
     - 64-entry read and write queues, age order, CAM hazards, forwarding,
       write chains, retire, first pick stage
   * - ``opd_bank_timing``
     - Open-row table and every timing rule, registered readiness
   * - ``opd_scheduler``
     - Second pick stage, read and write modes, page policy, command sources,
       issue bundle
   * - ``opd_init_seq``
     - DFI init, DRAM reset and mode-register sequence, run-time MRS, DFI
       controller and PHY update handshakes
   * - ``opd_dfi_cmd``
     - Phase placement, CS_n, CKE, ODT, CA parity, command history
   * - ``opd_wr_path``
     - ECC encode, write data buffer (WDB), RMW merge, write DBI, DFI write
       data
   * - ``opd_rd_path``
     - In-flight reads, read DBI, ECC correct and detect, return routing
   * - ``opd_alert_replay``
     - Command history, alert recovery and replay of lost commands
   * - ``opd_maint``
     - Refresh, ZQ calibration, power-down and self-refresh per rank
   * - ``opd_scrub``
     - Patrol scrubber
   * - ``opd_regs``
     - APB4 registers, configuration, status, error logs, counters,
       interrupts
   * - ``opd_ram_1r1w``
     - RAM wrapper with a behavioral model and an ASAP7 macro view

Refresh, ZQ calibration and the power states are handled by ``opd_maint``,
and ``opd_scrub`` walks the memory for errors (section 5). ``opd_alert_replay``
recovers from a CA parity alert and replays the lost commands (section 6).

The port read side, the alert recovery and the registers contain the
submodules listed in the table below. Registers keep their names inside a
submodule, so synthesis reports show them under the instance name. The word
indices, reset values and field decode of the register map are defined in
``opd_regs_pkg``, which ``opd_regs``, ``opd_regs_cfg`` and the configuration
copies of the units share (section 4.8).

.. list-table::
   :header-rows: 1

   * - Unit
     - Submodule (instance)
     - Function
   * - ``opd_axi_rd_split``
     - ``opd_axi_rd_in`` (``u_in``)
     - AR input register, address range check, line count and wrap of the
       burst
   * - ``opd_axi_rd_split``
     - ``opd_burst_list`` (``u_normal``)
     - Normal split order, a doubly linked list with its head in a register
       and a one-hot copy
   * - ``opd_rob``
     - ``opd_rob_out`` (``u_out``)
     - Landing stage of RAM beats, bypass beats, R output register and skid
   * - ``opd_alert_replay``
     - ``opd_cmd_history`` (``u_history``)
     - History of issued bundles
   * - ``opd_alert_replay``
     - ``opd_alert_reopen`` (``u_reopen``)
     - Scan of the lost records, rows to reopen and their order
   * - ``opd_regs``
     - ``opd_regs_cfg`` (``u_cfg``)
     - Register words to the fields of ``opd_cfg_t``
   * - ``opd_regs``
     - ``opd_evt_counters`` (``u_evt_counters``)
     - ECC error log, error and event counters

2.1 Size parameters
-------------------

The depths of the command queues and of the per-port read tables are
parameters of ``opd_top``. The defaults are the product sizes. Smaller values
serve the layout of a reduced design and the gate-level check, because the
full design is too large for either. Index fields in the shared structs keep
the width of the default size, so a reduced build has the same ports,
registers and tags. Elaboration stops with ``$fatal`` when a value is above
its default or leaves no entry outside its urgent reserve.

The parameters are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Smallest
     - Sets
   * - ``RdqEntries``
     - 64
     - 9
     - Read queue entries
   * - ``WrqEntries``
     - 64
     - 2
     - Write queue entries and WDB words
   * - ``RobEntries``
     - 32
     - 6
     - ROB line slots of each port
   * - ``ReadBursts``
     - 32
     - 5
     - Read burst records of each port (burst table and ROB)
   * - ``Ranks`` of ``opd_scheduler`` and ``opd_cmd_queue``
     - 2
     - 1
     - Ranks whose candidate groups and page timers are built (unit-level
       only, used for layout)

The smallest values of ``RdqEntries`` and ``ReadBursts`` are one above the
urgent reserves of eight read queue entries and four read bursts. The ROB
keeps ``RobUrgentRsv`` / ``RobDepth`` of its slots (12 of 32) for urgent
lines at any size and needs two of them, so its smallest size is 6. Only the
defaults and the
reduced set of the testbench (16 for each parameter) are simulated. Random
tests stopped at the reduced set with reads outstanding until the ROB start
threshold was made to follow ``RobEntries`` (section 7.4). The scheduler,
the timing checker and the alert history are sized by the 32 banks of two
ranks and by the history depth, not by the queues, and keep their full size
in ``opd_top``.

At a reduced size the normal read limits of a port are the sizes less the
urgent reserves, with 7 normal IDs (12 bursts and 10 ROB lines per port and 8
read queue entries in the testbench set), and the completion bounds and
acceptance targets of the Oropendola-DMC Interface Specification are those
of the default sizes.

``Ranks`` is a parameter of ``opd_scheduler`` alone and is not passed down
from ``opd_top``. At ``Ranks`` 1 the candidates of the second rank are left
out of the three picks and its 16 banks get no idle timer, so the page timer
never closes them. The ports keep their full width and the rank field of the
shared structs stays. Elaboration stops with ``$fatal`` outside 1 to 2. The
timing checker has a ``Ranks`` parameter of the same kind, and so has
``opd_cmd_queue``, which passes it to both queues. At ``Ranks`` 1 the queues
build no first-stage pick and no candidate register for the second rank.
Its candidates read as zero and its entries are never picked, except as
forwards.

At a reduced ``WrqEntries`` the high watermark ``SCHED.wr_hi_wm`` must be
programmed below the queue size to keep write batching, because a full queue
never reaches the reset value of 48.

The reduced-set runs of ``TB_SIZES=small dv/run_tests.sh`` are listed in the
table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Result
   * - ``smoke``, ``idle_latency``, ``alert_basic``, ``reset_mid``
     - 1
     - Pass
   * - ``urgent_bound``, ``urgent_stream``, ``urgent_qos``
     - 1
     - Pass
   * - ``rand_1port``, ``rand_ids``
     - 1
     - Pass
   * - ``rand_4port``
     - 1 to 4
     - Pass

3. Pipeline
===========

3.1 Read issue
--------------

An idle page-hit read takes the cycles below from its AR handshake (T0) to its
command on the DFI (T4).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - T0
     - AR handshake into the port input register. The first line, its ID
       entry, class and ROB slot are formed from the AR channel and loaded
       into the offer register of the port
   * - T1
     - Address map, arbitration and read queue write from the offer
       register. The port enters the burst in its tables and allocates the
       ROB slot of the line. A new entry is also written straight into an
       empty first stage candidate slot, and its line is compared with every
       entry of both queues
   * - T2
     - Second pick stage from registered candidates and registered readiness.
       The CAM of the new entry runs beside it and cancels a CAS picked for
       the entry when it forwards from a write or follows an older read of
       its line. Issue bundle register
   * - T3
     - Command encode, phase, CS_n, CA parity, DFI output register
   * - T4
     - Command on the DFI

A closed-bank read adds the ACT-to-CAS distance, ``ceil((tRCD + act_phase -
rd_phase) / 4)`` cycles.

The first line is formed in T0 only when the read split of the port is idle
(section 3.6). Otherwise the split forms it in T1 from the input register and
it reaches the arbiter in T2, one cycle later than in the table.

3.2 Read return
---------------

The DFI cycle that carries the last data beat is D. In D+1 the registered DFI
input is DBI-decoded and ECC-corrected, and the corrected line is loaded into
the return register of its destination. Every port has a return register of
its own, loaded only by the lines of that port, and one more register holds
the lines for the RMW merge and the scrubber. In D+2 the port writes the line
into its ROB slot and loads the R output register when it is the next line
due, and the first R beat is valid in D+3.

The tag of the line is known a cycle earlier. ``opd_rd_path`` shows it on
``rret_next`` in D+1, and the ROB registers in D+1 whether the line is its
own, the one-hot slot, the burst of that slot and the one-hot burst. In D+2
the RAM write, the slot fill flags, the fill count of the burst and the R
pick take these registers rather than the valid and slot of the port return
register, which then only carries the data and the poison bits. The slot
cannot change its burst between the two cycles, because a slot that waits
for its line is never allocated again. Assertions check the registers
against the line on ``rret``.

3.3 Slow-corner timing
----------------------

The read return and the readiness of the timing checker were measured by ad
hoc unit runs, which are not a make target. Each run took the ``synth`` step
of the OpenROAD flow from the project configuration with ``DESIGN_NAME`` set
to the unit and timed the netlist with the project's slow-corner script
(before placement, 2.5 ns clock, 50 ps uncertainty). The full design has not
been synthesized (``make synth``) since these changes.

The read return was timed in a wrapper that is not kept in the repository. It
holds ``opd_rd_path``, the four ``opd_axi_port`` instances, ``opd_wr_path``
and ``opd_scrub``, connected as in ``opd_top``, with the configuration and the
issue bundle registered as in the controller, so the return registers see
their full load. Before the change one register bit drove 253 fF across the
four ports through a single inverter, and the worst paths ended in the ROB
burst FIFOs, as in the last full-design run.

The readiness was timed on ``opd_bank_timing`` alone. Because ``pick`` is
combinational from the second pick stage, its input delay was raised to
1,893 ps, the arrival at which the unit run reproduces the -66 ps that the
last full-design run reported for this unit. Most of them ran from the
decoded maintenance command of ``pick`` through the rank counters and the
power state, and a few through the ACT decode, the open-row state and the
16-bank AND of the rank readiness. Section 3.7 gives these paths with the
one-hot pick.

The results are listed below.

.. list-table::
   :header-rows: 1

   * - Path
     - Design
     - Worst slack (ps)
     - Failing endpoints
   * - Read return into the ROBs
     - Shared return register
     - -587
     - 6,113
   * - Read return into the ROBs
     - Return register per port
     - +847
     - 0
   * - ``pick`` to ``ready``
     - Unchanged
     - -66
     - 100

The port return registers add 9,000 cells and 1,300 um2 to ``opd_rd_path``.
The ECC decode stage that loads them keeps 1,040 ps of slack.

3.4 CAM of a new read
---------------------

A read written to the read queue in T1 has its CAM in T2. The line compare
itself is made in T1, in both queues, against the address being written
(``rq_ins``), and only its result is registered. T2 masks that result with the
entry state of T2 (valid, in the CAM, DRAM-bound, newest). Entry addresses
change only at insertion, and the write queue compares the slot that it writes
in T1 with the incoming write, so the registered result is the compare that T2
would have made. This keeps the 64-entry address select and the compare out of
T2, where the forward decision and the cancel of the fresh candidate are made.
A new write keeps its own address in a register for its chain and
write-after-read probes in its CAM cycle. The forward source is one-hot, so its
partial flag is read by an AND-OR rather than through its encoded index.

The cancel gates the picked CAS at the end of the second pick stage. It is
not used as a qualifier of the fresh candidate, because it would then lead the
pick (and the PRE bank check behind it) instead of meeting it at the end.

The table below gives the slow-corner timing of this path before and after the
change. The figures come from an ad hoc run, not from a make target. A wrapper
holding ``opd_cmd_queue`` and ``opd_scheduler`` was synthesized by the synth
step of the OpenROAD flow with ``syn/config.mk`` and timed with ``syn/sta.tcl``
and ``syn/constraint.sdc``. Both queues were reduced to 32 entries, because the
64-entry wrapper needs more memory than an ad hoc run could take. In the
wrapper ``ready`` and ``rows`` arrive 60 ps after the clock, as flop outputs of
``opd_bank_timing``. The ``pick`` output has an estimated budget of 1,000 ps,
so its endpoints are left out of the table. The last full-design ``make
synth`` before the change showed this path at -169 ps with 64-entry queues
(796 failing endpoints in ``opd_wr_queue`` and 66 in ``opd_rd_queue``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Worst setup slack, failing endpoints only (ps)
     - -22.2
     - none failing
   * - Failing endpoints in ``opd_wr_queue``
     - 1
     - 0
   * - Failing endpoints in ``opd_rd_queue``
     - 0
     - 0
   * - Failing endpoints in ``opd_scheduler``
     - 0
     - 0
   * - Cells of ``opd_cmd_queue``
     - 241,468
     - 233,991
   * - Cells of ``opd_scheduler``
     - 65,182
     - 64,978

3.5 Insertion timing
--------------------

The port arbiter drives the insertions (``rq_ins``, ``wq_ins`` and the read
lends) late in T1, and the queues are designed for an arrival of 700 ps after
the clock at the slow corner. Everything the queues do with a new entry in T1
fits behind that arrival, so the insertion has no register stage of its own and
the idle read keeps the pipeline of section 3.1. The longest insertion path is
the fresh candidate. The bank of the new read selects its row from ``rows``,
and the row compare decides whether the read enters the CAS or the miss slot
of its bank group. The line compare against the queue entries, whose result
the CAM uses in T2, is registered 360 ps after the insertion arrives at 64
entries.

The unit was timed by ad hoc runs, which are not a make target. Each run took
the ``synth`` step of the OpenROAD flow from ``syn/config.mk`` with
``DESIGN_NAME`` set to ``opd_cmd_queue`` and timed the netlist at the slow
corner with the clock and uncertainty of ``syn/constraint.sdc``. The 32-entry
figures have both queue depths at 32 (``RdqEntries`` and ``WrqEntries``). The
input arrivals assumed for the unit are listed below.

.. list-table::
   :header-rows: 1

   * - Inputs
     - Arrival (ps)
     - Source
   * - ``rq_ins``, ``rq_ins_valid``, ``rd_lend``, ``wq_ins``, ``wq_ins_valid``
     - 700
     - Port arbiter, combinational
   * - ``rows``, ``ready``
     - 60
     - Registers of ``opd_bank_timing``
   * - ``ctl.write_mode``
     - 100
     - Mode register of ``opd_scheduler``
   * - ``pick``, ``ctl`` (other fields)
     - 1,000
     - Second pick stage, estimated budget
   * - All other inputs
     - 500
     - Registers of other units

The results are given in the table below. The last full-design ``make
synth`` reported 13,719 failing endpoints in this unit, all in
``opd_rd_queue`` and in the registered probe compare of ``opd_wr_queue``. Its
worst path entered the unit from the port arbiter at 2,561 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - 32 entries
     - 64 entries
   * - Cells of ``opd_cmd_queue``
     - 240,789
     - 534,079
   * - Worst setup slack (ps)
     - +467
     - +197
   * - Failing endpoints
     - 0
     - 0
   * - Worst slack from the insertion inputs (ps)
     - +969
     - +964
   * - Longest insertion path inside the unit (ps)
     - 742
     - 752
   * - Worst slack from ``pick`` and ``ctl`` (ps)
     - +684
     - +566
   * - Worst slack between registers of the unit (ps)
     - +467
     - +326

At 64 entries the insertion could arrive as late as 1,660 ps before a path
of the unit fails. The arbiter delivers it at 779 ps from the offer registers
of section 3.6. The worst path runs from ``retire_hold`` through the write
CAS pick. The mode register must stay a register output. With ``ctl.write_mode``
taken at 1,000 ps like the rest of ``ctl``, 118 endpoints of the 64-entry
write queue fail by up to 187 ps, because the mode selects the key of the
write-queue miss pick ahead of the whole pick tree.

The last full-design run also reported two failing endpoints in
``opd_scrub``, both in its state register. The state register is the only
load of the arbiter grants (``scrub_ready``, ``scrub_wr_ready``), which reach
it through two gates. An ad hoc run of ``opd_scrub`` alone with the grants at
700 ps and its other inputs at 60 ps has a worst slack of +1,660 ps, so these
endpoints follow the arrival of the grants and need no change in the
scrubber.

3.6 Read line offer
-------------------

Each port offers its read line from a register (``line_q`` in
``opd_axi_rd_split``), so the path from a port through the arbiter into the
read queue starts at a flop of the port. The split works one line ahead of
the arbiter. It loads its next line into the offer register when the register
is empty or its line is granted, and the load counts as the split's own grant.
The split state, the ROB slot chain and the burst counts are written in the
cycle of the load, and the ROB slot of a line is held from then on. The grant
from the arbiter only enables the load, so lines granted back to back still
leave a port at one per cycle, and the loop from the offer register runs
through the arbiter into registers of the port, never into the queues.

The split forms its line from registers as before. It reads the line, ID
entry, stamp and epoch of both cursors by one-hot AND-OR and then selects the
fields by an AND-OR on the one-hot source (urgent cursor, normal cursor or new
burst). The registers below hold the state that this offer reads.

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Contents
   * - ``line_valid_q``, ``line_q``
     - ``opd_axi_rd_split``
     - Offer register toward the arbiter
   * - ``early_q``
     - ``opd_axi_rd_split``
     - Set in the cycle after a first line was loaded from the AR channel
   * - ``in_urgent_q``
     - ``opd_axi_rd_split``
     - Class of the request in the input register, decided at its handshake
   * - ``empty_q``
     - ``opd_rob``
     - One bit per burst entry, set when the burst holds no slot. It is
       written together with ``held``
   * - ``cur_hot_q``
     - ``opd_rob``
     - One-hot copy of the burst on R
   * - ``ucur_hot_q``
     - ``opd_axi_rd_split``
     - One-hot copy of ``urgent_cur``
   * - ``head_q``, ``head_hot_q``
     - ``opd_axi_rd_split``
     - Head of the normal split list, encoded and one-hot

The starved flag of section 7.3 (``r_starved``) is an AND-OR of
``cur_hot_q``, ``empty_q`` and ``split_done``. The head of the normal split
list is loaded with the next link of the burst that leaves the head, or with
a new normal burst when the list is empty.

**First line of an idle port.** A line formed from the input register in T1
would reach the arbiter in T2. The first line of a burst is therefore loaded
into the offer register in its AR cycle when the split is idle, which means
that the input register is empty, no cursor or list entry is left, no ID has
lines left to split, and no burst leaves R or is lent a class in that cycle.
The tables then keep their state for one cycle, so the admission that the
split makes in T1 can be made in T0 on the AR channel. The port compares the
AR ID with its ID entries, checks the burst and ID reservations and the ROB
free count, and loads the line with the lowest free ROB slot. In T1 the burst
enters the tables as a new burst whose first line is granted, and the ROB
allocates the slot carried by the line (``early_slot``) instead of the lowest
free one. The assertion ``a_early_fresh`` checks that the line loaded in T0 is
the fresh line the split forms in T1. An urgent line asks for two free ROB
slots in T0, because the starved flag of T1 is not known in T0. The second
line of such a burst is loaded in T2 and reaches the arbiter in T3, so the
burst leaves a gap of one cycle after its first line.

**Class of a waiting line.** A normal line that waits in the offer register
is raised to the urgent class when the split has an urgent line behind it or
when its ID becomes urgent (an urgent burst of the ID or a lend). Otherwise a
normal line held by its regulator or by the urgent reserve of the read queue
would hold back the urgent lines of its port, and a line that enters the
queue after the lend of its ID would miss it. A raised line enters the queue
as urgent and takes nothing from the regulator.

**Write lines.** The write line of a port is held in a head register in front
of a three-line FIFO, so the write offer also leaves the port from flops.
A line goes straight into the head when the FIFO behind it is empty, which
keeps the four lines of buffering and adds no cycle.

The figures below come from ad hoc runs, not from a make target.
``opd_axi_port`` at its default sizes and ``opd_port_arb`` were each
synthesized by the synth step of the OpenROAD flow with ``syn/config.mk``,
and timed at the slow corner with the clock and uncertainty of
``syn/constraint.sdc``, before and after the change. The configuration inputs
were given an arrival of 60 ps in both runs, as the output of the register copy
of the configuration in each unit. In the arbiter run every other input also
arrives at 60 ps, except the line offers, which take the arrivals of the port
run (the latest field for every field of a line). The ready arrivals of the
arbiter run were then applied to the port run. The other port inputs keep the
500 ps of ``syn/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - ``rd_line_valid`` leaving the port (ps)
     - 700
     - 103
   * - ``rd_line`` fields leaving the port, latest (ps)
     - 1,071
     - 140
   * - ``wr_line_valid``, ``wr_line`` leaving the port (ps)
     - 316, 343
     - 100, 131
   * - ``rq_ins`` leaving the arbiter (ps)
     - 1,679
     - 779
   * - ``rd_line_ready`` leaving the arbiter (ps)
     - 1,459
     - 559
   * - ``wq_ins`` leaving the arbiter (ps)
     - 1,118
     - 906
   * - ``wr_line_ready`` leaving the arbiter (ps)
     - 856
     - 644
   * - Worst setup slack in ``opd_axi_rd_split`` (ps)
     - +323
     - +791
   * - Worst setup slack in ``opd_rob`` (ps)
     - +367
     - +478
   * - Worst setup slack in ``opd_axi_wr_split`` (ps)
     - +1,248
     - +1,271
   * - Worst setup slack at the registers of ``opd_port_arb`` (ps)
     - +639
     - +1,429
   * - Cells of ``opd_axi_port``
     - 107,945
     - 108,506

The worst path of the split after the change runs from the AXI inputs at
500 ps through the R side of the ROB into the burst counts of the ID table.

``opd_cmd_queue`` was synthesized in the same way with both queues at 16
entries (112,502 cells), and timed with the insertion arrivals of the arbiter
runs above. ``rows`` and ``ready`` arrive at 60 ps, ``rd_lend`` at 60 ps,
``pick`` and ``ctl`` at the 1,000 ps budget of section 3.5, and the other
inputs at 500 ps. The results are given below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Worst slack from ``rq_ins`` (ps)
     - +4.1
     - +904.1
   * - Worst slack from ``wq_ins`` (ps)
     - +783.5
     - +995.5
   * - Worst setup slack of the unit (ps)
     - +4.1
     - +223.3

Both ``rq_ins`` figures end in the miss candidates of the read queue
(``miss_o``). After the change the worst path of the unit starts at ``ctl``,
whose 1,000 ps is the estimated budget of section 3.5 and not an arrival
from the scheduler. The 64-entry queues were not synthesized for this change.

3.7 Registered unit boundaries
------------------------------

Five unit pairs were reworked so that their paths no longer cross the
boundary with decode still to do. None of the changes adds a cycle. The idle
read keeps the cycles of sections 3.1 and 3.2, the back-to-back CAS issue is
unchanged, and the replay still sends one command per cycle.

.. list-table::
   :header-rows: 1

   * - Pair
     - Change
   * - ``opd_alert_replay`` to ``opd_bank_timing`` and ``opd_cmd_queue``
     - The replay offer starts from a register copy of the record's history
       word instead of the RAM output, and the banks of the record are looked
       up side by side (section 6.3.2)
   * - ``opd_scheduler`` to ``opd_bank_timing``
     - The timing checker takes its strobes from ``pick_hot``, decoded from
       the candidate registers before the final select (sections 4.1 and
       4.5). The PRE valid is taken from the eligible set
   * - ``opd_rd_path`` to ``opd_rob``
     - The ROB registers the hit, slot and burst of a returned line in D+1
       from ``rret_next`` (section 3.2)
   * - ``opd_scheduler`` to ``opd_cmd_queue``
     - The write queue updates its entries from one-hot copies of the CAS
       pick, and the CAS pick, the miss picks and the queues each read their
       own copy of the mode register (section 4.4)

The figures below come from ad hoc runs, not from a make target. Each unit
was synthesized alone by the synth step of the OpenROAD flow with
``syn/config.mk`` and ``DESIGN_NAME`` set to the unit, before and after the
change, and timed at the slow corner with the clock, uncertainty and
libraries of ``syn/sta.tcl`` and ``syn/constraint.sdc``. Registered inputs
from other units were given 60 ps. A path across two units was timed in two
steps. The output arrivals of the sending unit, per bit, were taken as the
input delays of the receiving unit. ``opd_scheduler`` was timed with its
replay inputs at the arrivals of ``opd_alert_replay``, and the replay-path
arrival is the latest arrival of ``pick`` through ``replay_bundle_i``. The
ROB was timed with its ``rret`` inputs driven by a flop of the library at
0 ps, so that the load of the return register counts. ``opd_cmd_queue`` was
not synthesized again, so the alert path into it is given by its arrival at
the queue.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - ``replay_bundle_o`` arrival (ps)
     - 1,501
     - 1,121
   * - Worst slack inside ``opd_alert_replay`` (ps)
     - +665
     - +421
   * - ``pick`` arrival through the replay bundle (ps)
     - 1,646
     - 1,232
   * - ``pick_hot`` arrival through the replay bundle (ps)
     - none
     - 1,323
   * - ``opd_bank_timing`` slack, replay-path arrival on every bit (ps)
     - +181
     - +535
   * - Latest ``pick`` arrival, normal issue (ps)
     - 1,571
     - 1,514
   * - Latest ``pick_hot`` arrival, normal issue (ps)
     - none
     - 1,452
   * - Latest ``pick_hot`` rank command arrival (ps)
     - none
     - 662
   * - ``opd_bank_timing`` slack, ``pick`` at 1,571 ps on every bit (ps)
     - +257
     - not applicable
   * - ``opd_bank_timing`` slack, per-bit arrivals of ``opd_scheduler`` (ps)
     - +298
     - +549
   * - Worst slack inside ``opd_scheduler`` (ps)
     - +710
     - +639
   * - ROB slack from ``rret`` (ps)
     - +450
     - +794
   * - ROB slack from ``rret_next`` (ps)
     - +938
     - +924

The uniform arrival of 1,571 ps reproduces within 3 ps the +254.2 ps that the
last ``make synth`` reported from ``opd_scheduler`` to the timing checker.
The full design has not been synthesized since these changes, and the paths
of section 8.2 are expected to move by the differences above, not by the
unit slacks. The ROB was not timed inside its port, and the arrival of
``rret_next`` from the decode stage of ``opd_rd_path`` was not measured.

Before the scheduler-to-queue change, ``make synth`` reported that pair at
+249.6 ps. Its paths started at ``write_q``, a single flop that drove the CAS
pick, ``hit_dir``, the miss keys and the 64 miss keys of the write queue, and ended
in the WDB pins and replay windows of the write queue behind the decode of
``ctl.wq_idx``. The behaviour is unchanged, so the scheduler issues the same
commands in the same cycles.

The figures of this change come from ad hoc runs made in the same way. The
scheduler was synthesized at its full size. ``opd_cmd_queue`` was
synthesized with a 64-entry write queue and two ranks but a 9-entry read
queue (``RdqEntries`` 9), which leaves the write queue of these paths at its
full size. The scheduler inputs were given 60 ps, except the replay bundle
at 1,121 ps and the cancel of the fresh read at 500 ps. The queue took
``ctl`` and ``pick`` at the per-bit arrivals of the scheduler run of the same
design, the insertions at 906 ps and its other inputs at 60 ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Load of the flop that leads the CAS pick
     - 35 pins, 29.5 fF
     - 1 pin, 0.6 fF
   * - Clock to output of that flop (ps)
     - 272
     - 77
   * - ``ctl.write_mode`` arrival (ps)
     - 477
     - 135
   * - ``ctl.wq_idx`` arrival (ps)
     - 1,521
     - 1,306
   * - ``wr_hot``, ``rmw_hot`` and ``src_hot`` arrival (ps)
     - none
     - 1,238
   * - ``rd_hot`` arrival (ps)
     - none
     - 1,330
   * - Latest ``pick`` arrival (ps)
     - 1,741
     - 1,672
   * - Worst slack between registers of ``opd_scheduler`` (ps)
     - +643
     - +730
   * - Cells of ``opd_scheduler``
     - 60,357
     - 61,766

The write queue figures of the ``opd_cmd_queue`` runs are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - WDB pins (ps)
     - +166.1
     - +550.1
   * - Replay windows of the entries (ps)
     - +383.7
     - +460.2
   * - CAS done flags (ps)
     - +575.6
     - +1,067.3
   * - RMW done flags (ps)
     - +549.9
     - +1,107.9
   * - Read windows of the banks (ps)
     - +622.5
     - +909.5
   * - Chain flags (``waw_q``) (ps)
     - +508.9
     - +812.0
   * - Candidate registers (ps)
     - +428.9
     - +421.1
   * - Worst slack of the write queue (ps)
     - +166.1
     - +363.4
   * - Worst slack of ``opd_cmd_queue`` (ps)
     - +166.1
     - +363.4
   * - Cells of ``opd_cmd_queue``
     - 317,282
     - 325,670

After the change the worst path of the write queue runs from the PRE of
``pick`` through the row-hit update (``hit_q``). That PRE still starts at
``write_miss_q``, which drives 25 pins and 25.4 fF in the scheduler run, and
``pick`` arrives at 1,672 ps. The worst candidate register path starts inside
the queue. The full design adds the wire load of the queue to every ``ctl``
bit, which these runs do not contain.

The request of ``opd_maint`` to the scheduler is registered as well. Its
paths started at the configuration copy and the refresh counters of
``opd_maint``, ran through the refresh floors, the rank sequencer and the
slot pick into ``mnt_req``, and then through the maintenance pick of the
scheduler into the command queue and the timing checker. ``mnt_req`` now
leaves from a register that takes the slot pick and is cleared in the cycle
after a grant, and a rank offers a command only from a state that holds
without a grant (sections 4.7 and 5.5). Each maintenance command therefore
waits one cycle more for its grant, and a sequence one cycle more between
its commands. The read path is not touched. The postpone and pull-in limits
of ``REF.mode`` are taken from registers of ``opd_refresh`` instead of being
decoded from the copy, which takes the copy off these paths, although the
paths from the refresh counters are about as long. The path from the grant
into ``entry_debt_q``, which made a round trip through the scheduler, now
starts at the request register as well.

The figures below come from ad hoc runs of the same kind, before and after
the change. ``opd_scheduler`` was synthesized with one rank, with
``mnt_req_i`` at the arrival of ``mnt_req_o`` and its other inputs at 60 ps.
``opd_maint`` was timed with its inputs at 60 ps, ``dfi_lp_ctrl_ack_i`` at
500 ps and ``mnt_gnt_i`` at the arrival of ``mnt_gnt_o`` from the scheduler
run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - ``mnt_req_o`` arrival (ps)
     - 1,357
     - 108
   * - ``mnt_hold_o`` arrival (ps)
     - 208
     - 251
   * - ``rank_sleep_o`` and ``rank_self_refresh_o`` arrival (ps)
     - 379
     - 396
   * - ``mnt_gnt_o`` arrival in ``opd_scheduler`` (ps)
     - 1,839
     - 562
   * - ``pick`` arrival through ``mnt_req_i`` (ps)
     - 1,918
     - 641
   * - ``pick_hot`` arrival through ``mnt_req_i`` (ps)
     - 1,965
     - 688
   * - Worst slack inside ``opd_maint``, register to register (ps)
     - +509
     - +855
   * - Worst slack inside ``opd_maint`` from ``mnt_gnt_i`` (ps)
     - -58
     - +1,314

The worst path inside ``opd_maint`` now runs from the doubt flag and the
refresh counters through the floors and the rank sequencer into the request
register. The command queue and the timing checker were not synthesized for
this change. With every other input at 60 ps, ``pick`` and ``pick_hot`` of
the scheduler arrive at 1,374 ps and 1,266 ps from the queue side, so the
maintenance request no longer sets the slack of their endpoints.

4. Unit interfaces
==================

4.1 Timing of the issue bundle
------------------------------

``opd_scheduler`` forms one bundle per cycle (``opd_bundle_t``): one CAS, one
ACT and one PRE or maintenance command. The bundle appears three times.

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
     - Consumers
   * - ``pick``
     - Cycle N, combinational from the second pick stage
     - ``opd_bank_timing`` (ACT row, auto-precharge bit), ``opd_cmd_queue``
       (entry removal, row-hit update)
   * - ``pick_hot``
     - Cycle N, one-hot copy of ``pick`` (``opd_pick_hot_t``)
     - ``opd_bank_timing`` (readiness for N+1)
   * - ``issue``
     - Cycle N+1, registered copy of ``pick``
     - ``opd_dfi_cmd``, ``opd_wr_path``, ``opd_rd_path``, ``opd_regs``

``opd_dfi_cmd`` registers ``issue`` once, so a command in ``issue`` at cycle
N+1 is on the DFI in cycle N+2 at its class phase. Every data-path offset below
is counted from the cycle in which the CAS is in ``issue`` (cycle I).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles after I
   * - Read command on the DFI
     - 1
   * - ``dfi_wrdata_en`` for a write CAS, ``WrEn``
     - ``1 + (wr_phase + phy_wrlat) / 4``
   * - ``dfi_rddata_en`` for a read CAS, ``RdEn``
     - ``1 + (rd_phase + rddata_en) / 4``
   * - ``dfi_rddata_valid`` for a read CAS, ``RdRet``
     - ``RdEn + phy_rdlat``

The phases are chosen so that ``(wr_phase + phy_wrlat)`` and ``(rd_phase +
rddata_en)`` are multiples of four, so every burst fills phases 0 to 3 of one
DFI cycle and the divisions above are shifts. A forward (``CasFwd``) sends no
command and returns its line to the decoder in cycle ``I + RdRet``, the slot a
DRAM read in the same bundle would have used. The WDB is read for a write CAS
and for a forward at the same fixed offset, so the two never collide on the
WDB read port.

4.2 Port to arbiter
-------------------

Each port offers at most one read line and one write line (``opd_rd_line_t``,
``opd_wr_line_t``) with valid and ready. A line is taken in a cycle with both
valid and ready. Both offers are driven from registers of the port, and ready
is used only as a load enable inside the port. A write line carries its 512
data bits and 64 byte strobes. A granted write line is in the write queue at
the end of the grant cycle, so the port counts it toward the B response of its
burst. A read line carries the ROB slot that its data returns to, which the
port allocates when the line enters its offer register.

A read line that is not granted stays offered with its address, ID entry and
slot unchanged. Its ``urgent`` bit can rise while it waits (section 3.6) and
never falls. A write line that is not granted stays offered unchanged.

4.3 Arbiter to queues
---------------------

The arbiter applies the address map (``opd_addr_map``) to every offered line,
chooses at most one read and one write per cycle and writes them into the
queues (``rq_ins``, ``wq_ins``). The line offers, the free counts,
``wdb_stall`` and the scrub requests are register outputs of their units, so
``rq_ins`` and ``wq_ins`` arrive at the queues after one pass through the
arbiter (779 ps and 906 ps at the slow corner with the configuration also
taken from a register, section 3.6). The 779 ps were timed without the aged
pick below, which adds one AND-OR level to the read grant. The queues
publish registered free counts.
The arbiter grants a normal read only while ``rq_free`` exceeds the
reservation of eight urgent entries, an urgent read while it is non-zero, and
a write while ``wq_free`` is non-zero and ``wdb_stall`` is low.

Each queue is granted in the same order. A waiting scrub request (``scrub``
for the read queue, ``scrub_wr`` for the write queue) is granted first
whenever the queue can take it, and a scrub read needs the room of a normal
read. The port lines are picked by two round-robin pickers per queue, one
over the urgent and one over the in-budget normal requests, each with its
own pointer. A turn bit per queue (``rd_turn_q``, ``wr_turn_q``) chooses
between the two picks. While it is clear the urgent pick wins. An urgent
grant in a cycle in which a normal line could also have been granted sets
the bit, and the next normal grant clears it, so the two classes alternate
for as long as both wait. The class select depends only on the scrub grant,
the two ``any`` flags and the turn bit, and the grant and index are an
AND-OR of the two one-hot picks.

The normal read pick takes an aged line first. A port holds the ``age``
field of a line that waits, so the arbiter keeps its own copy per port
(``rd_age_q``), which takes the offered age in the first cycle of a line and
counts on while the line is held (``rd_held_q``). The line enters the read
queue with that age, so the queue counts on from the true age of the line.
Two registers per port are computed from the age of the next cycle: the
aged flag (``rd_aged_q``, age at least ``AGE.read``) and one row of the age
order (``rd_older_q``, ties to the lower port). A held line that is aged and
could enter is an aged request. If there is one, the normal grant goes to
the aged request that is older than every other, which needs only the
registered order and three AND terms per port. Otherwise the round-robin
pick applies. Both picks move ``rd_ptr_normal_q``. The final select between
them is the only level that the aged pick adds to the read grant, and no age
compare lies on the path to ``rq_ins``. A line in its first cycle has no
registered age yet and cannot win the aged pick, so an aged line can lose
that one cycle to a younger line. The held ages all count up together, so
the registered order stays exact while the lines wait.

The entry delays that follow are counted in cycles in which the line could
enter, that is, cycles with room for its class and, for a normal line, with
its port in budget. They are given in the table below.

.. list-table::
   :header-rows: 1

   * - Request
     - Cycles in which it is passed over
   * - Scrub read or scrub writeback
     - None
   * - Urgent line
     - At most 7, plus one for each scrub request granted meanwhile
   * - Normal read line in budget, not aged
     - At most 7 while no aged line could enter, plus one for each scrub
       request granted meanwhile
   * - Aged normal read line in budget, held
     - Only by older aged lines, urgent turns and scrub requests
   * - Normal write line in budget
     - At most 7, plus one for each scrub request granted meanwhile

The pointer of a class reaches a waiting line after at most three grants to
other ports of that class. While the line waits, at most one grant of the
other class comes before each of these four grants of its own class, because
the turn bit gives the next contested cycle to the normal class after an
urgent grant and to the urgent class after a normal grant. This gives 3 + 4
cycles. The scrubber offers at most one
request at a time, and its next read needs the return of the one before.
The count restarts when a line leaves its class or its budget, because the
pointers can then pass it. The count of a normal read line also restarts in
every cycle in which an aged line could enter, because aged grants move the
pointer past it. Per-port counters behind the assertions
``a_rd_urgent_wait``, ``a_rd_normal_wait``, ``a_wr_urgent_wait`` and
``a_wr_normal_wait`` check the limit of 7, ``a_rd_oldest_first`` checks that
a normal grant with aged requests goes to the oldest of them, and
``a_scrub_first`` and ``a_scrub_wr_first`` check the scrub grants.

An urgent read line with k urgent lines granted ahead of it and room in the
read queue enters at most 2k + 2 cycles after it is offered. Of these, k
cycles go to those lines, up to k + 1 to normal lines that take their turns
and one to a scrub read. The budget of the 128-cycle urgent bound in the
Interface Specification, section 6.4, carries them. The 8 reserved read
entries still exclude normal lines and scrub reads, so urgent lines take
every entry of the reserve without a turn.

``opd_cmd_queue`` drives ``wq_ins_idx`` combinationally from its free vector.
It is the write-queue entry, and WDB word, that the write offered in the same
cycle will take. ``opd_wr_path`` writes the line there, ECC-encoded when all 64
strobes are set and as data with strobes otherwise.

4.4 Queues and scheduler
------------------------

The first pick stage lives in ``opd_cmd_queue`` and registers candidates per
queue, rank, bank group and class. ``opd_scheduler`` holds the second stage,
the read and write modes, the page policy and the command sources. The two
exchange ``opd_sched_cand_t`` (candidates with their entry index, address and
class) and ``opd_sched_ctl_t`` (the mode and the entries that the CAS of this
cycle takes). Both types are defined in the queue and scheduler section of
``opd_pkg``. The fields of ``opd_sched_ctl_t`` are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - Queue operation of the CAS (read, forward, RMW read, write or none)
   * - ``rq_idx``
     - 6
     - Read-queue entry of a read or forward
   * - ``wq_idx``
     - 6
     - Write-queue entry of a write or RMW read, source of a forward
   * - ``wr_hot``
     - 64
     - Write-queue entry of a write CAS, one-hot
   * - ``rmw_hot``
     - 64
     - Write-queue entry of an RMW read or WDB merge, one-hot
   * - ``src_hot``
     - 64
     - Write whose WDB word a WDB merge reads, one-hot
   * - ``rd_hot``
     - 32
     - Bank of a DRAM read CAS, replayed reads included, one-hot
   * - ``write_mode``
     - 1
     - Write mode, a register output

The write queue takes every per-entry update of a pick from the one-hot
fields: the CAS and RMW done flags, the replay window and WDB pins of a write,
the pin of a merge source, the chain release and the drop of a picked entry
from its candidate register. Each candidate of the second stage decodes its
own entry index from the candidate register while the pick runs, and the
select of the pick only gates that vector, so no encoded index has to be
decoded at the entries after the pick. The per-bank read window takes
``rd_hot``, which is the read field of ``pick_hot`` (section 4.1). The
encoded indices remain for the read queue, the testbench and the assertions,
which check in every cycle that the one-hot fields name exactly the entry and
bank of the encoded pick.

The mode register is held in four copies. ``write_q`` serves the mode
bookkeeping, and the CAS pick, the ACT and PRE picks (the row guards and the
miss keys) and the queues (``write_mode``) each read a copy of their own. Each copy
computes its next value from its own output, so synthesis cannot merge the
copies, and an assertion checks that all four agree. The 64 miss keys of the
write queue and the row guards of the 32 banks are thereby kept off the
flop that leads the CAS pick.

Each queue keeps the order of its entries in ``opd_age_matrix``, as one
register bit for each pair of entries. The order of the reverse pair is the
inverse of that bit. A new entry is written as the youngest. The write queue
keeps that insertion order, which is its age order as well, because the age of
a write counts from its entry into the queue. The read queue orders its
entries by the age of their burst (the cycles since its AR handshake), because
the lines of a long burst reach the queue over many cycles and a late line
must still go ahead of the lines of younger bursts. In the CAM cycle, while
the new read takes part in no pick, its pairs are rewritten so that it sits
ahead of every entry with a smaller age and behind the rest. Lines of one
burst keep their insertion order, and the compare runs from registers rather
than on the insertion path. A read that waits for an earlier-written read of
its line passes its age to that read when the waited-for read is younger. Both
are moved in the same cycle, and the order between them is kept, so no younger
work can pass the read that the older one waits for. The age is passed one
step per CAM cycle, so in a chain of three or more reads of one line the first
read takes only the age of the second. The order among entries of the same
rank and bank group is the stored order masked by a compare of the two groups,
which is valid because the group of an entry does not change while it is live.
The compare starts from registers and settles well before the candidates of a
pick.
``opd_age_pick`` first finds the highest key present in each group and then
takes the oldest entry of that key, so every pick is a single AND-OR across
the queue.

The mode decision is one combinational step on the registered summary of
the first stage (``rd_any``, ``wr_any`` and the highest class of each
direction). ``rd_any`` covers demand, scrub and RMW reads that can issue, so
read mode is left as soon as none can, and the write queue drains below the
low watermark whenever no read waits. The watermark comparisons and the
``SCHED.drain_min`` and ``drain_max`` limits are registered a cycle ahead on
the next counter values. A mode in which its own direction has issued no CAS
for 64 cycles gives way to the other direction. The full entry and exit
rules are given in section 6.1 of the Oropendola-DMC Interface
Specification.

Each queue reports, for every bank, whether it holds a hit that can issue its
CAS and the highest class among those hits (``hit_rd_prio`` for the read
queue and the RMW reads, ``hit_wr_prio`` for the writes). Both are
registered. A hit takes one CAS slot, while a miss in its bank needs a PRE,
an ACT and ``tRCD``, so an open row is kept for its hits. A miss of class c
may close the row of its bank only while the bank holds no hit of the
miss's own direction of class c or above, and no hit of the other direction
that either belongs to the direction of the current mode or is of a class
above c. A miss of the direction not in use therefore never closes a row
that the mode can use, and a miss of the current mode waits for the hits
of its own class in its direction, which go first, but not for those of a
lower class. The scheduler forms the guards of every class and bank from
the registered summaries and the mode copy ``write_miss_q``, and each miss
candidate only indexes them by its class and by its bank within its own
group.

Rows are opened and closed for work that the mode can use. Each queue also
reports, for every bank, whether it holds a miss that its miss pick can take
and the highest class among those misses (``miss_rd_prio`` for the read queue
and the RMW reads, ``miss_wr_prio`` for the writes). The command queue
registers them once more after merging the RMW reads, which keeps the merge
off the paths of both picks, so they are two cycles old. A miss of class c of the direction not in use opens no row in a
bank where a miss of the current mode of class c or above waits, because
that miss would close the row again before its CAS. For the same reason it
opens no row in a bank that holds queued urgent work, unless it is of the
urgent class itself. When the read and write miss candidates of one bank
group name the same bank, the candidate of the direction not in use leaves
the bank to the other while the other's class is at least its own, which
covers a read written in the previous cycle that the summaries do not yet
count. During a write slot the read candidate never takes that bank. A miss
closes a row only when these rules would let it open its own, so no row is
closed for a miss that cannot follow with its ACT. Readiness and the hold of
normal ACTs behind an urgent read's ACT do not count for the PRE.

A write slot is entered only when an aged write can go ahead in write mode:
an aged write CAS candidate, or an aged write miss whose bank holds no read
hit of a higher class. Such read hits issue in read mode without waiting, so
they delay the slot by their own CAS only. Without the check a slot entered
for a write whose row a read had just taken would pass without a write CAS,
because the other writes are held while an urgent read is prepared. The
readiness is registered, a cycle late, so that the mode decision, which
feeds the CAS pick, gets no deeper.

A read written into the read queue counts in ``rd_any`` and in the read
level from its insertion cycle on, the cycle of its CAM included, unless it
is picked in that cycle. An urgent read thus holds read mode from the next
bundle without a one-cycle gap in which a write could be picked ahead of its
RD.

A queued urgent entry claims its bank, which keeps the normal CAS commands of
that bank out of its way. An urgent write chained behind an older write
of its line (``waw_q``) makes no claim, because it cannot issue before that
write. With the claim, the normal row hits of the bank would be stopped while
they still guard the open row against the PRE that the older write needs, and
the chain would stall until the older write aged.

Aged urgent reads outrank aged writes, so a steady urgent stream could keep
write mode out indefinitely. The scheduler counts the cycles in read mode
during which an aged write is queued, and after 64 of them it enters write
mode for a write slot. Urgent reads cannot end the slot. It ends after 32
cycles, after ``SCHED.drain_min`` write CAS, or when no aged write is left,
and the count then starts again from zero, so two slots are at least 64
cycles apart.

Equal levels of the two directions alternate after ``SCHED.drain_min`` CAS
only at the aged level. At the urgent and aged urgent levels the reads take
the channel at once, and urgent writes wait for their age and the write
slot. With alternation at those levels too, urgent writes to different rows
of one bank, which issue about 23 cycles apart, could keep aged urgent reads
in write mode until eight of them had issued.

A queued urgent read raises the read level, so a write drain stops while
that read still waits for its PRE, ACT and tRCD. Under the ``urgent_bound``
load the data bus is then 17.4% to 19.1% busy, against 42.6% to 43.8% with
the writes alone. Two forms of a just-in-time preemption were built, in which
the drain goes on in other banks until one more write would delay the urgent
read's first RD. The first kept an urgent read out of the mode decision until
its ACT was picked, and reached 23.0% to 23.5% on six seeds, but with it the
full design missed 400 MHz by 72.2 ps in ``make synth``. The second held each
normal write against a registered lead per rank and bank group. Its first
form reached 20.8% to 21.6%, and its final form lengthened the worst path of
``opd_scheduler`` synthesized alone from 1,613.3 ps to 2,204.1 ps. Neither is
in the design. Counted from the DFI traces of that load, the urgent RDs take
13% of the cycles, and writes in the room between them would bring the
occupancy to about 29% to 36%.

A partial write whose line has an older unissued write holding a full line
does not wait for that write to reach the devices. Its RMW candidate carries
the older entry in ``widx``, and the scheduler issues it as a ``CasFwd`` with
``tag.dst == DstMerge``, which reads the older write's WDB word through the
forward path and sends no DRAM command. The merge then proceeds as for an RMW
read. The older entry is pinned until its word has been read, and the two
writes still reach the devices in insertion order.

4.5 Timing checker
------------------

``opd_bank_timing`` takes ``pick`` and publishes ``ready`` (``opd_ready_t``)
and ``rows`` (``opd_rows_t``) as registers. Its counters take their bank and
rank strobes from ``pick_hot``, which holds one bit per bank for ACT, read
CAS, write CAS and PRE, one bit per rank for ACT, read CAS and write CAS, and
one bit per rank for each rank command. A forward sets no bit. From ``pick``
the checker reads only the row of an ACT and the auto-precharge bit, and an
assertion checks that ``pick_hot`` is the decode of ``pick`` in every cycle.

The scheduler builds ``pick_hot`` beside ``pick``. The bank and rank of every
candidate are decoded from the candidate registers before the final select,
and the select then ORs the decoded bits of the picked candidate. The rank
commands of the maintenance slot come from the initialization command, the
maintenance requests and their grants, which start at registers, and never
wait for the PRE pick, which sets only a bank bit. During a recovery the
scheduler decodes ``replay_bundle_o``. A bit of ``ready`` that is set in
cycle N+1 means the command may issue in cycle N+1, counting every command in
``pick`` up to cycle N. ``rd`` and ``wr`` include the bank, bank-group, rank and
channel rules, the open row of the bank and the data-bus turnarounds. ``rows``
is the open-row table after every ACT, PRE, PREA, REF and auto-precharge up to
cycle N.

4.6 Data paths
--------------

``opd_rd_path`` returns at most one line per cycle, from registers
(``opd_rret_t``). A line with ``tag.dst == DstPort`` appears on
``port_rret[tag.port]`` only, and the port writes it into ROB slot
``tag.slot``. On ``port_rret`` the fields ``tag.dst`` and ``tag.port`` are
constant, and ``tag.widx``, ``tag.writeback``, ``daddr`` and ``ce`` are zero.
Every other kept line appears on ``rret``, which ``opd_wr_path`` and
``opd_scrub`` share. ``opd_wr_path`` takes lines with ``tag.dst == DstMerge``
into its merge FIFO, whether they come from the devices or from a WDB word.
``tag.writeback`` is set only on the old-data read of a scrub writeback
(section 5.6). A ``CasFwd`` reads WDB
word ``source`` and a ``CasWr`` reads ``tag.widx``.
The per-code-word ``ue`` bits mark uncorrectable words; an AXI beat is
poisoned when either of its four code words is.

``opd_wr_path`` reports ``merge_done`` when a merged line has been written
back to its WDB word, so the write-queue entry becomes a full line, and
``merge_pop`` when a merge FIFO entry is freed, which returns one RMW credit
to the scheduler. ``wdb_read_done`` marks the cycle in which the WDB word of a
write CAS or forward has been read, after which that use no longer pins the
word. ``wdb_stall`` is raised one cycle ahead of a merge writeback, and the
arbiter grants no write in that cycle.

4.7 Command sources
-------------------

``opd_init_seq`` owns the whole bus while ``init_busy`` is high and places one
command per cycle in ``init_cmd``, which the scheduler copies into the
maintenance slot without checks. Each later maintenance source raises
``mnt_hold`` for the ranks it needs, offers ``mnt_req`` no earlier than the
next cycle and sees ``mnt_gnt`` in the cycle its command is picked. The
scheduler registers the hold, and it issues no new ACT or CAS to a rank from
the cycle after the hold rises to the cycle after it falls. A request is
therefore always covered by the registered hold of its rank, and the
scheduler does not decode the rank of a request to block it. A source may
drop its hold at any time, but it must never offer a command in the first
cycle of a hold. ``opd_maint`` drives ``mnt_req`` from a register, loaded
with the command its ranks offered in the cycle before and cleared in the
cycle after a grant, so a granted command is never offered twice. The rank
of a registered request keeps its hold up and stays in the state that made
the offer until the request is granted or replaced (section 5.5).
``quiesce_req`` stops every queue command, and
``quiesce_ack`` is raised once every issued CAS has finished its data
transfer. ``upd_hold`` stops the maintenance grants, the queue and page
timer PRE and the queue ACT and CAS, so only ``init_cmd`` and the bundle of
a recovery in progress pass it. ``cmd_quiet`` is high while the issue
register holds no command, so no command is on its way to the DFI.
``data_idle`` is ``quiesce_ack`` without the request term, and
``STATUS.quiesced`` is ``data_idle`` with both queues empty.

A controller or PHY update runs in three phases in ``opd_init_seq``. In the
flush phase ``ref_flush`` makes every awake rank issue its owed refreshes
as if it were quiet, while the queues keep issuing to the other ranks. Once
``ref_clear`` shows no owed refresh on an awake rank, ``upd_hold`` and
``quiesce_req`` rise together. The handshake (``dfi_ctrlupd_req_o`` or
``dfi_phyupd_ack_o``) rises once ``quiesce_ack`` and ``rd_idle`` are high
and ``cmd_quiet`` has been high under the hold for more than
``ALERT.window`` cycles. The issue register and the DFI output register are
then empty, and no command of the window can still raise an alert and start
a recovery. The hold falls with the handshake. A PHY request that falls
during the flush or the drain ends the update without an acknowledge.
Because the hold also stops power-down and self-refresh entry and exit, CKE
does not change during the handshake. A rank in power-down or self-refresh
stays there, and one whose exit or entry is offered waits for the end of
the update.

A channel-wide MRS holds every configured rank and raises ``quiesce_req``
from its own state, after any controller or PHY update has finished, and no
update starts until it ends. Unlike an update it keeps the maintenance
grants, so refreshes go on between its steps. It
leaves the drain once ``quiesce_ack`` and ``rd_idle`` (no line in the read
path) are high and ``quiesce_ack`` has stayed high for more than
``ALERT.window`` cycles since its last command, so no command issued under
the old settings can still be replayed. ``mrs_record`` then writes the opcode
into its ``MRk`` register, the ranks are written one after the other, and the
same drain condition is met again before ``mrs_switch`` copies ``CHAN_FEAT``
and ``CHAN_PHY`` into the live registers. Eight cycles let the derived
latencies settle before the ranks are released. Because the live registers
are the only settings source, the data paths, the command encoder and the
timing checker change together.

4.8 Configuration
-----------------

``opd_regs`` drives ``opd_cfg_t`` straight from its register words, and every
unit that reads it (``opd_init_seq``, ``opd_maint``, ``opd_scrub``, each
``opd_axi_port``, ``opd_port_arb``, ``opd_cmd_queue``, ``opd_scheduler``,
``opd_bank_timing``, ``opd_dfi_cmd``, ``opd_alert_replay``, ``opd_wr_path``
and ``opd_rd_path``) loads it into a register of its own, ``cfg_q``, at the
top of the unit. Submodules take the copy of their unit. Synthesis keeps only
the bits that the unit reads. The copy is reset to ``CfgReset`` of
``opd_regs_pkg``, the decode of the reset words, so it equals the source from
the first cycle after reset. No path therefore runs from a register word into
the pick, insertion or timing logic of another unit. The cost is one cycle
between a register write and its effect, which section 7.1 of the
Oropendola-DMC Interface Specification states per register. The locked
fields change only before initialization, and the fields that a channel-wide
MRS switches settle within the eight cycles before its ranks are released.
The proof of the timing checker and its unit testbench pick no command in the
first two cycles after reset, in which the copy and the converted gaps of
``opd_timing_conv`` settle, and the proof checks that the copy equals the
configuration from then on (k-induction at depth 4, ``make formal``).

5. Maintenance and patrol scrub
===============================

``opd_maint`` is maintenance source 0 of the scheduler. It holds one small
state machine per rank (``opd_maint_rank``) with its refresh and ZQ timers
(``opd_refresh``). The ranks share the single maintenance request, and a
pointer that turns every cycle offers each rank's command in turn, so a rank
whose command waits on its timing delays the other rank by one cycle at most.
The picked command is registered before it reaches the scheduler, which adds
one cycle between the offer and the grant of every maintenance command, and
one more between two commands of a sequence, because the request is cleared
in the cycle after each grant.
``opd_scrub`` is a separate unit that reads lines through the scrub port of
``opd_port_arb`` and writes corrected lines back through its scrub write port.

Every maintenance sequence of a rank starts by raising ``mnt_hold`` for it
and, one cycle later, offering PREA, which is legal with the banks already
closed. The commands that follow (REF, ZQCS, PDE, SRE) are issued with every
bank of the rank closed, so power-down is always precharge power-down. The
hold is released after the last command of the sequence has been granted,
and the timing checker covers tRFC, tZQCS, tXP and tXS from there.

A forced refresh, and a ZQCS slot taken while urgent work is queued
(section 5.2), hold a rank whatever it has queued, so a row opened just
before the hold would be closed by the PREA without a CAS. ``opd_maint``
therefore raises ``act_fence`` for the rank from ``TIM0.rcd`` / 4 + 4 cycles
before the interval tick that brings its debt to the postpone limit, or
before its ZQ timer reaches ``ZQ.interval`` while urgent work is queued.
The fence stays up until the REF or ZQCS is granted. The scheduler
registers it and opens no row in the rank while it is up, but CAS and PRE
go on until the hold. A refresh forced by a lost REF (section 5.1) comes
without a fence.

5.1 Refresh
-----------

Refresh is all-bank, per rank, and runs while ``REF.enable`` is set and
``STATUS.init_done`` is high. A counter per rank adds one unit of debt per
refresh interval, and each REF removes one. The interval and the limits
depend on ``REF.mode`` as the table below shows. Mode 3 runs as 1x, matching
the tRFC that the timing checker applies to it.

.. list-table::
   :header-rows: 1

   * - Mode
     - Interval in controller cycles
     - tRFC field
     - Postpone limit
     - Pull-in limit
   * - 1x
     - ``TIM5.refi / 4``
     - ``rfc1``
     - 8
     - 8
   * - 2x
     - ``TIM5.refi / 8``
     - ``rfc2``
     - 16
     - 14
   * - 4x
     - ``TIM5.refi / 16``
     - ``rfc4``
     - 32
     - 28

The divisions truncate, so a ``TIM5.refi`` that is not a multiple of 4, 8 or
16 in 1x, 2x or 4x mode gives an interval slightly shorter than the mode
requires. At the reset value of 12,480 nCK the divisions are exact. Counting
starts when refresh is enabled after initialization. Rank 0 gets its first
unit of debt one interval later and rank 1 half an interval later, so the two
ranks are rarely held at the same time.

While ``REF.enable`` is clear the debt stays at zero and no refresh is pulled
in either. ``REF`` is locked from the write of ``CTRL.init_start`` on, so the
enable, the mode and the pull-in setting hold from initialization to reset.

A rank with debt is refreshed when it is quiet, which means that no queued
request targets it, no urgent request is queued and the run-time MRS source
does not hold it. While it is busy the refresh is postponed. When the debt
reaches the postpone limit the refresh is forced. The rank is then held,
precharged and refreshed regardless of queued or urgent work, and each forced
REF brings the debt below the limit again, so the debt exceeds the limit
only in the overrun described below. The idle time of a rank counts the
cycles since a request for it was last queued. Urgent work and an MRS hold
do not restart it and are checked only in the cycle of each decision. When
``REF.pull_in`` is set, a quiet rank with an idle time of 8 cycles or more is
refreshed ahead, until the debt reaches the spare count minus the pull-in
limit (below), which is minus the pull-in limit while the spare count is
zero. The delay of 8 cycles keeps a short gap in a stream from closing its
rows.

Each REF pulled in ahead of SRE delays the entry by its tRFC, so with
``PWR2.sr_en`` set a rank pulls in only credit that is used before its
self-refresh entry is due. A REF that would take the debt to -k is offered
only while ``PWR.sr_idle`` minus the idle time of the rank exceeds the cycles
to the k-th interval tick from now, which are the cycles to the next tick
plus k - 1 intervals. The sequencer takes this comparison from a register
one cycle old, which can only withhold a pull-in. A REF that leaves the debt
at zero or above is not limited, nor is an owed or forced REF or one that
self-refresh entry requires (section 5.4).

A non-forced sequence ends as soon as the rank stops being quiet. A request
that arrives during a refresh sequence therefore waits for at most the tRFC
of the REF already issued. While ``ref_flush_i`` is high an owed refresh is
issued whether or not the rank is quiet (section 4.7).

Alerts make the device's own count uncertain. A REF lost to an alert may or
may not have been executed, and recovery does not replay it. It counts as
not executed toward the postpone limit, so the debt owes it again, and as
executed toward the pull-in limit, so a spare count per rank bounds how far
ahead of the debt the device can be. With S the refreshes that the device
has counted minus the intervals it has seen, every device that agrees with
the commands sent satisfies -debt <= S <= spare - debt. The spare count
grows on the events in the table below and never exceeds 2L - 1, where L is
the postpone limit, because an event that would take it further is a
refresh overrun (below). Only reset sets it to zero, and self-refresh leaves
it as it is.

.. list-table::
   :header-rows: 1

   * - Event
     - Debt
     - Spare count
   * - REF lost to an alert (granted within ``ALERT.window`` + 1 cycles
       before a lost mark)
     - plus one, the REF is owed again
     - plus one, because the device may have executed it
   * - Extra REF after SRX or after a recovery
     - unchanged
     - plus one, because a device that does not owe it counts it as pulled in
   * - Extra REF lost to an alert
     - unchanged, the extra is offered again
     - unchanged, the grant already counted it
   * - SRE lost to an alert
     - unchanged, the interval counter never stopped
     - plus one for each interval that the lag of the lost SREs reaches
       into (below)

The limits act on both bounds. A refresh is forced at the postpone limit, so
no device is ever more than L behind. A REF, regular or extra, is issued
only while the debt is above the spare count minus L, and a pull-in only
while it is above the spare count minus the pull-in limit, so no device gets
more than L ahead. A lost REF raises the debt and the spare count together,
so it never reduces the room that is left, and an alert can neither
replay a REF nor put a second copy of one on the device. A lost extra waits
for an interval tick when the debt leaves it no room.

A device that executed a lost SRE stopped its interval count from the SRE
to the recovery SRX, so it sees every later tick late by that time, and the
lags of several lost SREs add up. The window of a lost SRE is the cycles
from its grant until the rank leaves ``RankLost``. At each lost SRE these
cycles are counted on from the lag left by the earlier ones, modulo the
interval. Each interval that the sum reaches into adds one to the spare
count at the recovery, and a part interval counts as a whole one, because
between a tick of the controller and the later tick of such a device the
device is one REF further ahead than the whole intervals of the sum allow.
The first lost SRE after reset therefore adds one, and a later one adds one
when its window takes the sum into a new interval. The remainder is kept
until reset, and a settled self-refresh leaves it as it is. Ticks counted
inside each window alone would miss windows that held no tick but add up to
more than an interval. The count of one window stops at 2L, which takes any
spare count past 2L - 1, so a recovery that long ends in the overrun rather
than in a count that stopped short.

Room allows a REF but does not demand one. A refresh is owed, and ends a
quiet rank's other sequences (sections 5.4 and 5.5), when the debt is above
the owed floor. That floor is the highest of zero, the spare count minus L
and the SRE floor of section 5.4, limited to L - 1. While self-refresh is
withheld the SRE floor is replaced by P - 1. The debt can therefore rest at
the SRE floor with the rank quiet, and SRE is granted there.

The postpone bound assumes that a forced REF reaches the device at least
once per interval. Each lost attempt leaves the debt at L, and recovery
resumes issue 72 to 124 cycles after the alert (section 6.3.5), so a run of
alerts can hit every attempt for a whole interval (about 8 alerts in 4x mode
and 30 in 1x mode). Each recovery of such a run completes, so
``ALERT.retry`` does not count them. The tick at the end of that interval
would take the debt to L + 1, and ``opd_refresh`` flags it as a refresh
overrun. A REF granted at L and marked lost after the next tick is an
overrun as well, in the cycle of its lost mark. The debt then holds at
L + 1. ``opd_maint`` passes the overrun on to ``opd_alert_replay``, which
takes the fatal stop of section 6.3.4 three cycles after the cycle of the
overrun, so the controller issues nothing more until reset.

A REF of uncertain execution could only be settled by reading the refresh
count of the device, which DDR4 does not offer. Self-refresh does not
settle it either, because the device keeps both of its counts through it
(section 5.4). Uncertain REF therefore accumulate in the spare count for the
life of a reset. At a spare count of
2L - 1 the room of a regular REF has shrunk to the forced refresh at the
postpone limit. A further uncertain REF leaves no REF schedule that keeps
every device within both limits, so it is a refresh overrun as well, with
the fatal stop. It is flagged in the cycle of the lost mark of a REF, of
the grant of an extra, or in which a rank with a lost SRE leaves
``RankLost``. The worst cases are listed in the table below, with P the
pull-in limit.

.. list-table::
   :header-rows: 1

   * - Case
     - Worst case
   * - Refreshes postponed on the device
     - L. A forced REF kept from the device for a whole interval is an
       overrun, with the fatal stop
   * - Refreshes pulled in on the device
     - L. An uncertain REF that takes the spare count past 2L - 1 is an
       overrun, with the fatal stop
   * - Uncertain REF per reset
     - 2L - 1, which is 15 in 1x mode, 31 in 2x mode and 63 in 4x mode.
       Each REF lost to an alert spends one. Each extra REF after an SRX
       spends one, which makes two in 2x mode and four in 4x mode at each
       SRX while the count is in doubt, and the replacement of a lost extra
       spends one more. Lost SREs spend one for each interval that the sum
       of their windows reaches into, which is one for the first lost SRE
       after reset
   * - Self-refresh withheld
     - While the SRE floor of section 5.4 is at L - 1 or above, which takes
       a spare count of 2L - 1, or of L + P - 1 while the REF count is in
       doubt. That is 15 in 1x mode, 31 or 29 in 2x mode and 63 or 59 in 4x
       mode (for example one lost REF followed by 14 SREs lost in a row in
       2x mode, with lags that add up to one interval or less). The rank
       then stays awake and refreshed within both limits until reset, or
       until an uncertain REF takes its spare count past 2L - 1, which is an
       overrun

5.2 ZQ calibration
------------------

A ZQ timer per rank counts controller cycles while ``ZQ.enable`` is set and is
cleared by each ZQCS to the rank. ZQCS is due once the timer reaches
``ZQ.interval``. A due ZQCS is
issued in the same hold right after a REF of the rank, or alone on a quiet
rank (hold, PREA, ZQCS). Urgent work keeps a rank from being quiet and can
postpone its refresh for the whole postpone limit of intervals. While an
urgent request is queued, a due ZQCS therefore takes a hold of its own (hold,
PREA, ZQCS) without waiting for a refresh. The slot costs the wait for PREA,
tRP and tZQCS. The ZQ timer stops at twice the interval. An interval of zero
issues no ZQCS.

5.3 Power-down
--------------

A rank enters power-down when ``PWR2.pd_en`` is set and the rank is quiet
with an idle time (section 5.1) of at least ``PWR.pd_idle`` cycles. It is
held and precharged, and PDE follows. ``STATUS.rank_sleep`` is set from the
PDE grant to the PDX grant, and the hold stays up throughout. The rank leaves
power-down with PDX when any of the following occurs:

* a request for the rank is queued,
* the run-time MRS source holds the rank,
* ``PWR2.pd_en`` is cleared,
* the rank owes a refresh,
* an extra REF owed after SRX finds room (section 5.4), or
* self-refresh entry becomes due.

After a PDX for a refresh the rank is refreshed and enters power-down again
while it stays quiet. With ``REF.pull_in`` set, the rank pulls in its full
credit before PDE and therefore wakes once per pull-in limit plus one
intervals. With ``PWR2.sr_en`` also set, it pulls in only the credit that is
used before its self-refresh entry is due (section 5.1).

5.4 Self-refresh and DFI low power
----------------------------------

A rank enters self-refresh when ``PWR2.sr_en`` is set and the rank is quiet
with an idle time (section 5.1) of at least ``PWR.sr_idle`` cycles. It is
held and precharged, every owed refresh is issued, and SRE follows. SRE is
offered only while no refresh is owed, and not in the cycle of an interval
tick, because the registered offer could then be granted with the debt of
that tick. A tick that makes a refresh owed turns the sequence back to REF.
A tick in the cycle of the grant is carried through self-refresh and owed
after SRX (below). No pull-in is done before SRE, except for the REF that
make the count whole and the REF that the device needs after SRX (below). A
refresh or power-down sequence that is still running when self-refresh entry
becomes due ends after its owed refreshes and ZQCS, and the self-refresh
sequence starts from ``RankAwake``. Pull-ins of an idle rank before the
sequence starts are limited to credit that interval ticks use up before the
entry is due (section 5.1), so only the REF that the entry itself requires
delay it by their tRFC. While the rank is in self-refresh its interval
counter is stopped and its debt is kept, whatever its sign.

The device keeps both its postponed and its pulled-in refreshes through
self-refresh, and its interval count stops at SRE and resumes at SRX (JEDEC
DDR4 SDRAM standard, section Refresh Command). The stored copies of that
standard read for this design end before the paragraph of that section on
self-refresh, so the statement is taken from the standard as recalled, and
it agrees with the section of the same name in the DDR3 SDRAM standard. The
controller therefore carries its debt of either sign through self-refresh.
The sections Fine Granularity Refresh Mode and Self-Refresh Operation of the
DDR4 standard give the extra REF after SRX and the REF required between SRX
and the next SRE. The device model of the testbench keeps both counts as
well, and ``+SR_FORGETS_CREDIT`` makes it forget pulled-in refreshes at SRX
(Oropendola-DMC Verification, section 12.3).

Once the SRE has settled, the interval counter and the debt return to their
values at the SRE grant, so the controller does not count the ticks of the
alert window that the device did not see, and counting resumes from there in
the cycle after the SRX grant. The values are those of the grant cycle, with
a tick of that cycle included. SRE and SRX both reach the DFI two cycles
after their grants, so the count of the controller stands still for as many
cycles as that of the device. SRE is offered at a debt of L - 2 at most,
because the owed floor stays below L - 1 while self-refresh is not withheld,
so the carried debt is L - 1 at most. A negative debt is carried as it is
and used by the ticks after SRX. The ZQ timer keeps running. A request for
the rank, a hold by the run-time MRS source, or clearing ``PWR2.sr_en``
brings the rank out with SRX. A rank in power-down whose self-refresh entry
becomes due leaves power-down with PDX first.

Each rank sequencer counts its REF grants modulo four and clears the count at
its SRX grant. SRE is issued only when the count is even in 2x mode or a
multiple of four in 4x mode, and only after at least one REF since the last
SRX, which the device requires (JEDEC DDR4 SDRAM standard, section
Self-Refresh Operation), and a lost REF does not count as that REF. The
flag of a REF since SRX is set at reset, so the first SRE after
initialization needs none. A rank that would enter self-refresh without them
first takes the REF it lacks, up to two REF2x or four REF4x after a short
wake, as pulled-in refreshes while the debt is above the pull-in floor, and
otherwise waits for the ticks that bring the debt above it. After an SRE at
the spare count minus L that takes up to L - P + 2 ticks in 2x mode and
L - P + 4 in 4x mode, and one tick otherwise. These REF are issued whatever
``REF.pull_in``, which limits only the pull-in of section 5.1. The device
then owes no extra REF after SRX, whether it executed the SRE or not. While
``REF.enable`` is clear neither the count nor the REF since SRX is required,
so every SRE after the first SRX goes out without a REF before it, which
the device forbids.

A REF granted within ``ALERT.window`` + 1 cycles before a lost mark is not
replayed and may or may not have reached the device, so the count is then
uncertain. Such a mark sets a doubt flag that only the SRX grant of a
settled self-refresh clears. A granted MRS to MR3 restarts the REF count of
its rank, as the device restarts its own count there, so the two counts stay
equal and no doubt arises. The grant is decoded from the run-time MRS source
and reaches the rank through a register while that source still holds the
rank for tMOD, so no REF of the rank is granted between the MRS and the
restart. A replayed MRS to MR3 restarts the device count once more, and any
REF of the rank granted between the MRS and its replay is lost to the same
mark and sets the doubt flag. While the flag is set, SRE is not held for the
count, and each SRX loads two extra REF in 2x mode or four in 4x mode
whatever the count. Loading the extras never changes the count modulo the
mode. They are offered from ``RankExit`` ahead of any other command of the
rank sequencer, they do not reduce the debt, and each adds one to the spare
count. Only the run-time MRS source, which the scheduler serves first, can
place its PREA and MRS before or between them. An extra is issued only while
the debt leaves room for a regular REF, which is while the debt is above the
spare count minus L (section 5.1), not the pull-in floor. A lost extra is owed
again and, when there is no room, waits for an interval tick with the rank
released, and the rank may enter power-down meanwhile (section 5.3). SRE is
not offered while an extra is owed.

A lost extra sets the doubt flag like any lost REF. The sequencer counts the
lost grant and the grant that replaces it, and the device counts both or only
the second, so the two counts differ by one at most. The doubt flag stops
SRE from waiting for a whole count and loads the extras at the next SRX. The spare count took
one at the lost grant and takes one more at the replacing grant. That covers
a device that owed no extras and executed both as pulled-in refreshes, and a
device that owed them takes an executed lost extra as one of them and the
replacement as one regular REF. The debt does not change in either case.
Every REF needs the room that an owed extra lacks, so no other REF of the
rank is granted before it, and each interval tick gives room for one extra.
After the SRX of a settled self-refresh the debt leaves room for all the
extras, so with k of them lost the extras need at most k ticks after the
SRX, beside the time of the recoveries. After the recovery of a lost SRE
each unit that its lag added to the spare count beyond the ticks of its
window takes one tick more.

The rank counts as in self-refresh only once its SRE can no longer be lost to
an alert. A counter is loaded with ``ALERT.window`` + 1 at the SRE grant, and
until it reaches zero the rank is neither asleep nor self-refreshing toward
the refresh counters, the scrubber, ``STATUS.rank_sleep`` and the DFI
low-power request. SRX waits for the count as well. A lost mark that arrives
while the count is non-zero moves the rank to ``RankLost``. Recovery then
wakes the rank with SRX and does not send the SRE again (section 6.3.1). The
refresh counters never stopped, so the rank owes what came due meanwhile, and
the sequencer continues from ``RankClosed`` once ``replay_busy`` falls.

Whether the device executed the lost SRE is not known. One that did keeps
its postponed and pulled-in refreshes, but its interval count stood still
from the SRE to the recovery SRX, and it restarts its REF count there. One
that did not has counted those intervals, and takes the recovery SRX as a
power-down exit. In the cycle the rank leaves ``RankLost`` the debt is left
as it is, the spare count grows by the intervals of the lag (section 5.1),
and the REF count and the flag of a REF since SRX are cleared. The doubt
flag is kept, so extras follow the recovery only when a lost REF has left
the count uncertain. With a whole count at
the SRE, both devices agree with the cleared count. A device that executed
the SRE takes the recovery SRX as a self-refresh exit and needs a REF before
its next SRE, and the sequencer cannot tell it from one that did not, so the
flag must be cleared. The next SRE then waits for one REF, pulled in or at
the next tick as after any SRX.

SRE waits until the debt is at least its floor, the spare count minus L, or
minus P while the doubt flag is set. Without doubt the floor is the bound
below which no REF is issued (section 5.1). With the count in doubt the SRX
loads the extras, and the lower floor leaves room for all of them at the
debt of the SRE. A floor above zero is met with debt, which the REF of the
schedule wait for, and the rank then enters self-refresh with that debt
carried. Each SRE lost with the count in doubt raises the spare count by the
extras of its recovery, and with it the floor. SRE is withheld while the
floor is at L - 1 or above. Below it, a lost SRE whose window is shorter
than an interval adds one at most, and with the extras of its recovery it
leaves the spare count at 2L - 1 at most. Only a recovery longer than an
interval can therefore make the loss of an SRE an overrun. Without doubt a
lost SRE adds only the intervals of its lag, which spend the budget of
uncertain REF (section 5.1) like any other.

``dfi_lp_ctrl_req_o`` is raised two cycles after every configured rank counts
as in self-refresh, which is ``ALERT.window`` + 4 cycles after the last SRE
grant at the earliest, with ``dfi_lp_ctrl_wakeup_o`` fixed at 4 (256 DFI clock
cycles). It is dropped in the cycle after a rank starts to leave, and SRX is
offered only once the request, ``dfi_lp_ctrl_ack_i`` and its registered copy
are low, so they are still low when the SRX is granted a cycle later. A PHY that never acknowledges does not delay SRX beyond that.

5.5 Rank sequencer
------------------

Each rank has the states listed in the table below. A sequence leaves
``RankAwake`` through ``RankHold``, which raises the hold for one cycle
without a command, so the scheduler has registered the hold before PREA is
offered. The hold, PREA, REF, ZQCS, PDE and SRE are withdrawn without a grant
when the reason for the sequence is gone, except for a forced refresh. The
extra REF after SRX, PDX and SRX are offered until granted, an extra once
the debt leaves room for it. Because
``opd_maint`` registers the request, a state offers its command only in a
cycle in which it would stay in that state without a grant, and it offers
nothing in the cycle it moves on. The grant of a registered request therefore
always finds the rank in the state that made the offer, with its hold still
up, and the rank acts on it as before.

.. list-table::
   :header-rows: 1

   * - State
     - Command offered
     - Hold
     - Sleep
   * - ``RankAwake``
     - none
     - no
     - no
   * - ``RankHold``
     - none
     - yes
     - no
   * - ``RankPrea``
     - PREA
     - yes
     - no
   * - ``RankClosed``
     - none, chooses the next step with the debt after the last grant
     - yes
     - no
   * - ``RankRef``
     - REF
     - yes
     - no
   * - ``RankZq``
     - ZQCS
     - yes
     - no
   * - ``RankPde``
     - PDE
     - yes
     - no
   * - ``RankDown``
     - none
     - yes
     - yes
   * - ``RankPdx``
     - PDX
     - yes
     - yes
   * - ``RankSre``
     - SRE
     - yes
     - no
   * - ``RankSelf``
     - none
     - yes
     - yes, once the SRE is past the window
   * - ``RankSrx``
     - SRX, once the DFI low-power request and acknowledge are low
     - yes
     - yes
   * - ``RankExit``
     - REF owed from self-refresh exit, outside the debt
     - yes
     - no
   * - ``RankLost``
     - none, the SRE was lost and recovery wakes the rank
     - yes
     - no

With every bank closed, the next step is chosen in this order: an extra REF
with room for it, a forced or owed refresh, a due ZQCS, for a
self-refresh sequence a REF that makes the count whole and then SRE, for
other sequences release once self-refresh entry is due and otherwise a
pull-in refresh, PDE for a power-down sequence, and otherwise release.
SRE is withdrawn in any cycle in which the rank owes a
refresh, self-refresh is withheld, the debt is below the floor of section
5.4, an interval tick lands,
or the last REF of the rank is less than ``ALERT.window`` + 1 cycles old, so
one alert never loses both. A REF, extra or not, is withdrawn in the cycle in
which a lost mark hits the last REF of the rank, because the spare count
rises only in the next cycle, when the offer could be granted.

5.6 Patrol scrubber
-------------------

The scrubber runs while ``SCRUB.enable`` is set and ``STATUS.init_done`` is
high. A free-running timer marks a scrub due every ``SCRUB.interval`` cycles.
A due scrub is never skipped for urgent work. It is issued as one read of the current line address through the scrub
port, and the arbiter queues it with class ``ClsScrub``. At most one scrub
read is outstanding, so the line of a return with ``tag.dst == DstScrub`` is
always the line last read.

The walk starts at ``SCRUB_START`` each time the scrubber is enabled and steps
by one line after each read. A line above ``SCRUB_END`` or beyond the
configured capacity of ``2^(11 + two_ranks + 15 + row_sel)`` lines (row select
3 counts as 2) is replaced by ``SCRUB_START`` in the next cycle, so the walk
wraps there and also follows a change of the range registers. A range whose
start lies beyond the capacity or above its end issues no reads. A due scrub
whose line maps to a rank in self-refresh waits until the rank has left it,
and the walk does not advance meanwhile. A read already offered to the arbiter
is not withdrawn, and if it is queued for a rank that has just entered
self-refresh it wakes the rank like any other request.

The returned line decides the next step as the table below shows.

.. list-table::
   :header-rows: 1

   * - Returned code words
     - Action
   * - No error
     - None
   * - One or more correctable, none uncorrectable
     - Zero-strobe write of the line through the scrub write port. Its
       read-modify-write rewrites the corrected line, ordered against every
       AXI write to the line. The write-queue entry keeps the class, and the
       scheduler sets ``tag.writeback`` on its old-data read, which then
       raises no correctable event, also when it is replayed or merged from
       a queued write
   * - Any uncorrectable
     - None. The line is left as it is, and the error is logged by
       ``opd_regs`` from the ECC event

The scrub write is offered after the return and held until it is accepted.
The next read is not issued before then. The arbiter grants the scrub read
and the scrub write ahead of port lines whenever their queue has room
(section 4.3).

5.7 Limitations
---------------

``opd_init_seq`` does not consult the DFI low-power state, so a controller
update or a PHY update acknowledge can occur while ``dfi_lp_ctrl_req_o`` is
high. The DFI low-power request is not held for a minimum response time
before it is dropped.

5.8 Ports
---------

The ports of ``opd_maint`` are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``cfg_i``
     - in
     - ``opd_cfg_t``
     - Configuration, fields ``refresh``, ``tim.refi``, ``pwr``, ``map.two_ranks``,
       ``feat.alert_window``
   * - ``init_done_i``
     - in
     - 1
     - Initialization complete
   * - ``rank_pending_i``
     - in
     - 2
     - A queued read or write targets the rank, registered in the queues
   * - ``urgent_pending_i``
     - in
     - 1
     - An urgent request is queued
   * - ``mrs_hold_i``
     - in
     - 2
     - Hold of the run-time MRS source (``mnt_hold[1]``)
   * - ``ref_flush_i``
     - in
     - 1
     - An update waits for the owed refreshes, which every awake rank then
       issues as if it were quiet
   * - ``ref_clear_o``
     - out
     - 1
     - No rank outside self-refresh owes a refresh
   * - ``lost_mark_i``
     - in
     - 1
     - Alert mark M from ``opd_alert_replay``
   * - ``replay_busy_i``
     - in
     - 1
     - Alert recovery in progress
   * - ``mrs_req_i``
     - in
     - ``opd_mcmd_t``
     - Request of the run-time MRS source (``mnt_req[1]``), of which ``cmd``,
       ``rank``, ``bg`` and ``ba`` are used
   * - ``mrs_gnt_i``
     - in
     - 1
     - Grant of the run-time MRS source (``mnt_gnt[1]``)
   * - ``mnt_req_o``
     - out
     - ``opd_mcmd_t``
     - Maintenance command offered, from a register, ``McNone`` when idle
       and in the cycle after a grant
   * - ``mnt_hold_o``
     - out
     - 2
     - No new ACT or CAS to the rank
   * - ``mnt_gnt_i``
     - in
     - 1
     - The registered command is picked in this cycle
   * - ``rank_sleep_o``
     - out
     - 2
     - Rank in power-down or self-refresh (``STATUS.rank_sleep``)
   * - ``rank_self_refresh_o``
     - out
     - 2
     - Rank in self-refresh, to the scrubber
   * - ``ref_postponed_o``
     - out
     - 2 x 5
     - Refresh debt of the rank, 0 when none is owed, saturating at 31, so
       a 4x debt of 32 at the postpone limit, or 33 after an overrun, reads
       as 31. Observed by the testbench only, no register holds it
   * - ``ref_overrun_o``
     - out
     - 1
     - Refresh overrun of a rank (section 5.1), the debt past the postpone
       limit or the spare count past 2L - 1, registered, to
       ``opd_alert_replay``
   * - ``dfi_lp_ctrl_req_o``
     - out
     - 1
     - DFI low-power request
   * - ``dfi_lp_ctrl_wakeup_o``
     - out
     - 4
     - DFI wake-up time, fixed at 4
   * - ``dfi_lp_ctrl_ack_i``
     - in
     - 1
     - DFI low-power acknowledge

The ports of ``opd_scrub`` are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``cfg_i``
     - in
     - ``opd_cfg_t``
     - Configuration, fields ``scrub`` and ``map``
   * - ``init_done_i``
     - in
     - 1
     - Initialization complete
   * - ``rank_self_refresh_i``
     - in
     - 2
     - Rank in self-refresh
   * - ``scrub_valid_o``, ``scrub_addr_o``, ``scrub_ready_i``
     - out, out, in
     - 1, 30, 1
     - Scrub read of a line address
   * - ``rret_i``
     - in
     - ``opd_rret_t``
     - Returned lines, of which ``valid``, ``tag.dst``, ``ce`` and ``ue`` are
       used
   * - ``scrub_wr_valid_o``, ``scrub_wr_addr_o``, ``scrub_wr_ready_i``
     - out, out, in
     - 1, 30, 1
     - Zero-strobe writeback of a line address

6. Alert recovery and command replay
=====================================

6.1 Design
----------

CA parity is generated by ``opd_dfi_cmd`` for every command. Recovery from a
parity alert is handled by ``opd_alert_replay``, which contains the command
history (``opd_cmd_history``) and the table of rows to reopen
(``opd_alert_reopen``), samples ``dfi_alert_n_i``, offers the recovery and
replay commands to the scheduler and tells ``opd_rd_path`` which returned
lines to drop. While ``replay_busy_o`` is high the scheduler issues nothing
from the queues, the maintenance sources or the run-time MRS source, and the
bundle carries only what ``replay_bundle_o`` offers. Every command offered
has its ready bit set in the cycle it is offered, so the scheduler takes it
without further checks.

The history holds the last 64 bundles that carried a DFI command. A record
holds the bundle as issued (CAS with its tag, ACT and the PRE or maintenance
command) and its stamp, which is the cycle in which the bundle was in
``issue``. The command is on the DFI one cycle later. A bundle whose only
command is a forward is not recorded. Replayed commands are not appended.
Their record stays in place and gets the stamp of its replay.

Beside the history, an issue log keeps for each of the last 64 cycles the
index of the first record that issues in that cycle or later, counting the
replays still to come. An alert looks up one entry of this log, so the lost
records are found without searching the history.

6.2 Lost records
----------------

6.2.1 Rule
~~~~~~~~~~

The alert sample S is the cycle in which any phase of ``dfi_alert_n_i`` is
low after a cycle in which all phases were high. The mark M = S + 1 is the
cycle in which ``replay_busy_o`` and ``lost_mark_o`` are first high, so the
pick of cycle M is the first one halted. With W the value of
``ALERT.window``, a record is lost when its stamp t satisfies

.. code-block:: text

   t >= M - W        (equivalently S - t <= W - 1)

This includes the bundle picked in cycle S, which issues in M. A replayed
record counts with the stamp of its last replayed command, and a record whose
replay has not finished is lost again. A DRAM read is lost under the same
rule, applied to the stamp of its CAS.

6.2.2 Window register
~~~~~~~~~~~~~~~~~~~~~

The window must cover the time from the issue of a failing command to the
alert sample, plus the commands that the device may or may not have executed
before it. Software programs

.. code-block:: text

   W = ceil((tPAR_UNKNOWN + tPAR_ALERT_ON) / 4) + Dcmd + Dalert + 2

where tPAR_UNKNOWN and tPAR_ALERT_ON are the device maxima in nCK, Dcmd is
the PHY command delay and Dalert the PHY alert delay, both in controller
cycles. The constant 2 covers the DFI output register and the alert sample
register. The values for the testbench PHY, which has no command or alert
delay, are listed below.

.. list-table::
   :header-rows: 1

   * - Speed bin
     - PL
     - tPAR_UNKNOWN
     - tPAR_ALERT_ON
     - W
   * - DDR4-3200
     - 6
     - 6 nCK
     - 16 nCK
     - 8
   * - DDR4-1600
     - 4
     - 4 nCK
     - 9 nCK
     - 6

The register accepts W from 2 to 18 (``AlertWindowMin`` and
``AlertWindowMax`` in ``opd_pkg``). The upper limit comes from the read
return hold of section 6.4. With a hold H > 0 a line stays in the forward
buffer for W - 1 - WrEn cycles, which must stay below its 16 entries, and the
smallest WrEn that ``opd_rd_path`` accepts is 3. H itself stays at 12 or less
for any RdRet of at least 5. The history (64 records) and the issue log (64
cycles) hold more than the lost range of two alerts at this limit.

6.3 Recovery sequence
---------------------

6.3.1 Steps
~~~~~~~~~~~

Recovery runs the steps below in order. Each rank step goes to the ranks that
received a command in the window (the touched ranks), lowest rank first. If
no rank was touched, every configured rank that is awake is treated as
touched.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - ``StLookup``
     - Reads the issue log and fixes the lost range (one cycle)
     - Always
   * - ``StQuiet``
     - Offers nothing. Reads the lost range once from the history and marks
       the rows to reopen (section 6.3.2)
     - ``dfi_alert_n_i`` is sampled high on all phases, 47 cycles have
       passed since S + 2 and the lost range has been read
   * - ``StWake``
     - PDX or SRX to each touched rank in power-down or self-refresh. An SRE
       sent in the window is dropped after its SRX. Skipped when no touched
       rank is asleep
     - All sent
   * - ``StPrea``
     - PREA to each touched rank
     - All sent
   * - ``StMrs``
     - MRS to MR5 to each touched rank with the opcode last issued to that
       rank, which clears the parity error status
     - All sent
   * - ``StReopen``
     - ACT to each marked bank at its row, in the order of first use by
       the replay
     - All sent or dropped
   * - ``StReplay``
     - Replays the lost records in their original order
     - The last record with work left is done
   * - ``StSleep``
     - PDE to each touched rank that was in power-down at the mark. Skipped
       when there is none
     - All sent
   * - ``StDone``
     - Writes the log and pulses ``alert_o`` in the next cycle
     - Always

The device may pull ALERT_n low as early as tPAR_UNKNOWN after the failing
command, but it ignores commands until tPAR_ALERT_ON plus tPAR_ALERT_PW(max)
after that command. The first recovery command must therefore reach the
device at least tPAR_ALERT_ON + tPAR_ALERT_PW(max) - tPAR_UNKNOWN after the
first low phase, which is 202 nCK at DDR4-3200 (16 + 192 - 6) and 101 nCK at
DDR4-1600. The low phase can be the last of cycle S, so 205 nCK from the
first phase of S are needed. The quiet time of 47 cycles puts the first
recovery command on the DFI in cycle S + 52 at the earliest (208 nCK), two
cycles after its offer. A PHY command or alert delay only adds margin.

Issue stays halted for at least 49 cycles after the alert sample, and then
for the wake, PREA, MRS, reopen and replay commands at their timing. The
completion bounds of the queues hold outside this time only. Past the quiet
time every wait of the recovery is a device rule checked by
``opd_bank_timing``: tRP from PREA to MRS, tMOD from MRS to the reopen ACTs
and the replay, tRRD and tFAW between ACTs, and tRCD from each ACT to its
CAS.

6.3.2 Replay of one record
~~~~~~~~~~~~~~~~~~~~~~~~~~

The parts of a record are replayed one command per cycle in the order
maintenance command, ACT, CAS. Each part waits for its ready bit. The table
below lists how each part is treated.

.. list-table::
   :header-rows: 1

   * - Part
     - Treatment
   * - PREA, MRS, ZQCS, ZQCL
     - Replayed as recorded
   * - REF
     - Never replayed. ``opd_maint`` owes a lost REF again and counts it as
       possibly executed (section 5.1), so the device never gets more REF
       ahead than the pull-in limit allows
   * - PRE
     - Replayed, or dropped when the bank is already closed
   * - PDE, PDX, SRE, SRX
     - Never replayed. Power-down at the mark is restored by the wake and
       sleep steps, and a rank with a lost SRE stays awake
   * - ACT
     - Replayed, or dropped when the bank is open at the recorded row or the
       ACT is the first lost command of its bank. A PRE is sent first when
       the bank is open at another row
   * - CAS (RD, RDA, WR, WRA)
     - Replayed with its tag and auto-precharge bit. When the bank is closed
       an ACT to the CAS row is sent first, and when it is open at another
       row a PRE and then that ACT
   * - Forward
     - Never replayed, because it sends nothing to the DRAM

The reads of ``StQuiet`` find, for each bank, the first lost command that
uses it. When that command is a CAS, or an ACT that a lost CAS to its row
follows before any PRE, the bank is marked with its row. A PRE to the bank,
or a PREA, REF, MRS, ZQ, PDE or SRE to its rank, comes first otherwise, and
the bank is not marked. ``StReopen`` opens the marked rows, paced only by
tRRD and tFAW, so the CAS of each record finds its row open and the replay
does not wait tRCD record by record. A marked bank that is open or whose
rank is asleep is dropped and left to the replay. The reads take one cycle
per lost record and end well inside the quiet time.

A bank is appended to the reopen list at the lost CAS that first needs it
open, which is the order in which the replay first uses it, because the
replay skips a first-use ACT. The list holds every bank at most once (32
entries of bank and row), and its head sits in a register of its own, so
the ACT offer reads no list multiplexer. The reopen ACTs go out strictly in
list order. A head bank that waits for tRRD or tFAW is not passed by a
later bank that is ready, so the bank of the first replayed CAS is always
opened first. The row of an entry is taken from that CAS, which can
only address the row its bank has open. ``opd_bank_timing`` asserts this
rule for every read and write CAS of ``pick``, against its open-row table
before the pick. ``opd_alert_reopen`` asserts that a lost CAS addresses the row of the last
lost ACT or listed CAS of its bank, unless a lost PRE, rank command or auto
precharge has closed the bank since.

A lost ACT that no lost CAS follows is not sent again. Its queue entries see
the recovery PREA, lose their row hit and activate the row through the
scheduler when they are picked. Every reopen ACT saved this way also leaves
a slot of tFAW to the ACTs that the replay needs.

The same reads mark each record that still has work for the replay, in a
64-bit mask indexed by the distance from the first lost record. A record has
no work left when it holds only commands that the recovery has already done:
a PRE or PREA that is the first use of its banks, a REF, PDE, PDX, SRE or SRX, an
ACT that is the first use of its bank, and a forward. The replay goes from
one marked record to the next, so an unmarked record takes no cycle. A
reopen ACT that is dropped marks every lost record, because its bank is then
not in the state that the mask assumes.

The replay works from a register copy of the current record's history word,
so the offer starts from flops rather than from the history RAM output. Two
word registers are kept. One holds the current record, and the other takes
every history read. The word of the first marked record is read during
``StMrs`` and ``StReopen``. While a record is worked, the word of the next
marked record is read, and in the cycle in which a record finishes, the word
of the one after that. The two registers swap when a record finishes, so the
next record is in hand in the following cycle. A record therefore takes one
cycle for each command it sends, plus any wait for its ready bits. The swap
compares the read pointer with the current and the next record pointers from
registers, and the end of the record only selects between the two results. A skipped record is not rewritten in the history and
keeps its original stamp. A second alert that marks the reopen ACTs lost
restarts at the first lost record, because the issue log gives that record
for every cycle before the replay.

6.3.3 Reads and writes
~~~~~~~~~~~~~~~~~~~~~~

A replayed read uses the tag of the original CAS, so its line reaches the
same port slot, merge entry or scrubber as the lost one would have. A
replayed write carries its WDB index in the tag and fetches its word through
the normal write path. A write that had been executed is written again with
the same data, and the replay keeps the original order of every read and
write to a line, so no read sees a different version.

A write CAS must not reach the DRAM while an older read of its line can
still be lost, because the device may execute the write and drop the read,
and the replayed read would then return the newer data. ``opd_wr_queue``
holds a write CAS back for W cycles after the last older read of its line,
with two sources for the count.

* A read still in the read queue when the write has its CAM check is the
  write's read dependency. When that read's CAS is picked, the dependency is
  cleared and ``window_q`` of the write entry, unused before its CAS, is
  loaded with W.
* A read picked earlier is no longer in the read queue. Each bank keeps the
  cycles left until its last read CAS (RMW reads and replays included) is
  older than W, and a new write loads ``window_q`` from its bank in its CAM
  cycle, or W if a read of that bank is picked in the same cycle.

The write CAS is eligible once ``window_q`` is zero and ``retire_hold_o`` is
low. The per-bank count makes a write wait after any read of its bank, not
only of its line. Only a write that enters within W cycles of such a read is
delayed, and by less than W cycles. On the DFI a write follows each older
read of its line by at least W + 2 cycles.

``retire_hold_o`` is high while ``replay_busy_o`` is high and for W + 2
cycles after the end of a recovery. A write-queue entry must not leave the
CAM in a cycle in which ``retire_hold_o`` is high. With the queue's own rule,
which keeps an entry until W cycles after the stamp of its CAS, every lost
write keeps its entry and WDB word until it has been replayed and has left
the window. A read lost and replayed during recovery is older than W when
the hold ends, so no write CAS is eligible while ``retire_hold_o`` is high.

6.3.4 Second alert and fatal stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A mark while a recovery is running counts as a failed recovery and restarts
the sequence at ``StLookup``. The new lost range starts at the older of the
first newly lost record and the first record not yet replayed, so it holds
every record still lost or newly lost in original order. The touched ranks
of both alerts are kept. When the number of consecutive failed recoveries
reaches ``ALERT.retry`` (a value of 0 acts as 1), the engine enters
``StFatal``. It raises ``fatal_o``, keeps ``replay_busy_o`` high and issues
nothing until reset. A recovery that reaches ``StDone`` clears the count.

A refresh overrun (``ref_overrun_i``, section 5.1) also enters ``StFatal``
in the next cycle, from any state and whatever the count. A recovery that
is running is abandoned and not logged. A mark from the sample before the
stop does not leave ``StFatal``.

6.3.5 Recovery time
~~~~~~~~~~~~~~~~~~~

Every test with an alert prints, for each completed recovery, the number of reopen
ACTs and the cycles from the alert sample S to the first replayed CAS and to
the cycle in which issue returns to the queues (``replay_busy_o`` low). A
command is counted in the cycle it is on the DFI. The lines start with
``MEASURE alert recovery`` and are printed by ``make test`` for every test of
the list. The first recovery of a test meets the same traffic with either
reopen order, so it compares the two directly. The table below gives it for
every test of the list whose first recovery sends at least two reopen ACTs,
with the rows opened lowest bank first, as in the previous design, and in
the order of first use.

.. list-table::
   :header-rows: 1

   * - Test and seed
     - Reopen ACTs
     - First CAS, lowest bank first
     - First CAS, first use
     - Issue resumes, lowest bank first
     - Issue resumes, first use
   * - ``alert_1600`` 1
     - 4
     - S + 66
     - S + 65
     - S + 73
     - S + 72
   * - ``alert_1600`` 102
     - 5
     - S + 67
     - S + 67
     - S + 76
     - S + 75
   * - ``alert_32banks`` 1
     - 4
     - S + 70
     - S + 69
     - S + 79
     - S + 78
   * - ``alert_basic`` 1
     - 6
     - S + 76
     - S + 75
     - S + 92
     - S + 87
   * - ``alert_basic`` 2
     - 6
     - S + 78
     - S + 75
     - S + 88
     - S + 84
   * - ``alert_basic`` 3
     - 4
     - S + 73
     - S + 70
     - S + 82
     - S + 83
   * - ``alert_mid_ids`` 1
     - 4
     - S + 71
     - S + 70
     - S + 81
     - S + 82
   * - ``alert_mid_ids`` 3
     - 3
     - S + 72
     - S + 70
     - S + 78
     - S + 76
   * - ``alert_mr5_rank`` 1
     - 4
     - S + 70
     - S + 70
     - S + 80
     - S + 79
   * - ``alert_ref_sre_2x`` 1
     - 3
     - S + 111
     - S + 110
     - S + 124
     - S + 123
   * - ``alert_ref_sre_4x`` 1
     - 4
     - S + 75
     - S + 72
     - S + 87
     - S + 84
   * - ``alert_twice`` 1
     - 3
     - S + 70
     - S + 70
     - S + 82
     - S + 82
   * - ``alert_window_max`` 1
     - 8
     - S + 79
     - S + 77
     - S + 104
     - S + 98
   * - ``alert_window_mid`` 1
     - 4
     - S + 72
     - S + 70
     - S + 91
     - S + 89
   * - ``alert_window_min`` 1
     - 2
     - S + 70
     - S + 70
     - S + 76
     - S + 76
   * - ``irq_counters`` 1
     - 4
     - S + 73
     - S + 70
     - S + 80
     - S + 77

The first replayed CAS comes up to 3 cycles earlier (1.4 cycles on average
over these 16 runs) and never later. Issue resumes up to 6 cycles earlier
and 1.8 cycles on average, but 1 cycle later in ``alert_basic`` 3 and
``alert_mid_ids`` 1. Over all 176 completed recoveries of the alert tests
and ``irq_counters``, whose later alerts meet different traffic in the two
cases, the first replayed CAS moves from S + 73.6 to S + 73.1 on average and
the end of recovery from S + 86.0 to S + 85.0.

At DDR4-3200 no replayed CAS reaches the DFI before S + 70 in these tests,
because the PREA, the MR5 write, the first reopen ACT and its CAS are spaced
by the quiet time, tRP, tMOD and tRCD. The first-use order removes only the
tRRD and tFAW steps that the first CAS used to wait for behind reopen ACTs
of other banks. The recovery term D_A of the Interface Specification,
section 6.4, keeps its value. An urgent read can still be the last bank that
the lost range uses first, so its reopen ACT is the last one in either order,
and every term of D_A still applies to it.

6.4 Read return hold
--------------------

A returned line is released toward the ECC decoder only when no alert that
marks its CAS lost can still arrive. For a read issued in cycle I the line
leaves the in-flight FIFO in cycle I + RdRet + H with

.. code-block:: text

   H = max(0, W - 1 - RdRet)

RdRet is defined in the timing of the issue bundle. When H is zero the line
takes the path of the idle read return unchanged, and the first R beat comes
three cycles after the DFI data. When H is non-zero the DFI data waits in a
16-word hold buffer, so H must not exceed 15, and a read return takes H more
cycles. The table below gives H for the reset PHY values.

.. list-table::
   :header-rows: 1

   * - Speed bin
     - RdRet
     - W = 8
     - W = 10
     - W = 16
   * - DDR4-3200
     - 9
     - 0
     - 0
     - 6
   * - DDR4-1600
     - 6
     - 1
     - 3
     - 9

The idle read return therefore stays at three cycles only while W is at most
RdRet + 1, which is 10 at the reset PHY values of DDR4-3200.

A line whose CAS was marked lost is dropped without an ECC event, and the
line of its replay is delivered later. Forwards are never marked lost and
wait H cycles like every other line, so one line per cycle still reaches the
decoder. The forward buffer holds a line from I + WrEn to its release, which
requires RdRet + H - WrEn to stay below 16.

6.5 Ports
---------

6.5.1 ``opd_alert_replay``
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports of ``opd_alert_replay`` are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``cfg_i``
     - in
     - ``opd_cfg_t``
     - Fields ``feat.alert_window``, ``feat.alert_retry``, ``map.two_ranks``
   * - ``init_done_i``
     - in
     - 1
     - Alerts start recovery only after initialization
   * - ``dfi_alert_n_i``
     - in
     - 4
     - ALERT_n per phase
   * - ``ref_overrun_i``
     - in
     - 1
     - Refresh overrun from ``opd_maint``, enters ``StFatal``
   * - ``issue_i``
     - in
     - ``opd_bundle_t``
     - Bundle in issue, recorded and used for the rank and power state
   * - ``ready_i``, ``rows_i``
     - in
     - ``opd_ready_t``, ``opd_rows_t``
     - Readiness and open rows from ``opd_bank_timing``
   * - ``replay_busy_o``
     - out
     - 1
     - The scheduler takes only ``replay_bundle_o``. High from M to the end
       of recovery
   * - ``replay_bundle_o``
     - out
     - ``opd_bundle_t``
     - At most one command, combinational from ``ready_i`` and ``rows_i``
   * - ``retire_hold_o``
     - out
     - 1
     - No write-queue entry leaves the CAM while high
   * - ``lost_mark_o``
     - out
     - 1
     - One-cycle mark M, to ``opd_rd_path``
   * - ``fatal_o``
     - out
     - 1
     - Retry limit reached or refresh overrun, level until reset
   * - ``alert_o``
     - out
     - 1
     - One-cycle pulse after a completed recovery
   * - ``alert_lost_o``
     - out
     - 6
     - Lost records of the last attempt
   * - ``alert_ranks_o``
     - out
     - 2
     - Touched ranks
   * - ``alert_count_o``
     - out
     - 4
     - Alerts handled by the recovery, failed attempts plus one
   * - ``alert_first_o``
     - out
     - ``opd_bundle_t``
     - First lost record of the last attempt

The log outputs change only with ``alert_o``.

6.5.2 Changes to other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``opd_dfi_cmd`` no longer has ``dfi_alert_n_i``, ``alert_o`` or the history.
``opd_rd_path`` has the new input ``lost_mark_i``. ``opd_cmd_history`` is
instantiated only inside ``opd_alert_replay``, with an append enable, an
in-place update port and a read port.

6.6 Register view
-----------------

``ALERT_CNT`` counts completed recoveries, and ``INT_STATUS.alert`` is set
by ``alert_o``. ``STATUS.fatal`` follows ``fatal_o`` and ``INT_STATUS.fatal``
is set when it rises. The log outputs are captured by ``opd_regs`` in ``ALERT_LOG`` at
``alert_o``. A write of ``ALERT.window`` outside 2 to 18 is refused with
``pslverr``.

6.7 Limitations
---------------

* An SRX sent by recovery does not wait for the DFI low-power handshake. The
  request is never high for a rank whose SRE is inside the window, because
  such a rank does not count as in self-refresh.
* ``opd_maint`` does not see a re-entry into power-down sent by recovery. It
  keeps the state it had at the mark, which matches the restored state.
* An update waits for a recovery in progress, because ``quiesce_ack`` stays
  low during it. An alert during the handshake is not expected, because no
  command was issued in the ``ALERT.window`` cycles before it. Its recovery
  would drive commands while the handshake is high, and
  ``a_no_command_in_update`` in ``opd_top`` reports it.
* A replayed write CAS reads its WDB word again, and ``wdb_read_done`` then
  pulses once more for the same entry.
* A rank whose SRE was dropped pulls in fewer refreshes until reset, by one
  for each interval that the lag of its lost SREs reaches into, because its
  spare count keeps them (sections 5.1 and 5.4).

7. Port read return by ID
=========================

7.1 Structure
-------------

Each ``opd_axi_port`` tracks its reads by AXI ID. Reads with different IDs
complete independently, and reads with one ID return in AR order. The read
side has four parts: a table of outstanding IDs, a table of bursts with a
link from each burst to the next younger burst of its ID, the line split with
one urgent and one normal cursor, and the ROB with a pick among the IDs whose
oldest burst is complete. Every structure is held in flops and indexed
directly. No step searches a RAM, and the only lookups by value are the
8-entry ID compare at AR and the 64-entry lend compare in the read queue.

The sizes below are defined in ``opd_pkg``. ``PortBursts`` and ``RobDepth``
are the defaults of the ``ReadBursts`` and ``RobEntries`` parameters of
section 2.1.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``PortIds``
     - 8
     - Outstanding read IDs per port
   * - ``PortBursts``
     - 32
     - Outstanding read bursts per port, one per ROB slot
   * - ``RobDepth``
     - 32
     - ROB line slots per port
   * - ``RobUrgentRsv``
     - 12
     - ROB slots that normal lines may not take, scaled to
       ``RobEntries`` / ``RobDepth`` of it at a reduced size (section 7.3)
   * - ``UrgentBurstRsv``
     - 4
     - Burst entries that only urgent bursts may take
   * - ``UrgentIdRsv``
     - 1
     - ID entries that only urgent bursts may take
   * - ``LongStart``
     - 16
     - Lines a normal burst must hold filled before it starts on R while
       lines of it are still unsplit, lowered at a reduced ``RobEntries``
       (section 7.4)

A burst is outstanding from its AR handshake until its last beat enters the
R output register, which holds two beats, and an ID is outstanding while it
has an outstanding burst. A burst does not enter the
tables while it would need a burst entry or an ID entry that is not free, and
a normal burst does not take the reserved entries. It then waits in the port
input register and ARREADY is low, so AR is backpressured and no burst is
ever dropped.

7.2 ID and burst tables
-----------------------

The ID table has ``PortIds`` entries. The fields of an entry are given below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - Entry holds an outstanding ID
   * - ``id``
     - 8
     - AXI ID
   * - ``split_head``, ``split_any``
     - 5, 1
     - Oldest burst of the ID with lines not yet split
   * - ``r_head``
     - 5
     - Oldest burst of the ID that has not left R
   * - ``tail``
     - 5
     - Youngest burst of the ID
   * - ``urgent_cnt``
     - 6
     - Outstanding urgent bursts of the ID
   * - ``normal_cnt``
     - 6
     - Outstanding normal bursts of the ID
   * - ``usplit_cnt``
     - 6
     - Urgent bursts of the ID that ``split_head`` has not yet passed
   * - ``lent``
     - 1
     - The ID is promoted by a waiting urgent burst of another ID (section
       7.5)

The ID is urgent on R while ``urgent_cnt`` is non-zero or ``lent`` is set.
The split takes a burst in the urgent class only while ``usplit_cnt`` is
non-zero or ``lent`` is set, so the burst is an urgent one or an older burst
that an urgent burst of its ID lends its class to (section 7.3).
An entry counts as a normal ID while ``normal_cnt`` is non-zero. A normal
burst that would raise the number of normal IDs to eight waits, also when it
hits an entry that holds only urgent bursts, so the eighth entry stays free
for an urgent burst.

The burst table has ``PortBursts`` entries, allocated from a free vector with
a priority encoder. The fields of an entry are given below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tid``
     - 3
     - Index of the ID entry
   * - ``next``, ``has_next``
     - 5, 1
     - Next younger burst of the same ID
   * - ``urgent``
     - 1
     - AxQOS above ``QOS.qos_thresh`` with ``QOS.qos_en`` set, or the
       urgent port
   * - ``decerr``
     - 1
     - Start address outside the capacity
   * - ``addr``, ``len``, ``size``, ``burst``, ``wrap_mask``
     - 12, 8, 3, 2, 9
     - Beat placement, as in the present ROB burst record
   * - ``line``, ``visit``, ``last_visit``, ``wrap_lines``
     - 30, 8, 8, 3
     - Split state. ``line`` and ``visit`` are the next line to offer
   * - ``split_done``
     - 1
     - Every line has a ROB slot
   * - ``list_next``, ``list_prev``
     - 5, 5
     - Neighbours in the normal split list (section 7.3)
   * - ``first_slot``, ``last_slot``
     - 5, 5
     - First slot to send on R, last slot allocated
   * - ``held``, ``filled``
     - 6, 6
     - Slots the burst holds, and how many of them are filled
   * - ``stamp``, ``epoch``
     - 16, 2
     - Entry time, and wraps of the age counter since then (section 7.6)

The AR handshake loads the port input register (T0). In T1 the registered
ID is compared with the eight ID entries, and the burst is written into both
tables at the end of T1. On a hit the new burst is linked behind ``tail``,
``tail`` moves to it, and ``split_head`` is set to it when ``split_any`` is
clear. On a miss a free ID entry is written with the new burst as
``split_head``, ``r_head`` and ``tail``. ``urgent_cnt`` counts up for an
urgent burst. The class and the reservation checks use the registered AR, and
a burst that may not take an entry yet waits in the input register. ARREADY
is high while the input register is empty or moves into the tables in that
cycle, so it never depends on the AR payload.

A burst whose last beat enters the R output register is freed. Its ID
entry then takes
``next`` as ``r_head``, or is freed when ``has_next`` is clear, and
``urgent_cnt`` counts down for an urgent burst. A burst that finishes its
split moves ``split_head`` to ``next`` in the same way. A DECERR burst holds
no slot. It finishes its split at once and is complete for R.

7.3 Line split
--------------

The split keeps two cursors. ``normal_cur`` is the head of the normal split
list, which holds the normal bursts with lines left to split in entry order,
and ``urgent_cur`` is a burst index with a valid bit. A cursor stays on its
burst until every line of it has a slot, so at most one normal burst and one
urgent burst are partly split at a time. ``normal_cur`` splits its burst only
while that burst is the ``split_head`` of its ID and not on ``urgent_cur``. The
candidates of ``urgent_cur`` are the ``split_head`` bursts of the IDs that
have an urgent burst at or behind ``split_head`` (``usplit_cnt``, which also
counts a DECERR burst until the head passes it) or are lent the class. A free
``urgent_cur`` takes the candidate that entered the tables first, also when
it is the list head, which ``normal_cur`` then leaves to it. The pick is one AND-OR across the 32 burst entries on the age
matrix of the ROB (section 7.4) and the candidate vector, both registers. In
the cycle in which ``urgent_cur`` finishes a burst, the same pick runs
without that burst and with its ``next`` burst, when its ID still has an
urgent burst to split, and loads the winner. A stream of bursts of one
urgent ID thus keeps one line per cycle while no older candidate waits, and
an urgent read waits in the split only for urgent and lent bursts that
entered before it.

A normal burst that entered behind the last urgent burst of its ID is not a
candidate and is split from the normal list in the normal share, although
its ID stays urgent on R until that urgent burst has left R. Split in the
urgent class, it would keep reserved slots after its ID became normal and
wait with them for a normal burst on R, while the urgent reads of the port
found no slot. When ``normal_cur`` holds a burst whose ID gets an urgent
burst to split behind it, that burst stays on ``normal_cur`` and its lines
are offered as urgent. A burst on ``urgent_cur`` keeps the urgent class
until its split ends, also when the lend of its ID ends, because two partly
split bursts in the normal share could each wait for the other's slots.

The normal split list is doubly linked through the ``list_next`` and
``list_prev`` fields of the burst entries, with the head and tail in
registers. A normal burst is appended as it enters the tables with lines
left to split. It leaves the list in the cycle its last line is granted,
from the head when ``normal_cur`` split it, or from its place in the list
when ``urgent_cur`` split it because its ID was urgent or lent the class. No
free burst entry is therefore on the list, and an entry is free for a new
burst of either class from the cycle after its burst leaves R. The unlink
needs no search, because the links of the two neighbours are read from the
links of the leaving burst. At most one burst enters and one leaves the list
per cycle.

In an idle port, with both cursors free and no line offered, the burst in
the input register is offered in T1 as it enters the tables, so the idle
issue timing of section 3.1 is kept. A DECERR burst has no line and never
enters the normal split list. It is marked split at entry, and as the
``split_head`` of its ID it is passed in the next cycle.

The port offers the line of ``urgent_cur`` first, then the line of the
cursor whose burst holds R, then the line of ``normal_cur``. The offer may
therefore change while it is not granted, and the stability assertion on
``rd_line`` is removed. The line carries the class of its ID, its ROB slot,
its ID entry and its age. The slot rules are given below, where a burst on R
is starved when it has lines still to split and holds no slot that R has not
sent. The ROB forms this flag from registers (section 3.6).

.. list-table::
   :header-rows: 1

   * - Line
     - Offered while
   * - Urgent line
     - A slot is free, or two are free while another burst on R is starved
   * - Normal line of the burst on R, which is starved
     - A slot is free
   * - Any other normal line
     - A slot is free and fewer than ``RobDepth - RobUrgentRsv`` (20)
       slots are held by lines granted as normal

A starved burst on R therefore always finds a slot for its next line, which
avoids a deadlock in which R waits for that line and every slot is held by
complete bursts that wait for R. The ROB counts the slots held by lines
granted as normal, keeping a class bit per slot from ``grant_urgent`` until
the slot is freed, and sends ``normal_room`` while the count is below the
normal share. A line keeps the class of its grant in this count when its ID
is lent the urgent class later or stops being urgent. Normal lines thus hold
at most 20 slots, and 21 while a starved normal burst on R holds its one
line, so at least 11 slots are always left to urgent lines. Urgent lines
may also take free slots of the normal share. At a reduced ``RobEntries``
the reserve is ``RobEntries * RobUrgentRsv / RobDepth`` slots (6 at 16
slots), and ``opd_top`` stops elaboration below two reserved slots.

The reserve is sized so that a lent burst streams at the R rate, two cycles
a line at full beat size. In the lend and ``urgent_defer`` tests, with the
urgent load of the other three ports, an urgent line of the port takes 22
cycles from its grant to its fill at the median and 30 to 35 cycles at the
90th percentile. Twelve lines in flight are 24 cycles of R, which cover the
median round trip beside the port's own one-line urgent read, and at a
longer round trip R waits between two lines of the lent burst. The normal
share of 20 lines is 40 cycles of R, which covers the round trip of a
sequential normal stream, 27 cycles at the median and 36 at the 90th
percentile with one stream per rank in ``seq_bw``.

When a line of the burst on R and a line of ``urgent_cur`` are both offered,
the line of the burst on R takes the slot. Otherwise a burst on R loses each
slot that it frees to ``urgent_cur`` and falls to one line in flight while
the bursts that wait for R hold the other slots, which is the whole wait of
an urgent read behind a normal burst on R while ``QOS.interleave_off`` is
set. A granted line writes back
``line`` and ``visit`` of its burst, appends its slot to the burst's slot
chain (``next_slot[last_slot]``), records ``slot_burst[slot]``, and counts up
``held``.

An urgent line is thus offered ahead of every normal line of its port, and
the arbiter grants it from the reserved urgent read-queue entries as it does
for the urgent port today.

7.4 ROB and R channel
---------------------

The ROB keeps its 32 slots, its two half-line RAMs and its output register
and skid. Small arrays in flops are indexed by slot: ``slot_burst`` (5
bits), ``next_slot`` (5 bits) with its valid bit, and the filled and poison
flags. A returned line for the port sets its filled flag and counts up
``filled`` of ``slot_burst[tag.slot]``. Slots are freed out of order, so the
allocation pointer becomes a free vector with a priority encoder, and a slot
is freed when its last beat leaves.

A burst is complete when ``filled`` equals ``held`` and either
``split_done`` is set or ``held`` is at least the start threshold. The
second case lets a long burst start before all of its lines have slots. A
burst of more than 20 normal lines needs it, because it can never hold all
its lines. The threshold is the smallest of ``LongStart``, half the slots
rounded up, the normal share and the urgent reserve, which is 12 at the
default size and 6 at 16 slots. Above the normal share a normal burst could
never reach the threshold, above the reserve a lent burst could not reach it
beside normal bursts that fill their share, and above half the slots the
bursts of the urgent and normal cursors could hold every slot while both are
below it. In the first and last case R stays idle and the port stops. A
burst that holds more lines is also complete once the threshold of them is
filled, although lines that it took later are still in flight. Otherwise a
burst whose slots come back one at a time, from a burst on R with narrow
beats, would always have a line in flight and would wait for the end of its
split. The assertion ``a_start_reachable`` fires when R is idle, no burst
can start and no cursor can take a slot.

A burst can start in full when ``split_done`` is set or ``held`` is at least
the threshold. Normal lines leave 12 slots to urgent lines, so an urgent or
lent burst reaches the threshold while no other urgent burst of its port
holds slots and no starved normal burst on R holds the one line beyond the
normal share. It then starts in full and keeps 12 lines in flight on R. A
burst of an urgent ID is also complete when it holds a slot, every slot it
holds is filled and at most one slot is free, and it then starts short,
whatever the normal bursts of the port hold. This is needed when
several urgent bursts share the slots and none reaches the threshold. Once on
R, such a burst frees a slot at the end of each line, and its own next line
is offered as urgent from either cursor and takes it unless another urgent
burst is on ``urgent_cur``. The beats wait on R for that line, so the pick
and the load place such a short start behind every other ready urgent burst
(below). ``a_urgent_start`` checks that a short start takes an idle R, and
``a_normal_start`` that a normal burst never starts below the threshold with
lines still unsplit.

While an urgent burst holds R and still has lines to split, the lines of
the other bursts are offered only while more than ``RobUrgentRsv`` slots are
free. The burst on R then takes back each slot that it
frees, so it keeps its lines in flight. Without this an urgent burst that
waits for R takes the freed slots first, because ``urgent_cur`` is offered
first, and leaves the burst on R with one line in flight. The split forms
the condition as ``r_feed_q`` from the burst on R, its ID class and
``split_done``, and ``a_feed_r`` checks that no other line is granted from
the reserve while it holds.

An ID is ready when the burst at its ``r_head`` is complete, not on R and
not parked. The beats of one burst are sent without a burst of another ID
between them, except where the burst is parked (below).

The R side has a registered pick and the beat sequencer. Every cycle the
pick takes the ready IDs from the tables and registers the best one as
``next_id``. Urgent IDs go first, then an ID whose burst does not start
short, and then the ID whose ``r_head`` burst entered the tables first.
Entry order is kept by a 32-entry age matrix over the burst entries, written when a burst enters. A wrapping sequence number is not enough here, because a burst can
stay outstanding while many younger bursts come and go. An ID that the sequencer loads
in a cycle is masked from the pick of that cycle, and a registered pick
whose ID is on R when it is used is dropped, so a burst is never loaded
twice.

The beat sequencer is the present one. At the end of each line it follows
``next_slot`` instead of incrementing the slot, and it waits for the grant
of the next line when its burst has no next slot yet. In the cycle of its
last beat it loads either ``next_id`` or the ``next`` burst of its own ID
when that burst is complete, whichever is more urgent, then not short and
then older.
Bursts of one ID, and bursts of two or more beats of different IDs, are
therefore sent without a gap.

An urgent burst can take R from a normal burst between two of its lines.
When ``next_id`` is urgent and the burst on R is normal and has sent no beat
of its current line, the sequencer parks the normal burst (its burst, slot,
address and beat count) and loads the urgent burst in place of the next
beat. At the last beat of the urgent burst it loads another urgent
``next_id`` or resumes the parked burst, so normal bursts never interleave
with each other.

An urgent ``next_id`` that does not start short passes an urgent or lent
burst on R in the same way when its ``r_head`` burst entered the tables
before the burst on R, or when the burst on R cannot send in full (neither
``split_done`` nor the threshold of held lines), so that its beats wait for
reads between its lines. The registered pick carries the order as
``pick_first_q``, formed from the age matrix, and drops it when R changes
hands in the pick cycle; the sequencer sees the full-rate flags of the
bursts a cycle late (``full_ok_q``). Either delays a pass by a cycle.

Parked bursts are kept on a stack of ``PortIds - 1`` entries, with the
newest in entry 0. A pass pushes the burst on R whether or not it has passed
another burst itself, and a resume pops entry 0, so the sequencer reads the
resumed state from fixed registers. The burst on R, the parked bursts and
the pick belong to different IDs, so the stack never overflows, which an
assertion checks. At the last beat of the burst on R the sequencer resumes
entry 0 unless ``next_id`` would pass that burst by the rule above, which
the pick carries against entry 0 as ``pick_top_first_q``; it then loads
``next_id`` and the stack stays as it is. A grant for a parked burst while
it waits for its next slot is kept in its stack entry. ``QOS.interleave_off``
has one bit per port that disables the interleave, and the lend by the R
event of section 7.5 is used only while it is set.

Idle return keeps its three cycles with an early notice from
``opd_rd_path``. ``rret_next`` is the tag of the line that will be in the
port's return register (``port_rret``) in the next cycle, taken after the
lost check of the decode stage. Below, ``rret`` stands for the return register
of the port.
When the sequencer is idle and has no pick, and that line completes the
``r_head`` burst of its ID, the ROB loads that burst in that cycle. When the
arriving line is the first line of the burst, the first beat comes from
``rret`` through the present bypass. Otherwise the first line is read from
the RAM in the load cycle and its first beat enters the R register straight
from the RAM output in the next cycle, so the figure holds for bursts of any
length. A per-slot register holds the first slot of the slot's burst, so this
read address is one 32-to-1 mux from ``rret_next``. A first line that is
written in the load cycle itself is taken from ``rret`` into a half-line
register instead, because the RAM cannot read a word in its write cycle.

7.5 Urgent reads and class lending
----------------------------------

An urgent read waits for the older bursts of its own ID, the older urgent
and lent bursts of other IDs of its port, and the end of a line of a burst of
another ID that already holds R. Both are promoted to
the urgent class by one mechanism. The port drives ``rd_lend`` (valid, port, ``tid``) to the read
queue, at most one per port and cycle. Every read-queue entry with that port
and ``tid`` sets its ``lent_q`` flag, and its age class becomes urgent when
``urgent_first`` allows, exactly as a read that an urgent read of its line
promotes today.

The table below lists what is promoted, by which event, and where.

.. list-table::
   :header-rows: 1

   * - Event
     - Promoted
     - Port
     - Read queue
     - ROB
   * - Urgent AR whose ID hits an outstanding ID
     - Every older burst of that ID
     - ``usplit_cnt`` makes the ID a candidate of ``urgent_cur``, so the
       unsplit lines of those bursts are offered urgent and take reserved
       slots
     - ``rd_lend`` with the ``tid``
     - The ID is picked first for R
   * - Complete urgent ID waits while another burst holds R, that burst
       is not complete on every line, and ``QOS.interleave_off`` is set
     - The ID of the burst on R
     - ``lent`` set on that ID until the burst leaves R
     - ``rd_lend`` with its ``tid``
     - No change, the burst already holds R

The ROB slots that bursts of other IDs hold are no wait of an urgent read,
because normal lines stay within their share, and only urgent bursts and the
older bursts that they lend their class to take the reserve (section 7.3). A normal ID is
therefore never lent the class for the slots it holds, and it never takes R
ahead of the urgent or lent bursts of its port.

The AR event sends its ``rd_lend`` in the cycle after the AR enters the
tables. An R event in the same cycle sets a bit per ID in ``owed``, and one
owed ID is sent per cycle when no AR event sends, lowest entry first. The R
event goes straight out when nothing is owed. An owed bit is cleared when its ID entry
is freed, because the entry can then be given to another ID. ``rd_lend`` is
registered inside the read queue, so it is compared at least one cycle after
the port marks the ID. A line granted before the mark is then already in the
queue and is promoted there, and a line granted after it carries the urgent
class. A ``tid`` can be reused only after every line of its ID has
returned, so a lend never reaches a line of another ID. A line already
issued to the DRAM needs no promotion, because its return takes a fixed time
or its replay.

A read that waits on a queued write (a forward) lends its class to the
same-line write chain. An urgent read does so at its probe, as before. A read
promoted later, by ``rd_lend`` or by an urgent read of its line, is named to
the write queue by ``chain_lend`` (valid, write-queue index of its forward
source), at most one read per cycle, lowest entry first. The write queue
registers the line of that entry and, in the next cycle, marks every write of
the line that has not issued its CAS, with the same class rule as the probe.
A promoted read is therefore never left waiting on a normal write, and the
two registered steps keep the probe path unchanged.

A promoted read that follows an older read of its line (read after read)
cannot issue before that read, which may belong to another port or ID. It
therefore lends the class to the older read named by its ``rar_idx``, at most
one read per cycle, lowest entry first. The index is registered and the older
read is marked in the next cycle. An older read that is picked in the naming
cycle is skipped, because its dependency clears in that cycle. The naming
does not look at the pick, so that the scheduler's pick stays off this path.
The lend is dropped instead when it is used, because the named entry is then
free, and another owed read waits for the next naming cycle. A freed entry can be written again one cycle later at the earliest, so
a lend never reaches a reallocated entry. A chain of
reads of one line is promoted one link every two cycles. An urgent read needs
no such step, because it marks every older read of its line at its probe.

A lend also promotes the lines of younger bursts of the same ID that are
already queued, because the read queue matches only the port and ``tid``.

7.6 Aging from the AR handshake
-------------------------------

A read line ages from the cycle its burst enters the tables. Each port has a free
running 16-bit cycle counter. The burst entry stores the counter value at
entry (``stamp``) and counts wraps of bit 15 in ``epoch``, saturating
at 3. The offered line carries ``age``, which is the counter minus ``stamp``. It
is all ones instead when ``epoch`` is 2 or more, or when ``epoch`` is 1 and
the counter has reached ``stamp`` again. The read queue loads
``age_q`` of a new entry from ``rq_ins.age`` instead of zero and counts on
from there. Scrub reads carry age zero.

7.7 Reset and alert recovery
----------------------------

A reset empties both tables, every cursor and the ROB, and drops every
outstanding burst without a response, as the reset of the block does today.
ARREADY stays low until initialization has completed, so no burst can
straddle a reset.

During alert recovery the ROB is unchanged. ``opd_rd_path`` drops a line
whose CAS was lost before it reaches ``rret``, and its replay returns it with
the same tag later. The slot stays allocated and unfilled in the meantime, so
the burst is not complete and does not start on R. A burst that started
on R with lines still unsplit can stall R while one of its lines
is replayed. Its beats stay contiguous and R resumes with the replayed line.
A line that reaches ``rret`` is never lost later, because the read return
hold releases it only after no alert can mark its CAS (section 6.4).

B responses are unchanged. They return in AW order per port, which keeps
the per-ID order.

7.8 Interface changes
---------------------

The changes between units are given in the table below.

.. list-table::
   :header-rows: 1

   * - Item
     - Change
   * - ``opd_pkg``
     - New ``PortIds``, ``PortIdW`` (3), ``PortBursts``, ``BurstIdxW`` (5),
       ``RobUrgentRsv``, ``UrgentBurstRsv``, ``UrgentIdRsv``, ``LongStart``.
       New ``interleave_off`` in ``opd_qos_t``
   * - ``opd_rd_line_t``
     - ``qos`` replaced by ``urgent`` (1). New ``tid`` (``PortIdW``) and
       ``age`` (``AgeW``)
   * - ``opd_rq_ins_t``
     - New ``tid`` and ``age``
   * - New ``opd_rd_lend_t``
     - ``valid``, ``tid``
   * - ``opd_axi_port``
     - New output ``rd_lend_o`` (``opd_rd_lend_t``) and input
       ``rret_next_i`` (``opd_rtag_t`` with a valid bit)
   * - ``opd_axi_rd_split``
     - Rewritten around the two tables and two cursors. ``cfg_i.qos`` is
       used for the class. ``burst_push``, ``burst_full`` and the ROB slot
       ports are replaced by the table and slot chain interface to
       ``opd_rob``. New parameter ``RobEntries`` for the reserve
   * - ``opd_rob``
     - Burst FIFO and head register replaced by the R pick. Allocation
       pointer replaced by a free vector. New ``slot_burst`` and
       ``next_slot`` arrays. New input ``grant_urgent_i`` and output
       ``normal_room_o`` for the normal share of the slots
   * - ``opd_port_arb``
     - Read class from ``rd_line.urgent``, which includes the urgent port.
       Passes ``tid`` and ``age`` into ``rq_ins``
   * - ``opd_rd_queue``
     - New ``tid_q`` per entry, ``age_q`` loaded from ``rq_ins.age``, four
       registered lend inputs compared with ``port_q`` and ``tid_q``. New
       output ``chain_lend_o`` (``opd_widx_t``) toward the write queue. A
       registered read-after-read lend marks the older read of the line
       that a promoted read waits for
   * - ``opd_wr_queue``
     - New input ``chain_lend_i``, a registered source line and a second
       line match that lends the urgent class to the chain
   * - ``opd_rd_path``
     - New output ``rret_next_o``, the kept tag of the decode stage

The ``rd_lend`` outputs of the four ports pass through ``opd_top`` and
``opd_cmd_queue`` unchanged to the read queue. ``opd_regs`` adds
``QOS.interleave_off`` (bits 15:12).

7.9 Ordering model
------------------

The Murphi ordering model needs no change. It models lines and the order in
which reads and writes of one line enter the queues and issue. Per-ID order
is kept inside the port, after the read has entered its queue, and it
decides only which completed burst goes to R first. No rule of the port
changes which write a read returns, and promotion changes only priority.
The model's same-ID check (two reads of one ID return data in order) rests
on two facts that the port keeps: the lines of one ID enter the read queue in
AR order, because an ID is on at most one cursor and its bursts are split in
order from ``split_head``, and same-line reads issue in insertion order, which
is unchanged.

7.10 Tests
----------

The top-level tests below cover the change. Each is checked by the reference
model, which must track R order per ID instead of per port.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Check
   * - ``s6_other_id``
     - One non-urgent port takes a 64-line read with AxQOS 0 and, in the
       next cycle, a one-line read above ``QOS.qos_thresh`` with another ID
     - The urgent read completes within 128 cycles and returns before the
       64-line read
   * - ``s6_same_id``
     - As above with one ID
     - Both complete in AR order within ``128 + B_old`` cycles of the
       urgent AR
   * - ``rand_ids``
     - Random traffic on all four ports, eight IDs per port
     - Per-ID order, contiguous beats, cover point for a burst that returns
       before an older burst of another ID on its port
   * - ``urgent_bound_qos``
     - ``urgent_bound`` with the urgent class chosen by AxQOS on a port that
       also carries normal reads
     - Every urgent read within 128 cycles
   * - ``rob_full_urgent``
     - A port fills its normal ROB share with reads that the master holds
       on RREADY, then an urgent read with a new ID
     - The urgent read is accepted and completes within ``128 + B_R``
       cycles, not counting the cycles in which RREADY is low
   * - ``reset_mid_ids``
     - Reset while several IDs are partly split and partly returned, then
       an AR in the first cycle after initialization
     - No response of a dropped burst, new read returns correct data
   * - ``alert_mid_ids``
     - Parity error injected while two long bursts of different IDs and one
       urgent read are in flight
     - Every read returns correct data once, per-ID order, contiguous beats

8. Implementation
=================

8.1 Flow and constraints
------------------------

The block is implemented on ASAP7 with the stock OpenROAD flow. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve both the full-size synthesis (``make synth``)
and the layout (``make pnr``). With ``OPD_ASAP7_MACROS`` defined, the RAM
wrapper maps its arrays onto the register-file macros of the platform. Setup
and hold are checked at the slow (WC) and fast (BC) corners.

The constraints are listed in the table below. Every port other than
``clk_i`` has a minimum and a maximum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Ports
     - Minimum (ps)
     - Maximum (ps)
   * - Clock period
     - ``clk_i``
     - 2500
     - 2500
   * - Clock uncertainty
     - ``clk_i``
     - 20 (hold)
     - 50 (setup)
   * - Input delay
     - every input except ``clk_i``, ``rst_ni`` included
     - 32
     - 500
   * - Output delay
     - every output
     - -32
     - 500

The port delays count from the clock at the clock pin of one register of
the block (the first flop of the block by instance name, never a macro
clock pin), not from the clock edge at ``clk_i``. The flops of the SoC that drive and sample the ports sit
on the same clock tree as the block's own, so their clock arrives with the
insertion delay of that tree. Before CTS the reference pin has the ideal
clock, and synthesis and placement time the ports as from the clock edge.
After CTS it carries the propagated insertion delay of each corner, so an
input path is left with the skew between the reference and its capturing
flop. A virtual clock with a fixed source latency cannot follow the insertion
delay from one corner to the other. In ``opd_wr_path`` it runs from 172 ps to
278 ps at BC and from 281 ps to 405 ps at WC.

The minimum delays describe a flop of a neighbouring unit on the same tree,
clocked together with the reference. Its output changes no earlier than its
clock-to-output delay, 32.2 ps at the least for ``DFFHQNx1_ASAP7_75t_R`` in
the fast-corner library (5 ps clock slew, smallest load), so the minimum
input delay is 32 ps with no insertion delay added. The minimum output delay
of -32 ps requires each output to hold its value for 32 ps after the
reference edge, which is the input budget of the receiving unit, so the
budgets of two connected units close. The hold requirement of the ports is
given in section 2.1 of the Oropendola-DMC Interface Specification.

The layouts of section 8.3 were made with minimum delays of 150 ps on the
inputs and 50 ps on the outputs. The input figure counted the insertion
delay a second time, and the output figure let an output change 50 ps before
the edge. Their hold results at the ports therefore do not carry over to the
current constraints, and the units need new layouts with hold repair. On
``opd_wr_path``, in a check by hand after the flow's CTS commands and before
hold repair, with those earlier delays, no endpoint whose worst hold path
started at a port was within 20 ps of failing at either corner. All 4,015
endpoints below the 20 ps hold target at BC (178 of them below zero) started
at registers of the unit, and the repair in CTS added 7,418 buffers for them.

``rst_ni`` is timed as a data input because the integrator releases it
synchronously. Before placement its paths are left out of the timing of
``make synth``, because the reset net is not yet buffered.

Hold repair aims at 20 ps above zero, because the fast-corner hold slack of
the units otherwise lands within a few picoseconds of zero. The repair in
CTS and global route may use buffers up to half the instance count of the
unit (``syn/repair_budget.tcl``). At the default share of 20% it stopped
``opd_regs`` and ``opd_alert_replay`` in CTS while the port delays counted
from ``clk_i``. Pins keep the default spacing of the flow. At one track
apart the router met a metal spacing violation between the ``clk_i`` and
``rst_ni`` pins at the die edge.

8.2 Full-size synthesis
-----------------------

The full design is synthesized and timed at the slow corner by
``make synth``, with ideal clocks and wires. The runs are given in the table
below. The first is of the RTL before the module splits of section 2. The
second is of the RTL with the splits and the registered maintenance hold,
before the unit boundaries of sections 3.6, 3.7 and 4.8. The third is of the
RTL with those boundaries, the refresh rules of section 5.1 and the urgent
tie rule of section 4.4. The fourth adds the one-hot pick and the mode
register copies of the scheduler (section 3.7). The fifth
registers the maintenance request (section 5) and counts lost REF in the
spare count (section 5.1), on commit ac6b90c. The sixth is of the current
refresh rules of ``opd_maint`` (sections 5.1 and 5.4: the pull-in rule, the
release of a sequence when self-refresh is due, the refresh overrun, the
debt carried through self-refresh, the lag of lost SREs, the REF count
restart at an MRS to MR3 and the SRE floor of L - 1), on commit 41180bd. It
ran with ``NUM_CORES=6`` in 39.7 minutes, with a peak of 4.9 GB. The seventh
is of commit 1550bb2, with ``NUM_CORES=6`` in 41.6 minutes and a peak of
5.0 GB; its worst path inside one unit runs in ``opd_cmd_queue`` to
``urgent_act_o`` of the read queue, and its worst path between two units
from ``opd_alert_replay`` to ``opd_cmd_queue``. The eighth is of the
RTL with the row guards of section 4.4 and the park stack of section 7.4,
on commit f8b0bf0, with ``NUM_CORES=6`` in 76.0 minutes beside a run of the
test list and a peak of 5.5 GB. Its worst path inside one unit runs in the
read queue from the pending read index to a CAS candidate register, and its
worst path between two units from the mode copy ``write_miss_q`` of
``opd_scheduler`` through the PRE pick to ``urgent_act_o`` of the read queue
(+351.9 ps), with ``opd_alert_replay`` to ``opd_cmd_queue`` next
(+393.6 ps). The ninth is of the burst-age order of the read queue (section
4.4), on commit 45c7f6d, with ``NUM_CORES=6`` in 66 minutes of synthesis
beside a run of the test list and testbench builds, and a peak of 5.1 GB. Its
worst path inside one unit again runs in the read queue from the pending read
to a CAS candidate register (+295.4 ps), and its worst path between two units
from ``opd_alert_replay`` to ``opd_cmd_queue`` (+334.0 ps). The tenth is of
the current RTL, with the miss summaries and bank restraint of section 4.4 and
the REF fence of section 5, on commit 3c31dfa, with ``NUM_CORES=6`` in 59
minutes of synthesis beside a run of the test list, and a peak of 5.2 GB. Its
worst path inside one unit runs in the read queue from the pending read index
to a miss candidate register (+291.3 ps), and its worst path between two
units from ``opd_scheduler`` to ``opd_cmd_queue`` (+367.8 ps). A run before
the miss summaries were registered in the command queue gave +240.7 ps, on a
path from the write queue's RMW class through that merge, the direction rules
and the PRE pick back into the read queue. Runs between the sixth and the
seventh are not in the table.

.. list-table::
   :header-rows: 1

   * - Measure
     - Before the splits
     - Before the boundaries
     - With the boundaries
     - One-hot pick
     - Registered request
     - Refresh rules
     - Commit 1550bb2
     - Commit f8b0bf0
     - Commit 45c7f6d
     - Current RTL
   * - Cells
     - 1,168,211
     - 1,152,289
     - 1,145,529
     - 1,163,120
     - 1,157,824
     - 1,159,399
     - 1,199,950
     - 1,231,704
     - 1,263,852
     - 1,296,225
   * - Cell area
     - 149,031 um2
     - 146,142 um2
     - 147,189 um2
     - 148,873 um2
     - 148,244 um2
     - 148,233 um2
     - 152,690 um2
     - 156,198 um2
     - 159,406 um2
     - 162,939 um2
   * - Command queue, cells and area
     - 525,818 and 60,300 um2
     - 504,226 and 56,772 um2
     - 502,157 and 56,604 um2
     - 517,833 and 58,114 um2
     - 512,458 and 57,430 um2
     - 511,035 and 57,235 um2
     - 513,387 and 57,573 um2
     - 533,030 and 59,317 um2
     - 561,352 and 62,059 um2
     - 592,936 and 65,164 um2
   * - Worst setup slack, WC
     - +3.9 ps
     - +7.5 ps
     - +55.6 ps
     - +47.1 ps
     - +304.0 ps
     - +306.6 ps
     - +310.7 ps
     - +310.8 ps
     - +295.4 ps
     - +291.3 ps
   * - Failing endpoints, WC
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Worst slack of a path inside one unit
     - +382.6 ps
     - above +400 ps
     - +58.3 ps
     - +99.5 ps
     - +304.0 ps
     - +306.6 ps
     - +310.7 ps
     - +310.8 ps
     - +295.4 ps
     - +291.3 ps
   * - Worst slack of a path between two units
     - +3.9 ps
     - +7.5 ps
     - +55.6 ps
     - +47.1 ps
     - above +400 ps
     - above +400 ps
     - +370.9 ps
     - +351.9 ps
     - +334.0 ps
     - +367.8 ps
   * - Paths between two units below 280 ps
     - not reported
     - not reported
     - 2,909
     - 2,204
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0

The unit layouts time each unit against the port budgets of the SDC, so a
path from a register of one unit to a register of another is timed only
here. ``make synth`` therefore sorts the worst four paths of every endpoint
within 400 ps of the clock into paths inside one unit and paths between two
units, and leaves out paths from or to a port of ``opd_top``. A path between
units that is not among the four worst of its endpoint is not counted, and
a path that leaves a unit and returns to it, such as queue to scheduler to
queue, counts as inside that unit. Every path between two units in the window
is listed with its unit pair, slack, start pin and end pin in
``crossing.txt`` of the build folder, and the summary gives the worst slack of
each unit pair and the number of paths below 280 ps, the wire margin that the
unit layouts lose.

The unit pairs within 400 ps of the clock in the last four runs are listed
below with their worst slack.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before the boundaries
     - With the boundaries
     - One-hot pick
     - Registered request
   * - ``opd_regs``
     - ``opd_cmd_queue``, through a port and the arbiter
     - +7.5 ps
     - above +400 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_regs``
     - ``opd_axi_rd_split`` of the four ports
     - +370.4 to +397.1 ps
     - above +400 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_alert_replay``
     - ``opd_bank_timing``
     - +136.5 ps
     - above +400 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_alert_replay``
     - ``opd_cmd_queue``
     - +230.9 ps
     - above +400 ps
     - +396.0 ps
     - above +400 ps
   * - ``opd_scheduler``
     - ``opd_bank_timing``
     - +254.2 ps
     - above +400 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_rd_path``
     - ``opd_rob`` of the four ports
     - +265.8 to +341.7 ps
     - above +400 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_scheduler``
     - ``opd_cmd_queue``
     - above +400 ps
     - +249.6 ps
     - above +400 ps
     - above +400 ps
   * - ``opd_maint``
     - ``opd_cmd_queue``
     - above +400 ps
     - +55.6 ps
     - +47.1 ps
     - above +400 ps
   * - ``opd_maint``
     - ``opd_bank_timing``
     - above +400 ps
     - +56.5 ps
     - +165.7 ps
     - above +400 ps

In the third run every pair of the run before the boundaries was above the
280 ps wire margin, and two pairs had come into the window. The paths from
``opd_maint`` start at its configuration copy (the refresh mode) and run
through the refresh floors of section 5.1 and the maintenance request into
the pick, ending in the urgent candidates of the read queue and in the
timing checker. The paths from ``opd_scheduler`` into the command queue ran
from the mode register ``write_q`` through the CAS pick into the WDB pin
counts (``pins_q``) of the write queue (+249.6 ps, and +21.3 ps in a run
before the urgent tie rule, with ``write_q`` driving 40.6 fF at a 585 ps
slew from one flop).

With the one-hot pick the write queue takes one-hot copies of the pick and
the CAS pick its own copy of the mode register (section 3.7), and the pair
from ``opd_scheduler`` to the command queue left the 400 ps window. The
paths from ``opd_maint`` remained: +47.1 ps into the urgent candidates of
the read queue and +165.7 ps into the timing checker, all starting at the
configuration copy of ``opd_maint``. Their slack moved between runs with
the mapping of the refresh floors, so the +47.1 ps against the +55.6 ps of
the third run was not a change of the path. The worst path inside one unit
was +99.5 ps, inside ``opd_maint``.

With the registered request the maintenance request leaves ``opd_maint`` from a
register (section 5), and no path between two units is within 400 ps of the
clock. The worst path of the design, +304.0 ps, runs inside the command
queue from ``rmw_prio_o`` of the write queue to the urgent ACT candidates of
the read queue. ``opd_maint`` is 6,001 cells (872.6 um2), and the 280 ps aim
holds for every path between units.

8.3 Layout
----------

The full design is far past 40,000 cells, so ``make pnr`` lays out the units
of ``opd_top`` one at a time from the list in ``syn/pnr_units.txt``. A line
of the list gives the unit, its core utilization, its top parameters and any
flow settings for that unit alone (``NAME=value``, with commas standing for
spaces). A unit past 40,000 cells runs at a reduced size set by its
parameters. ``syn/run_pnr.sh`` stops a unit that is still past 40,000 cells
after synthesis, and that unit fails the check. A unit that stops before
its sign-off report leaves the reason in its folder, and the check prints it
in its row. The units run one at a time unless ``PNR_JOBS``
is set, because the detailed router of the larger units peaks at 12 to
19 GB and two of them at once can exhaust a machine of 24 GB.

The units are listed in the table below. The full-size counts come from
``make synth`` on the design with the per-ID read return (1,145,180 cells in
all). The layout counts are those of the unit synthesized alone at its layout
size, before placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at full size
     - Layout size
     - Cells at layout size
     - Core utilization (%)
   * - ``opd_dfi_cmd``
     - 755
     - full size
     - 771
     - 10
   * - ``opd_maint``
     - 3,020
     - full size
     - 9,433
     - 20
   * - ``opd_scrub``
     - 1,069
     - full size
     - 1,186
     - 10
   * - ``opd_init_seq``
     - 1,625
     - full size
     - 2,017
     - 20
   * - ``opd_port_arb``
     - 4,323
     - full size
     - 4,210
     - 2.5
   * - ``opd_alert_replay``
     - 17,033
     - full size
     - 16,315
     - 20
   * - ``opd_regs``
     - 10,447
     - full size
     - 10,353
     - 20
   * - ``opd_bank_timing``
     - 54,370
     - ``Ranks`` 1
     - 24,466
     - 30
   * - ``opd_wr_path``
     - 24,146
     - full size
     - 24,823
     - 10
   * - ``opd_rd_path``
     - 34,982
     - full size
     - 35,107
     - 35
   * - ``opd_axi_rd_split``
     - 25,422
     - full size
     - 28,526
     - 20
   * - ``opd_axi_wr_split``
     - 23,664
     - full size
     - 23,709
     - 20
   * - ``opd_rob``
     - 52,830
     - ``RobEntries`` 32, ``Bursts`` 8
     - 23,585
     - 20
   * - ``opd_rd_queue``
     - part of ``opd_cmd_queue``
     - ``Depth`` 8
     - 30,739
     - 20
   * - ``opd_wr_queue``
     - part of ``opd_cmd_queue``
     - ``Depth`` 8
     - 38,463
     - 20
   * - ``opd_cmd_queue``
     - 521,139
     - ``RdqEntries`` 9, ``WrqEntries`` 2, ``Ranks`` 1, flat
     - 37,797
     - 20
   * - ``opd_scheduler``
     - 64,999
     - ``Ranks`` 1
     - 24,782
     - 20

The layout counts of ``opd_dfi_cmd``, ``opd_maint``, ``opd_scrub``,
``opd_init_seq``, ``opd_alert_replay``, ``opd_rob``, ``opd_rd_path``,
``opd_scheduler``, ``opd_rd_queue``, ``opd_wr_queue`` and ``opd_cmd_queue``
are those of their layouts on the current RTL (below). The refresh rules of
section 5 have grown ``opd_maint``, which ``make synth`` now gives as 8,878
cells at full size.

The four ports are identical apart from ``PortIdx``, so port 0 stands for
all of them, and its front end is laid out as its three sub-units. Their full
sizes are the counts of port 0. The reorder buffer keeps its 32 line slots,
which sit in register-file macros, and is reduced to 8 burst records. At 16
slots the slot data falls below the macro threshold of the RAM wrapper and is
built from flops, which gives 73,073 cells.

With the burst-age order and the miss summaries of section 4.4 the read
queue is 30,739 cells at 8 entries and the write queue 38,463, by the
synthesis step of their layouts on the current RTL. The figures in the rest of this paragraph and the
next are of earlier RTL. The read queue was 26,812 cells at 8 entries, 38,030
at 12 and 50,144 at 16.
The queues are laid out alone at 8 entries. The read queue has no urgent
reserve of its own, so it runs at 8 entries although ``opd_top`` takes at
least 9 (section 2.1). Its counts are those of the RTL before the area
reduction described below. On that RTL the write queue was 33,886 cells at
8 entries and 49,513 at 12.

The command queue at the smallest sizes that ``opd_top`` accepts was 44,933
cells with two ranks. With ``Ranks`` 1 (section 2.1), which leaves out the
picks and candidate registers of the second rank, it is 35,481 cells and
4,215 um2, below the 40,000-cell limit, so it keeps its listed parameters.
The write queue at 8 entries is now 33,392 cells and 4,048 um2. These two
counts were measured by the synthesis step of ``make pnr``
(``syn/run_pnr.sh``) on the RTL of commit ac6b90c. The runs of 2cb277b
gave the same counts, and both units have since been laid out. The sizes within the command queue are given in the table below.

.. list-table::
   :header-rows: 1

   * - Part of ``opd_cmd_queue``
     - Cells
     - Area (um2)
   * - ``opd_rd_queue`` at 9 entries
     - 22,030
     - 2,576
   * - ``opd_wr_queue`` at 2 entries
     - 9,755
     - 1,238
   * - Own logic
     - 3,696
     - 401
   * - Whole unit
     - 35,481
     - 4,215

The burst-age order of the read queue and the miss summaries of section 4.4
grew the command queue.
On commit 800859a its hierarchical synthesis at these sizes gave 41,551
cells (read queue with its picks 25,591, write queue with its pick 11,439,
own logic 4,521), past the
40,000-cell limit, and ``make pnr`` stopped it. In hierarchical synthesis the
constants of the one-rank size do not cross the boundaries of the two queues
and their picks, so the merge of the bank summaries of the second rank, for
example, is kept. The command queue is therefore synthesized flat for its
layout (``SYNTH_HIERARCHICAL=0``), like the timing checker, which gives
37,797 cells and 4,585 um2 from the same RTL.

The scheduler, like the timing checker, is laid out with one rank
(section 2.1). The 70 cells of ``opd_top`` outside its units are not laid
out, and neither are the configuration copy and the enable flop of
``opd_axi_port``, whose three sub-units are laid out.

The timing checker is synthesized flat for its layout
(``SYNTH_HIERARCHICAL=0``), and its count above is that of the flat netlist.
Hierarchical synthesis gave 30,364 cells, 1,500 of which drive nothing,
among them 625 configuration flops of fields that the unit does not read.
The floorplan step removes such cells before its first timing update. The
first flop by name, which the SDC takes as the reference of every port delay,
was one of them, and OpenROAD then stopped with signal 11 while it seeded the
input arrivals (``check_setup`` in ``2_1_floorplan``), on ac6b90c and again
on 2cb277b. The flat netlist has
no unused flops, and its reference flop is ``cfg_q[179]``.

The read queue was then reduced in area. The age matrix holds one bit per
pair of entries (section 4.4), the candidates of a group take its rank and
bank group from the group number, the miss keys read one OR of the ACT and
PRE readiness, and the any-hit vector of each bank comes from the tree that
counts two hits. The table below gives the read queue synthesized alone at
full size by the synthesis step of ``syn/run_pnr.sh``, before and after. The
picks are unchanged, so their small differences come from the mapping.

.. list-table::
   :header-rows: 1

   * - Part of ``opd_rd_queue``
     - Cells before
     - Area before (um2)
     - Cells after
     - Area after (um2)
   * - Own logic
     - 134,295
     - 15,440
     - 131,364
     - 15,137
   * - ``opd_age_matrix``
     - 35,569
     - 5,427
     - 20,511
     - 2,790
   * - CAS and miss picks (each)
     - 26,419
     - 2,758
     - 26,878
     - 2,797
   * - Forward pick
     - 13,957
     - 1,489
     - 13,435
     - 1,433
   * - Whole queue
     - 236,659
     - 27,871
     - 219,065
     - 24,954

The netlists were timed with OpenSTA at the slow corner and the port budgets
of the SDC. The worst path to the candidate registers (``cas_o``, ``miss_o``,
``fwd_o``) starts at ``ready_i`` and has 88.1 ps of slack before and
113.1 ps after. Before the change the worst path from ``ctl_i`` to a
register ended in ``rar_lend_idx_q`` (1,061.2 ps of slack at the 500 ps
input budget). After it no path from ``ctl_i`` reaches ``rar_lend_idx_q``,
and the worst from ``ctl_i`` to a register ends in ``cas_o`` (1,362.0 ps).
The write queue before the change is 286,015 cells and 32,328 um2 (own logic
165,507 cells, its age matrix 26,191), and it has not been synthesized after
it.

The port arbiter has 4,338 pins. At 3.5% utilization its pins filled 88% of
the pin positions on M4 and M5, and global placement was still iterating on
routing overflow after 30 minutes. It is placed on a 2.5% core with pins on
M4 to M7 and without routability-driven global placement.

The scheduler has 5,285 pins, and at 20% utilization the pin placer found
4,896 positions on M4 and M5, so the first run stopped in pin placement. Its
pins are placed on M4 to M7, which gives 8,552 positions at the same core.

The register-file macros of ``opd_wr_path``, ``opd_rd_path`` and ``opd_rob``
are placed by ``syn/macro_rows.tcl`` rather than by the macro placer. Every
pin of these macros sits on M4 along one short edge. In the earlier runs the
macro placer packed the nine write buffer macros of ``opd_wr_path`` into one
corner of the core, 2 um apart, and global routing overflowed in front of
their pin edges, where the data inputs from the die edge meet the macros.
The script sets the macros in rows across the core, each at the east end of
its own slot with a channel of at least 15 um in front of its pins. These
units also place their pins on M4 to M7, and run CTS with a leaf buffer for
each macro, which drives its ``wclk`` and ``rclk`` pins only
(``-macro_clustering_size 2`` within 10 um). With up to four macros on one
leaf, the clock wire from the leaf buffer to a ``wclk`` pin of
``opd_wr_path`` took 369 ps after global routing (94.5 ps with placement
parasitics) and broke hold at BC by -233.5 ps. A cluster size of 1 crashes
CTS (signal 11 while the clock nets are written). Global routing of
``opd_wr_path`` still runs with ``-allow_congestion``, so that any overflow
left is counted by the detailed router. A lower layer adjustment was not an
option, because the platform sets it at floorplan time and
``ROUTING_LAYER_ADJUSTMENT`` has no effect.

The hold check keeps 20 ps of the 50 ps clock uncertainty. Launch and
capture of a hold check share one clock edge, so the cycle jitter within the
50 ps cancels, and after CTS the skew is propagated rather than estimated.
With 50 ps the repair in CTS of ``opd_wr_path`` added 7,418 hold buffers
between registers (section 8.1). The repair still aims 20 ps above zero.
Against the earlier runs, the hold slack of every result below is therefore
30 ps less strict. The port delays count from the first flop of the unit by
instance name, never from a macro clock pin, so that every run of a unit
picks the same reference.

The RTL of every unit in the table below is that of the current commit.
``opd_cmd_queue``, ``opd_maint``, ``opd_rd_queue`` and ``opd_wr_queue``
ran by ``make pnr`` with ``PNR_UNITS`` on a copy of commit 2dad24d (the RTL
and settings of the current commit), ``opd_rd_path`` by the same steps on a
copy of commit 800859a (the same RTL, at its current utilization), one unit
at a time with eight threads, in 69, 10, 51, 65 and 70 minutes. Nothing
else ran beside the first four, and short synthesis runs of the command
queue ran beside ``opd_rd_path``. ``opd_scheduler`` ran on a copy of commit
326f352, with the bank restraint and the REF fence, in the same way, in
48.5 minutes. ``opd_rob``, whose RTL holds the row guards and the park
stack, ran on a copy of commit 2774ab9 with ``NUM_CORES=6``, and in its
first nine minutes a top-level Verilator build of 76 seconds and testbench
runs ran beside it. The package type that changed after it, the scheduler
candidates, is used only by ``opd_cmd_queue``, ``opd_scheduler`` and
``opd_top``. ``opd_port_arb``, ``opd_alert_replay``, ``opd_regs`` and
``opd_bank_timing`` ran on a copy of commit 1550bb2 with eight threads and
nothing else on the machine (3.4 to 41.4 minutes each). ``opd_dfi_cmd``,
``opd_scrub`` and ``opd_init_seq`` ran there too, and again by ``make pnr``
with ``PNR_UNITS`` on a copy of commit d1c02d8, with eight threads beside a
CI run, and gave the same figures both times.
``opd_axi_wr_split`` and ``opd_wr_path`` ran on a copy of commit a6a1582
with ``NUM_CORES=6``, and ``opd_axi_rd_split`` on a copy of commit df2920c.
The package constant that changed after a6a1582, the reorder-buffer
reserve, is read only by ``opd_rob``, ``opd_axi_rd_split`` and
``opd_top``. Beside the runs on a6a1582 and df2920c ran top-level Verilator
builds, one at a time, and testbench runs, and beside the run of
``opd_axi_rd_split`` also a CI run on two cores. Two earlier attempts at
``opd_rd_queue`` and ``opd_cmd_queue``, run side by side, and one at
``opd_axi_wr_split`` were stopped by the kernel for lack of memory in the
detailed router, when testbench builds ran beside them; the flow took each
up again from its global route. The units on 1550bb2 had been laid
out before on commit fb787bf, with the same RTL, and gave the same worst
setup slack wherever a figure of that run was kept. ``opd_rd_queue`` gave
the same figures as a run of ``make pnr`` on commit 800859a that was
reported from another machine of this size. The results of the eight units
laid out by these two sets of runs were collected in one build folder, and
those of the other nine come from the earlier runs above, so no single run
of ``syn/check_pnr.py`` covers all 17. A run of all 17 one at a time was not
made. The layouts of the five units on 2dad24d and 800859a and that of
``opd_scheduler`` took 5.2 hours together.

The results are given in the table below, as ``syn/check_pnr.py`` reports
them. Slack and TNS are in ps, and a unit passes with every net routed, no
violation left by the router and no negative slack at WC or BC. The drop is
the worst setup slack of the floorplan before placement less the routed
worst setup slack at WC, the margin that a path between two units needs in
``make synth``. The peak memory is the largest resident size of any step of
the flow, which was the detailed router in every unit. Every unit listed
had zero unrouted nets and zero router violations.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - WNS WC
     - Hold WC
     - WNS BC
     - Hold BC
     - Drop
     - Peak memory (GB)
     - Result
   * - ``opd_dfi_cmd``
     - d1c02d8
     - 1273.8
     - 31.9
     - 1643.7
     - 13.6
     - 257.0
     - 2.7
     - pass
   * - ``opd_maint``
     - 2dad24d
     - 471.8
     - 44.8
     - 1252.5
     - 18.1
     - 338.1
     - 5.1
     - pass
   * - ``opd_scrub``
     - d1c02d8
     - 1312.8
     - 28.1
     - 1672.0
     - 16.2
     - 270.3
     - 2.9
     - pass
   * - ``opd_init_seq``
     - d1c02d8
     - 1130.7
     - 28.9
     - 1304.5
     - 17.1
     - 73.8
     - 3.1
     - pass
   * - ``opd_port_arb``
     - 1550bb2
     - 179.6
     - 7.4
     - 848.2
     - 9.4
     - 384.9
     - 14.5
     - pass
   * - ``opd_alert_replay``
     - 1550bb2
     - 148.0
     - 28.5
     - 884.0
     - 8.6
     - 274.9
     - 8.8
     - pass
   * - ``opd_regs``
     - 1550bb2
     - 554.9
     - 27.4
     - 1323.9
     - 16.9
     - 622.4
     - 7.1
     - pass
   * - ``opd_scheduler``
     - 326f352
     - 26.7
     - 36.7
     - 740.2
     - 17.6
     - 293.4
     - 12.8
     - pass
   * - ``opd_bank_timing``
     - 1550bb2
     - 1124.3
     - 31.2
     - 1568.1
     - 16.7
     - 344.7
     - 10.2
     - pass
   * - ``opd_axi_wr_split``
     - a6a1582
     - 784.9
     - 28.3
     - 1374.8
     - 16.1
     - 577.3
     - 11.2
     - pass
   * - ``opd_rd_queue``
     - 2dad24d
     - 57.7
     - 21.5
     - 1072.9
     - 7.9
     - 621.2
     - 14.3
     - pass
   * - ``opd_wr_queue``
     - 2dad24d
     - 185.0
     - 40.0
     - 1116.5
     - 10.2
     - 554.0
     - 18.4
     - pass
   * - ``opd_cmd_queue``
     - 2dad24d
     - 231.5
     - 10.2
     - 1148.6
     - 7.6
     - 589.3
     - 18.5
     - pass
   * - ``opd_wr_path``
     - a6a1582
     - 911.9
     - 29.8
     - 1422.2
     - 0.2
     - 645.2
     - 17.8
     - pass
   * - ``opd_rob``
     - 2774ab9
     - 89.5
     - 9.6
     - 1045.6
     - 12.3
     - 455.7
     - 12.7
     - pass
   * - ``opd_axi_rd_split``
     - df2920c
     - 73.7
     - 36.8
     - 951.2
     - 6.7
     - 523.0
     - 15.6
     - pass
   * - ``opd_rd_path``
     - 800859a
     - 356.0
     - 31.9
     - 1275.3
     - 14.8
     - 548.6
     - 17.5
     - pass

The drop of 13 of the 17 units is above the 280 ps margin of the paths
between units in section 8.2; only ``opd_dfi_cmd``, ``opd_scrub``,
``opd_init_seq`` and ``opd_alert_replay`` stay below it.
Whether the drop falls on paths that leave the unit was not checked for
these runs.

``opd_rd_path`` is laid out at 35% core utilization. At 10% and 20% it
needed more memory to route than the build machine has (23.5 GB, no swap).
Three attempts at 10%, with the same RTL, were stopped by the kernel for
lack of memory early in the first iteration of the detailed router, and at
20% the router's own count of its memory rose with the share of the first
iteration done (8.2 GB at 10%, 15.5 GB at 20% and 18.3 GB at 30%). Neither
two allocation arenas (``MALLOC_ARENA_MAX=2``) nor two threads changed that
growth. The detailed router splits the core into tiles of seven by seven
GCells, one worker each, and routes them in four interleaved sets. Every
routed worker of a set is kept until the set ends (up to 1,024 at a time),
and at 35% the core holds 265 by 265 GCells, about 360 workers a set, so
the peak grows with the core area rather than with the number of threads.
A layout at 20% passed on commit 1550bb2 only with a 24 GB swap file added to the machine,
with a peak of 23.2 GB resident.

At 35% the core is 22,237 um2 instead of 38,966 um2, and the 5,196 pins of
the unit take under half of the 10,904 pin positions on M4 to M7. In the
layout of the table, run as given above, global routing left
no overflow. The first iteration of the detailed router ended with 9,807
violations at 16.2 GB, the later ones left 960, 439, 3, 1, 1 and then
none, and the router peaked at 17.5 GB resident. The whole flow took 70
minutes, of which the detailed route took 37.

8.4 Netlist checks
------------------

The netlist of the whole design is too large to simulate within the memory
of the build machine, so ``make netlist`` checks the units of ``opd_top`` one
at a time, each netlist put in place of the RTL of its unit inside the RTL
top. The units are listed in ``dv/netlist/units.txt``. A line gives the
module, the top-level build that it joins, the testbench sizes of that build
(``full`` or ``small``) and the parameters that its parent passes at those
sizes. A unit with ``PortIdx`` has one line per port, because the port number
is a constant of its logic.

Each line is synthesized alone by the ``synth`` step of the OpenROAD flow
with ``syn/config.mk`` and ``syn/constraint.sdc``, with ``DESIGN_NAME`` set
to the module and the parameters given as ``VERILOG_TOP_PARAMS``. Yosys then
replaces every cell by the function of its typical-corner Liberty cell and
flattens the unit into one module, named after the line
(``dv/netlist/flatten.tcl``). A cell without a
function is left as an instance and fails the unit. The register-file macros
keep the simulation models of ``syn/models``.

Two checks are run on every unit:

- Reset from X. The flattened netlist is simulated alone in Icarus from X.
  Every input other than the clock and reset is held at zero (one for
  active-low inputs, by the ``_n`` suffix). The bench ports are written from
  the netlist header by ``dv/netlist/bench.awk``. Reset is held for 16 cycles and
  released, and every control output must be known in each of the next 64
  cycles. Every output is a control output except the payloads named on the
  line of the unit, which may stay unknown until their first transfer.
  ``data=`` names a payload port qualified by a valid output of its own, and
  ``valid=`` a struct port of which only the valid bit at the top of each
  struct is checked.
- Smoke. The units of one build replace their RTL together. Each keeps the
  ports and parameters of its RTL in a wrapper, which instantiates the
  netlist synthesized with the same parameter values and stops elaboration
  on any other value (``dv/netlist/wrapper.awk``). The top-level testbench is built by
  ``dv/run_tests.sh`` at the sizes of the build and runs ``smoke`` with
  seed 1.

Every step, the smoke builds included, is held to ``NETLIST_MEM_GB`` (10 GB
by default) of address space per process. With an earlier testbench the
compiler of the ``port`` and ``queue`` smoke builds ran out of address space
at 10 GB; the latest run used ``NETLIST_MEM_GB=16`` and was not repeated at
the default. A failed or timed-out step or a missing netlist fails the
target. The run is controlled by the variables below.

- ``NETLIST_UNITS`` selects units by module name.
- ``NETLIST_JOBS`` sets how many lines are checked at once (2 by default).
- ``NETLIST_LAUNCH`` gives a command that the top-level builds are started
  under, such as a job-slot wrapper.
- ``NETLIST_REUSE=1`` keeps a finished synthesis of an earlier run in the
  same folder, which is valid only for unchanged RTL.
- ``NETLIST_SMOKE=0`` leaves out the top-level builds, and the target then
  fails.

Every unit of ``opd_top`` is listed except ``opd_axi_port``, which is
checked as its read split, write split and reorder buffer. The command queue is checked at the sizes of the small testbench build,
because at 64 entries it is past 500,000 cells. The other units are checked
at full size.

The latest run was made on commit 7dcb4ea, the current RTL, in two parts.
The first ran the whole target (``NETLIST_REUSE=1``): it reused the
synthesis of every unit but ``opd_rob`` from a run on commit 62f984e, whose
RTL differs from the current one only in ``opd_rob``, synthesized the four
``opd_rob`` lines again, and ran every X check and the three smoke builds.
The ``core`` and ``queue`` builds passed ``smoke``, and the ``port`` build
stopped on the connection of the age matrix port, which the RTL declares as
an unpacked array and the netlist as one vector. The wrapper now packs such
ports (``dv/netlist/wrapper.awk``), and the second part ran the ``port``
units alone (``NETLIST_UNITS``) with that wrapper, where ``smoke`` passed.
The synthesis figures below are those of the run in which each line was
synthesized, the ``opd_rob`` lines in the latest run and the others on commit
62f984e. Synthesis time is the wall time of the flow step and its memory the
peak resident size of the step. The results are given in the table below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Synthesis
     - Reset from X
     - Smoke build
     - Smoke
   * - ``opd_dfi_cmd``
     - none
     - 771
     - 0.2 min, 0.28 GB
     - pass
     - core
     - pass
   * - ``opd_maint``
     - none
     - 8,914
     - 0.4 min, 0.31 GB
     - pass
     - core
     - pass
   * - ``opd_scrub``
     - none
     - 1,186
     - 0.3 min, 0.28 GB
     - pass
     - core
     - pass
   * - ``opd_init_seq``
     - none
     - 2,017
     - 0.3 min, 0.29 GB
     - pass
     - core
     - pass
   * - ``opd_alert_replay``
     - none
     - 16,376
     - 0.5 min, 0.34 GB
     - pass
     - core
     - pass
   * - ``opd_regs``
     - none
     - 10,440
     - 0.4 min, 0.32 GB
     - pass
     - core
     - pass
   * - ``opd_bank_timing``
     - none
     - 57,330
     - 1.5 min, 0.46 GB
     - pass
     - core
     - pass
   * - ``opd_scheduler``
     - none
     - 61,411
     - 1.8 min, 0.56 GB
     - pass
     - core
     - pass
   * - ``opd_port_arb``
     - ``RdqEntries`` 64, ``WrqEntries`` 64
     - 5,744
     - 0.3 min, 0.31 GB
     - pass
     - core
     - pass
   * - ``opd_wr_path``
     - ``WdbDepth`` 64
     - 25,017
     - 0.5 min, 0.36 GB
     - pass
     - core
     - pass
   * - ``opd_rd_path``
     - none
     - 35,107
     - 0.6 min, 0.41 GB
     - pass
     - core
     - pass
   * - ``opd_axi_wr_split``
     - none
     - 23,523
     - 0.4 min, 0.35 GB
     - pass
     - core
     - pass
   * - ``opd_axi_rd_split``
     - ``PortIdx`` 0 to 3, ``Bursts`` 32
     - 34,465 to 34,707
     - 1.0 min, 0.56 to 0.57 GB
     - pass
     - port
     - pass
   * - ``opd_rob``
     - ``PortIdx`` 0 to 3, ``RobEntries`` 32, ``Bursts`` 32
     - 57,639 to 58,086
     - 1.1 to 1.5 min, 0.66 to 0.67 GB
     - pass
     - port
     - pass
   * - ``opd_cmd_queue``
     - ``RdqEntries`` 16, ``WrqEntries`` 16
     - 113,239
     - 2.6 min, 0.70 GB
     - pass
     - queue
     - pass

Each build passed ``smoke`` with all of its units in place together. The
builds are listed in the table below. Build time is the wall time of the
Verilator build, on a machine shared with a CI run on two cores and, for
the ``core`` build, with ``make synth``, and memory its peak resident size.

.. list-table::
   :header-rows: 1

   * - Build
     - Testbench sizes
     - Units
     - Build time
     - Build memory
     - Smoke
   * - ``core``
     - full
     - 12
     - 24 min
     - 5.0 GB
     - pass
   * - ``port``
     - full
     - 8 netlists of 2 units
     - 25 min
     - 6.1 GB
     - pass
   * - ``queue``
     - small
     - 1
     - 15 min
     - 2.3 GB
     - pass

The first part took 53 minutes and the second 28 minutes. No single run of
the whole target has passed with the current wrapper.

The checks have the limitations below.

- The netlist of ``opd_top`` as a whole is never simulated. The logic of
  ``opd_top`` and of ``opd_axi_port`` outside the listed units stays RTL in
  every run.
- ``smoke`` carries one read and one write, so the netlists see little
  traffic in the testbench. Verilator starts their flops from random values,
  not from X.
- The X check holds the configuration inputs at zero rather than at the
  reset values of the registers, and it runs each unit alone with idle
  inputs.
- The cell models are zero-delay Liberty functions of the typical corner.
  Timing is checked by ``make synth`` and ``make pnr`` only.
- ``opd_cmd_queue`` is checked at 16 entries per queue, not at 64.
- A wrapper compares only the parameters listed for its unit. A parameter
  that the parent sets away from its default but that is not listed is not
  caught, and the netlist then holds the default.
