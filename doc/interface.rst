==========================================
Oropendola-DMC Interface Specification
==========================================

1. Block summary
================

Oropendola-DMC is a DDR4 memory controller for one 72-bit channel of x8
devices with ECC. It serves four AXI4 slave ports and one APB4 register port,
and drives the PHY through DFI at a 1:4 frequency ratio. One or two ranks are
supported, each with 16 banks in four bank groups. Every speed bin from
DDR4-1600 to DDR4-3200 is selected by register values alone. The controller
clock ``clk_i`` runs at one quarter of the DRAM clock (400 MHz at DDR4-3200).

The testbench models the PHY and the DRAM devices. Channel interleaving
belongs to the SoC fabric, so every address seen here is channel-local.

2. Ports
========

2.1 Clock, reset and interrupt
------------------------------

The block has one clock and one reset domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Controller clock
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, high while any enabled ``INT_STATUS`` bit is set

Every port other than ``clk_i`` is timed against the clock edge at the flops
of the block, which are placed on the same clock tree as the SoC flops that
drive and sample the ports. The hold requirements at the fast corner are
given in the table below.

.. list-table::
   :header-rows: 1

   * - Ports
     - Hold requirement
   * - Every input, ``rst_ni`` included
     - Stable until 32 ps after the clock edge at the block's flops
   * - Every output
     - Stable until 32 ps after the clock edge at the block's flops

A flop clocked together with the block's flops meets the input requirement
with its own clock-to-output delay, which is at least 32 ps for
``DFFHQNx1_ASAP7_75t_R`` at the fast corner. Skew between the SoC flops and
those of the block comes off these 32 ps and must be repaired by the
integrator.

2.2 AXI4 slave ports
--------------------

Four identical AXI4 slave ports are given as arrays of the request and
response structs ``axi_req_t`` and ``axi_rsp_t`` (type parameters of
``opd_top``, by default ``opd_axi_req_t`` and ``opd_axi_rsp_t`` of
``opd_pkg``). The channel signals follow AXI4 with the widths below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Data width
     - 256 bits (32 bytes)
   * - Address width
     - 36 bits, channel-local byte address
   * - ID width
     - 8 bits on AW, AR, B and R
   * - RUSER
     - 1 bit, poison
   * - AxQOS
     - 4 bits, used for the urgent class (section 6)
   * - AxCACHE, AxPROT, AxREGION
     - accepted and ignored

Every burst type is supported: INCR and FIXED with 1 to 256 beats, WRAP with
2, 4, 8 or 16 beats. Narrow transfers (AxSIZE below 5) and unaligned start
addresses are supported. A burst must not cross a 4 KB boundary. W beats may
arrive before their AW, and a port buffers up to eight such beats.

Exclusive accesses (AxLOCK set) are treated as normal accesses and answered
with OKAY, never EXOKAY. An exclusive sequence therefore always fails in the
master's view, and the exclusive write is performed.

Reads of one port with the same ID return in AR order. Reads with different
IDs complete independently, so a burst can return before an older burst of
another ID on its port. The beats of one burst are in order on R, and beats of
two normal bursts never interleave. An urgent burst can take R from a burst
of another ID between two of its lines (two beats of 32 bytes): from a normal
burst, and from an urgent or lent burst as section 6.4 gives. The burst so
passed resumes after the last beat of the burst that passed it, and a burst
that has taken R in this way can be passed in turn, so an urgent burst is
contiguous only where no such pass falls inside it. This interleave is
disabled per port by ``QOS.interleave_off``. B responses of one port return in AW
order, which keeps the per-ID order. Read data of a narrow beat is returned as
the aligned 32-byte half of the line that holds the beat address.

A read burst is outstanding from its AR handshake until its last beat enters
the R output register, which holds two beats, and a read ID is outstanding
while it has an outstanding burst. The limits per port are given in
the table below. A read of a class takes a burst, a new ID or a reorder-buffer
line only while fewer than its limit are in use, and a read whose ID is
already outstanding needs no new ID. Part of each resource is thereby kept
for urgent reads (section 6.1).

.. list-table::
   :header-rows: 1

   * - Resource
     - Normal read
     - Urgent read
   * - Outstanding read bursts
     - 28
     - 32
   * - Outstanding read IDs
     - 7
     - 8
   * - Read lines in the reorder buffer
     - 20
     - 32

These are the limits of the product sizes. A build with reduced queue and
table sizes has smaller normal limits (Oropendola-DMC Microarchitecture,
section 2.1), and the bounds of section 6.4 and the acceptance targets hold
at the product sizes.

An ID counts as a normal ID while it has an outstanding normal read. A normal
read that would make an eighth normal ID waits, also when its ID is held only
by urgent reads.

A read whose burst or ID would exceed its limit is accepted and waits inside
the port, and ARREADY stays low until the last beat of an outstanding burst
of the port enters the R output register. No burst is dropped. This
admission wait is not part of the completion bounds, which are counted to
the last R beat (section 6.4).
Note that an urgent read behind a waiting normal read is not handshaken
before that normal read enters the port, so the reserved entries do not help
it. The master can avoid this by not issuing normal reads beyond the normal
limits.

2.3 APB4 register port
----------------------

The register port is an APB4 completer with the struct types ``apb_req_t``
and ``apb_rsp_t`` (``opd_apb_req_t``, ``opd_apb_rsp_t``). It has a 12-bit
address, 32-bit data and byte strobes. Every access completes in its first
access phase (``pready`` is high with ``penable``), so a transfer takes two
cycles. Section 7 lists the registers.

2.4 DFI
-------

The DFI runs at a 1:4 frequency ratio. Every command signal has four phases
(index 0 to 3), and phase p of controller cycle c is DRAM clock ``4c + p``.
The table below lists the DFI signals of ``opd_top``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``dfi_address_o``
     - out
     - 4 x 18
     - A17 to A0. Bits 16, 15 and 14 are the RAS_n, CAS_n and WE_n pins
       when ``dfi_act_n_o`` is high, and row bits A16 to A14 with ACT
   * - ``dfi_bg_o``
     - out
     - 4 x 2
     - Bank group
   * - ``dfi_ba_o``
     - out
     - 4 x 2
     - Bank address
   * - ``dfi_act_n_o``
     - out
     - 4
     - ACT_n
   * - ``dfi_cs_n_o``
     - out
     - 4 x 2
     - CS_n per rank. A phase with both ranks high is a deselect
   * - ``dfi_cke_o``
     - out
     - 4 x 2
     - CKE per rank
   * - ``dfi_odt_o``
     - out
     - 4 x 2
     - ODT per rank
   * - ``dfi_reset_n_o``
     - out
     - 4
     - DRAM RESET_n
   * - ``dfi_parity_in_o``
     - out
     - 4
     - Even CA parity of the phase (section 5.3)
   * - ``dfi_alert_n_i``
     - in
     - 4
     - ALERT_n per phase, shared by both ranks
   * - ``dfi_wrdata_en_o``
     - out
     - 4
     - Write data enable, all four phases in the cycle of a burst
   * - ``dfi_wrdata_o``
     - out
     - 4 x 144
     - Write data, two beats per phase
   * - ``dfi_wrdata_dbi_n_o``
     - out
     - 4 x 18
     - Write DBI_n, two beats of nine lanes per phase
   * - ``dfi_rddata_en_o``
     - out
     - 4
     - Read data enable, all four phases in one cycle per burst
   * - ``dfi_rddata_valid_i``
     - in
     - 4
     - Read data valid, all four phases in one cycle per burst
   * - ``dfi_rddata_i``
     - in
     - 4 x 144
     - Read data
   * - ``dfi_rddata_dbi_n_i``
     - in
     - 4 x 18
     - Read DBI_n
   * - ``dfi_init_start_o``
     - out
     - 1
     - DFI initialization request
   * - ``dfi_init_complete_i``
     - in
     - 1
     - PHY initialization done
   * - ``dfi_ctrlupd_req_o``
     - out
     - 1
     - Controller update request
   * - ``dfi_ctrlupd_ack_i``
     - in
     - 1
     - Controller update acknowledge
   * - ``dfi_phyupd_req_i``
     - in
     - 1
     - PHY update request
   * - ``dfi_phyupd_type_i``
     - in
     - 2
     - PHY update type
   * - ``dfi_phyupd_ack_o``
     - out
     - 1
     - PHY update acknowledge
   * - ``dfi_lp_ctrl_req_o``
     - out
     - 1
     - Low-power request
   * - ``dfi_lp_ctrl_wakeup_o``
     - out
     - 4
     - Low-power wake-up time
   * - ``dfi_lp_ctrl_ack_i``
     - in
     - 1
     - Low-power acknowledge

Write data follows its enable in the same cycle (tphy_wrdata is zero). The
write enable of a WR command issued in cycle c at phase ``wr_phase`` is
asserted at DRAM clock ``4c + wr_phase + phy_wrlat``. The read enable of a RD
command issued in cycle c at ``rd_phase`` is asserted at ``4c + rd_phase +
rddata_en``, and the PHY returns the burst ``phy_rdlat`` controller cycles
after the cycle of the read enable, with ``dfi_rddata_valid_i`` high on all
four phases. Both sums must be multiples of four (section 5.2), so every
burst fills one DFI cycle.

For a WR or RD command to rank N, ``dfi_odt_o`` of every rank set in
``ODT.wrN`` or ``ODT.rdN`` is asserted for 6 nCK starting at the phase of the
command.

3. Data layout
==============

A 64-byte line is one BL8 burst. Beat b (0 to 7) carries line bytes 8b to
8b+7 on byte lanes 0 to 7 and its check byte on lane 8. On the DFI, phase p
carries beats 2p (bits 71:0 of the phase word) and 2p+1 (bits 143:72), and the
DBI_n bit of lane l of beat k of the phase is bit ``9k + l``.

