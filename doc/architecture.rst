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
   * - ``opd_regs``
     - APB4 registers, configuration, status, error logs, counters,
       interrupts
   * - ``opd_ram_1r1w``
     - RAM wrapper with a behavioral model and an ASAP7 macro view

Refresh, ZQ calibration, power-down, self-refresh, the patrol scrubber and
alert recovery are not built yet. Their request inputs are tied inactive in
``opd_top``.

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
     - AR handshake into the port input register
   * - T1
     - Split to the first line, ROB slot, address map, arbitration, read
       queue write. A new entry is also written straight into an empty first
       stage candidate slot
   * - T2
     - Second pick stage from registered candidates and registered readiness.
       The read-against-write CAM runs beside it and cancels a CAS picked for
       the new entry on a hit. Issue bundle register
   * - T3
     - Command encode, phase, CS_n, CA parity, DFI output register
   * - T4
     - Command on the DFI

A closed-bank read adds the ACT-to-CAS distance, ``ceil((tRCD + act_phase -
rd_phase) / 4)`` cycles.

3.2 Read return
---------------

The DFI cycle that carries the last data beat is D. In D+1 the registered DFI
input is DBI-decoded and ECC-corrected, in D+2 the corrected line is routed to
its port and loads the R output register when it is the next line due, and the
first R beat is valid in D+3.

4. Unit interfaces
==================

4.1 Timing of the issue bundle
------------------------------

``opd_scheduler`` forms one bundle per cycle (``opd_bundle_t``): one CAS, one
ACT and one PRE or maintenance command. The bundle appears twice.

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
     - Consumers
   * - ``pick``
     - Cycle N, combinational from the second pick stage
     - ``opd_bank_timing`` (readiness for N+1), ``opd_cmd_queue`` (entry
       removal, row-hit update)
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
valid and ready. A write line carries its 512 data bits and 64 byte strobes. A
granted write line is in the write queue at the end of the grant cycle, so the
port counts it toward the B response of its burst. A read line carries the ROB
slot that its data returns to.

4.3 Arbiter to queues
---------------------

The arbiter applies the address map (``opd_addr_map``) to every offered line,
chooses at most one read and one write per cycle and writes them into the
queues (``rq_ins``, ``wq_ins``). The queues publish registered free counts.
The arbiter grants a normal read only while ``rq_free`` exceeds the
reservation of eight urgent entries, an urgent read while it is non-zero, and
a write while ``wq_free`` is non-zero and ``wdb_stall`` is low.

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
class) and ``opd_sched_ctl_t`` (mode, blocks and policy state that qualify
first-stage eligibility). Both types are defined in the queue and scheduler
section of ``opd_pkg``.

4.5 Timing checker
------------------

``opd_bank_timing`` takes ``pick`` and publishes ``ready`` (``opd_ready_t``)
and ``rows`` (``opd_rows_t``) as registers. A bit of ``ready`` that is set in
cycle N+1 means the command may issue in cycle N+1, counting every command in
``pick`` up to cycle N. ``rd`` and ``wr`` include the bank, bank-group, rank and
channel rules, the open row of the bank and the data-bus turnarounds. ``rows``
is the open-row table after every ACT, PRE, PREA, REF and auto-precharge up to
cycle N.

4.6 Data paths
--------------

``opd_rd_path`` publishes one returned line per cycle as ``rret``
(``opd_rret_t``), registered. Ports take lines with ``tag.dst == DstPort`` and
their own port index, and write them into ROB slot ``tag.slot``.
``opd_wr_path`` takes lines with ``tag.dst == DstMerge`` into its merge FIFO.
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
``mnt_hold`` for the ranks it needs, offers ``mnt_req`` and sees ``mnt_gnt`` in
the cycle its command is picked. While a rank is held the scheduler issues no
new ACT or CAS to it. ``quiesce_req`` stops every queue command, and
``quiesce_ack`` is raised once every issued CAS has finished its data
transfer.