AXI byte address A maps to line ``A[35:6]`` and byte ``A[5:0]`` of that line.
The AXI beat at 32-byte offset ``A[5]`` holds line bytes ``32 A[5]`` to
``32 A[5] + 31``, which are code words ``4 A[5]`` to ``4 A[5] + 3``.

The ECC code, the poison check code and the DBI rule are specified in the
included section below.

.. include:: interface_data.rst

4. Address map
==============

The line address ``a = A[35:6]`` is mapped to the DRAM address as listed
below. ``two_ranks`` and ``row_sel`` come from the ``MAP`` register, and the
row width is ``15 + row_sel`` bits. ``row_sel`` 3 is reserved and acts as 2
here and in the capacity below.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits of a
   * - Bank group
     - ``a[1:0]``
   * - Column (line)
     - ``a[8:2]``, so the DRAM column is ``{a[8:2], 3'b000}``
   * - Bank
     - ``a[10:9]``
   * - Rank
     - ``a[11]`` when ``two_ranks`` is set, else rank 0
   * - Row
     - the ``15 + row_sel`` bits above the rank bit

When ``bank_hash`` is set, the bank is XORed with row bits 1:0 and the bank
group with row bits 3:2. The capacity is ``2^(11 + two_ranks + 15 + row_sel)``
lines. A burst whose start address lies at or above the capacity is answered
with DECERR on every beat and never reaches the memory.

5. DRAM commands
================

5.1 Command encoding
--------------------

Commands use the DDR4 truth table. A deselected phase has both CS_n bits high.
The encodings below are driven with CS_n low for the target rank.

.. list-table::
   :header-rows: 1

   * - Command
     - ACT_n
     - A16 (RAS_n)
     - A15 (CAS_n)
     - A14 (WE_n)
     - Other
   * - ACT
     - 0
     - row
     - row
     - row
     - A17:0 row, BG, BA
   * - RD, RDA
     - 1
     - 1
     - 0
     - 1
     - A9:0 column, A10 auto-precharge, A12 high (BL8), BG, BA
   * - WR, WRA
     - 1
     - 1
     - 0
     - 0
     - as RD
   * - PRE, PREA
     - 1
     - 0
     - 1
     - 0
     - A10 low with BG and BA, A10 high for all banks
   * - REF
     - 1
     - 0
     - 0
     - 1
     - CKE high
   * - SRE
     - 1
     - 0
     - 0
     - 1
     - CKE low in the same phase
   * - MRS
     - 1
     - 0
     - 0
     - 0
     - BG1, BG0, BA1, BA0 select MR0 to MR6, A13:0 opcode
   * - ZQCS, ZQCL
     - 1
     - 1
     - 1
     - 0
     - A10 low for ZQCS, high for ZQCL

Power-down entry and exit and self-refresh exit are driven by CKE with a
deselect. These CKE changes are placed at the PRE and maintenance phase.

5.2 Command phases
------------------

Each command class has a fixed DFI phase set in the ``PHASE`` register:
``rd_phase`` for RD and RDA, ``wr_phase`` for WR and WRA, ``act_phase`` for
ACT and ``pre_phase`` for PRE and every maintenance command. The CAS phases
must satisfy the equations below, so every burst starts on phase 0.

.. code-block:: text

   rd_phase = (4 - rddata_en mod 4) mod 4
   wr_phase = (4 - phy_wrlat mod 4) mod 4

``act_phase`` and ``pre_phase`` must differ from each other and from both CAS
phases, which requires the two CAS phases to be equal or the ACT and PRE
phases to take the remaining two. Software must program values that satisfy
this, and the controller does not check them.

5.3 CA parity
-------------

When parity is enabled (``FEAT.parity``), ``dfi_parity_in_o`` of every phase
with a command is the even parity over ACT_n, A17 to A0 (which include RAS_n,
CAS_n and WE_n), BG1:0 and BA1:0, so the XOR of those 24 bits and the parity
bit is zero. The parity bit of a deselected phase is zero. The DRAM is
expected to be in CA parity mode with the parity latency of ``LAT.pl``.

6. Transactions and ordering
============================

6.1 Reads and writes
--------------------

A burst is split into 64-byte lines. A write burst is acknowledged with one B
response once every line of it has been accepted into the write queue. A read
burst returns its beats once every line is read. A burst of more than 12
lines can start once 12 of its lines are read, because the reorder buffer
cannot always hold all of them.

The urgent class contains every request of the port selected by
``QOS.urgent_port`` (when ``QOS.urgent_port_en`` is set) and every request
whose AxQOS exceeds ``QOS.qos_thresh`` (when ``QOS.qos_en`` is set). Urgent
requests bypass write batching, preempt a write drain after the commands
already on the DFI, and have an aging bound that no other class can defer.
A queued urgent read ends a write drain from the next bundle, even while it
still waits for its PRE, ACT or tRCD, so writes do not go on until its
first command.

The controller issues CAS commands in a read mode and a write mode. Reads
here include the reads of a read-modify-write. A request can issue when it
waits for no older request of its line, whatever the DRAM timing. A mode
changes only between bundles, so the commands already on the DFI are never
withdrawn. Read mode is left for write mode when a queued write can issue
and any of the conditions in the table below holds. The class levels rise from normal to
urgent, aged and aged urgent, and a write is aged once it passes
``AGE.write``.

.. list-table::
   :header-rows: 1

   * - Condition in read mode
     - Action
   * - No read can issue
     - Write mode, whatever the queue level, so the write queue drains while
       no read waits
   * - The highest write level is above the highest read level
     - Write mode
   * - Both highest levels are aged, and ``SCHED.drain_min`` read CAS
       have issued in read mode
     - Write mode
   * - No urgent or aged read, and the write queue holds at least
       ``SCHED.wr_hi_wm`` writes
     - Write mode, unless the last drain ended at ``SCHED.drain_max`` and no
       read CAS has issued since
   * - An aged write has waited 64 cycles in read mode, and an aged write can
       go ahead in write mode
     - Write slot (section 6.4)
   * - Read mode has issued no read CAS for 64 cycles
     - Write mode

Write mode is left for read mode when no queued write can issue, or when a
read can issue and any of the conditions in the table below holds. During
a write slot the table applies only once the slot has ended, and before
that write mode is left only when no queued write can issue.

.. list-table::
   :header-rows: 1

   * - Condition in write mode, with a read that can issue
     - Action
   * - The highest read level is above the highest write level
     - Read mode, which is how an urgent read preempts a drain
   * - Both highest levels are urgent, or both are aged urgent
     - Read mode
   * - Both highest levels are aged, and ``SCHED.drain_min`` write CAS
       have issued in write mode
     - Read mode
   * - No urgent or aged write, the write queue holds at most
       ``SCHED.wr_lo_wm`` writes, and ``SCHED.drain_min`` write CAS have
       issued in write mode
     - Read mode
   * - No urgent or aged write, and ``SCHED.drain_max`` write CAS have issued
       in write mode
     - Read mode
   * - Write mode has issued no write CAS for 64 cycles
     - Read mode

A write therefore reaches the devices without waiting for its age whenever
the read queue is empty, and power-down and self-refresh are not held off by
writes left below the low watermark. Equal urgent levels go to the reads,
because a write is answered when it enters the write queue and only the
reads are held to the urgent bound. An urgent write that waits behind urgent
reads ages and is then served by the write slot.

6.2 Ordering and outcomes
-------------------------

The table below gives the outcome wherever two requests meet on one line. "Before" and
"after" refer to the order in which the lines entered the queues. A line of a
burst enters its queue no earlier than the burst's address handshake and no
later than its response for writes.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read after a write to the same line
     - The read returns that write's data, or the data of a later write
       that entered before the read
   * - Read before a write to the same line
     - The read returns the data from before the write
   * - Two writes to the same line
     - They take effect in the order they entered the write queue. Bytes not
       strobed by the later write keep the earlier write's value
   * - Read and write on the same line whose handshakes overlap
     - Either order. The read returns the whole line as it was before or
       after the write, never a mix of the two
   * - Read whose AR handshake follows the B response of a write to the
       same line
     - Always returns that write's data or newer
   * - Two reads with the same port and ID
     - Return in AR order. Each returns data no older than the one before
   * - Reads and writes on different lines
     - Order free, except for the per-ID response order of section 2.2

Every read returns exactly the newest write that entered the write queue
before the read entered the read queue. A read and a write that enter their
queues in the same cycle count as the write first. A read that finds a queued write to
its line is answered from the write queue and does not read the DRAM.

These outcomes also hold across a CA parity alert (section 9). A write to a
line is held back until no older read of that line can still be lost to an
alert. On the DFI, a WR or WRA to a line comes at least ``ALERT.window`` + 1
controller cycles after the RD or RDA of every read of that line that entered
the read queue before the write entered the write queue. When such a read is
replayed after an alert, the distance counts from its replay.

6.3 Partial writes
------------------

A line written with fewer than 64 byte strobes set is a partial write. The
devices have no data mask, so the controller reads the old line, corrects it,
merges the strobed bytes and writes the whole line back with a new check code.
When an older write of the same line that holds a full line is still queued,
the old line is taken from that write instead, and the devices are not read.
A line whose old data holds an uncorrectable code word is written back with
the poison check code in every code word, so every later read of the line
returns SLVERR with poison.

6.4 Completion bounds
---------------------

Every accepted request completes within the bound of its class. A read line
ages from the cycle its burst enters the port tables, which is the cycle
after its AR handshake unless the burst waits for admission (section 2.2),
and a write line from its entry into the write queue. A line is served ahead
of every younger non-urgent request once its age passes the threshold of its
class in the ``AGE`` registers. The bounds of a read burst of n lines are
counted from the same cycle to its last R beat, and they do not count cycles
in which the master holds RREADY low. Each REF to the rank that is issued
after the address handshake (for a write, after the last W beat), or less
than ``tRFC`` before it so that it is still running then, adds ``tRFC`` in
controller cycles. An urgent read returns only after the older reads of its
port and ID, so a REF to the rank of one of those reads that was outstanding
at its address handshake counts in the same way. A request in either case is
inside a refresh of its rank.
Each controller or PHY update (section 7.6) whose handshake is high in that
interval adds the time it is high plus ``ALERT.window`` + 34 cycles to the
bounds of the table below, as it does to the urgent bound.
A port admits at most 20 normal read lines at a time, so a longer normal
burst enters the queue in groups of 20, and each group can meet the full
bound of its class. The bounds in this section are those of the product
sizes (section 2.2).

A read waits for the older reads of its own ID on its port and for no read
of another ID on R, with two exceptions. A normal burst on R is not interrupted by
another normal burst, so a read whose lines are all in waits while R carries a
burst of another ID. An urgent read waits for older urgent reads of other IDs
on its port, and it waits for a normal burst on R only while
``QOS.interleave_off`` is set for the port. Urgent and lent bursts of a port
are split in the order in which they entered the port tables, and a normal
burst behind the last urgent burst of its ID is split in the normal class.
An urgent burst that can start in full takes R, at the end of a line, from
an urgent or lent burst of another ID that entered the port tables after it
or that cannot send in full (it started short and still has lines to split
without a buffer line for them), also when that burst has itself taken R
from another burst. Passed bursts resume in the reverse order of their
passes. An urgent read lends its class to
the older reads of its port and ID, wherever they are. While
``QOS.interleave_off`` is set, it also lends its class to a burst of another
ID that holds R while the urgent read waits for R. A read that has been lent
the class lends it in turn to the queued writes of its line that it waits
for, as an urgent read does. A lend reaches every queued read of the ID,
so it can also promote reads of that ID that are younger than the urgent
read. Inside the controller a read of a line also waits for the older queued
read of the same line, whatever its port and ID, and an urgent or lent read
lends its class to that read too. Such a promoted read is urgent work and is
counted in L_U like any other lent read. A burst counts as urgent while its
ID has an outstanding urgent read or has been lent the urgent class, and as
normal otherwise.

A burst with lines that have no place in the reorder buffer yet starts on R
once 12 of its lines are read (section 6.1). A burst can start in full when
every line that it still has to send holds a buffer line or when 12 of the
lines that it holds are read, and otherwise once all the lines that it holds
are read.

Normal lines of a port hold at most 20 of its 32 buffer lines, and 21 while
a normal burst on R that has no buffer line takes one, so 11 or more are
always left to urgent and lent lines. An urgent or lent burst therefore
reaches the 12-line start while no other urgent burst of its port holds
buffer lines and no such normal burst holds the extra line, and then keeps 12
lines in flight on R, which is the R rate at the round trip of an urgent
line. While an urgent burst holds R and has lines without a buffer line, the
lines of other bursts take a buffer line only while more than 12 are free,
so every line that the burst on R sends frees a buffer line for its own next
line. An urgent burst also starts short, with
fewer lines, once every line that it holds in the buffer is read and at most
one buffer line is free, whatever the normal bursts of the port hold. Each
line that it sends on R then frees a buffer line that only urgent lines can
take, its own next line among them, and R waits between two beats of the
burst until that next line is read. A burst that starts short takes R after
every other urgent burst of its port that is ready, whatever their age,
because its beats can wait for reads, and an urgent burst that becomes
ready to start in full later passes it at the end of a line. A lent burst therefore waits for buffer
lines only behind urgent bursts of other IDs, and their beats are counted in
B_U. It is already in the burst and ID tables, its lines take the urgent
share of the buffer and of the read queue, and it waits for R only as B_R
below allows.

The bounds use the quantities below, counted in R beats (AxLEN + 1 per burst)
except for L_U and L_N, which count lines.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - B_old
     - Beats of the bursts with the same port and ID that were outstanding
       when the read entered the port tables
   * - B_U
     - Beats of the urgent bursts of other IDs on the same port that were
       outstanding when the read entered the port tables, 0 for a normal read
   * - B_R
     - Beats not yet sent of a normal burst of another ID that holds R in
       the first cycle in which a burst of the read's ID could take R,
       otherwise 0. At most 256. For an urgent read, at most the beats of one
       line of that burst (2 at full beat size) unless
       ``QOS.interleave_off`` is set for its port
   * - B_N
     - For a normal read, the beats of every burst of another normal ID of
       the port that entered the port tables before the read and was still
       outstanding then. R serves complete normal bursts oldest first
   * - L_N
     - For a normal read, the lines of the other reads and writes of all
       four ports that were outstanding when the read entered the port
       tables (a write from its AW handshake to its B), and of the reads
       that entered later and were urgent or lent the urgent class before
       the read completed
   * - L_U
     - For an urgent read, the lines of the reads of all four ports that
       entered their port tables no later than the read, were still
       outstanding then, and were urgent or lent the urgent class at any time
       before the read completed. Reads with the port and ID of the read are
       counted in B_old instead. A read counts as lent by its line from the
       first cycle in which it is outstanding and a read of one of its lines
       that entered its port tables in the same cycle or later is urgent or
       lent. The queued writes that these reads and those of B_old wait for
       are added as given below the bound table

The bound of each class is given in the table below.

.. list-table::
   :header-rows: 1

   * - Class
     - Bound in controller cycles
   * - Urgent read (one line)
     - ``128 + B_old + B_U + B_R + 4 max(0, L_U - 3)`` with DDR4-3200
       timings and the reset values of ``AGE``
   * - Older reads of the ID of an urgent read
     - ``128 + B_old + B_U + B_R + 4 max(0, L_U - 3)`` from the entry of the
       urgent read, with the B_old, B_U, B_R and L_U of the urgent read
   * - Normal read
     - ``ceil(n / 20) (AGE.read + 1024) + 2 n + B_R + B_N + 4 L_N``
   * - Write (last W beat to B)
     - ``ceil(n / 32) (AGE.write + 1024) + 2 n``

A normal read that follows older reads of its ID completes within its own
bound or within ``2 n + B_R + B_N`` cycles after the last of them, whichever
is later. The older work of the channel and the urgent work go ahead of a
normal read, and L_N charges each of their lines 4 cycles, with the same
assumption of lines spread over the banks as the urgent term below.
B responses return in AW order on a port, so a write completes within its
own bound or within ``2 n`` cycles after the B of the previous write of its
port, whichever is later. An
urgent read with no older read of its port outstanding in the urgent class or
with its ID, with R free when its line is in, and with at most three lines
counted in L_U, completes within 128 cycles whatever the other IDs of its
port carry.

No other class can defer an urgent read beyond its bound, but older work of
the urgent class can. Every older urgent read and every older read that has
been lent the class counts, on any port, whether its lines are in the read
queue or still in its port, because the urgent class is shared by the whole
channel. The 128-cycle figure holds three such lines, which is the load of
an urgent port that keeps four one-line reads outstanding. Each further line
adds 4 cycles. A page miss takes a quarter of ``tFAW`` of its rank (8.5 nCK),
and the write slots that may cut in while urgent reads wait stretch this by
107/64 (at most 43 cycles of slot and write recovery for every 64 cycles of
read mode), which gives 3.6 cycles, rounded up. The term assumes that the older lines spread over the banks of
a rank, as random addresses do. Lines that all fall into one bank are paced
by ``tRC`` (19 cycles each), and the term does not cover them.

The read queue holds 64 lines, and the port arbiter grants a normal read
line only while more than eight entries are free, so eight entries are kept
for urgent lines. A normal line that is lent the class after it entered the
queue still occupies a normal entry, so all 64 entries can hold urgent lines.
An urgent line that then finds no free entry waits in its port until one
frees, and the lines ahead of it are counted in L_U.

A read counted in B_old or L_U can wait for the queued writes to its lines
that are older than the read in the order of section 6.2, because it must
return their data, and it lends its class to them. These writes are older
work of the urgent class. L_U therefore also counts one line for every such
write that is issued to the DRAM (WR or WRA) after the urgent read entered
its port tables and before its last R beat, which includes a write that
entered the write queue later but still ahead of the read. A write that is
not issued in that interval was answered from the write queue and is not
counted, and a write that several of these reads wait for is counted once. Each adds 4 cycles like a read line, with
the same assumption that the lines spread over the banks of a rank. Other
writes, urgent writes among them, are not counted in L_U.

A waiting scrub read or scrub writeback enters its queue in the first cycle
in which the queue can take it. Between the port lines of the two classes
the arbiter takes turns whenever a line of each class waits. A normal read
line whose age has reached ``AGE.read`` is granted ahead of every younger
normal read line from the cycle after it is offered, and of several such
lines the oldest goes first. The arbiter serves the other port lines of one
class round robin. A waiting port line (a normal line only while its port
is within budget) is therefore passed over in at most seven cycles in which
its queue could take it, not counting the cycles that go to a scrub
request. For a normal read line that has not aged, the count starts again
in every cycle in which an aged normal read line could enter. From the
cycle after it is offered, an aged line is passed over only by older aged
lines, by the urgent class in its turns and by scrub requests.

A port whose regulator is enabled (section 6.6) holds a normal line while
its bucket holds less than one line, for as long as the programmed rate
requires. The bound of a normal request of such a port is the bound of its
class plus ``ceil(256 (n + L + 1) / rate)`` cycles, where n is the line
count of the request and L the line count of the other normal requests of
the port, reads and writes, that were outstanding at any time between its
address handshake and its completion. The added line covers a bucket left at
minus one line. The term does not depend on ``burst``, because the bucket
can be empty when the request arrives. A line of a regulated port ages from
the cycle it enters its queue, so the class bound runs in full after the
regulator releases it.

These bounds also hold under a steady stream of urgent reads. Urgent work
holds back aged writes, ZQ calibration, controller updates and scrub reads
only up to the limits in the table below, after which each gets a slot that
urgent requests cannot cut short.

.. list-table::
   :header-rows: 1

   * - Work
     - Rule while urgent requests are queued
   * - Aged write
     - Once a write is aged and 64 cycles have passed without write mode, the
       controller enters write mode for a slot of at most 32 cycles as soon
       as an aged write can go ahead in write mode, which is when its row is
       open or its bank holds no read hit of a higher class. The slot ends
       earlier after ``SCHED.drain_min`` write CAS or when no aged write
       remains. Two write slots are at least 64 cycles apart
   * - ZQCS
     - A ZQCS that falls due is issued to its rank within ``tRFC + 64``
       cycles, so two ZQCS of a rank are at most ``ZQ.interval + tRFC + 64``
       cycles apart while ``ZQ.enable`` is set. ``tRFC`` is taken in
       controller cycles for the current refresh mode
   * - Controller update
     - ``dfi_ctrlupd_req_o`` rises at most ``ALERT.window`` + 32 cycles after
       each multiple of ``CTRLUPD.interval`` counted from the end of
       initialization (or from setting ``CTRLUPD.enable``), plus ``tRP`` and
       one ``tRFC`` for each REF owed at that time by the rank that owes the
       most (section 7.6), unless a PHY update is in progress at that time
   * - Scrub read
     - A due scrub read is never skipped. It is a read of the scrub class,
       with the normal read bound taken with ``AGE.scrub``, so the scrubber
       reads one line every ``SCRUB.interval`` cycles whenever that interval
       exceeds ``AGE.scrub + 1026``

The urgent bound of 128 cycles includes a write slot and a scrub read, but not
a ZQCS slot or an update. The budget below is for DDR4-3200 with the phases
and PHY latencies of the register reset values, for an urgent read whose bank
holds another row that the write slot has just written.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - AR handshake to the first pick, behind a normal line that waits in
       its port, with a normal line of another port granted ahead of each
       of the two lines and a scrub read granted first
     - 7
   * - Write slot
     - 32
   * - Write recovery before PRE (``CWL + 4 + tWR`` = 44 nCK), which covers
       the write-to-read turnaround (32 nCK)
     - 11
   * - ``tRP`` and ``tRCD`` (22 nCK each)
     - 12
   * - CAS to the DFI, read latency and return (``RdRet`` + 3 + 1 R beat)
     - 14
   * - Total
     - 76

This leaves 52 cycles for three other queued urgent lines, tFAW and an aged
scrub read. Each of the other lines can hold the urgent read in the arbiter
for two cycles, one for its own entry and one for a normal line that takes
its turn. A ZQCS slot adds the wait for PREA, ``tRP`` and ``tZQCS`` (11 + 6
+ 32 = 49 cycles), and a controller update adds the drain of section 7.6 (up
to ``ALERT.window`` + 14 cycles) and the handshake, whose length the PHY
decides. Either one on top of a write slot leaves too little for other urgent
reads, so they are counted like a refresh. An urgent read whose interval from
AR to last R contains a ZQCS to its rank may take 64 cycles more, and one
whose interval overlaps a controller or PHY update may take ``ALERT.window``
+ 34 cycles more than the time that ``dfi_ctrlupd_req_o`` or
``dfi_phyupd_ack_o`` is high. The REF commands that an update issues first
to the ranks that owe them count like any other REF.

An alert recovery (section 9) halts issue, and a read whose CAS falls in the
window is sent again after the rank has been precharged and its row
reopened. The bound of an urgent read, and of the older reads of its ID,
therefore grows by D_A cycles for every alert sample S that lies between the
entry of the urgent read and its last R beat or at most D_A cycles before
the entry. The added time is counted from the device rules and registers
below, in controller cycles:

.. code-block:: text

   D_A = 2 W + Q + (R - 1) + ceil(tRP / 4) + ceil(tMOD / 4) + ceil(tRCD / 4)
         + ceil(tFAW / 4) floor((W - 1) / 4)
   Q   = ceil((tPAR_ALERT_ON + tPAR_ALERT_PW - tPAR_UNKNOWN + 3) / 4) + Dcmd + Dalert

W is ``ALERT.window`` and R the number of configured ranks. tRP, tRCD
(``TIM0``), tMOD (``TIM3``) and tFAW (``TIM2``) are in nCK, tPAR_ALERT_ON,
tPAR_ALERT_PW and tPAR_UNKNOWN are the device maxima in nCK, and Dcmd and
Dalert are the PHY delays of section 9. The terms are listed in the table
below.

.. list-table::
   :header-rows: 1

   * - Term
     - Cause
   * - W
     - The lost read, or the ACT it needs, was issued up to W cycles before S
   * - Q
     - The device ignores commands until tPAR_ALERT_ON + tPAR_ALERT_PW
       after the failing command, which can lie tPAR_UNKNOWN before the
       first low phase. That phase can be the last of S, so the first
       recovery command is on the DFI up to Q cycles after S
   * - R - 1
     - The PREA and the MR5 write of the second rank
   * - ``tRP``, ``tMOD``
     - PREA to MR5 write, and MR5 write to the first reopen ACT
   * - ``tFAW`` term
     - Up to W lost CAS commands need as many reopen ACTs, four per tFAW
   * - ``tRCD``
     - Reopen ACT to the replayed CAS
   * - Second W
     - The lost commands ahead of the read, replayed in their original order

At DDR4-3200 with the reset values (W = 10, one rank) and a PHY without
delays, Q is 52 cycles and D_A is 108 cycles. With the smallest window of
section 9 (W = 8) it is 95 cycles for one rank and 96 for two. The term assumes that every rank touched in the
window is awake at S. A rank in power-down or self-refresh adds its exit
time (``tXP`` or ``tXS``), which the term does not cover.

6.5 Latency
-----------

With the queues empty and the bank open at the row, a read command is on the
DFI at most 4 cycles after the AR handshake, counting the handshake cycle as
0. The first R beat is valid at most 3 cycles after the cycle that carries the
last DFI data beat, with ECC checked. A read to a closed bank adds the ACT to
CAS distance, ``ceil((tRCD - AL + act_phase - rd_phase) / 4)`` cycles.

6.6 Bandwidth regulators
------------------------

Each port has a token-bucket regulator, programmed in its ``REGULp``
register. While ``enable`` is set, the bucket gains ``rate`` / 256 of a line
in every controller cycle and holds at most ``burst`` lines. A line of a read
or write burst of the port enters its queue only when the bucket holds at
least one line, and it takes one line from the bucket. A port with an empty
bucket waits even when the data bus is idle. A saturated port therefore uses
at most ``rate`` / 256 of the data bus over a long run, and after an idle spell
it can send ``burst`` lines at once. A port whose regulator is disabled is not
limited. Lines of the urgent class neither wait for the bucket nor take from
it.

A normal read line that waits for the bucket while an urgent line of the
same port, or an urgent burst of the same ID, is queued behind it is taken as
urgent, so it neither waits for the bucket nor takes from it. This lets at
most one extra line per urgent burst pass the regulator.

A read and a write of one port can both be taken in a cycle in which the
bucket holds one line. The bucket then holds minus one line, and the port waits
until it has refilled to one line.

The regulators test uses the tolerances below. The first covers the bucket
content at the start of the window, the 32 lines that a port holds in flight
and one line at each edge.

.. list-table::
   :header-rows: 1

   * - Case
     - Lines completed by the port
   * - Saturated port over T cycles, rates of all ports adding up to less
       than the bus
     - ``rate T / 256`` within ``burst + 33``
   * - First W cycles after an idle spell that filled the bucket
     - ``burst`` to ``burst + rate W / 256 + 1``

7. Registers
============

7.1 Access rules
----------------

Registers are 32 bits wide at word-aligned offsets. Reset values are for
DDR4-3200 with 8 Gb x8 devices in one rank. An access to an unmapped offset
or to an offset that is not word aligned completes with ``pslverr`` and reads
zero. Fields marked L are locked from the write of ``CTRL.init_start`` on. A
write to a locked register is ignored and completes with ``pslverr``. Reserved
bits read zero. W1C bits are cleared by writing one, W1S bits start an action
and read zero. Writes to read-only registers are ignored without an error.
Only the bytes selected by ``pstrb`` are written, and a W1S or W1C bit acts only
when its byte strobe is set.

A write that sets ``MRS_CMD.go`` while ``STATUS.mrs_busy`` is set, or before
``STATUS.init_done`` is set, is ignored as a whole and completes with
``pslverr``. The same holds for a per-rank MRS (``MRS_CMD.chan`` clear) of
MR5 that would change a mirrored field, which is the case when bit 12, bit 11
or bits 2:0 of ``MRS_CMD.value`` differ from those bits of ``MR5``. ``CTRL.init_start`` takes effect once after reset, and later writes
of it are ignored.

Every unit works from its own register copy of the configuration fields it
uses, so a write reaches the logic one cycle after the register itself. If
the APB access phase completes in cycle A, the register holds the new value
in cycle A+1 and every unit acts on it from cycle A+2. The copies are reset
to the reset values of section 7.2. Each field may change at one of three
times, as listed in the table below.

.. list-table::
   :header-rows: 1

   * - Registers
     - May change
     - In the cycle the unit copy changes
   * - ``TIM0`` to ``TIM9``, ``LAT``, ``TURN``, ``PHY``, ``PHASE``, ``MAP``,
       ``REF``, ``FEAT``, ``ALERT``, ``INIT_WAIT``, ``MR0`` to ``MR6``
     - At reset, before ``CTRL.init_start`` (locked after it). The fields
       that ``CHAN_FEAT``, ``CHAN_PHY`` and a channel-wide MRS write also
       change in step 4 of section 7.4, with every rank held and the bus
       quiesced
     - Nothing has been issued with the old value that the new one could
       contradict. In step 4 of section 7.4 the eight cycles before the
       release cover the copy. The refresh limits of ``REF.mode`` act from
       cycle A+3, because the maintenance unit keeps a second register of
       them
   * - ``PAGE``
     - At any time
     - Rows stay open. The page decision of the next CAS and the idle timer of
       every open bank use the new policy and ``timer`` from cycle A+3, one
       cycle later than other units, because the scheduler keeps a second
       register of these fields
   * - ``SCHED``, ``SCHED2``
     - At any time
     - The watermarks, drain limits and rank run length are compared with the
       new values from cycle A+3. A drain in progress ends by the new limits
   * - ``QOS``
     - At any time
     - A read burst takes its class from the values of the cycle in which
       its port splits the AR, and a write line from those of the cycle in
       which it is granted. Entries already queued keep their class.
       ``EVT7`` counts with the new values from cycle A+1
   * - ``AGE0``, ``AGE1``
     - At any time
     - Queued entries are compared with the new thresholds from cycle A+3. An
       entry already aged stays aged
   * - ``REGUL0`` to ``REGUL3``
     - At any time
     - The bucket of the port is refilled at the new rate and clipped to the
       new burst from the next refill
   * - ``ZQ``, ``PWR``, ``PWR2``, ``CTRLUPD``, ``SCRUB``, ``SCRUB_START``,
       ``SCRUB_END``
     - At any time
     - Each timer compares its running count with the new interval or idle
       limit. A rank in power-down or self-refresh wakes when its enable is
       cleared. A scrub read already granted completes
   * - ``ODT``
     - With no write or read in flight (``STATUS.quiesced`` set)
     - A CAS encoded from cycle A+2 drives the new ODT pattern. A change with
       traffic in flight is not checked and can give one burst the old
       pattern and the next the new one
   * - ``MRS_CMD``, ``CHAN_FEAT``, ``CHAN_PHY``, ``INT_ENABLE``
     - At any time, subject to section 7.1 for ``MRS_CMD``
     - Act inside ``opd_regs``, from cycle A+1

7.2 Register map
----------------

The registers are listed in the table below with their fields. Timing fields
hold DRAM clock cycles (nCK).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields (bits, reset value)
     - Lock
   * - 0x000
     - ``ID``
     - ``id`` 31:0 = 0x4F50_0100 (read only)
     - 
   * - 0x004
     - ``CTRL``
     - ``init_start`` 0 (W1S)
     - 
   * - 0x008
     - ``STATUS``
     - ``init_busy`` 0, ``init_done`` 1, ``locked`` 2, ``fatal`` 3,
       ``mrs_busy`` 4, ``quiesced`` 5, ``rank_sleep`` 9:8 (read only).
       ``quiesced`` is set while no request is queued or being replayed and
       no issued CAS has data in flight, whatever the update handshakes
     - 
   * - 0x010
     - ``TIM0``
     - ``rcd`` 7:0 = 22, ``rp`` 15:8 = 22, ``ras`` 23:16 = 52,
       ``rc`` 31:24 = 74
     - L
   * - 0x014
     - ``TIM1``
     - ``rtp`` 7:0 = 12, ``wr`` 15:8 = 24, ``rrd_s`` 23:16 = 4,
       ``rrd_l`` 31:24 = 8
     - L
   * - 0x018
     - ``TIM2``
     - ``faw`` 7:0 = 34, ``ccd_s`` 15:8 = 4, ``ccd_l`` 23:16 = 8,
       ``wtr_s`` 31:24 = 4
     - L
   * - 0x01C
     - ``TIM3``
     - ``wtr_l`` 7:0 = 12, ``mrd`` 15:8 = 8, ``mod`` 23:16 = 24,
       ``cke`` 31:24 = 8
     - L
   * - 0x020
     - ``TIM4``
     - ``xp`` 7:0 = 10, ``zqcs`` 15:8 = 128, ``cksre`` 23:16 = 16,
       ``cksrx`` 31:24 = 16
     - L
   * - 0x024
     - ``TIM5``
     - ``ckesr`` 7:0 = 9, ``refi`` 31:16 = 12480
     - L
   * - 0x028
     - ``TIM6``
     - ``rfc1`` 10:0 = 560, ``rfc2`` 26:16 = 416
     - L
   * - 0x02C
     - ``TIM7``
     - ``rfc4`` 10:0 = 256, ``xs`` 26:16 = 576
     - L
   * - 0x030
     - ``TIM8``
     - ``xsdll`` 10:0 = 1024, ``zqinit`` 26:16 = 1024
     - L
   * - 0x034
     - ``TIM9``
     - ``zqoper`` 10:0 = 512, ``xpr`` 26:16 = 576
     - L
   * - 0x038
     - ``LAT``
     - ``cl`` 5:0 = 22, ``cwl`` 13:8 = 16, ``al`` 21:16 = 0,
       ``pl`` 27:24 = 6, ``rd_dbi_add`` 31:28 = 0
     - L
   * - 0x03C
     - ``TURN``
     - CAS-to-CAS distances: ``rtw`` (RD to WR, any rank) 7:0 = 14,
       ``rtr_rank`` (RD to RD, other rank) 15:8 = 6, ``wtw_rank`` (WR to WR,
       other rank) 23:16 = 6, ``wtr_rank`` (WR to RD, other rank) 31:24 = 4
     - L
   * - 0x040
     - ``PHY``
     - ``phy_wrlat`` 5:0 = 17, ``rddata_en`` 13:8 = 23,
       ``phy_rdlat`` 19:16 = 2. ``phy_wrlat`` must not exceed CWL + AL + PL
       and ``rddata_en`` must not exceed CL + AL + PL plus the read DBI adder
     - L
   * - 0x044
     - ``PHASE``
     - ``rd_phase`` 1:0 = 1, ``wr_phase`` 3:2 = 3, ``act_phase`` 5:4 = 0,
       ``pre_phase`` 7:6 = 2
     - L
   * - 0x048
     - ``MAP``
     - ``two_ranks`` 0 = 0, ``row_sel`` 2:1 = 1, ``bank_hash`` 4 = 0.
       ``row_sel`` 3 is reserved and acts as 2
     - L
   * - 0x04C
     - ``PAGE``
     - ``policy0`` 1:0 = 1, ``policy1`` 3:2 = 1, ``timer`` 31:16 = 64.
       Policy 0 open, 1 closed, 2 timer
     - 
   * - 0x050
     - ``SCHED``
     - ``wr_hi_wm`` 6:0 = 48, ``wr_lo_wm`` 14:8 = 16, ``drain_min`` 22:16 =
       8, ``drain_max`` 30:24 = 64. ``drain_min`` must be 4 or more
     - 
   * - 0x054
     - ``SCHED2``
     - ``rank_run`` 7:0 = 16
     - 
   * - 0x058
     - ``QOS``
     - ``urgent_port`` 1:0 = 0, ``urgent_port_en`` 2 = 0, ``qos_thresh`` 7:4
       = 11, ``qos_en`` 8 = 0, ``interleave_off`` 15:12 = 0 (bit 12 + port)
     - 
   * - 0x05C
     - ``AGE0``
     - ``urgent`` 15:0 = 32, ``read`` 31:16 = 1024
     - 
   * - 0x060
     - ``AGE1``
     - ``write`` 15:0 = 2048, ``scrub`` 31:16 = 4096
     - 
   * - 0x064 + 4p
     - ``REGUL0`` to ``REGUL3``
     - ``rate`` 7:0 = 0, ``burst`` 15:8 = 0, ``enable`` 16 = 0
     - 
   * - 0x074
     - ``REF``
     - ``enable`` 0 = 1, ``mode`` 2:1 = 0, ``pull_in`` 3 = 1. Mode 0 1x,
       1 2x, 2 4x, 3 reserved and run as 1x
     - L
   * - 0x078
     - ``ZQ``
     - ``interval`` 23:0 = 0x04_0000, ``enable`` 31 = 1. Without urgent
       requests a due ZQCS waits for the next REF of its rank or for the rank
       to be quiet, so two ZQCS of a rank are at most
       ``interval + N tREFI + tRFC + 64`` cycles apart, not counting time in
       self-refresh, while ``REF.enable`` is set. tREFI and tRFC are those of
       the refresh mode in controller cycles, and N is 16, 30 or 60 in 1x, 2x
       or 4x mode. Section 6.4 gives the rule while urgent requests are queued
     - 
   * - 0x07C
     - ``PWR``
     - ``pd_idle`` 15:0 = 256, ``sr_idle`` 31:16 = 0xFFFF
     - 
   * - 0x080
     - ``PWR2``
     - ``pd_en`` 0 = 0, ``sr_en`` 1 = 0
     - 
   * - 0x084
     - ``CTRLUPD``
     - ``interval`` 23:0 = 0x01_0000, ``enable`` 31 = 0
     - 
   * - 0x088
     - ``SCRUB``
     - ``interval`` 23:0 = 0x00_4000, ``enable`` 31 = 0
     - 
   * - 0x08C
     - ``SCRUB_START``
     - ``line`` 29:0 = 0, AXI line address A[35:6]
     - 
   * - 0x090
     - ``SCRUB_END``
     - ``line`` 29:0 = 0x3FFF_FFFF, AXI line address A[35:6]
     - 
   * - 0x094
     - ``FEAT``
     - ``wr_dbi`` 0 = 0, ``rd_dbi`` 1 = 0, ``parity`` 2 = 1
     - L
   * - 0x098
     - ``ALERT``
     - ``window`` 7:0 = 10 (2 to 18, section 9), ``retry`` 11:8 = 3
     - L
   * - 0x09C
     - ``ODT``
     - ``wr0`` 1:0 = 1, ``wr1`` 3:2 = 2, ``rd0`` 5:4 = 0, ``rd1`` 7:6 = 0.
       Bit r of ``wrN`` asserts ODT of rank r for a write to rank N
     - 
   * - 0x0A0 + 4k
     - ``MR0`` to ``MR6``
     - ``value`` 17:0, the opcode written to MRk at initialization. Reset
       values are listed in section 7.3. A channel-wide MRS of MRk also
       writes it (section 7.4)
     - L
   * - 0x0C0
     - ``MRS_CMD``
     - ``value`` 17:0 = 0, ``mr`` 22:20 = 0, ``rank`` 25:24 = 0 (mask),
       ``chan`` 28 = 0, ``go`` 31 (W1S)
     - 
   * - 0x0C4
     - ``CHAN_FEAT``
     - Next controller settings of a channel-wide MRS: ``wr_dbi`` 0 = 0,
       ``rd_dbi`` 1 = 0, ``parity`` 2 = 1, ``pl`` 27:24 = 6,
       ``rd_dbi_add`` 31:28 = 0
     - 
   * - 0x0C8
     - ``CHAN_PHY``
     - Next controller settings of a channel-wide MRS: ``phy_wrlat`` 5:0 =
       17, ``rddata_en`` 13:8 = 23, ``rd_phase`` 17:16 = 1, ``wr_phase``
       19:18 = 3, ``act_phase`` 21:20 = 0, ``pre_phase`` 23:22 = 2
     - 
   * - 0x0D0
     - ``ECC_CE_CNT``
     - ``count`` 31:0, corrected code words (read only, saturating)
     - 
   * - 0x0D4
     - ``ECC_UE_CNT``
     - ``count`` 31:0, uncorrectable code words (read only, saturating)
     - 
   * - 0x0D8
     - ``ECC_LOG_ADDR``
     - ``line`` 29:0, the DRAM address of the logged error: ``col`` 6:0,
       ``bg`` 8:7, ``ba`` 10:9, ``row`` 27:11, ``rank`` 28 (read only)
     - 
   * - 0x0DC
     - ``ECC_LOG_INFO``
     - ``syndrome`` 7:0, ``ue`` 8, ``scrub`` 9, ``valid`` 31 (W1C)
     - 
   * - 0x0E0
     - ``ALERT_CNT``
     - ``count`` 31:0 (read only, saturating)
     - 
   * - 0x0E4
     - ``ALERT_LOG``
     - Written at the end of each recovery: ``lost`` 5:0 (history records, one per
       bundle, marked lost), ``ranks`` 9:8 (ranks that received a command in the window),
       ``alerts`` 15:12 (alerts seen during the recovery), ``first`` 19:16
       (the CAS of the first lost bundle, else its ACT, else its PRE or
       maintenance command, whatever their phases, coded 1 RD, 2 WR,
       3 ACT, 4 PRE, 5 PREA, 6 REF, 7 MRS,
       8 ZQCS, 9 ZQCL, 10 PDE, 11 PDX, 12 SRE, 13 SRX) (read only)
     - 
   * - 0x0E8
     - ``INIT_WAIT``
     - ``reset_low`` 15:0 = 5000, ``cke_wait`` 31:16 = 12500, in units of
       16 cycles (200 us and 500 us at 400 MHz)
     - L
   * - 0x0F0
     - ``INT_STATUS``
     - ``ce`` 0, ``ue`` 1, ``alert`` 2, ``fatal`` 3, ``init_done`` 4,
       ``mrs_done`` 5 (W1C)
     - 
   * - 0x0F4
     - ``INT_ENABLE``
     - same bits as ``INT_STATUS``, reset 0
     - 
   * - 0x100 + 4n
     - ``EVT0`` to ``EVT7``
     - ``count`` 31:0 (read only, wrapping). n: 0 RD CAS, 1 WR CAS, 2 ACT,
       3 PRE, PREA and auto-precharge, one each, 4 REF, 5 forward (a line taken from
       the write queue for a read or a partial write), 6 RMW read,
       7 urgent CAS. An urgent CAS is a RD CAS that returns to port
       ``QOS.urgent_port`` while ``QOS.urgent_port_en`` is set
     - 

The error log is written by a corrected or uncorrectable error while
``ECC_LOG_INFO.valid`` is clear, and it is held until software clears
``valid``. Both ECC counters and ``ALERT_CNT`` stop at 0xFFFF_FFFF. Counting
and setting an ``INT_STATUS`` bit take precedence over a clear in the same
cycle.

7.3 Initialization and mode registers
-------------------------------------

Software loads the configuration and then writes ``CTRL.init_start``. The
controller raises ``dfi_init_start_o`` and holds it until
``dfi_init_complete_i`` is high. It then holds RESET_n low for
``INIT_WAIT.reset_low`` and CKE low for ``INIT_WAIT.cke_wait``, both counted
in units of 16 controller cycles, and raises CKE of every configured rank on
all four phases of one controller cycle. After
tXPR it writes MR3, MR6, MR5, MR4, MR2, MR1 and MR0 in that order with the
values of the ``MRk`` registers. Each mode register goes to rank 0 and then,
when ``MAP.two_ranks`` is set, to rank 1. Consecutive MRS commands are tMRD
apart. tMOD after the last one, ZQCL is issued to each configured rank, and
the controller waits for the longer of tZQinit and tXSDLL, which covers the
DLL lock time after the DLL reset in MR0. ``STATUS.init_done`` and
``INT_STATUS.init_done`` are then set, and the AXI ports start accepting
transfers. Every wait given in nCK is rounded up to whole controller cycles.

The reset values of the ``MRk`` registers program the DDR4-3200 reset timings
with CA parity on. They are listed in the table below, with the JEDEC DDR4
fields that they set. Every field not listed is zero.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Fields
   * - ``MR0``
     - 0x0_0D50
     - BL8 fixed (A1:A0 = 00), CL 22 (A12, A6:A4, A2 = 0 101 0), DLL reset
       (A8), WR 24 and RTP 12 (A13, A11:A9 = 0 110)
   * - ``MR1``
     - 0x0_0001
     - DLL on (A0), driver RZQ/7, AL 0, RTT_NOM off
   * - ``MR2``
     - 0x0_0228
     - CWL 16 (A5:A3 = 101), RTT_WR RZQ/2 (A11:A9 = 001), write CRC off
   * - ``MR3``
     - 0x0_0000
     - MPR off, 1x refresh, geardown off
   * - ``MR4``
     - 0x0_0000
     - Read and write preambles of 1 nCK, CS to command latency off
   * - ``MR5``
     - 0x0_0003
     - Parity latency 6 (A2:A0 = 011), data mask off, write DBI off, read
       DBI off, RTT_PARK off
   * - ``MR6``
     - 0x0_1019
     - tCCD_L 8 (A12:A10 = 100), VrefDQ range 1 setting 25 (A5:A0)

A run-time mode-register write is started with ``MRS_CMD.go``. ``mr`` selects
the register on BG0, BA1 and BA0, and bits 17 and 13:0 of ``value`` are driven
on A17 and A13:A0 (A16:A14 carry the MRS command, as in every MRS). The bits of
``rank`` select the ranks, of which rank 1 is used only when ``MAP.two_ranks``
is set. The ranks are written one after the other. For each of them the
controller holds the rank, precharges it, issues the MRS and waits tMOD before
releasing it. ``STATUS.mrs_busy`` is high meanwhile, and
``INT_STATUS.mrs_done`` is set at the end, at once when no rank is selected.

A per-rank MRS does not change the controller's own settings. The mirrored
fields of MR5 (write DBI, read DBI and the parity latency) are changed only by
the channel-wide MRS of section 7.4, and a per-rank MRS that would change one
of them is refused (section 7.1). The other fields that the controller relies
on (CL, CWL, AL, the refresh mode, the preambles and write CRC) must not be
changed by any run-time MRS.

The refresh mode of ``MR3`` (A8:A6) must select the fixed mode of
``REF.mode`` (000 for 1x, 001 for 2x, 010 for 4x), because the controller
takes the refresh interval and tRFC from ``REF.mode`` and does not check
``MR3``. The reset values of both select 1x.

7.4 Channel-wide mode-register writes
-------------------------------------

Write DBI, read DBI and the CA parity latency are set in MR5 of each rank and
mirrored by the controller's own datapath settings. They must agree across
both ranks and with the controller for every command, so they change in one
operation that quiesces the bus, writes every configured rank and switches the
controller in the same quiet window. Software writes the new controller
settings to ``CHAN_FEAT`` and ``CHAN_PHY`` and then writes ``MRS_CMD`` with
``chan`` and ``go`` set. ``mr`` and ``value`` are used as for a per-rank MRS,
and ``rank`` is ignored. ``STATUS.mrs_busy`` is high from that write until
the operation ends. The operation runs the steps below.

1. Every configured rank is held, and no further ACT or CAS is issued. A rank
   in power-down or self-refresh is woken. A controller or PHY update in
   progress is completed first, and no update starts until the operation
   ends.
2. The controller waits until every issued write burst has been driven and
   every issued read has returned through the read path, and then for
   ``ALERT.window`` further cycles without an alert recovery.
3. ``value`` is written into the ``MRk`` register that ``mr`` selects. Rank 0
   and then rank 1 (when ``MAP.two_ranks`` is set) each receive PREA, the MRS
   and a wait of tMOD.
4. After the last tMOD and ``ALERT.window`` cycles without an alert recovery,
   the fields of ``CHAN_FEAT`` and ``CHAN_PHY`` are copied into the registers
   listed below.
5. Eight cycles later the ranks are released, ``STATUS.mrs_busy`` falls and
   ``INT_STATUS.mrs_done`` is set.

Refreshes that fall due in the meantime are issued between the steps. The
fields copied in step 4 are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Source
     - Destination
   * - ``CHAN_FEAT.wr_dbi``, ``rd_dbi``, ``parity``
     - ``FEAT.wr_dbi``, ``rd_dbi``, ``parity``
   * - ``CHAN_FEAT.pl``, ``rd_dbi_add``
     - ``LAT.pl``, ``rd_dbi_add``
   * - ``CHAN_PHY.phy_wrlat``, ``rddata_en``
     - ``PHY.phy_wrlat``, ``rddata_en``
   * - ``CHAN_PHY.rd_phase``, ``wr_phase``, ``act_phase``, ``pre_phase``
     - ``PHASE.rd_phase``, ``wr_phase``, ``act_phase``, ``pre_phase``

``CHAN_FEAT`` and ``CHAN_PHY`` take the values of their destination fields at
the write of ``CTRL.init_start``, so a field that software leaves alone keeps
its value. The new settings must meet the rules of sections 5.2 and 3.5 and
the limits of the ``PHY`` register, ``LAT.pl`` must be zero while
``FEAT.parity`` is clear, and ``value`` must program MR5 to match them (A11
write DBI, A12 read DBI, A2:A0 the parity latency). The controller checks
none of this.

Every command issued before step 1 has its data encoded and decoded with the
old settings, and every command after step 5 with the new ones. The PREA and
MRS commands of step 3 carry the old parity setting. An alert recovery sends
each rank the MR5 opcode it received last (section 9), so during step 3 a rank
already written gets the new opcode and a rank not yet written the old one.
AXI transfers are only delayed by the operation.

7.5 Refresh and self-refresh
----------------------------

Each rank has its own refresh schedule. In 1x, 2x and 4x mode (``REF.mode``)
one REF falls due every tREFI, tREFI/2 or tREFI/4, and up to 8, 16 or 32 of
them can be postponed. When ``REF.pull_in`` is set, up to 8, 14 or 28 can be
issued ahead of time on an idle rank. Pull-in stops short of the postponement
limit in 2x and 4x mode to leave room for extra REF commands that the device
does not owe. Self-refresh is entered with no refresh owed, except for one
that falls due with the SRE itself and the alert cases at the end of this
section, and the schedule continues from the point of SRE after SRX.

While ``REF.enable`` is clear, no REF is issued to any rank, neither a due
one nor one pulled in. ZQ calibration, power-down and self-refresh work as
usual, but the REF that the device needs between SRX and the next SRE is
not issued either, so self-refresh must then be entered at most once after
initialization.

Each rank counts the REF commands it receives. The count starts at zero at
initialization and again at every SRX and every run-time MRS to MR3, at
which the device restarts its own count. Other MRS commands do not restart
it. A REF lost in an alert is not replayed, and the count takes it as not
received. SRE is issued only at an even count in 2x mode and at a multiple
of four in 4x mode, and only after at least one REF since the last SRX
(the first SRE after initialization needs none). A rank that becomes ready
for self-refresh without them first receives the REF it lacks ahead of time
(at most two REF2x or four REF4x), whatever ``REF.pull_in``, so the device
owes no extra REF after SRX.

The device may or may not have executed a lost REF. The rank issues it
again, as a refresh that is due, and every such REF lowers by one the number
of refreshes that the rank pulls in ahead of time, until reset. It also
leaves the count in doubt until the next SRX of a completed self-refresh.
Until then SRE is not held for the count, and each SRX, including the one
that ends a recovery (section 9), is followed by two extra REF2x in 2x mode
or four REF4x in 4x mode whatever the count. A device that owes no extras
takes them as pulled-in refreshes, and each lowers the pull-in by one as
well. After the SRX of a completed self-refresh the extra REF commands come
ahead of every other command to the rank, except the PREA and MRS of a
run-time MRS, which can come before or between them. After the SRX of a
recovery they follow the recovery commands (section 9). Each of them, like
any REF, is issued only while no device can be taken more than 8, 16 or 32
refreshes ahead, which is the postpone limit of the mode and not the pull-in
limit. They are issued one after the other from tXS after SRX, tRFC apart,
which at the reset timings takes about 352 controller cycles in 2x mode and
400 in 4x mode, within one refresh interval of the mode (1,560 and 780
cycles). An extra lost in an alert is issued again once it has that room,
and without it waits for the next refresh interval, with the rank in
power-down if ``PWR2.pd_en`` allows. After a completed self-refresh with k
extras lost, the last extra therefore follows SRX within k refresh intervals
of the mode, beside the time of the alert recoveries. The extras are counted
like any other REF but do not count toward the refresh schedule. In 1x mode
no extra REF is issued.

Before a controller or PHY update holds the bus, every awake rank receives
the REF commands it owes, and a REF that falls due while the update holds
the bus is postponed. The longest update that keeps every device within the
postpone limit is given in section 7.6.

With enough lost REF commands or lost SREs, a rank postpones its refreshes
to make room for the REF that the device may have executed, and it may enter
self-refresh with refreshes owed, which it issues after SRX. No device is
ever more than 8, 16 or 32 refreshes behind or ahead. No command reads the
refresh count of a device, and self-refresh keeps it, so the REF of
uncertain execution add up from reset on (Oropendola-DMC Microarchitecture,
section 5.1). A reset allows 15, 31 or 63 of them. Each lost REF counts one
and each extra REF after SRX counts one. Lost SREs count one for each
refresh interval that the sum of their windows, from each SRE to the end of
its recovery, reaches into, which is one for the first lost SRE after reset
and one more each time the sum enters a further interval. A run-time MRS to
MR3 counts none. A run of alerts that brings one more, or keeps every forced
REF of a rank from its device for a whole interval, is a refresh overrun,
and the controller takes the fatal stop of section 9, which needs a reset. A
rank stays out of self-refresh once its REF of uncertain execution reach 15
in 1x mode, or in 2x and 4x mode 29 or 59 while the REF count is in doubt
and 31 or 63 otherwise, until reset or such an overrun, because ``REF`` is
locked after ``CTRL.init_start``. It stays refreshed within both limits
meanwhile.

7.6 Controller and PHY updates
------------------------------

When ``CTRLUPD.enable`` is set, the controller starts a controller update
every ``CTRLUPD.interval`` cycles once initialization has completed. A
``dfi_phyupd_req_i`` starts a PHY update, which is served ahead of a pending
controller update. Both run the steps below.

1. Every rank that is not in self-refresh receives the REF commands it owes,
   whether or not requests are queued for it. The other ranks go on with
   their requests meanwhile.
2. Every command source is held. These are the queue commands, the PRE of
   the page timer, REF, ZQCS, power-down and self-refresh entry and exit,
   and run-time MRS. The controller waits until every issued write burst has
   been driven and every issued read has returned through the read path,
   and then for ``ALERT.window`` + 1 cycles with no command issued.
3. The controller raises ``dfi_ctrlupd_req_o`` or ``dfi_phyupd_ack_o``. The
   controller update request is held until ``dfi_ctrlupd_ack_i`` falls, or
   dropped after 16 cycles if the PHY does not raise it. The PHY update
   acknowledge is held until the PHY drops its request.
4. The held commands are issued from the cycle after the fall.

From the rise of ``dfi_ctrlupd_req_o`` or ``dfi_phyupd_ack_o`` to its fall,
every chip select is high, ``dfi_wrdata_en_o`` and ``dfi_rddata_en_o`` are
low and CKE does not change. A rank in power-down or self-refresh stays
there. A PHY request that falls before the acknowledge ends the update
without one. An update waits for the end of an alert recovery and of a
channel-wide MRS (section 7.4). No channel-wide MRS starts during an update,
and no alert recovery starts during step 3, because no command was issued in
the ``ALERT.window`` cycles before it. Every value of ``dfi_phyupd_type_i``
is served the same way.

Step 1 takes ``tRP`` and one ``tRFC`` for each REF owed, and a rank owes up
to 8, 16 or 32 of them in 1x, 2x and 4x mode while requests keep it busy.
The acknowledge can therefore follow the PHY request by up to 1,120, 1,664
or 2,048 cycles at the reset timings, plus the drain of step 2, and the
response time that the PHY allows must cover this.

A REF that falls due during step 3 is postponed and owed, and it is issued
after the handshake under the rules of section 7.5. Every rank starts step 3
with at most one refresh owed, the one that can fall due during step 2. A
handshake one refresh interval of the mode shorter than the postpone limit
(8, 16 or 32 intervals) therefore keeps every device within that limit. The
longest handshake that the controller tolerates is listed in the table
below, with the cycles at the reset value of ``TIM5.refi``. A rank with REF
commands of uncertain execution (section 7.5) can start step 3 with more
refreshes postponed, up to its owed floor, and then tolerates that many
intervals less.

.. list-table::
   :header-rows: 1

   * - ``REF.mode``
     - Longest handshake
     - Cycles
   * - 1x
     - 7 tREFI
     - 21,840
   * - 2x
     - 15 tREFI/2
     - 23,400
   * - 4x
     - 31 tREFI/4
     - 24,180

The PHY must keep ``dfi_ctrlupd_ack_i``, and every PHY update type, within
this time. A longer handshake is a protocol error of the PHY. The interval
tick that takes a rank past the postpone limit is then a refresh overrun,
the controller takes the fatal stop of section 9 and issues no further
command, and it follows the handshake to its end as usual. A later PHY
request is not acknowledged.

7.7 DFI low power
-----------------

The controller uses the DFI low-power interface in self-refresh only.
Power-down entry does not raise ``dfi_lp_ctrl_req_o``. The request rises
two cycles after every configured rank counts as in self-refresh (section 9),
so more than ``ALERT.window`` cycles after the cycle that carries the SRE of
the last rank, with ``dfi_lp_ctrl_wakeup_o`` fixed at 4 (256 DFI clock
cycles). While the request is high the controller
drives no command on the DFI. Every chip select is high and CKE stays low for
the ranks in self-refresh.

A rank starts to leave self-refresh when a request for it is queued, the
run-time MRS source holds it or ``PWR2.sr_en`` is cleared. The request falls
in the next cycle. SRX is issued only once the request is low and
``dfi_lp_ctrl_ack_i`` has been sampled low, and it reaches the DFI at least
two cycles after the request falls. The PHY must therefore hold its
acknowledge until it can take commands again. A PHY that never acknowledges
does not delay SRX.

8. Reset
========

``rst_ni`` resets every control register of the block. While it is low and in
the cycle after it rises, every AXI ready and APB ``pready`` is low except as
stated below, and no DFI command is driven (CS_n high, CKE low, RESET_n low,
write and read enables low). Register values return to their reset values,
every queue, buffer and counter is emptied, and in-flight transfers are
dropped without response. The DRAM contents are not preserved across a reset
of the controller, because the initialization sequence resets the devices.

An APB access can start in the first cycle after ``rst_ni`` rises and is
answered normally. The AXI ports keep every ready low until initialization has
completed.

9. Errors
=========

The error cases and their outcomes are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Burst start address at or above the capacity
     - DECERR on every R beat (zero data) or on B. No memory access
   * - Single-bit error in a code word
     - Corrected. The line raises one correctable event (section 3.2).
       ``ECC_CE_CNT`` increments, the log is written when it is empty,
       ``INT_STATUS.ce`` is set. Response OKAY
   * - Correctable line found by a patrol scrub read
     - One correctable event, from the scrub read, logged with
       ``ECC_LOG_INFO.scrub`` set. The old-data read of the scrub writeback
       raises none (see below)
   * - Uncorrectable error in a code word of an AXI beat
     - That beat returns SLVERR with RUSER set. ``ECC_UE_CNT`` increments,
       the log is written, ``INT_STATUS.ue`` is set
   * - Uncorrectable old line under a partial write
     - The merged line is written with the poison check code
   * - APB access to an unmapped or unaligned offset, or a write to a locked
       register
     - ``pslverr``, write ignored, read data zero
   * - ALERT_n low
     - Issue halts, the commands in the window except REF and power-state
       commands are replayed after recovery (architecture section 6), then
       ``ALERT_CNT`` increments, ``ALERT_LOG`` is written and
       ``INT_STATUS.alert`` is set
   * - ``ALERT.retry`` consecutive recoveries fail, or alerts cause a
       refresh overrun (section 7.5)
     - ``STATUS.fatal`` and ``INT_STATUS.fatal`` are set and the controller
       issues no further commands. After an overrun of the postpone limit
       the device of that rank is one REF past it. After an overrun of the
       uncertain REF the device is within both limits and the controller
       stops before its next REF

The ECC counters count code words, not lines. A line read with single-bit
errors in three of its eight code words adds three to ``ECC_CE_CNT``. A line
with both kinds of error adds to both counters and sets both interrupt bits.
The log takes one entry per line, with the syndrome of the lowest failing code
word and ``ue`` set when any code word of the line is uncorrectable.

A code word corrected by the scrubber is counted once in ``ECC_CE_CNT``, by
the scrub read. The scrub writeback is a partial write with no byte enabled,
and its request marks its own old-data read (section 6.3), which counts no
corrected word because it finds the errors that the scrub read has counted.
The mark stays with that read when an alert replays it and when the old data
is merged from a queued full write of the line. Every other read of the line,
including a demand read and the old-data read of a partial write from a port,
counts its corrected words as usual. An uncorrectable word is counted in
every read, the writeback's own included.

The alert sample S is a cycle in which a phase of ``dfi_alert_n_i`` is low
after a cycle in which every phase was high. With W the value of
``ALERT.window``, every command on the DFI in cycles S + 2 - W to S + 2 is
treated as lost, whether or not a device executed it. Lost reads and
writes are sent again in their original order, so every read still returns
the data given in section 6.2 and no write is applied twice from the AXI side.

``ALERT.window`` takes values from 2 to 18. A write of ``ALERT`` with byte 0
selected and a window outside that range is ignored as a whole and completes
with ``pslverr``. A lost command is replayed only when it lies inside the
window, so the window must be at least

.. code-block:: text

   ceil((tPAR_UNKNOWN + tPAR_ALERT_ON) / 4) + Dcmd + Dalert + 2

where tPAR_UNKNOWN and tPAR_ALERT_ON are the device maxima in nCK and Dcmd and
Dalert are the PHY command and alert delays in controller cycles. That is 8 at
DDR4-3200 and 6 at DDR4-1600 for a PHY without delays, which leaves 10 cycles
for the PHY delays at DDR4-3200. A window larger than RdRet + 1, with RdRet =
1 + (``rd_phase`` + ``rddata_en``) / 4 + ``phy_rdlat`` (9 at the reset values
of DDR4-3200), delays every read return by the difference, because a line is
released only when its CAS can no longer be lost.

Recovery precharges each rank that received a command in the window and
writes its MR5 again to clear the parity error status. Each rank receives the
MR5 opcode it was sent last, by initialization, a per-rank MRS or a
channel-wide MRS, so a field changed on one rank alone (for example RTT_PARK)
is kept.

A self-refresh entry is treated the same way. A rank counts as in
self-refresh only once its SRE is more than ``ALERT.window`` cycles old and
no alert has marked it lost. Until then ``STATUS.rank_sleep`` of the rank
stays low, ``dfi_lp_ctrl_req_o`` is not raised for it, its refresh interval
keeps running and no SRX is sent to it. When an alert marks the SRE of a
rank lost, recovery sends SRX to the rank and does not send the SRE again.
The rank is then awake, and its refresh schedule continues as if the SRE had
not been sent, so the refreshes that came due meanwhile are owed. Refreshes
pulled in before the SRE still count, because the device keeps them whether
it executed the SRE or not. A device that executed the SRE sees every later
refresh interval end late, by the time from the SRE to the end of the
recovery, and these delays add up over lost SREs. The rank lowers its
pull-in until reset by one for each refresh interval that their sum reaches
into, a part interval counting as a whole one, so the first lost SRE after
reset lowers it by one. It can enter self-refresh again as soon as the usual
conditions hold, because only a queued request restarts its idle time, and
the recovery does not.

The recovery SRX restarts the REF count of section 7.5 like any other SRX,
and the rank again receives a REF before its next SRE.
Because SRE comes at a whole count, no extra REF follows the recovery unless
a lost REF has left the count in doubt. In that case the rank receives
the extras of its mode as soon as the recovery has ended, tRFC apart. The
recovery PREA, the MR5 write and the replayed commands are then the first
commands to the rank after that SRX, and the extra REF commands follow them.

10. Ideal look-ahead scheduler
==============================

The random-bandwidth target compares the controller with an ideal scheduler of
the reference model. The ideal scheduler replays the line requests that the
controller accepted, in the order of their address handshakes, with the same
timing registers. It knows the whole window at once and plans each cycle
around it, so no real scheduler with the same queues is expected to beat it.

10.1 Data-bus occupancy
-----------------------

Data-bus occupancy is the number of controller cycles that carry a data burst
divided by the number of cycles from the first burst to the last, both
included. Cycles spent on refresh, turnarounds and row changes count in the
divisor like any other idle cycle. The acceptance targets state occupancy
without exception, and refresh time is a cost that the channel pays in
service, so it is not taken out. The same definition applies to the
controller, measured on the DFI, and to the ideal scheduler.

10.2 Window
-----------

The window holds at most 64 reads and 64 writes, the capacity of the
controller's queues. Requests enter it in trace order as soon as their queue
has room, and a request that finds its queue full holds back every request
behind it. The window has no arrival times, so a request can issue as soon as
it enters.

At a light load the ideal scheduler therefore plans from requests that the
masters have not yet sent. The random-bandwidth target applies while the
masters keep at least 32 line requests outstanding per port.

10.3 Command choice
-------------------

Each cycle the scheduler issues at most one CAS, one ACT and one PRE or REF,
at the phases of the ``PHASE`` register, and at most one data burst occupies
the bus in a cycle. Every command meets every rule of the timing registers
(``TIM0`` to ``TIM9``, ``LAT`` and ``TURN``) against the commands issued
before it. The choices are listed below.

.. list-table::
   :header-rows: 1

   * - Command
     - Choice
   * - CAS
     - A row hit that is legal now, of the current direction while it has
       one. The direction turns only when the current one has no legal CAS
       in the cycle and the other has. Among several hits, one of the rank
       of the last CAS is taken first, then (under policies 1 and 2) one in a
       bank where a request of the current direction waits for another row,
       then one of the bank
       group with the most row hits waiting, then the oldest
   * - ACT
     - A row wanted by the current direction first, then one in the rank
       whose tFAW window has more room, then the row with the most requests
       waiting in the window. Under policy 2 the other direction can open rows while the current
       one still waits for an ACT in the same rank
   * - PRE
     - An open row in a bank that a request of another row waits for, when
       no request hits the row, or when no request of the current direction
       hits it and one of the current direction waits. The current direction
       and then the oldest waiting request decide between banks

10.4 Refresh
------------

A refresh falls due every ``tREFI`` per rank from the first cycle of the
trace. The scheduler postpones refreshes up to the limit of eight. When a
ninth would be owed, the rank takes no ACT or CAS, its banks are closed with
PREA, and REF issues once ``tRP`` has passed. The rank then takes no ACT
before ``tRFC``. A trace shorter than nine intervals therefore needs no REF.

10.5 Result
-----------

The trace is scheduled under each of the policies listed below, and the
highest occupancy is the ideal figure.

.. list-table::
   :header-rows: 1

   * - Policy
     - CAS to a bank wanted for another row first
     - ACT for the other direction while the current one waits
   * - 0
     - No
     - No
   * - 1
     - Yes
     - No
   * - 2
     - Yes
     - Yes

The controller meets the target when its occupancy is at least 85% of the
ideal figure. A controller occupancy above the ideal figure means that the
ideal scheduler is not an upper bound on that trace, and the test fails.
