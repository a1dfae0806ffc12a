=====================================
Oropendola-DMC Verification
=====================================

1. Top-level testbench
======================

The top-level testbench ``tb_top`` places ``opd_top``, with its default type
parameters, between four AXI4 masters, one APB4 requester and the DFI PHY
model with two DDR4 ranks. A transaction-level reference model checks every
R beat and every B response. The testbench is written from the Oropendola-DMC
Interface Specification and the port list of ``opd_top`` only, so every
expected value comes from the specification and never from the design.

Every test is compiled once with Verilator (``--binary --timing --assert``,
``-x-assign unique -x-initial unique``) and run with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, so the design leaves
reset from a random initial state. The test is selected with ``+TEST=name``
and its stimulus seed with ``+SEED=n``.

1.1 Components
--------------

The testbench is built from the parts listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - Kind
     - Function
   * - ``tb_top``
     - module
     - Clock (400 MHz), reset, design, models, per-cycle step of the bus
       models, watchdog, test selection
   * - ``tb_axi_master``
     - class, one per port
     - AXI4 master with random gaps and backpressure, slave-side protocol
       checks
   * - ``tb_apb_master``
     - class
     - APB4 requester with ``pready`` and ``pslverr`` checks
   * - ``tb_ref_model``
     - class
     - Memory image, ordering windows, responses, completion bounds, cover
       counts, request trace
   * - ``tb_ecc``
     - class
     - Independent (72,64) Hsiao encoder and decoder
   * - ``tb_traffic``
     - class
     - Random burst generator
   * - ``tb_ideal_sched``
     - class
     - Ideal look-ahead scheduler of the random-bandwidth target
   * - ``tb_dfi_monitor``
     - module
     - DFI command decode, command log, data-bus occupancy, same bank group
       CAS spacing, row use and CAS gaps (section 1.4)
   * - ``tb_row_audit``
     - class
     - Causes of rows closed without a CAS and the row rule check (section
       1.5)
   * - ``tb_dfi_phy``
     - module
     - PHY and device model, described in the Models section

1.2 Sampling
------------

Cycle ``c`` is the interval after the ``c``-th rising edge of the clock. The
bus models drive their outputs at the falling edge and sample the design
200 ps later. A handshake sampled in cycle ``c`` is the transfer at the end of
cycle ``c``, and the DFI monitor samples the DFI at the same falling edge, so
latencies are counted in whole cycles with the handshake cycle as 0.

Reset is asserted just after time 0, so the asynchronous reset of the design
sees an edge, and released 200 ps after a rising edge, which models a
synchronous release.

1.3 Configuration and initialization
------------------------------------

Each test takes a preset of ``tb_dram_pkg`` (``ddr4_3200`` or
``ddr4_1600``), adjusts it and hands the same values to the PHY model. The
register image is derived from the preset as listed below, and every register
is read back after it is written.

.. list-table::
   :header-rows: 1

   * - Registers
     - Source
   * - ``TIM0`` to ``TIM9``, ``LAT``, ``TURN``, ``PHY``, ``PHASE``
     - Timing, latency and phase fields of the preset
   * - ``MAP``
     - ``two_ranks``, ``row_sel = row_bits - 15``, bank hash of the test
   * - ``FEAT``, ``REF``
     - DBI and parity enables, refresh mode of the preset
   * - ``MR0`` to ``MR6``
     - ``mr_values()`` of the preset
   * - ``PAGE``, ``SCHED``, ``SCHED2``, ``QOS``, ``AGE0``, ``AGE1``
     - Reset values, unless the test sets them
   * - ``INIT_WAIT``
     - ``reset_low`` 2 and ``cke_wait`` 4 (32 and 64 cycles)

The test then writes ``CTRL.init_start`` and polls ``STATUS.init_done``
every eight cycles. Every AXI ready must stay low until the last poll that
still reads ``init_done`` low.

1.4 Row use and CAS gaps
------------------------

The DFI monitor follows the open row of every bank and counts the two
measures below from reset, or from the cycle in which a test clears them.
Every test prints them on a ``RESULT`` line. ``urgent_mix``,
``urgent_lent_late``, ``urgent_rob_hold``, the ``lend_*`` tests but
``lend_chain``, the ``urgent_defer*`` and ``admit_*`` tests and the tests
that print their bound margins (``write_bound_urgent``,
``read_bound_urgent``, ``scrub_rate_load`` and ``bound_mix_*``) also print
them on ``MEASURE`` lines. They are not pass criteria, because the
specification states no rule for either.

.. list-table::
   :header-rows: 1

   * - Measure
     - Definition
   * - Rows closed without a CAS
     - Rows opened by an ACT and closed by a PRE or PREA with no RD, RDA, WR
       or WRA to their bank in between, counted by the closing command
   * - Longest stretch without a CAS
     - The most consecutive cycles without a CAS in which at least one read
       (AR to last R beat) or write (AW to B) is open on AXI, with the first
       cycle of that stretch and the number of stretches of 32 cycles or
       more. A stretch is left out when a REF, SRE, MRS or ZQ command, a
       change of CKE or an update handshake came after the CAS before it

A write that has its B response but still waits in the write queue does not
count as open, because the monitor cannot see the queue.

1.5 Row audit
-------------

``tb_row_audit`` sorts every row that is closed without a CAS by cause. It
follows the same DFI commands as the monitor, before the reference model
sees them. At a PRE it takes from the reference model the requests of the
closed row and the requests of its bank for other rows that have entered
their ports and are not yet served. A read counts from its burst's entry
into the port tables and a write from its AW handshake. The class level of
each request is taken from its class, its age, the age thresholds and the
lending of the urgent class (Interface Specification, section 6.4). The
close is classified when the next row of the bank takes its first CAS, or
at the next command of the rank after a PREA. Every test prints the count
of each cause and one example of it on ``MEASURE`` lines, together with the
number of rule faults and of reopened rows.

The audit tests one rule of Microarchitecture section 4.4. A hit outranks
a miss of its own direction from the same class level, and a miss of the
other direction from a higher level. A PRE is a rule fault when every known
request of the closed row outranks every known miss of its bank, and at
least one of those requests had entered its port before the ACT. The ACT
was for one of the row's requests, and that request was still queued at the
PRE because its bank took no CAS in between, so the close breaks the rule
whichever of them it was. The rule is tested with the mode left out,
because the testbench cannot see the mode that the PRE was picked in. When
the next ACT of the bank opens the same row again, the fault is counted
with the reopened rows below instead.

The testbench cannot see when a line enters its queue, and the test is
built so that this never makes it fire. A read line enters its queue after
its burst's entry into the port tables, and a write line between its AW
and its B. Every request that has entered its port counts, as a hit that
must outrank and as a miss that must be outranked, so a request that is not
yet queued can only keep the test from firing. Each request of the row is
taken at the lowest level it can hold and each miss at the highest, as
listed below.

* A read of the row holds the level of its own class and age. The lends of
  the urgent class are left out, because the reference model widens them.
* A miss is taken at the top level when it is within 16 cycles of an age
  threshold or of a lend, was lent the class after its entry, shares its
  line with another open read, or is a read of a port with
  ``QOS.interleave_off`` set. Another read of the line can pass its age or
  lend its class to it, in an order that the testbench cannot see.
* A partial write counts as a miss in both directions, because its RMW read
  and its write can go to different modes. A close is not tested when a
  request of the row is a partial write, is within 16 cycles of an age
  threshold, or is a write that a later read of its line can lend the class
  to.
* A close in an alert recovery is not tested, and neither is any close once
  scrub is enabled or a rank has the timer page policy, because scrub reads
  and the page timer close and open rows for no request the testbench sees.

The rule faults are measured and do not fail a test by default, because
the set of known requests is not yet complete. A read is taken as served
once an RD of its line follows its entry, so a second read of the same line
that still waits drops out of the misses, and a close for it can be counted
as a fault. The first CAS of many rows serves no request that the audit
knows (the "no known request" causes), which shows the same gap. A rule
fault is thus a lead to trace on the DFI, not a verdict.

The other causes are measured as well. They depend on the mode, which is read
from the CAS commands within eight cycles on both sides of a command, or on
the request served by the first CAS of the next row, which need not be the
miss that closed the row. The table below lists the causes and how each is
treated.

.. list-table::
   :header-rows: 1

   * - Cause
     - Treatment
   * - Every request of the row outranks every miss of the bank
     - Measured, fails the test with ``+ROW_AUDIT_CHECK``
   * - The same row opened again by the next ACT of its bank, either against
       the rule above or for a request that entered its port 16 cycles or
       more before the first ACT
     - Measured, fails the test with ``+ROW_AUDIT_CHECK``
   * - The first request of the next row is held by the rule in the mode
       read from the CAS commands
     - Measured
   * - A miss of the direction not in use opened the row in a bank with
       queued urgent work, and no request of the row is urgent
     - Measured
   * - Higher-class miss, a mode turn before the CAS, requests on both sides
       of the rule, no known request, an alert recovery and the PREA causes
     - Measured

The plusarg ``+ROW_AUDIT_CHECK`` turns the rule faults and the reopened
rows into errors. The table is printed in every test either way.

2. Bus models
=============

2.1 AXI4 master
---------------

Each port has its own master and its own random stream. A burst is submitted
to the master, which drives AR, or AW and W, on its own. W beats are driven
independently of AW, and a share of the writes (``aw_late``) holds its AW
back by 1 to 12 cycles, so W beats often arrive first. AxCACHE, AxPROT and
AxREGION are random.

The knobs of the master are listed below, in percent per cycle.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``gap_ar``, ``gap_aw``, ``gap_w``
     - 10
     - Chance that a ready valid is held back for one more cycle
   * - ``ready_r``, ``ready_b``
     - 80
     - Chance that RREADY or BREADY is high in a cycle
   * - ``aw_late``
     - 20
     - Share of writes whose AW waits 1 to 12 cycles

The master checks the slave side of the protocol as follows:

* AWREADY, WREADY, ARREADY, RVALID and BVALID are low in reset and in the
  cycle after reset is released.
* No ready is high before ``STATUS.init_done`` was read high.
* R and B hold their payload until their handshake.
* An R beat belongs to the oldest outstanding read of its ID, so reads of
  one ID return in AR order while reads of different IDs may pass each
  other. It carries RLAST on the last beat of its burst only.
* The beats of a burst are contiguous on R, with one exception. A burst
  whose ID has an outstanding urgent read may start at a line boundary of a
  burst of another ID that holds R, unless ``QOS.interleave_off`` is set for
  the port. A burst that started this way can be interrupted in the same
  way. The interrupted burst must take R again when that burst ends or
  when a further such burst ends at the same boundary, and interrupted
  bursts take R again in the reverse order of their interruption.
* B responses arrive in AW order with the ID of the burst, never before the
  last W beat.
* ARREADY is high in every cycle in which AR is valid, from the first cycle
  with ARREADY high after reset, unless an earlier read of the port still
  waits for the read limits (section 3.4). A read that fits at its handshake
  enters in the next cycle, and ARREADY must be high from that cycle. A read
  that waits enters in the cycle in which the master sees the last beat that
  makes room for it, and ARREADY must be high from that cycle. Each refusal
  beyond that point is reported with its length, the in-use counts and the
  refused AR.

A reset drops every queued and outstanding burst without a response.

The master also counts the cycles in which it drives AWVALID or WVALID and
the cycles in which the design holds the matching ready low. A test that
needs to show that its write load is refused by the design reads these counts.

2.2 APB4 requester
------------------

Accesses are queued and run one at a time, with a setup phase and one access
phase. ``pready`` must be high in the first access phase, and low in reset.
The expected ``pslverr`` is given by the test for every access.

3. Reference model
==================

3.1 Memory image
----------------

The image holds, for each line, the list of versions that writes have
created, oldest first. A write burst is cut into segments, a segment being
the beats that fall into one line without a break (each beat of a FIXED
burst is a segment of its own). At the AW handshake each segment adds a
version, which is the newest version of the line with the strobed bytes
replaced. The version records the AW cycle and, once the burst is answered,
the B cycle.

A segment with all 64 strobes set gives a clean version. A segment with
fewer strobes over a version with an uncorrectable code word gives a version
that is poisoned in all eight code words, as the Oropendola-DMC Interface
Specification (section 6.3) requires. Content placed through the device
backdoor enters the image as a version that is answered at once.

3.2 Read checks
---------------

A read burst is cut into segments in the same way, and each segment must
match one version of its line as a whole. The permitted versions lie in a
window given by the rules below.

.. list-table::
   :header-rows: 1

   * - Bound
     - Rule
   * - Oldest
     - The newest version whose B response came before the AR handshake of
       the read
   * - Oldest, same port and ID
     - No older than the version that the previous read of the line with the
       same port and ID returned
   * - Newest
     - The newest version whose AW handshake came no later than the last
       beat of the segment

A beat matches a version when its data equals the 32-byte half of the line
that holds the beat address and its response is OKAY, or, for a half with an
uncorrectable code word, when the response is SLVERR with RUSER set. A burst
that starts at or above the capacity must return DECERR with zero data on
every beat, and a write there DECERR on B, without any change to the image.

3.3 ECC
-------

``tb_ecc`` takes the 64 columns from the table of the specification and
checks them against the stated rule (weight-3 values in increasing order,
then the eight smallest weight-5 values). It encodes lines in the burst
layout of the device (beat ``b`` at bits ``72b+71:72b``, check byte on lane
8) and adds ``03`` to every check byte of a poisoned line. Tests use it to
compare the device content after a write with the expected code words, and to
predict the syndrome of an injected error.

3.4 Completion bounds
---------------------

A read is checked from its entry into the port tables to its last R beat,
and a write from its last W beat (or its AW, when later) to its B response.
A read enters in the cycle after its AR handshake. A read that exceeds the
burst or ID limits of its class at the handshake enters instead in the cycle
in which a read of its port completes and frees what it needs. The master
applies the limits of section 2.2 of the specification to the reads it sees
outstanding, and it sees a read outstanding until its last R beat, while the
design frees the entries when that beat enters its two-beat R output
register. A waiting read is therefore taken to enter up to two cycles late
when RREADY is high.

The limits are taken in their tightest reading, so that the master never
admits a read that the design may still hold. A read takes the urgent limits
only when it is urgent itself, and every ID with an outstanding read that is
not urgent itself counts as a normal ID, whatever the lends. Reorder-buffer
lines do not hold a read at the port, because section 2.2 names only the
burst and ID limits for the admission wait. The limits per port are listed
in the table below. The reduced sizes are those of ``TB_SIZES=small``
(Oropendola-DMC Microarchitecture, section 2.1).

.. list-table::
   :header-rows: 1

   * - Limit
     - Product sizes
     - Reduced sizes
   * - Outstanding bursts, normal read
     - 28
     - 12
   * - Outstanding bursts, urgent read
     - 32
     - 16
   * - Outstanding IDs and normal IDs, normal read
     - 7
     - 7
   * - Outstanding IDs, urgent read
     - 8
     - 8 Cycles from its entry in which the master held RREADY low are subtracted from
a read, whether or not a beat was waiting, and cycles in which it held BREADY
low with a response waiting are subtracted from a write. Each REF seen on the
DFI to a rank of the request after the address handshake (the last W beat
of a write) adds ``tRFC``, and so does a REF to such a rank that is less
than ``tRFC`` old at that cycle. Each update whose handshake is high at some
time between the address handshake (the last W beat) and the completion
adds its whole high time and ``ALERT.window`` + 34 cycles. The bounds are
those of the specification, section 6.4, and are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Class
     - Bound in cycles
   * - Urgent read of one line, DDR4-3200 and reset ``AGE`` values
     - ``128 + B_old + B_U + B_R + 4 max(0, L_U - 3)``
   * - Every other read of ``n`` lines
     - ``ceil(n / 20) (AGE.read + 1024) + 2n + B_R + B_N + 4 L_N``
   * - Write of ``n`` lines
     - ``ceil(n / 32) (AGE.write + 1024) + 2n``

The terms are taken by the master as follows. ``B_old`` and ``B_U`` are the
beats of the outstanding reads of the same ID, and of other IDs that have an
outstanding urgent read, when the read enters. ``B_N`` is the sum of the
beats of every entered and outstanding burst of the other IDs of the port
that have no outstanding urgent read, when the read enters. ``B_R`` is
taken from every normal burst of another ID that held or took R while the
read waited for its first beat, as the largest of their lines for an urgent
read while the interleave is enabled, and as the most beats not yet sent
otherwise.
These are upper bounds on the terms of the specification.

``L_N`` is taken by the model. It counts the lines of every other read and
write of the four ports that is outstanding when the read enters, a read
from its AR handshake to its last R beat and a write from its AW handshake
to its B. It adds the lines of the reads that entered in the same cycle or
later and were in the urgent class, as defined for ``L_U`` below, before
the read completed.

``L_U`` is taken by the model when the urgent read completes, from the reads
of all four ports that it keeps from their AR handshake. A read is counted
when it has another port or ID, entered its port tables no later than the
urgent read, was still outstanding at that entry, and was in the urgent
class before the urgent read completed. A read is in the urgent class from its AR when it is urgent
itself, and otherwise from the first cycle in which it and an urgent read of
its port and ID are both outstanding. The lend to a burst that holds R while
``QOS.interleave_off`` is set is not tracked, so such a burst is not
counted. The count is printed on the error line of a read over its bound.

``L_U`` also holds the queued writes that the counted reads and the reads of
``B_old`` wait for. The model keeps the writes of each line in the order of
their AW handshakes, which is their queue order while the outstanding writes
of a line share a port and ID, as the random traffic keeps them. It takes
every WR or WRA on the DFI, decoded with the address map and the row of the
last ACT to its bank, as the issue of the oldest write of its line not yet
issued, and passes over one that finds no such write. For each line of those
reads it counts back from the newest write that the read may have waited for
to the first write issued before the urgent read entered, and of those it
counts the writes issued by the last beat of the urgent read. A read with
checked data names that write as the newest version its beats match, and
for any other read every write up to its completion, or up to that of the
urgent read, is taken. The writes are printed beside ``L_U`` on the error
line, and each test that counted any prints their total, the urgent reads
concerned and the largest count on a ``RESULT`` line. A WR replayed after
an alert is taken for the next write of its line, so a count can then be
one short for each replay.

A read that is not an urgent one-line read may also take until the
completion of the previous read of its port and ID plus ``2n + B_R + B_N``
cycles, and a write until the previous B of its port plus ``2n``. The
stalls subtracted in this case are only those after that completion.

In ``urgent_rob_hold``, ``urgent_mix``, ``urgent_lent_late`` and the tests
that share the load of ``urgent_rob_hold`` the model also holds the older
reads of the port and ID of each urgent one-line read to the bound of that
urgent read, counted from its entry. A read is older when its AR came
first and it was still outstanding at the entry. Cycles with RREADY low
from the AR of the urgent read on are subtracted.

An urgent read may take 64 cycles more for each ZQCS of its rank in its
interval, and the update term above. The testbench counts the ZQCS and the
spans in which ``dfi_ctrlupd_req_o`` or ``dfi_phyupd_ack_o`` is high on the
DFI and hands them to the model.

A normal request of a port with an enabled regulator adds
``ceil(256 (n + L + 1) / rate)``. The model keeps the requests of each port
from their address handshake and takes L as the lines of the other normal
requests of the port that were outstanding at some time between the
handshake and the completion of the request. ``program_regulators`` hands
the rates to the model.

3.5 Ideal scheduler
-------------------

``tb_ideal_sched`` implements the ideal look-ahead scheduler of the
Oropendola-DMC Interface Specification, section 10, on the request trace that
the reference model records. Every command it plans is checked with the
timing rules of the device model (``tb_dram_timing``), so it obeys the same
rules as the device. It runs after the traffic, three times per
trace (once per policy), and takes about 8 s of wall time per 10,000
requests in the default ``-O0`` build.

4. Stimulus
===========

4.1 Random bursts
-----------------

``tb_traffic`` draws bursts over a pool of 4 KB pages whose lines all hold
known content. The knobs are listed below.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``write_pct``
     - 40
     - Share of writes
   * - ``full_pct``
     - 40
     - Share of aligned whole-line INCR bursts, all strobes set
   * - ``partial_pct``
     - 30
     - Share of other writes with random strobes
   * - ``narrow_pct``
     - 20
     - Share of bursts with AxSIZE below 5
   * - ``wrap_pct``, ``fixed_pct``
     - 15, 10
     - Share of WRAP (2, 4, 8, 16 beats) and FIXED bursts
   * - ``unaligned_pct``
     - 30
     - Share of INCR and FIXED bursts with an unaligned start
   * - ``decerr_pct``
     - 2
     - Share of bursts placed above the capacity
   * - ``long_pct``
     - 3
     - Share of INCR bursts of 16 to 256 beats
   * - ``lock_pct``
     - 3
     - Share of exclusive bursts
   * - ``id_count``
     - 8
     - IDs in use per port

4.2 Restrictions
----------------

Two ports that write one line at the same time may take effect in either
order, which the image of section 3.1 cannot follow. The generator therefore
never writes a line while a write of another port to it is outstanding
(from submission to B). A port may write a line again while its own write is
outstanding only under the same ID, so the order is the AXI order of that ID.
Reads race writes freely. The directed race tests cover the cross-port write
cases with both orders allowed.

5. Tests
========

Every test ends with one line ``TEST name PASS`` or ``TEST name FAIL``. It
fails on any scoreboard or protocol error, any error of the device or PHY
model, any assertion of the design, a watchdog (no handshake for 20,000
cycles while a transfer is outstanding) and any burst still open at the end.
The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion beyond the common checks
   * - ``tb_selfcheck``
     - A wrong line planted in the image, an unknown uncorrectable line in
       the device, a bound below the latency
     - Each planted fault is reported
   * - ``smoke``
     - Register port rules, one line written and read on port 0
     - ``ID`` value, ``pslverr`` and zero data on unmapped and unaligned
       offsets, locked register unchanged, device holds the encoded line
   * - ``idle_latency``
     - Single reads on an idle controller, closed and open page policy
     - AR to RD at most 4 cycles on a page hit, at most
       ``4 + ceil((tRCD - AL + act_phase - rd_phase) / 4)`` on a closed bank,
       last DFI data to first R beat at most 3 cycles
   * - ``rand_1port``, ``rand_4port``
     - Random bursts of section 4 on one or four ports, random pacing. The
       seed selects page policy, bank hash and DBI. Plusargs add two ranks
       (``+TWO_RANKS``), PHY update requests (``+PHYUPD``), a stress mix
       of partial writes on two pages (``+STRESS``) and a ``MAP.row_sel``
       value (``+ROW_SEL``, seeds 11 to 14 with 3, 3, 0 and 2). The reserved
       value 3 is written as such and the device takes 17 row bits. With
       ``+ROW_SEL`` one page of the pool has the top row bit set
     - Common checks
   * - ``bursts``
     - WRAP of every length and size, FIXED and narrow INCR, aligned and
       unaligned, 256-beat bursts, every AW late
     - Common checks
   * - ``same_line_race``
     - Full line written, then a partial write, a read and a full write to
       it from three ports within four cycles
     - Read returns one of the four permitted lines, final content is one of
       the two write orders and agrees with the read
   * - ``r1_chain``
     - Full then partial write and a read of one line, also two half-line
       writes, alone on port 0, normal and urgent
     - Every chain completes within its bound
   * - ``r4_fwd_stream``
     - Two sequential read streams, writes on port 3, reads of the written
       lines on port 2
     - ``EVT5`` (forwards) increases
   * - ``r5_retire``
     - Write, then a read of the same line 0 to 159 cycles after B, while
       port 2 keeps writing other lines
     - Common checks
   * - ``reset_mid``
     - Reset during traffic on every port and the APB, then an APB read and
       two AXI bursts in the first cycle after reset
     - APB read completes in its first access phase with the ``ID`` value,
       registers back at reset values, no AXI transfer before init
   * - ``tccd_l_3200``, ``tccd_l_1600``
     - Reads of one bank group from four ports, then random traffic
     - Closest same bank group CAS pair at least ``tCCD_L`` and at most
       ``tCCD_L + 3`` nCK
   * - ``ecc_ce``
     - One bit flipped in the device, line read
     - Data corrected, ``ECC_CE_CNT`` up by one, ``INT_STATUS.ce`` and
       ``irq_o``, log syndrome and address
   * - ``ecc_ue``
     - Two bits flipped in one code word, line read, then a partial write,
       then a full write
     - SLVERR with RUSER on the beat of the bad word only, ``ECC_UE_CNT``,
       log, poisoned line in the device and on every later read until the
       full write
   * - ``seq_bw``
     - Open page policy, refresh on. Two ports read sequential lines, 24
       reads open each, for twenty refresh intervals. Seed 1 keeps both
       streams in rank 0, half a row set apart so that they never share a
       bank. Seed 2 (``+TWO_RANKS``) puts one stream in each rank
     - Data-bus occupancy at least 90%, refresh time included. The run
       spans at least four intervals, and each rank takes at least the
       intervals less nine REF commands
   * - ``urgent_bound``
     - Refresh on, one rank. Ports 0 to 2 write random lines of the whole
       rank with the write load of section 5.1. The writes run alone for
       one refresh interval, then for twelve more intervals port 3 (urgent)
       keeps four reads of random lines of the rank open. Seeds 1 to 3 use
       the closed page policy, seeds 4 to 6 the open one (``+OPEN_PAGE``)
     - Every urgent read within 128 cycles from AR to last R, except reads
       during which a REF of their rank was issued or its tRFC ran. Those
       are counted and printed. The data-bus occupancy of the writes alone
       is at least the floor of section 5.1. The occupancy under the urgent
       load and the share of W beats refused are printed
   * - ``urgent_promote``
     - The load of ``urgent_bound`` for eight refresh intervals, except
       that the line of every urgent read is first read by one or two of
       ports 0 to 2 in the normal class (IDs 4 to 7). The urgent read
       follows 2 to 12 cycles after those reads entered their port tables.
       Closed page policy, open with ``+OPEN_PAGE``
     - Every urgent read within the bound of specification section 6.4 as
       the model computes it, with the reads promoted by a line counted in
       ``L_U``. A read over its bound fails the test. The largest latency
       with its bound, the largest bound and the least margin are printed.
       At least one urgent read found a normal read of its line still
       queued, with no read CAS of the line on the DFI between the entry of
       the normal read and that of the urgent read, and at least one had
       promoted reads counted in its ``L_U``
   * - ``urgent_write_tie``
     - One rank, port 2 urgent by port. In each of 16 rounds port 2 writes
       twelve lines of one bank, each in its own row, and 20 to 60 cycles
       later reads one line of another bank group
     - Every urgent read within the bound of specification section 6.4 as
       the model computes it. A read over its bound fails the test. The
       largest latency with its bound and the least margin are printed
   * - ``rand_bw``
     - Two ranks, random one-line bursts on 96 pages from four ports, two
       reads per write, seeds 1 and 2
     - Occupancy at least 85% of the ideal scheduler on the same trace, and
       never above it
   * - ``write_bound_urgent``
     - One rank, port 2 urgent, ``QOS.qos_en`` set with a threshold of 4 to
       12. Random bursts of section 4 on four ports, 40% writes, up to 16
       open per port. 20% of the bursts carry AxQOS above the threshold and
       15% are whole-line INCR bursts of 5 to 64 lines. Seeds 1 and 2 draw
       ``AGE.write`` 16 to 300, ``AGE.read`` 16 to 200, ``AGE.urgent`` 1 to
       16 and ``SCHED.drain_min`` 4 to 8, seed 3 keeps the reset values
       (``+RESET_AGES``). 24,000 cycles (``+CYCLES``)
     - Every write within its bound of section 3.4, from the last W beat to
       B. At least 100 writes, 20 long bursts and 50 bursts above the
       threshold. The least write and read margins are printed with their
       latency and bound
   * - ``read_bound_urgent``
     - The settings of ``write_bound_urgent``, with the reset values on seed 3
       (``+RESET_AGES``). Port 2 keeps 16 one-line
       reads open (``+STREAM_OPEN``) with no gaps and RREADY always high, while ports 0, 1 and
       3 run the random load with 20% writes and 10% of the bursts above the
       threshold
     - Every normal read within its bound of section 3.4. At least 500
       reads, one stream read per 100 cycles and 20 long bursts
   * - ``bound_mix_rand``
     - One rank, no urgent class, the page policy of the seed (seed mod 3).
       Seeds 1 and 2 draw ``AGE.write`` 16 to 300, ``AGE.read`` 16 to 200
       and ``SCHED.drain_min`` 4 to 8, seed 3 keeps the reset values
       (``+RESET_AGES``). Random bursts of section 4 on four ports, 45%
       writes, up to 16 open per port, 15% whole-line INCR bursts of 5 to
       64 lines, random gaps and R and B backpressure. A long write that
       overlaps an open write of another port is drawn again at up to seven
       other places. 40,000 cycles (``+CYCLES``)
     - Every read and write within its bound of section 3.4. At least 1000
       reads, 500 writes and 50 long reads
   * - ``bound_mix_backlog``
     - The ages of ``bound_mix_rand``, seed 3 with the reset values. Port 0
       keeps 16 reads of 16 to 64 lines open (``+BACKLOG``) over eight IDs,
       with random RREADY, while ports 1 to 3 each keep 16 reads of one or
       two lines open with no gaps. One rank, and two ranks in
       ``bound_mix_backlog_2r``
     - Every read within its bound of section 3.4. The least margin of
       port 0 is printed. At least 100 reads of port 0 and one stream
       read per four cycles
   * - ``bound_mix_writes``
     - The ages of ``bound_mix_rand`` (seeds 1, 2 and 5), seed 3 with the
       reset values. Seven
       bursts in ten are writes from any port, the reads come from port 1
       only, 15% long bursts, random gaps and R and B backpressure. 60,000
       cycles (``+CYCLES``)
     - Every read and write within its bound of section 3.4. At least 300
       reads, 1000 writes and 30 long writes
   * - ``aged_grant``
     - ``AGE.read`` 64, page policy by seed. In each of three rounds
       (``+ROUNDS``) port 0 opens eight normal reads of 16 lines, one per
       ID, while ports 1 to 3 keep 24 one-line reads open each with RREADY
       always high, until the reads of port 0 are done. The one-line reads
       go to eight rows of the same four banks, so they miss and keep the
       read queue full. Seeds 1 and 2
     - No normal read grant of the port arbiter passes an aged line that
       is older than the granted line and was offered in the cycle before,
       with the line ages taken from the offers and counted on while a line
       waits. At least 50 aged grants with a younger line waiting

5.1 Urgent-bound load
---------------------

Every write of ``urgent_bound`` is one line at a random address of the rank,
so nearly every write needs an ACT of its own, and the ACT rate sets the
highest data-bus occupancy that random page misses to one rank can reach.
The test computes this ceiling from the timing values. The limits at
DDR4-3200 are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Rule
     - Limit on one-line page misses
     - Data-bus share
   * - tFAW of 34 nCK, with ACT issued only on ``PHASE.act_phase``
     - 4 bursts in 9 cycles
     - 44.4%
   * - tRRD_S of 4 nCK (tRRD_L of 8 nCK is met by turning bank groups)
     - 1 burst per cycle
     - 100%
   * - tWR of 24 nCK. A bank takes one write miss every tRCD + CWL + PL + 4 + tWR + tRP = 94 nCK
     - 16 bursts in 24 cycles
     - 66.7%
   * - tRFC of 560 nCK in every tREFI of 12,480 nCK
     - Rank blocked 4.5% of the time
     - Factor 0.955

The ceiling is therefore 44.4% x 0.955 = 42.5%. The urgent reads go to
random lines as well and need their own ACT, so the same ceiling holds for
reads and writes together. The floor is 85% of the ceiling, 36.1%. The
writes alone must keep the data bus at least that busy in their first
refresh interval, or the test fails. A load that cannot do so does not
saturate the channel.

The write load is set as listed in the table below. The master's defaults
are kept for every other test.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Writes open per port (AW submitted to B)
     - 64
     - More than the write queue holds, so the ports keep offering while
       it is full
   * - ``gap_aw``, ``gap_w``
     - 0
     - One W beat per cycle and port, so the three ports offer 1.5 lines
       per cycle against 0.44 that the ceiling takes
   * - ``aw_late``
     - 0
     - A late AW stalls every later write of its port
   * - ``ready_b``
     - 100
     - A B held back keeps its write open
   * - Lines per burst
     - 1
     - A longer burst would hit the row that its first line opened
   * - Ranks
     - 1
     - Acceptance B loads one rank. A second rank would double the ACT limit

The plusargs ``CYCLES``, ``ALONE``, ``WRITES_OPEN`` and ``READS_OPEN`` set
the two interval lengths and the open writes and urgent reads for runs
outside the list.

The earlier load (24 writes open, ``aw_late`` 20) was not what held the
data bus near 22%. Short runs of seed 1 (``+CYCLES=1560``) with 2, 24 and 64
writes open per port all measured 43.8% for the writes alone, which is the
tFAW limit of 44.4% less the ramp, because no REF fell in that interval. With
the urgent reads added the same runs measured 21.5% to 22.6%, and with 64
writes open the design refused 93% of the offered W beats. Under the urgent
load the occupancy is therefore set by the controller, not by the ports. The
likely cost is the turnaround that each urgent read forces on a write
stream (``CWL + PL + 4 + tWTR`` before the read and ``TURN.rtw`` after it,
about 12 cycles), which has not been traced further.

6. Cover points
===============

The reference model counts the events below in every test and prints them
at the end (``COVER`` lines).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Each burst type, read and write
     - ``rand_*``, ``bursts``
   * - WRAP of 2, 4, 8 and 16 beats
     - ``rand_*``, ``bursts``
   * - Narrow, unaligned, exclusive, several lines, 256 beats
     - ``rand_*``, ``bursts``
   * - Full-line and partial-line write segments
     - Every test with writes
   * - DECERR read and write
     - ``rand_*``
   * - Read returned an older version than the newest
     - ``rand_*``, ``r4_fwd_stream``
   * - Read returned a write before its B
     - ``rand_*``, ``r4_fwd_stream``
   * - W beats before their AW (per port count)
     - ``bursts``
   * - Forward, RMW read, urgent CAS (``EVT5`` to ``EVT7``)
     - ``rand_*``, ``r4_fwd_stream``, ``urgent_bound``
   * - Every outcome of the same-line race
     - ``same_line_race`` (seed 4 for a full write then a partial one)

7. Running the tests
====================

``dv/run_tests.sh [build folder]`` compiles the testbench once (default
folder ``build/tb``, or ``BUILD_DIR``) and runs every line of
``dv/tests/cases/top.list``, two at a time (``JOBS``). A line holds the test
name, the seed and optional plusargs. The script prints one PASS or FAIL line
per test with its ``MEASURE`` lines, and ends with ``N passed, N failed``. It
exits non-zero on a failed build, a failed test, a crash, a time limit or a
log without its result line. The limit is on the CPU time of the test
(``TEST_TIMEOUT``, 3600 s), so a loaded machine does not fail a test that is
only slow, and a wall-clock limit ten times longer stops a stalled run. The C++ of the
build is compiled at ``-O2`` (``TB_OPT`` sets the level), except any
generated file above 8 MB, which stays at ``-O0`` (section 18.2). With ``COVERAGE=1`` the
build adds line coverage and each test writes its data file to ``cov/`` in
the build folder. When ``ccache`` is installed the C++ is compiled through
it, with the cache in ``build/ccache`` unless ``CCACHE_DIR`` is set. The
wall time of each test is written beside its log (``.sec``), and so is its
verdict (``.verdict``). A test passes when it exits with zero, its log
holds its PASS line and the log holds no ``%Error`` or ``%Fatal`` line of the
simulator, and the verdict file holds PASS or FAIL by that rule. The log is
read because a list line that raises ``+verilator+error+limit`` lets a run
go on past a failed assertion to its PASS line and exit with zero. The limit was
raised from 1200 s after ``seq_bw`` reached it on an unloaded run of the
list, because the two 20-interval runs need more than 1200 s of CPU each at
``-O0``.

The tests start longest first, by the CPU seconds recorded for each name
and seed in ``dv/tests/cases/test_seconds.tsv``. The table lists only the
long tests, and the others follow in list order. The results are still
printed in the order of the test list. The options below change how the
binary is built or run.

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect
   * - ``REUSE_BUILD=1``
     - The tests run on the binary already in the build folder, and nothing
       is verilated or compiled. A missing binary fails the run.
   * - ``BASE_OBJ=folder``
     - The design is verilated into a staging folder, the objects of the
       named build are copied, and only the generated files that differ
       replace theirs. A base built with other options is not used, and the
       model is then built in full.
   * - ``+STOP_AT_ERROR``
     - The test ends at its first failed check of the testbench and reports
       FAIL. Assertions and the device model stop a test at their first
       failure in any case.

8. Results
==========

The results below are from the top-level list of ``make test``. On the
current RTL the list of 259 runs at ``-O2`` gave 245 passes, the 13 failures
that the known-issues list then named, and a failure of
``alert_ref_no_sr_1x`` seed 2 that came from its test and has been corrected
since. After that correction, and after the urgent bound of the reference
model was made to count the REF of the ranks of older same-ID reads, the 78
runs of the alert, lost-REF, urgent, lend and ``zq`` tests passed on the same
RTL. Rows that were not rewritten for the current RTL give the figures of the
earlier run in which they were written, on older RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``tb_selfcheck``
     - Pass
     - Every planted fault reported
   * - ``smoke``
     - Pass
     - 
   * - ``idle_latency``
     - Pass
     - Page hit 4 cycles, closed bank 10 cycles (penalty 6), return 3 cycles
   * - ``rand_1port`` seeds 1 to 3, ``rand_4port`` seeds 4 to 8
     - Pass
     - 
   * - ``bursts``, ``same_line_race`` seeds 1, 2 and 4, ``r1_chain``, ``r5_retire``, ``reset_mid`` seeds 1 and 2
     - Pass
     - 
   * - ``r4_fwd_stream``
     - Pass
     - 59 forwards
   * - ``tccd_l_3200``
     - Pass
     - Closest same bank group CAS pair 8 nCK (tCCD_L 8)
   * - ``tccd_l_1600``
     - Pass
     - Closest same bank group CAS pair 8 nCK (tCCD_L 5)
   * - ``ecc_ce``, ``ecc_ue``
     - Pass
     - 
   * - ``seq_bw`` seed 1, both streams in rank 0
     - Pass
     - Occupancy 96.9% over 64,422 cycles (20 refresh intervals, 14 REF), target 90%
   * - ``seq_bw`` seed 2, one stream per rank
     - Pass
     - Occupancy 93.8% over 66,555 cycles (21 refresh intervals, 15 REF per rank), target 90%
   * - ``urgent_bound`` seeds 1 to 3, closed page policy
     - Pass
     - Urgent read at most 68, 74 and 75 cycles outside a refresh (limit 128), least margin 53 cycles. 22 or 23 of about 4,860 reads per run overlapped one of the 6 REF and were left out. Occupancy 43.5% to 43.8% with the writes alone, 19.5% to 19.8% with the urgent reads, 95.5% to 95.6% of W beats refused (69.1% to 69.4% with the writes alone)
   * - ``urgent_bound`` seeds 4 to 6, open page policy
     - Pass
     - Urgent read at most 70, 73 and 68 cycles outside a refresh (limit 128), least margin 55 cycles. 22 or 23 of about 4,840 reads per run overlapped one of the 6 REF and were left out. Occupancy 42.6% to 42.7% with the writes alone, 19.1% to 19.3% with the urgent reads, 95.7% to 95.8% of W beats refused (69.9% to 70.0% with the writes alone)
   * - ``rand_bw`` seeds 1 and 2
     - Pass
     - Occupancy 75.6% and 76.4% against 84.2% and 84.9% for the ideal scheduler, 89.7% and 90.0% of it (target 85%)
   * - ``urgent_promote`` seed 1, closed page policy, and seed 4, open page policy
     - Pass
     - All 2,431 and 2,413 urgent reads within their bounds, with the promoted reads counted in ``L_U`` (13,113 and 13,280 lines in all, some in every read). At most 183 and 186 cycles from entry (bounds 296 and 280 there), largest bound 298 and 294, least margin 78 and 79 cycles. A normal read of the line still queued at the entry of 2,348 and 2,357 of them
   * - ``urgent_write_tie``
     - Pass
     - 16 urgent reads, at most 93 cycles from entry (bound 268 there, with
       a REF), least margin 74 cycles. Without the urgent tie rule, on the
       RTL just before it and on the RTL of the ``irq_counters`` trace, 7 of
       the 16 exceeded their bound, at most 249 cycles against 268, least
       margin -52 cycles
   * - ``write_bound_urgent`` seeds 1 and 2
     - Pass
     - Writes least margin 502 and 566 cycles, normal reads 1467 and 1829,
       with ``SCHED.drain_min`` drawn 4 and 6
   * - ``write_bound_urgent`` seed 3, reset ``AGE`` values
     - Pass
     - Writes at most 1144 cycles, least margin 1930. Normal reads least
       margin 377
   * - ``read_bound_urgent`` seeds 1 and 2
     - Pass
     - 7,337 and 6,355 urgent stream reads. Normal reads least margin 1681
       and 1782 cycles, writes 608 and 799, with ``SCHED.drain_min`` drawn
       4 and 6
   * - ``read_bound_urgent`` seed 3, reset ``AGE`` values
     - Pass
     - 6,859 urgent stream reads, urgent reads at most 559 cycles with least
       margin 104. Normal reads least margin 811, writes least margin 1402.
       31 s of CPU at ``-O2``
   * - ``scrub_rate_load`` seeds 1 and 2
     - Pass
     - 19 scrub visits where 17 were due. Before the scrub requests were
       granted ahead of port lines, 1 and 5 where 17 were due
   * - ``scrub_rate_load`` seed 3, reads only
     - Pass
     - 18 scrub visits where 16 were due. It also passed before the scrub
       grant was changed, with 18, so this seed does not show the fault at
       the product sizes
   * - ``bound_mix_rand`` seeds 1 and 2
     - Pass
     - Normal reads least margin 1004 and 1023, writes 1069 and 999
   * - ``bound_mix_rand`` seed 3, reset ``AGE`` values
     - Pass
     - Normal reads least margin 1703, writes 2171
   * - ``bound_mix_rand`` seeds 4, 5, 7, 17 and 19
     - Pass
     - Normal reads least margin 1008, 921, 202, 805 and 684 cycles, writes
       1154, 1009, 1042, 1065 and 1082, with ``SCHED.drain_min`` drawn 5, 8,
       4, 8 and 6
   * - ``bound_mix_backlog`` seeds 1 and 2, ``bound_mix_backlog_2r`` seeds
       1 and 2
     - Fail (known issue)
     - Reads of port 0 over their bound by up to 399, 135, 766 and 163
       cycles. With 12 reads of port 0 open instead of 16, the one-rank
       seeds 1 to 4 passed (least margin 92 cycles)
   * - ``bound_mix_backlog`` seed 3, reset ``AGE`` values
     - Pass
     - Port 0 least margin 1250
   * - ``bound_mix_writes`` seeds 1 to 3
     - Pass
     - Normal reads least margin 1096, 1049 and 2019, writes 1096, 944 and
       2674. 3463, 2793 and 3902 writes checked, 311, 253 and 364 of them
       long
   * - ``bound_mix_writes`` seed 5
     - Pass
     - Normal reads least margin 340, writes 767. 1399 writes checked, 123
       of them long

The list was run with ``dv/run_tests.sh``, the script behind the test list
of ``make test``, at the default ``-O2``. The unit testbenches that ``make
test`` runs first were not part of this run. In an earlier run on older RTL,
``rand_1port`` seed 2, ``rand_4port`` seeds 5 and 7, ``same_line_race`` seed
2 and ``reset_mid`` seed 2 failed on the design assertion
``a_act_needs_cke`` four cycles after reset. All five pass in this run. The
writes alone can pass the ceiling of section 5.1
(42.5%) because no REF fell in their interval, so they met only the tFAW
limit of 44.4%. The floor check was shown to fire with ``+WRITES_OPEN=0``,
which leaves the bus idle. It stays quiet with a single write open per port
(43.6%), because a B returns as soon as the line is in the write queue, so
the count of open writes does not limit the queue. In an
earlier run of ``seq_bw`` seed 1 the second stream started 7,800 lines after
the first, so the two streams met in banks with different rows for part of
each row set. That run measured 85.3% over 18,292 cycles, so the test now
keeps the streams half a row set apart.

The stress variant of ``rand_4port`` (``+STRESS``, one page pair, 80% partial
writes, 16 bursts open per port) was also run with seeds 9 and 27 outside the
list. Both fail the read bound on bursts of more than 32 lines (62 lines in
2330 cycles against 2172, 36 lines in 2145 against 2120). No other check
failed in those runs. Alert recovery is covered by the tests of section 12.
Refresh, ZQ calibration, power-down, self-refresh and scrub are covered by
the tests of section 9, which run the device model with its
refresh deadline check on.

9. Maintenance, scrub and ordering tests
========================================

9.1 Maintenance watcher
-----------------------

The maintenance tests run the device model with ``check_refresh`` set. A
watcher in ``tb_top`` samples the command counters of the device model at
every falling clock edge and stamps each REF, ZQCS, PDE, PDX, SRE and SRX
with its cycle. It also records the first read CAS after each SRX, the rising
edges of ``dfi_lp_ctrl_req_o`` and ``dfi_lp_ctrl_ack_i``, and any SRX that
comes while either of them was high in the cycle before.

The refresh position of a rank is its REF count less the intervals elapsed
on the grid of the device model. The largest position is the number of
pulled-in refreshes and the smallest, negated, the number of postponed ones.
Both must stay within 8 intervals of the refresh mode (8, 16 or 32 for 1x,
2x and 4x). At the end of a test the REF count must lie within that limit of
the elapsed intervals, and ``EVT4`` must agree with the REF commands seen on
the DFI.

Where a test shortens tREFI, the ``TIM5.refi`` field and the device
configuration are shortened together, and tRFC keeps its DDR4-3200 value.

9.2 Tests
---------

The tests are listed below. Every test also applies the common checks of
section 5.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion beyond the common checks
   * - ``refresh``
     - Two ranks, 1x mode, tREFI 1560 nCK, random bursts on four ports for
       12 intervals, the seed selects the page policy
     - Postponed and pulled-in refreshes within 8, REF count within 8 of the
       elapsed intervals, ``EVT4``
   * - ``refresh_2x``, ``refresh_4x``
     - One rank, 2x and 4x mode, tREFI 3120 nCK, random bursts for 12
       intervals of 1x
     - As ``refresh`` with limits of 16 and 32
   * - ``refresh_idle``
     - Two ranks, no traffic for 10 intervals of 12480 nCK
     - Eight REF per rank within ``8 tRFC`` plus 400 cycles of the end of
       initialization, never more than 8 ahead, exactly 8 ahead at some point
   * - ``zq``
     - Two ranks, ``ZQ.interval`` 1200 cycles, eight intervals idle, then ten
       intervals of random bursts. Then ``QOS.qos_en`` is set (threshold 11)
       for ten intervals of random bursts on ports 0 to 2, while port 3
       keeps four one-line reads with AxQOS 15 open to both ranks
     - Idle ZQCS gaps between the interval and the interval plus tRFC plus
       64 cycles, at least six per rank. Under traffic at least two per rank,
       gaps between the interval and the interval plus nine refresh
       intervals plus tRFC plus 64 cycles. Under urgent load at least six
       per rank, gaps at most ``ZQ.interval + tRFC + 64`` (specification
       section 6.4), also from the last ZQCS to the end of the load
   * - ``powerdown``
     - Two ranks, ``PWR.pd_idle`` 32, six rounds of random bursts and idle
       gaps
     - ``STATUS.rank_sleep`` reads 3 in every gap, at least one PDE per gap
       and rank, every PDE but the last followed by PDX
   * - ``selfrefresh``
     - Two ranks, ``PWR.sr_idle`` 200, five rounds of random bursts and idle
       gaps
     - ``STATUS.rank_sleep`` reads 3 in every gap, one SRE per gap and rank,
       as many SRX as SRE after the last burst, a DFI low-power request and
       acknowledge per gap, no SRX during the handshake, first read at least
       tXSDLL after SRX
   * - ``selfref_queued``
     - One rank, ``PWR.sr_idle`` 64, scrub over one page every 101 cycles with
       correctable errors injected, 48 rounds of writes (full and partial)
       and a read sent at a random offset in the self-refresh entry window
     - Every write in the device after its round, some rounds sent in
       self-refresh, every line in the device after the last scrub passes
   * - ``scrub``
     - A correctable error injected in a 16-line scrub range, interval 64,
       four times, then an error outside the range
     - Device holds the corrected code word after one pass, ``ECC_CE_CNT``
       increases, log valid with ``scrub``, syndrome and address. The line
       outside the range is left alone
   * - ``scrub_ue_then_read``
     - A double-bit error in one code word, a five-line scrub range around it,
       then a demand read, three times
     - ``ECC_UE_CNT`` increases and the log has ``ue`` and ``scrub``, the
       device line is unchanged. The demand read returns SLVERR with RUSER on
       the beat of the bad word only, counts one UE and logs it without
       ``scrub``
   * - ``refresh_urgent``
     - One rank, tREFI 1560 nCK, ports 0 to 2 write random lines with 16
       bursts open each, port 3 urgent with four reads open, for 14 intervals
     - Refresh postponed to at least 7, never past 8, some urgent read
       whose AR came while a REF of its rank was running, every urgent read
       within 128 cycles plus ``tRFC`` for each REF that ran during it
   * - ``same_id_order``
     - Open page policy. Read R1 (ID 5, port 0) of line L waits behind row
       hits of another row of its bank from port 2. Port 1 writes V1 to L,
       port 0 reads R2 (ID 5), port 1 writes V2, port 3 sends 56 writes.
       Each step follows the address handshake of the one before by at
       least 32 cycles. Eight rounds per seed
     - R1 and R2 return in order, R1 returns V0 and R2 returns V1
   * - ``urgent_chain``
     - Port 0 urgent, port 2 keeps 12 reads open, port 1 writes W1 (full)
       and W2 (partial) to L, then port 0 reads L. Sixteen rounds
     - The read returns W2 merged over W1 within the urgent bound. The test
       prints the largest latency and how often neither write had reached
       the DFI when the read arrived
   * - ``scrub_race``
     - Scrub over eight lines every 24 cycles for 20,000 cycles, partial and
       full writes and reads from four ports on the same lines, a bit flipped
       in a settled line every 40 cycles
     - Device equals the reference model on every line after two clean
       passes, at least 10 errors injected
   * - ``urgent_stream``
     - Port 0 urgent. One urgent read every 8 cycles for 20,000 cycles, each
       to a new row of the next of the 16 banks, while ports 1 to 3 keep
       eight full-line writes open each. ``ZQ.interval`` and
       ``CTRLUPD.interval`` 2000, ``AGE.scrub`` 64, scrub of one untouched
       page every 1200 cycles
     - Every write within its bound, every urgent read within the urgent
       bound with the allowances of section 3.4. ZQCS gaps at most
       ``ZQ.interval + tRFC + 64``. A rise of ``dfi_ctrlupd_req_o`` within
       ``ALERT.window`` + 32 cycles of every multiple of ``CTRLUPD.interval``
       counted from the enable, plus ``tRP`` and one ``tRFC`` for each REF of
       the busiest rank between the multiple and the rise. Scrub reads on the DFI, counted in the four banks that hold
       the scrub row, at least one per interval less one, and never more than
       ``SCRUB.interval + AGE.scrub + 1026`` apart
   * - ``scrub_rate_load``
     - ``AGE.scrub`` 16, scrub of 12 lines outside the traffic pool with
       ``SCRUB.interval`` drawn from 1043 to 1216, each line with one flipped
       bit. Random bursts of section 4 on four ports, 60% writes and 24
       open per port, for 21,000 cycles. Seed 3 (``+READS_ONLY``) leaves the
       lines clean and sends reads only
     - Scrub visits at least ``(T - AGE.scrub - 1026 - R tRFC) /
       SCRUB.interval``, rounded down, for a window of T cycles from the
       enable with R REF in it. A visit is an RD of a range line on the DFI,
       and RDs of one line less than six intervals apart count once, so the
       old-data read of a scrub writeback is not counted
   * - ``ref_off_init``
     - ``REF.enable`` cleared before initialization, random bursts for 4000
       cycles, then three idle refresh intervals
     - No REF on the DFI and no assertion failure
   * - ``sr_short_wakes_1x``, ``sr_short_wakes_2x``
     - One rank in 1x or 2x mode, default tREFI, ``REF.pull_in`` clear,
       ``PWR.sr_idle`` 32. Three times the postpone limit in a row, the rank
       sleeps in self-refresh for 50 cycles to half an interval and is woken
       by one read, so each wake lasts less than one interval
     - No device model error, in particular no more postponed refreshes
       than the limit, refresh totals as in ``refresh``
   * - ``scrub_ce_count``
     - A single-bit error in a 16-line scrub range, interval 64, three
       passes, six times
     - ``ECC_CE_CNT`` rises by exactly one per error, log valid with
       ``scrub``
   * - ``scrub_ce_once``, ``scrub_ce_once_close``
     - A single-bit error in each line of a 16-line scrub range whose banks
       carry no other traffic. Six demand reads of those lines, then random
       bursts on four ports during the scrub pass. ``scrub_ce_once`` uses
       ``SCRUB.interval`` 250 and CA parity errors on random RD and WR
       commands every 150 to 450 cycles, and ``scrub_ce_once_close`` uses
       interval 40 without alerts, so the scrub read of the next line can
       reach the DFI before the old-data read of the writeback
     - ``ECC_CE_CNT`` rises by one per demand read, then by one per word
       still wrong at the start of the pass. ``ECC_UE_CNT`` 0, log valid
       with ``scrub`` and the syndrome of its line, every line clean. With
       alerts, ``ALERT_CNT`` equals the parity errors injected. Without, at
       least one scrub read came ahead of an old-data read
   * - ``sr_exit_2x``, ``sr_exit_4x``
     - One rank in 2x or 4x mode, tREFI 3120 nCK, ``PWR.sr_idle`` 100,
       rounds of random bursts and idle gaps of random length until at least
       three idle gaps began at a REF count that is not a multiple of the
       mode (at least 6 and at most 24 rounds)
     - No SRE at a count that owes extra refreshes, at least one such idle
       gap, no extra REF owed at the end, refresh totals as in ``refresh``
   * - ``mrs_mr3_refresh_2x``, ``mrs_mr3_refresh_4x``
     - One rank in 2x or 4x mode, tREFI 12480 nCK, ``REF.pull_in`` clear,
       because the device takes the first REF after SRX as its extras. In each round
       random bursts are followed by an idle rank until its device count is
       not a multiple of the mode, a per-rank MRS writes MR3 of rank 0 with
       the value it holds, and the rank enters self-refresh and is woken
       (at least 3 and at most 8 rounds, at least two with such a count at
       the MRS). With ``+CHANNEL`` two ranks and a channel-wide MRS
     - No device model error (SRE with extras owed, extras owed one interval
       after SRX), no extra REF owed one interval after each SRX, at least one
       MRS at a count that owes extras, every line as last written, refresh
       totals as in ``refresh``
   * - ``sr_reenter_2x``
     - One rank in 2x mode, default tREFI, ``REF.pull_in`` clear,
       ``PWR.sr_idle`` 100. Rounds of random bursts lasting half to three
       refresh intervals, each followed by self-refresh. After every entry
       a single read wakes the rank, which then enters self-refresh again
       (at least three times, at most 30 rounds)
     - Every re-entry less than one refresh interval after its SRX, no SRE
       at a count that owes extra refreshes, no device model error, no extra
       REF owed at the end, refresh totals as in ``refresh``
   * - ``alert_sre_2x``
     - One rank in 2x mode, tREFI 3120 nCK, pull-in on. Once the pull-in has
       settled and the device has counted an odd number of REF2x,
       self-refresh is enabled and the SRE of the idle rank is corrupted.
       Rounds until two such entries were seen (at most eight)
     - Every corrupted SRE at an even count, no SRE that owes extras. Device
       model quiet (pull-in limit, refresh deadline and extra refreshes),
       refresh totals as in ``refresh``, one alert per round
   * - ``sr_pull_credit``
     - Two ranks in 1x, 2x or 4x mode (``+REF_MODE``), tREFI 3120 nCK,
       pull-in and self-refresh on. 48 rounds of random bursts to one rank
       or both, each followed by an idle gap of random length.
       ``PWR.sr_idle`` is drawn below one refresh interval for the first 24
       rounds and between two and four intervals for the rest.
       ``+NO_PULL_IN`` clears ``REF.pull_in`` for a control run
     - At every SRE, at most 1, 2 or 4 REF pulled in on the device (its
       count less the intervals elapsed, less the REF of the current
       interval) beyond the credit that it kept through its previous
       self-refresh and that the ticks of the wake have not used. These are
       the REF that make the count whole and the REF of a tick that the
       device grid has not reached yet (Microarchitecture, sections 5.1 and
       5.4). Never more than the pull-in limit. At least four SRE per rank
       and range of ``PWR.sr_idle``, refresh totals as in ``refresh``
   * - ``sr_credit_kept_1x``, ``sr_credit_kept_2x``, ``sr_credit_kept_4x``
     - A rank in 1x, 2x or 4x mode enters self-refresh with refreshes
       pulled in and with refreshes postponed, with the device model
       keeping both counts through self-refresh, its default
     - No device model error (pull-in and postpone limits, refresh
       deadline) after each SRX, with the credit and the debt that the
       device carried through self-refresh counted toward both limits, and
       refresh totals as in ``refresh``

9.3 Cover points
----------------

The maintenance tests print the figures below in ``MEASURE`` lines.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Refresh postponed to the limit of 1x, 2x and 4x
     - ``refresh``, ``refresh_2x``, ``refresh_4x``, ``refresh_urgent``
   * - Refresh pulled in to the limit
     - ``refresh_idle``
   * - Urgent read across a forced REF
     - ``refresh_urgent``
   * - ZQCS alone on an idle rank and after a REF under traffic
     - ``zq``
   * - Power-down entry and exit, ``STATUS.rank_sleep``
     - ``powerdown``
   * - Self-refresh entry and exit, DFI low-power handshake, read after SRX
     - ``selfrefresh``
   * - Writes sent while the rank is in self-refresh, SRE just after writes
       were sent
     - ``selfref_queued``
   * - Scrub writeback of a correctable error, scrub of an uncorrectable
       error, scrub writeback racing AXI writes
     - ``scrub``, ``scrub_ue_then_read``, ``scrub_race``
   * - Older same-ID read still waiting after a newer same-line write
     - ``same_id_order``
   * - Urgent read meeting an unissued full and partial write
     - ``urgent_chain``

9.4 Results
-----------

The results of the top-level list of ``make test`` on the current RTL are
listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``refresh``
     - Pass
     - Ranks 0 and 1: 6 and 8 REF over 13 intervals, at most 8 and 7
       postponed, none and 1 pulled in
   * - ``refresh_2x``, ``refresh_4x``
     - Pass
     - 10 REF over 25 intervals (16 postponed), 20 REF over 51 intervals (32
       postponed)
   * - ``refresh_idle``
     - Pass
     - 8 REF per rank in the first 1520 cycles, 18 REF per rank over 10
       intervals, at most 7 and 8 pulled in
   * - ``zq``
     - Pass
     - Idle gaps 1210 to 1334 cycles, busy gaps 1552 to 1568 cycles
       (interval 1200). Under urgent load
       10 and 9 ZQCS, longest gaps 1358 and 1349 cycles against 1404. The
       urgent reads meet their bound, which counts the REF of the ranks of
       the older reads of their ID (Interface Specification, section 6.4)
   * - ``powerdown``
     - Pass
     - 6 PDE per rank with as many PDX, ``rank_sleep`` in 6 of 6 gaps, read
       at most 481 cycles
   * - ``selfrefresh``
     - Pass
     - 5 SRE and 5 SRX per rank, 5 low-power handshakes, first read 1028 nCK
       after SRX (tXSDLL 1024), at most 1 REF postponed and 7 and 8 pulled in
   * - ``selfref_queued``
     - Pass
     - 6 SRE, writes sent in self-refresh 2 times, 42 errors scrubbed or
       overwritten
   * - ``scrub``
     - Pass
     - ``ECC_CE_CNT`` rises by 1 per scrubbed error
   * - ``scrub_ue_then_read``
     - Pass
     - UE logged by the scrubber 100 to 240 cycles after enable
   * - ``refresh_urgent``
     - Pass
     - Urgent read at most 209 cycles over 584, 36 spanned a REF (4 with the
       REF running at AR), at most 69 cycles beyond tRFC (limit 128). At
       most 8 REF postponed
   * - ``same_id_order`` seeds 1 to 3
     - Pass
     - R1 still waiting after the B of V1 in 8 of 8 rounds
   * - ``urgent_chain``
     - Pass
     - Urgent read behind W1 and W2 at most 32 cycles (bound 128), both
       writes still queued in 16 of 16 rounds
   * - ``scrub_race``
     - Pass
     - 238 errors injected, ``ECC_CE_CNT`` rose by 298
   * - ``urgent_stream``
     - Pass
     - 10 ZQCS in 20,000 cycles, at most 2021 cycles apart (limit 2204). 17
       scrub reads where 15 were due, at most 1236 cycles apart (limit 2290).
       10 rises of ``dfi_ctrlupd_req_o``, at most 15 cycles after its
       multiple. Writes at most 880 cycles, urgent reads at most 90 cycles
       over 2,500
   * - ``ref_off_init``
     - Pass
     - No REF on the DFI with ``REF.enable`` clear
   * - ``scrub_ce_count``
     - Pass
     - ``ECC_CE_CNT`` rises by 1 for each of 6 scrubbed errors, log valid
       with ``scrub``
   * - ``scrub_ce_once`` seeds 1 to 3
     - Pass
     - 13, 11 and 11 alerts in the pass, ``ECC_CE_CNT`` rose by 22 for 6
       demand reads and 16 scrubbed words, with 2, 2 and 0 scrub reads of
       the next line ahead of an old-data read. Before the old-data read of
       a scrub writeback carried its own mark, seeds 1 and 3 rose by 23 and
       25, and seed 2 met no such order
   * - ``scrub_ce_once_close`` seeds 1 to 3
     - Pass
     - ``ECC_CE_CNT`` rose by 22, with 3, 2 and 6 scrub reads of the next
       line ahead of an old-data read. Before the mark it rose by 24, 25 and
       26
   * - ``sr_exit_2x``, ``sr_exit_4x``
     - Pass
     - 18 and 22 SRE, 3 idle gaps each from a count that is not a multiple
       of the mode, none after a count that owes extras, no extra REF owed at
       the end, at most 4 of 16 and 1 of 32 pulled in
   * - ``mrs_channel``
     - Pass
     - Four channel-wide MRS (write DBI 1, 1, 0, 0, read DBI 1, 1, 0, 1,
       parity latency 6, 8, 8, 6), each busy about 80 cycles. 564 reads and
       359 writes checked across them
   * - ``sr_short_wakes_1x``, ``sr_short_wakes_2x``
     - Pass
     - 24 (1x) and 48 (2x) short wakes, each entry after a REF since its
       SRX, at most one refresh postponed. Before the design issued a REF
       between SRX and SRE, 21 of 24 and 37 of 48 entries had none
   * - ``sr_pull_credit`` seeds 1 to 6
     - Pass
     - At most 1 REF pulled in at the SRE in 1x mode, 1 in 2x and 2 in 4x
       (allowed 1, 2 and 4), over 7 to 18 SREs per rank and ``PWR.sr_idle``
       range. 1 to 11, 2 to 12 and 4 to 16 REF per entry. On the RTL that
       dropped pulled-in credit at SRE the most pulled in at the SRE was 0,
       1 and 2. Before the pull-in rule of the Microarchitecture, section
       5.1, every run failed with up to 8, 14 and 28 pulled in at the SRE
   * - ``sr_credit_kept_1x``, ``sr_credit_kept_2x``, ``sr_credit_kept_4x``
       seeds 1 and 2
     - Pass
     - 36 rounds and 21 or 22 short wakes per run, 29 to 36 settled SRE per
       rank, 15 to 24 of them with the full credit. At most 7 and 8 (1x), 13
       and 14 (2x) and 27 and 28 (4x) REF pulled in at the SRE on ranks 0
       and 1, and as many on the device (limits 8, 16 and 32). At most 3, 3
       and 4 postponed

On earlier RTL ``ECC_CE_CNT`` rose by two for each error found by the
scrubber, because the read-modify-write of the scrub writeback read the line
again before it was rewritten, and ``scrub_ce_count`` failed on it. On the
current RTL ``scrub`` and ``scrub_ce_count`` count each scrubbed error once.

``urgent_chain`` failed the urgent bound (up to 154 cycles) while W2 had to
wait for W1 to reach the devices before its read-modify-write. W2 now takes
its old line from the WDB word of W1 (specification section 6.3).

9.5 Maintenance race tests
--------------------------

When the maintenance source offers its commands from a register, one cycle
after its state, a command can be granted a cycle after traffic for its rank
has arrived, after the rank's hold has dropped or as an alert replay starts. The
race tests time traffic against the REF, PDE, SRE and SRX of one rank and
sweep the offset cycle by cycle over 8 cycles either side. They run with the
maintenance watcher of section 9.1 and ``check_refresh`` set, so the device
model checks timing, the refresh deadline, the postpone and pull-in limits
and the power-down and self-refresh rules throughout.

The moment of a command is predicted in one of three ways. With
``REF.pull_in`` clear, or with the credit full, an idle rank takes one REF
per refresh interval on a fixed grid, whose phase is the last REF after two
quiet intervals. A PDE or SRX is predicted from a primer read sent to the
rank in a known state (in power-down or settled self-refresh), as the delay
from the primer's AR to the command, measured once and then taken from each
round in which the command came. An SRE is predicted from the last REF ahead
of it, because the number of REF that a wake takes before its SRE changes
from wake to wake. A REF of
the wake is taken as the last one once the REF count since SRX is whole for
the mode and the device is no longer behind its refresh grid, because an
idle rank pulls in only the REF that the entry requires (Microarchitecture,
section 5.4). The SRE is then expected that
REF's delay later, and a further REF drops the prediction. An SRE that comes
before the aim is taken as it is, so the round lands after it.

The traffic is a lead read on port 0, which runs without gaps, followed by
up to seven reads, full and partial writes on the other ports, which hold
RREADY and BREADY low in up to 40% of the cycles. The lead read is sent
early by the AR delay of the previous burst. A round records the offset of
the lead read's AR from the command as the device model took it, or that the
command did not come within 24 cycles of its prediction (withdrawn or
moved).

The tests are listed below. Every test also applies the common checks of
section 5.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion beyond the common checks
   * - ``maint_race_pd``
     - One rank (seed 1) or two (seed 2, ``+TWO_RANKS``), tREFI 3120 nCK,
       ``REF.pull_in`` clear, ``PWR.pd_idle`` 16. 68 rounds to a random rank,
       alternately against the PDE after a primer read and against the REF
       of the next tick, which wakes the rank from power-down
     - The rank back in power-down within the drain bound of ``idle_drain``
       plus ``PWR.pd_idle`` plus 32 cycles after every round. At the end,
       half an interval past a tick after two quiet intervals, the REF count
       of each rank from the grid phase equals the ticks exactly. Refresh
       totals as in ``refresh``, sweep coverage
   * - ``maint_race_sr``
     - One rank, 1x (seed 1), 2x (seed 2) or 4x (seed 4), tREFI 3120 nCK,
       ``PWR.sr_idle`` 32, DFI low-power acknowledge within 1 to 4 cycles.
       70 rounds from settled self-refresh, alternately against the SRE
       that follows the primer's wake and against the SRX of that wake
     - The rank back in self-refresh within the drain bound plus
       ``PWR.sr_idle`` plus 32 cycles plus the REF allowed ahead of an SRE
       after every round, each REF taken as tRFC plus 16 cycles. As many SRX as
       SRE after a last wake, no SRX during the handshake, first read at
       least tXSDLL after SRX, no extra REF owed at the end, refresh totals
       and sweep coverage
   * - ``maint_race_ref``
     - One rank (seed 1) or two (seed 2, ``+TWO_RANKS``), tREFI 1560 nCK,
       pull-in on. Once the credit is full, 51 lone reads on port 0, each
       at the next offset around the pulled-in REF of a tick. Eight lone
       reads half an interval from any tick give the base latency
     - At most one REF of the rank between the read's AR and its last beat,
       and the read within the base latency plus tRFC plus 8 cycles, the
       wait that the Microarchitecture, section 5.1 allows for a request that
       meets a non-forced refresh. Some read delayed by a REF, refresh
       totals, sweep coverage
   * - ``maint_race_alert``
     - One rank, 1x (seed 1) or 2x (seed 2), tREFI 3120 nCK, pull-in clear.
       17 rounds each against a REF of an awake rank, the PDE after a
       primer read and the SRE after a primer read. The testbench corrupts
       the parity of the first command at the round's offset from the
       predicted command, and a burst for the rank is sent at a random
       offset of the window
     - One alert per error, ``ALERT_CNT`` and the devices' parity error
       count equal, no fatal stop, every line of the pool on the device as
       last written, no extra REF owed, refresh totals. For each aim an
       error on a command at most 8 cycles ahead of the aimed one and one
       after it, and the REF and SRE themselves corrupted at least once

The REF allowed ahead of an SRE are the postpone limit, the pull-in limit
and the REF of the mode (Microarchitecture, sections 5.1 and 5.4), increased
by one for every refresh interval that they take at tRFC plus 16 cycles
each. That is 22, 47 and 109 REF in 1x, 2x and 4x mode. The pull-in limit is
counted because a rank that is quiet for 8 cycles can pull in REF while it
waits for ``PWR.sr_idle``, and the test neither requires nor forbids that
these continue once the self-refresh sequence has started.
``maint_race_alert`` uses the same limit with ``PWR.sr_idle`` at 32.

Sweep coverage requires, for each swept command, lead reads at 8 or more of
the 17 offsets, at least one of them 1 or 2 cycles after the command, and
for PDE, SRE and the pulled-in REF at least one round in which the traffic
came early enough to withdraw the command. PDE and PDX carry no chip select,
so the parity error of a PDE round lands on the PREA ahead of the PDE or on
the first command of the burst. ``maint_race_ref`` sends no other traffic,
because any other request to the rank would add to the read's latency, so it
runs without backpressure.

Each check has a testbench-side fault, set with the plusarg
``+RACE_FAULT`` in a run outside the suite, which moves what the check
expects. The faults and their runs are listed in the table below. Each of
the fifteen checks was seen to fire. The runs marked "SRE prediction" were
made after the SRE came to be predicted from the last REF ahead of it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Check
     - Run
     - Result
   * - ``ref_count``
     - Exact REF count expects one REF fewer than the ticks
     - ``maint_race_pd`` seed 1
     - Fired, 38 REF over 37 ticks
   * - ``sleep``
     - Power-down or self-refresh re-entry limit of 0 cycles
     - ``maint_race_pd`` seed 2, SRE prediction ``maint_race_sr`` seed 1
     - Fired in the first round of both
   * - ``sweep``
     - 18 offsets required of 17
     - ``maint_race_pd`` seed 3
     - Fired, 15 offsets met
   * - ``sweep_near``
     - More rounds 1 or 2 cycles after the command than were run
     - ``maint_race_pd`` seed 4, SRE prediction ``maint_race_sr`` seed 6
       (2x)
     - Fired, for SRE and SRX in the second run
   * - ``sweep_withdrawn``
     - More withdrawn rounds than were run
     - ``maint_race_pd`` seed 5, SRE prediction ``maint_race_sr`` seed 5
     - Fired, for the SRE in the second run
   * - ``srx_lp``
     - One SRX expected during the handshake
     - ``maint_race_sr`` seed 1
     - Fired, 0 seen
   * - ``xsdll``
     - First read after SRX required one nCK later than measured
     - SRE prediction ``maint_race_sr`` seed 2 (2x)
     - Fired, read 1028 nCK after SRX, as the only error
   * - ``extra_owed``
     - One extra REF expected owed at the end
     - ``maint_race_sr`` seed 3
     - Fired, 0 owed
   * - ``sre_srx``
     - One SRX more than SRE expected
     - SRE prediction ``maint_race_sr`` seed 4 (4x)
     - Fired, 101 SRE and 101 SRX, as the only error
   * - ``latency``
     - Read bound without tRFC
     - ``maint_race_ref`` seed 1
     - Fired, 164 cycles against 22
   * - ``ref_during_read``
     - One REF added to the count of each read
     - ``maint_race_ref`` seed 2
     - Fired, 2 REF counted
   * - ``delayed``
     - More delayed reads than were run
     - ``maint_race_ref`` seed 3
     - Fired
   * - ``alert_kind``
     - More corrupted REF and SRE than rounds
     - ``maint_race_alert`` seed 1, SRE prediction ``maint_race_alert``
       seeds 1 and 2 (2x)
     - Fired for REF and SRE in every run
   * - ``alert_sides``
     - More errors ahead of the command than rounds
     - ``maint_race_alert`` seed 2, SRE prediction ``maint_race_alert``
       seed 3 (2x)
     - Fired for REF and PDE, and for SRE as well in the second run
   * - ``alert_count``
     - One parity error more than injected
     - ``maint_race_alert`` seed 3
     - Fired, 51 against 52

The results of the top-level list of ``make test`` on the current RTL, with
the SRE predicted from the last REF ahead of it, are listed below. Every run
passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``maint_race_pd`` seed 1
     - Pass
     - Lead reads met the PDE at 15 offsets (-6 to +8) and the REF at 15,
       traffic 7 or 8 cycles ahead withdrew or moved the command. 38 REF
       over 38 ticks, 132 PDE, at most 1 REF postponed
   * - ``maint_race_pd`` seed 2, two ranks
     - Pass
     - As seed 1, 32 and 35 REF over as many ticks
   * - ``maint_race_ref`` seeds 1 and 2
     - Pass
     - Lone read 22 cycles, read against a pulled-in REF at most 164
       cycles (bound 170), 48 of 51 reads delayed by a REF, traffic 7 or 8
       cycles ahead withdrew it. At most 8 REF pulled in
   * - ``maint_race_sr`` seed 1, 1x
     - Pass
     - Lead reads met the SRE at 14 offsets (-6 to +8), 6 of 35 rounds
       withdrew or moved it, and the SRX at 13. 100 SRE and 100 SRX, first
       read 1028 nCK after SRX (tXSDLL 1024), no SRX during the handshake,
       no extra REF owed
   * - ``maint_race_sr`` seed 2, 2x
     - Pass
     - SRE met at 15 offsets, 4 of 35 rounds withdrew or moved it, SRX at
       16. 102 SRE and 102 SRX, otherwise as seed 1
   * - ``maint_race_sr`` seed 4, 4x
     - Pass
     - SRE met at 15 offsets, 4 of 35 rounds withdrew or moved it, SRX at
       14. 102 SRE and 102 SRX, at most 2 REF postponed and 27 pulled in,
       otherwise as seed 1
   * - ``maint_race_alert`` seed 1, 1x
     - Pass
     - 52 alerts, all recovered. REF corrupted itself 6 times, PDE rounds
       hit a command at most 8 cycles ahead of it 3 times, SRE corrupted
       itself 7 times, no extra REF owed
   * - ``maint_race_alert`` seed 2, 2x
     - Pass
     - 52 alerts, all recovered. REF corrupted itself 6 times and SRE 8
       times, at the offsets -8 to -1. An error armed at or after the
       predicted SRE landed on the next command in every round, as for the
       REF rounds

The first SRE round of ``maint_race_alert`` has no delay to aim with. Its
error is armed at offset -9 after the SRE has passed and lands on the next
command, which adds one alert to the 51 of the sweep.

The rank takes the number of REF per self-refresh entry listed in the table
below, counted from the SRX of each wake of ``maint_race_sr`` to its SRE,
with the delay from the last of them to the SRE.

.. list-table::
   :header-rows: 1

   * - Mode
     - REF per entry
     - Mean
     - Allowed by the limit
     - Last REF to SRE (cycles)
     - tRFC (cycles)
   * - 1x
     - 1
     - 1.0
     - 22
     - 140 to 264
     - 140
   * - 2x
     - 2
     - 2.0
     - 47
     - 104 to 190
     - 104
   * - 4x
     - 4
     - 4.0
     - 109
     - 64 to 157
     - 64

The counts are the REF that the entry requires, one REF since SRX and a
whole count in 2x and 4x mode, because an idle rank pulls in only credit
that a tick uses before its entry is due (Microarchitecture, section 5.1).
Before that rule the rank pulled in its full credit after every wake, and
the counts were 9 to 10, 20 to 22 and 44 to 48.

Traffic that arrives up to 6 cycles before a PDE, a REF of a tick, a
pulled-in REF or an SRE still meets the command, because the request reaches
the queue several cycles after its AR.

9.6 Unit testbench of ``opd_maint``
-----------------------------------

``dv/unit/maint/run.sh [build folder]`` builds ``tb_maint`` with Verilator
and runs rank 0 of ``opd_maint`` against a random device. The device
executes or ignores each lost SRE and each lost REF. The 32 runs of
``make unit`` are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Runs
     - Settings
     - Purpose
   * - ``maint 1x``, ``2x`` and ``4x seed`` 1 to 4
     - 3,000,000 cycles, one SRE in three and one REF in forty lost
     - General run. The bench resets the controller and its device at
       random and before the uncertain REF of a reset period reach 2L - 1,
       so no run may end in a refresh overrun
   * - ``maint 4x short interval seed`` 1 to 4
     - As above in 4x mode, ``+refi=2400``, 1,000,000 cycles
     - Ticks often land beside an SRE offer
   * - ``maint 4x lost SRE executed seed`` 1 to 4
     - As the short interval runs, with ``+all_executed +sre_alert=6
       +recovery=120``
     - A device that executes every lost REF and SRE, and long recoveries,
       so the device often sits at the pull-in bound after lost SREs
   * - ``maint 1x``, ``2x`` and ``4x uncertain REF budget seed`` 1 and 2
     - ``+sr_off +ref_alert=10 +budget``, 2,000,000 cycles, no reset
     - The overrun must come exactly when the uncertain REF pass 2L - 1
   * - ``maint 1x``, ``2x`` and ``4x alert storm seed`` 1 and 2
     - ``+sr_off +ref_alert=3 +overrun_ok``, 2,000,000 cycles
     - A storm of lost REF that may end in either overrun

A run fails on a device more than the postpone limit behind or ahead, on an
SRE that owes extra REF, has no REF since SRX or comes with ``PWR2.sr_en``
clear, on extras still owed one interval and 200 cycles plus their spacing
after the later of the SRX and the last lost extra, on a debt that differs
from the count of the bench, on a spare count above the uncertain REF that
the bench counts (or other than that count with ``PWR2.sr_en`` clear), on a
refresh overrun that does not come exactly when the debt or the uncertain
REF pass their limits, on an overrun in a run with resets, on a budget run
that ends without one, and on any assertion. The bench counts a lost SRE as
one more than the whole intervals of its recovery, which bounds its share of
the spare count. On commit 41180bd all 32 runs pass (``make unit``). Each of
the broken copies in the table below, kept outside the repository, was made
of the RTL of commit 971c595, before the part-interval rule and the MR3
count restart, and every run failed on at least one of them.

.. list-table::
   :header-rows: 1

   * - Broken copy
     - Runs that failed
   * - Negative debt cleared at a settled SRE (the earlier rule)
     - All 20 self-refresh runs
   * - Pull-in reach sum cleared in self-refresh
     - All 20 self-refresh runs (``a_ahead_is_debt``)
   * - Interval count not returned at a settled SRE
     - All 20 self-refresh runs
   * - Spare count set to the carried debt in self-refresh
     - 16 runs (2x, 4x, short interval, every lost SRE executed)
   * - Lost SRE adds nothing to the spare count
     - The 4 runs with every lost SRE executed
   * - Ticks inside each lost-SRE window only
     - The 4 runs with every lost SRE executed
   * - Lost REF adds nothing to the spare count
     - All 12 budget and storm runs, 2x seed 2, executed seed 1
   * - Overrun at 2L - 2 in place of 2L - 1
     - All 12 budget and storm runs
   * - No overrun of the spare count
     - All 12 budget and storm runs

On the RTL with
the forced self-refresh, whose bench had forced self-refresh runs in place
of the budget runs and no runs with every lost SRE executed, all 28 runs
passed, the forced self-refresh runs took 5 to 57 forced SREs each, and the
storm run in 2x mode with seed 2 ended in a legal overrun at cycle 614,798
after a run of lost SREs and REF.

Each refresh assertion listed below was made to fire on a broken copy kept
outside the repository. The copies of the forced self-refresh were made of
the earlier RTL that had it. The self-refresh and spacing runs used a copy of
``tb_maint`` with two added plusargs, one that clears ``PWR2.sr_en`` and one
that sets the cycles between two REF grants (70 in the bench).

.. list-table::
   :header-rows: 1

   * - Broken copy
     - Runs
     - Assertions that fired
   * - Pull-in floor one lower (``pad_ok_o`` with ``>=``)
     - 2x and 4x, seeds 1 and 2, and 1 and 4, 1,000,000 cycles
     - ``a_no_refresh_ahead_of_limit``, ``a_debt_bounded``. The earlier
       forms of both, against minus L, did not fire
   * - Same copy
     - 1x, seed 1
     - ``a_no_refresh_past_spare`` as well
   * - Owed floor clamped one lower at saturation (``limit_q - 2``)
     - 1x, 2x and 4x, seed 1, ``PWR2.sr_en`` clear, one REF in ten lost,
       2,000,000 cycles
     - ``a_no_refresh_past_spare`` only. Its earlier form, off at
       saturation, and the device checks of the bench did not fire
   * - No forced self-refresh (``sr_force_o`` tied low)
     - Forced self-refresh runs, 1x, 2x and 4x, seeds 1 and 2
     - None, but every run fails on a refresh overrun of the spare count
   * - No forced self-refresh and no overrun of the spare count
     - Same runs
     - ``a_spare_over_stops``. With it removed as well, every run fails the
       device check of the bench with 9, 17 or 33 refreshes pulled in, one
       past the limit
   * - Design unchanged, 12 cycles between REF grants, below
       ``ALERT.window`` + 1 = 13
     - 2x, seed 1
     - ``a_one_ref_per_window``. With 13 cycles it passes

The remaining assertions of ``opd_refresh``, ``opd_maint_rank`` and
``opd_maint`` were not tried on a broken copy. Several of them restate the
logic that drives them and cannot fire (``a_sre_not_owed``,
``a_srx_after_dfi_wake``, ``a_lost_only_in_window``, ``a_forced_is_owed``,
``a_late_is_due``, ``a_no_srx_under_lp``, ``a_offer_under_hold``,
``a_sleep_under_hold``). ``a_sre_at_whole_count`` checks the signal that
gates the entry rather than the REF count, and ``a_lp_after_settle`` looks at
the request of the cycle before the DFI request rises, long after the last
SRE. The top-level list of section 8 ran on the RTL before the debt was
carried through self-refresh with these assertions compiled in
(``--assert``), and none of them fired. ``a_self_refresh_holds_counts`` and
``a_lost_sre_keeps_debt``, added with that change, have not been tried on a
broken copy. None of the assertions fired in the run of the list on the
current RTL.

10. Queue unit testbench
========================

10.1 Design
-----------

The queue unit testbench ``tb_cmd_queue`` (``dv/unit/cmd_queue``) places
``opd_cmd_queue``, ``opd_scheduler`` and ``opd_bank_timing`` with the wiring
of ``opd_top`` and stands in for every other unit around them. It writes
lines straight into the queues as ``opd_rq_ins_t`` and ``opd_wq_ins_t`` and
models the write data path from the ``issue`` bundle. Every check is made on
the issue stream and the queue ports, so no internal signal of the three
modules is read. ``rows`` of the timing unit serves only as a cross-check of
the testbench's own open-row shadow.

The stand-ins behave as listed below.

.. list-table::
   :header-rows: 1

   * - Stand-in
     - Behaviour
   * - Arbiter
     - At most one read and one write per cycle, the write ordered first. A
       normal read needs ``rq_free`` above 8, an urgent read above 0, a write
       ``wq_free`` above 0. Random tests insert in on and off periods of
       random length
   * - ``wdb_stall``
     - No write in the cycle of a ``merge_done`` and the cycle before it
   * - ``wdb_read_done``
     - 2 cycles after a ``CasWr`` or ``CasFwd`` in ``issue``, with
       ``idx = tag.widx``
   * - ``merge_done``, ``merge_pop``
     - Both, ``RdRet + ALERT.window + 3`` cycles after an RMW read
       (``CasRd`` with ``tag.dst == DstMerge``) in ``issue``, which is 28
       cycles at DDR4-3200
   * - Initialization
     - ``init_busy`` high for 5 cycles after reset, ``init_cmd`` idle
   * - Maintenance
     - ``mnt_req`` idle and ``mnt_hold`` low except in ``maint``, where the
       hold of a rank is on the port a cycle before its first request, as
       the Oropendola-DMC Microarchitecture, section 4.7, requires.
       ``quiesce_req`` low

The configuration is either the register reset values (DDR4-3200, closed
pages) or a random set of small timings that keeps the phase equations, with
random page policies, watermarks, aging thresholds, alert window and one or
two ranks.

10.2 Checks
-----------

A line is given a version by every write inserted into the write queue, and
a write counts as applied to the DRAM when its write CAS is in ``issue``. A
read inserted in a cycle expects the newest write inserted up to that cycle.
The checks are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - DRAM read
     - A ``CasRd`` to ``DstPort`` finds the expected version applied, so it
       comes after the write CAS of every older write to its line and before
       that of every younger one
   * - Forward
     - A ``CasFwd`` names in ``tag.widx`` the entry of the newest older write
       to its line, which still owns the slot. A partial write has had its
       ``merge_done``
   * - RMW read
     - Exactly one per partial write. It finds the version of the previous
       write to the line applied
   * - Write order
     - Write CASs of one line issue in insertion order, a partial write's
       after its ``merge_done``
   * - Nothing lost or duplicated
     - Every read is picked exactly once, found by its port and slot tag,
       and every entry issues exactly one write CAS. A tag is reused only
       after every other free tag
   * - Slot reuse
     - ``wq_ins_idx`` never names an entry with its write CAS, merge or WDB
       read still to come
   * - Free counts
     - Never above the depth less the entries not yet picked, and 64 for
       both queues 400 cycles after the last pick
   * - Bound
     - A read is picked within ``4 AGE.read + 1000`` cycles
       (``AGE.urgent`` for an urgent read), a write CAS within
       ``4 AGE.write + 1000``
   * - Commands
     - A CAS goes to an open bank at its row, at least tRCD after the ACT.
       An ACT goes to a closed bank, at least tRP after a PRE and tRFC after
       a REF. One bundle never touches a bank twice. REF only with every bank
       of its rank closed. No maintenance command without a request, and a
       granted command is in the next ``issue``
   * - Hold
     - No ACT or CAS to a rank in a bundle picked while the registered hold
       covers the rank, from the cycle after the hold rises to the cycle
       after it falls. No maintenance request without the hold of its rank
       in the cycle before
   * - Open rows
     - The shadow equals ``rows`` after every bundle

Each run prints the longest pick wait per class (``MEASURE``), and a
``NOTE`` for every urgent read picked more than 112 cycles after insertion.
``+PLANT`` corrupts the observed copy of ``issue`` once (a read CAS dropped,
a write CAS repeated, a forward's ``widx`` changed, an ACT row changed), and
each run with a planted fault must fail.

10.3 Tests
----------

The tests are listed in the table below. Each directed case is repeated over
a range of offsets or states.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``r1_chain``, ``r1_chain_urgent``, ``r1_halves``
     - Full W1, partial W2 and read R of one line with nothing else queued,
       with R normal or urgent, and with W1 also partial
   * - ``urgent_chain``
     - Full, partial and full write to one line, then an urgent read of the
       line between two streams of 24 normal reads
   * - ``r5_retire``
     - Write of X, then a read of X together with a write to another line
       at every offset from 0 to ``RdRet + window + 12`` cycles after the
       write CAS, then three more writes that take freed slots
   * - ``p1``, ``p2``, ``p3``, ``o1``
     - The stimulus of the ordering model cases of the same names, with the
       insertion of the last request swept over the replay window. ``o1``
       also places an older DRAM read of the line, so that a forward holds
       W1
   * - ``s2``
     - Read R1, write W and read R2 of one line, with the bank open at
       another row, a queue of other writes, and R1 urgent or not
   * - ``lone``
     - One write, then one read, on an idle queue in each bank group
   * - ``maint``
     - Random traffic, with rank 0 held four times for PREA and REF
   * - ``rand``
     - 4,000 random reads and writes over a small pool of lines, 5 to 40%
       partial writes, up to 15% urgent

10.4 Running the tests
----------------------

``dv/unit/cmd_queue/run.sh [build folder]`` builds the testbench with
Verilator (``--binary --timing --assert``) and runs every case of its list,
then the four planted faults. It prints one PASS or FAIL line per case with
its ``MEASURE`` lines and ends with ``N passed, N failed``. It exits non-zero
on any failure.

10.5 Results
------------

The results below are from the unit step of the CI run of section 18.4, in
which all 34 checks passed. The measured figures are from the run in which
the bench was added.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``r1_chain``, ``r1_chain_urgent``, ``r1_halves``, seed 1 and random
       timings seed 11
     - Pass
     - Read forwarded from W2 46 to 78 cycles after insertion
   * - ``urgent_chain``
     - Pass
     - Urgent read picked after 4 to 102 cycles
   * - ``r5_retire``, ``p3``
     - Pass
     - 15 forwards and 23 DRAM reads over the sweep
   * - ``p1``, ``p2``, ``o1``, ``s2``, seeds 1 and 13 to 16
     - Pass
     - ``p2`` gives W1's slot to W3 in 7 rounds
   * - ``maint``
     - Pass
     - 4 PREA and 4 REF granted and issued
   * - ``rand`` seeds 1 to 9
     - Pass
     - Longest waits 1,246 cycles for a read, 2,224 for a write, 492 for an
       urgent forward
   * - ``lone`` seeds 1, 2 and 12, seed 12 with tRAS 20, ``r5_retire``
       seed 12
     - Pass
     - Longest wait of a lone request 23 cycles (seed 1), 6 in the
       random timings of seed 12
   * - Four planted faults
     - Pass
     - Each reported

``lone`` seed 12 runs with tRAS 5, tRCD 3 and tRP 5. When the bench was
added, a lone write to an idle bank got its ACT, but the scheduler
precharged the bank in the next bundle, before the write CAS, and opened it
again two cycles later, without end. The same configuration with tRAS 20
passed. Seed 12 of ``lone`` and of ``r5_retire`` passes on the current
RTL.

Urgent reads that forward from a partial write wait for the older writes to
the line, the RMW read and the merge. They are picked up to 492 cycles after
insertion in ``rand`` seed 2, which is within the bound above but longer than
the 128-cycle urgent bound of the specification (section 6.4). The ``o1``
sweep did not reach the state in which W2 has left the queue while W1 is
still held, so that case is covered by stimulus only.

11. Scheduling policy tests
===========================

11.1 Tests
----------

The tests below check the page policies, the rank runs and the write
watermarks from the DFI command stream. Read targets are placed in the device
and in the reference model through the backdoor, so no fill traffic precedes
the checks. Refreshes and the PRE commands made for them are removed from the
stream before it is checked.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Check
   * - ``page_closed``
     - Closed policy. One to three lines per case, one per port in the same
       cycle, to one row, to two rows of one bank or to two banks, reads and
       writes separately
     - A CAS carries auto-precharge exactly when no other request of the case
       hits its row: RDA alone, RD then RDA for two lines of one row, RDA
       twice for two rows or two banks, the same for writes
   * - ``page_open``
     - Open policy. Directed hit and conflict reads, then 1200 random reads
       and writes on four rows of four banks, on separate columns
     - No RDA or WRA, no command during 2000 idle cycles, no ACT for a row
       hit, PRE then ACT for a conflict. A PRE is followed by an ACT of
       another row of its bank, and at most a quarter of the PRE commands
       reopen the row they closed
   * - ``page_timer``
     - Timer policy, ``PAGE.timer`` 100 (plusarg ``+TIMER``), then 50 set at
       run time. Lone reads and writes, a second hit after half the time, two
       banks 30 cycles apart
     - No auto-precharge. Each bank is precharged T to T + 16 cycles after
       its last CAS, and at least five such PRE commands are seen
   * - ``rank_run``
     - Two ranks, open policy. Two sequential streams of 2048 one-line reads,
       one per rank, offered alternately on two ports
     - Data-bus occupancy at least 90%. Rank switches between consecutive
       CAS commands at most ``ceil(CAS / SCHED2.rank_run)`` plus the ACT and
       REF count plus 4
   * - ``watermarks``
     - Open policy, ``AGE.write`` 0xFFFF. Three ports keep the read queue
       full on eight banks while port 3 sends one write every 37 cycles to
       the other eight. Two phases: watermarks 24 and 8 with ``drain_max``
       64, then 40 and 4 with ``drain_max`` 12
     - A drain is a run of write CAS with no read CAS. It starts with at least
       ``wr_hi_wm`` writes queued (counted from AW, last W and B on the AXI
       side), issues at most ``drain_max`` writes and, when shorter, ends
       within one write of ``wr_lo_wm``. Drains that start within 64 cycles
       of a REF are reported but not checked

11.2 Open questions
-------------------

The interface specification names the three page policies and the fields of
``PAGE``, ``SCHED`` and ``SCHED2`` but does not define their behavior. The
tests follow the rules below, which the specification should state.

* Closed policy: a CAS carries auto-precharge when no other queued request
  hits its row. It is not stated whether a queued write counts for a read or a
  read for a write, so every case holds requests of one direction only.
* Open policy: a row is closed only for a queued request to another row of
  the bank. The order between a queued hit and a queued conflict is not
  stated and is not checked.
* Timer policy: the PRE follows T cycles after the last CAS of the bank. The
  reference point of T (pick or DFI) is not stated, so 16 cycles are allowed.
* Watermarks: the meaning of ``drain_min`` and whether a drain may stop early
  when no write is ready are not stated and are not checked.
* ``PAGE.policy1`` for rank 1 is not covered.

11.3 Results
------------

The results of the top-level list of ``make test`` on the current RTL are
listed in the table below, together with the one-line mutants of the queue
and scheduler that each test kills.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
     - Mutants killed
   * - ``page_closed``
     - Pass
     - RD then RDA for two reads of one row, WR then WRA for two writes
     - M06, M07
   * - ``page_open``
     - Pass
     - 1200 CAS, 500 ACT, 499 PRE, 47 rows reopened
     - None run
   * - ``page_timer``
     - Pass
     - PRE 103 cycles after the last CAS with T 100. The case with T 50
       met a refresh of rank 0 and was not timed
     - None (M14 survives)
   * - ``rank_run``
     - Pass
     - Occupancy 96.2%, 4096 CAS, 158 rank switches (limit 294)
     - M13 (occupancy 51.4%)
   * - ``watermarks``
     - Pass
     - Drains of 17 with watermarks 24 and 8, drains of 12 with
       ``drain_max`` 12
     - M15 (drains of 38), M16 (drains to an empty queue)

M14 holds the timer-policy pending flag set. Every timer case shows the same
PRE times as the unmutated design, so the flag has no effect that these cases
reach.

The policy tests run with refresh enabled. On earlier RTL the refresh
assertion ``a_no_refresh_when_off`` fired about 730 cycles after reset with
``REF.enable`` cleared before init. On the current RTL ``ref_off_init`` runs
that setting without an assertion failure.

12. Alert recovery tests
========================

12.1 Method
-----------

The alert tests corrupt the CA parity of a chosen command through the PHY
model and let the device model react as a DDR4 device does. Every test but
``alert_war`` programs ``ALERT.window`` before init with the value of the window formula
for the testbench PHY, which has no command or alert delay (8 at DDR4-3200
and 6 at DDR4-1600). The plusarg ``+ALERT_WINDOW=n`` overrides it.

A sampler records the cycle S of every fall of ``dfi_alert_n``. A bundle
picked in S reaches the DFI in S + 2, so the lost records are the DFI cycles
with a command from S + 2 - W to S + 2. ``ALERT_LOG.lost`` must equal their
number, ``ALERT_LOG.first`` must name a command of the first of them, and
``ALERT_LOG.ranks`` must cover their ranks. A command on the DFI from S + 3
to S + 51 is an error, because the first recovery command comes in S + 52 at
the earliest (Microarchitecture, section 6.3.1). Every test also checks every
R and B against the reference model, compares each line of its pool with the
device contents at the end, and requires the parity error count of the devices to equal the
number of injected errors and both ECC counters to stay at zero.

12.2 Tests
----------

The tests are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beside those of section 12.1
   * - ``alert_basic``
     - Random traffic on four ports with the open policy, 1 to 4 corruptions
       of RD, WR, ACT or PRE at least 400 cycles apart
     - ``ALERT_CNT`` after each recovery
   * - ``alert_32banks``
     - Two ranks, open policy, one row open in each of the 32 banks, then a
       stream of writes to those rows with one WR corrupted
     - All 32 banks open in the device when the WR arrives, writes open on
       AXI at S, every line read back
   * - ``alert_1600``
     - DDR4-1600, whole-line reads at full rate with some writes, six
       corruptions of RD, ACT and WR
     - At least one alert with a RD 1 to 4 nCK before the corrupted command.
       No read whose CAS is in the lost range returns a beat in or before S
   * - ``alert_twice``
     - The first command after the recovery MRS is corrupted
     - ``ALERT_CNT`` 1, ``ALERT_LOG.alerts`` 2, lost range equal to the
       first, a new MRS after the second alert
   * - ``alert_fatal``
     - The first command after each recovery MRS is corrupted until
       ``ALERT.retry`` (3) recoveries have failed
     - ``STATUS.fatal`` and ``INT_STATUS.fatal`` set, ``INT_STATUS.alert``,
       ``ALERT_CNT`` and ``ALERT_LOG`` zero, no DFI command for 4000 cycles,
       every response before the stop correct
   * - ``alert_reopen_row``, ``alert_reopen_act``, ``alert_reopen_2banks``
     - Open policy. Each round opens row R1 of one bank with a read, then
       reads three lines of row R2 of that bank with the parity of the first
       RD corrupted. ``alert_reopen_2banks`` does the same in two banks of
       different bank groups at once. ``ALERT.window`` is 18, 13 and 18.
       Three to ten rounds, until one round has lost the commands of its
       variant
     - At least one round whose lost cycles hold the PRE, the ACT to R2 and
       a CAS of the bank (``alert_reopen_row``), the ACT and CAS but not the
       PRE sent before them (``alert_reopen_act``), or the ACT and CAS of both
       banks and the PRE of at least one (``alert_reopen_2banks``)
   * - ``alert_war``
     - Open policy, write watermarks 2 and 0. Port 0 reads line L, ports 1
       to 3 write L and two lines of other bank groups 1 to 4 cycles later.
       The parity of R's RD, of the first command after it, or of the first
       command 1 to 10 nCK after W's WR is corrupted, eight rounds each.
       ``ALERT.window`` is 16, 8 and 18 for seeds 1, 2 and 3
     - In every round whose RD of L reached the DFI before the WR of L, the
       read returns the line from before the write, and every WR of L is at
       least ``ALERT.window + 1`` cycles after the RD of L before it. At
       least three such rounds for each position of the error
   * - ``alert_sre``
     - One rank, tREFI 1560 nCK, ``PWR.sr_idle`` 64. The SRE of the idle
       rank is corrupted and six writes (full and partial) follow within 6
       cycles of it, four rounds, each followed by twelve refresh intervals
       of random bursts with self-refresh disabled
     - Device refresh-deadline check quiet, every write in the device and
       read back, refresh totals as in ``refresh``
   * - ``alert_ref_1x``, ``alert_ref_2x``
     - Two ranks, tREFI 1560 nCK, 1x or 2x mode, reads and writes queued
       for both ranks in bursts with gaps. The first REF of the pull-in after
       initialization is corrupted, then in turn the PREA that opens a
       refresh, the REF itself and the first command 1 to 4 cycles after a
       REF (inside tRFC), nine rounds
     - Every recovery completes, every read returns the model's data, every
       line in the device as last written, refresh totals as in ``refresh``
   * - ``alert_window_min``, ``alert_window_mid``, ``alert_window_max``
     - Writes of ``ALERT.window`` 0, 1, 19 and 255 before init, then 2 and
       18. Then ``alert_basic`` traffic with six corruptions at a window of
       8 (the formula value), 13 and 18
     - The four writes outside the range complete with ``pslverr`` and leave
       the field at 10, the two limits are accepted. Checks of ``alert_basic``
   * - ``alert_mr5_rank``
     - Two ranks. A per-rank MRS sets RTT_PARK (A8:A6) of MR5 on rank 1
       only, then three corrupted CAS with traffic to both ranks
     - After each recovery rank 0 holds the MR5 of initialization and rank 1
       the value of the per-rank MRS. Checks of ``alert_basic``
   * - ``alert_urgent``
     - The ``urgent_bound`` load at DDR4-3200 for six refresh intervals,
       with a corrupted RDA, WRA, ACT or any command every 1500 to 2500 cycles
     - No urgent read over 128 cycles from AR to last R outside a refresh of
       its rank, plus the recovery term D_A of specification section 6.4
       (95 cycles here) for every alert sample within D_A cycles before its
       entry or during its interval. The model holds each read to its full
       bound from entry as well. The maximum, the largest bound and the
       least margin are printed for the reads with and without a recovery
       term, and the worst read across a recovery with the DFI commands of
       its interval
   * - ``ref_replay_sre_2x``, ``ref_replay_sre_4x``
     - Two ranks in 2x or 4x mode, tREFI 12480 nCK, pull-in off. Reads of
       rank 1 until the idle rank 0 takes a REF, then a corrupted command 3
       or more cycles after it, so the device executes the REF, which is
       lost, and rank 0 issues it again after the recovery. Rank 0 then
       enters self-refresh, one read wakes it, and it stays awake for two
       refresh intervals. Rounds until four such REF were issued again
       within 400 cycles of the alert sample (at most 10)
     - No device model error (extra REF owed at their deadline after SRX,
       pull-in limit, refresh deadline), no extra REF owed at the end of a
       round, refresh totals as in ``refresh``, one alert per round
   * - ``alert_ref_sre_2x``, ``alert_ref_sre_4x``
     - Two ranks in 2x or 4x mode, tREFI 12480 nCK, ``REF.pull_in`` clear,
       ``ALERT.window`` 12. Random traffic runs on both ranks until a REF,
       and the first command 2 or 3 cycles later is corrupted. That command
       goes to the other rank while the refreshed rank runs tRFC, so the
       device of the refreshed rank has executed the REF and takes the REF
       that the rank issues again for it as a second one. Traffic then
       stops. Once the device has counted a number of REF commands since its
       last SRX that is not a multiple of the mode, while that number less
       the REF issued again is, both ranks enter self-refresh and are woken
       100 to 600 cycles later. Rounds until three such entries (at most 12)
     - No extra REF owed by the device model one refresh interval after
       each SRX, by its own check and by a read of its count after tXS, the
       extras and one interval. At least one such entry, refresh totals as
       in ``refresh``, one parity error per alert
   * - ``lost_sre_2x``, ``lost_sre_4x``
     - One rank in 2x or 4x mode, tREFI 12480 nCK, pull-in on,
       ``ALERT.window`` 12. The idle rank pulls in its full credit, and
       three or four SREs in a row then carry a parity error, so the device
       ignores each of them. Random traffic runs before about half of the
       entries. The rank is then kept busy for the postpone limit plus four
       intervals, and finally enters self-refresh and is woken
     - No device model error (pulled-in and postponed refreshes of the
       device count, extras owed after SRX), at least three lost SREs in a
       row, each ignored, every line as last written, refresh totals as in
       ``refresh``, one parity error per alert
   * - ``lost_sre_mixed_2x``, ``lost_sre_mixed_4x``
     - As ``lost_sre_2x`` with two ranks, and rank 1 busy during every
       entry of rank 0. The lost SREs alternate between one that carries
       the parity error and one followed two or three cycles later by a
       rank 1 command that carries it, so the device executes the SRE. With
       ``+SRE_EXECUTED`` the device executes every lost SRE. Before an
       executed SRE at a device count that owes no extras one REF of rank 0
       is lost the same way, after its device has executed it
     - Checks of ``lost_sre_2x``, and the device executed or ignored each
       lost SRE as aimed
   * - ``lost_sre_odd_2x``, ``lost_sre_odd_4x``
     - Two ranks in 2x or 4x mode, tREFI 12480 nCK, pull-in on,
       ``ALERT.window`` 12, rank 1 busy. In every second round a REF of
       rank 0 that its device executes is first lost to an alert from
       rank 1, and the REF that repays it is awaited, because an entry
       that still owes it takes it just before the SRE. Once the device
       count owes extras, the SRE of rank 0 carries a parity error.
       Self-refresh stays enabled, so the rank enters again after the
       recovery, and is woken 100 to 600 cycles later. Rounds until two
       ignored SREs at a device count that owes extras were followed by an
       entry that owes them (at least two, at most eight)
     - No device model error, in particular no extra REF owed one interval
       after SRX, at least one such round, refresh totals as in ``refresh``
   * - ``lost_ref_blocked_2x``, ``lost_ref_blocked_4x``
     - Two ranks in 2x or 4x mode, pull-in on, ``ALERT.window`` 12, rank 1
       busy. Rank 0 pulls in its full credit, its device ignores a lost
       SRE, and the next one or two REF commands of rank 0 are each
       executed by its device and lost to an alert from rank 1. Two rounds
     - No device model error, at least one REF lost after a lost SRE,
       refresh totals as in ``refresh``
   * - ``lost_sre_worst_2x``, ``lost_sre_worst_4x``
     - Two ranks in 2x or 4x mode, pull-in on, ``ALERT.window`` 12, rank 1
       busy. Rank 0 pulls in its full credit, its device ignores a lost
       SRE, and one REF of rank 0 is executed by its device and lost to an
       alert. Further SREs of rank 0 are then lost, each executed or
       ignored at random, until none comes for the postpone limit plus four
       idle intervals (at most 16 entries a run). An SRE that reaches
       self-refresh clears the count doubt, so the run starts again with a
       full pull-in, an ignored lost SRE and a replayed REF, up to eight
       runs. Rank 0 is then busy as long
     - Self-refresh withheld in the end, at least one REF lost, no
       device model error, refresh totals as in ``refresh``. With the
       pulled-in credit kept through a lost SRE, the spare count grows only
       by the extras of each recovery and the intervals that the lag of
       the lost SREs reaches into, so the withheld state takes about 14
       SREs lost after the lost REF
       (Microarchitecture, section 5.1)
   * - ``lost_sre_rank1_2x``, ``lost_sre_rank1_4x``
     - As ``lost_sre_mixed_2x`` with the ranks swapped. Rank 1 pulls in its
       full credit and loses three or four SREs in a row while rank 0 is
       busy, each ignored or executed in turn, and before an executed SRE at
       a count that owes no extras one REF of rank 1 that its device
       executes is lost to an alert from rank 0
     - Checks of ``lost_sre_2x`` on the device of each rank, at least one
       lost SRE executed and one ignored
   * - ``lost_ref_blocked_rank1_2x``, ``lost_ref_blocked_rank1_4x``
     - As ``lost_ref_blocked_2x`` with the ranks swapped, rank 0 busy
     - Checks of ``lost_ref_blocked_2x`` for rank 1
   * - ``lost_sre_worst_rank1_2x``, ``lost_sre_worst_rank1_4x``
     - As ``lost_sre_worst_2x`` with the ranks swapped, rank 0 busy
     - Checks of ``lost_sre_worst_2x`` for rank 1
   * - ``lost_sre_both_2x``, ``lost_sre_both_4x``
     - Two ranks in 2x or 4x mode, pull-in on, ``ALERT.window`` 12. Four
       rounds in which rank 0 enters self-refresh while rank 1 is busy, then
       the SRE of rank 1 carries a parity error. Self-refresh stays enabled,
       so both ranks are in self-refresh after the recovery, and both are
       woken 100 to 600 cycles later. In every second round one REF of rank
       1 that its device executes is first lost to an alert from rank 0.
       Then both ranks sleep while rank 1 is woken by single reads, the
       postpone limit plus four times
     - No device model error on either rank, no extra REF owed one interval
       after SRX, at least one SRE of rank 1 lost and ignored with rank 0
       asleep, refresh totals as in ``refresh``
   * - ``lost_sre_credit_2x``, ``lost_sre_credit_4x``
     - A rank in 2x or 4x mode with refreshes pulled in loses its SRE to an
       alert, and its device executes or ignores it, three times. Seed 3
       of each loses 30 (2x) or 16 (4x) SREs that the device executes
       (``+LOST_ROUNDS``), which moves the device grid by more than one
       interval
     - No device model error on either kind of device, in particular none
       past the pull-in limit, with the debt unchanged by the recovery and
       the pull-in of the rank lowered by no more than one for each
       interval that the lag of its lost SREs reaches into, refresh totals
       as in ``refresh``. The device never more than the pull-in limit P
       of the controller ahead. With ``+LOST_ROUNDS``, a shift of the
       device grid of more than one interval over the lost SREs
   * - ``reset_in_recovery``
     - Two ranks, open policy, random traffic with 12 bursts open per port,
       a corrupted RD or WR, then ``rst_ni`` low for 12 cycles from 1 to 90
       cycles after the alert sample. An APB read of ``ALERT_CNT`` and a
       write start in the first cycle after reset. After init the pool is
       written again and 120 random bursts run on every port
     - ``ALERT_CNT`` still zero when reset falls. The APB read completes in
       its first access phase and reads zero, no AXI transfer before init,
       no R or B for a request dropped by the reset, every read after reset
       returns the model's data

The fatal test drops the transfers that are still open at the end, because
the controller answers none of them after the stop.

A read that reaches the DRAM while a write of its line is queued must have
entered its queue before that write, because a later read would have been
answered from the write queue. ``alert_war`` therefore checks the old data
only in rounds where the RD of L is on the DFI before the WR of L. A parity
error on R or between R and W makes the device ignore W as well, so only the
error after W can expose a write that overtakes a replayed read. The rounds
start after the refresh pull-in that follows initialization and keep clear of
the REF that the idle rank takes once per tREFI, which ``alert_ref_1x`` and
``alert_ref_2x`` aim at instead. The largest window of ``alert_war`` is 18,
the top of the range in the specification.

12.3 Results
------------

The results of the top-level list of ``make test`` on the current RTL are
listed in the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Result
     - Measured
   * - ``alert_basic``
     - 1, 2, 3
     - Pass
     - 3, 2 and 1 alerts, 6 to 9 lost records each
   * - ``alert_32banks``
     - 1
     - Pass
     - 32 banks open and 58 writes open at the alert, 9 lost records
   * - ``alert_1600``
     - 1, 102
     - Pass
     - 5 of 6 alerts with a RD 4 or 3 nCK ahead, 26 and 27 lost reads
       matched
   * - ``alert_twice``
     - 1
     - Pass
     - 9 lost records in both attempts
   * - ``alert_fatal``
     - 1
     - Pass
     - Fatal stop after the fourth alert, 30 reads and 2 writes left open
   * - ``alert_reopen_row``, ``alert_reopen_act``, ``alert_reopen_2banks``
     - 1
     - Pass
     - Every run lost the commands of its variant in each of its three
       rounds. The rounds start after the refresh pull-in and clear of the
       next REF, which would close R1
   * - ``alert_war``
     - 1, 2, 3
     - Pass
     - 8 rounds with the RD of L before its WR for each position of the
       error in every seed. No wrong data and no WR of L closer than
       ``ALERT.window + 1`` to the RD. R lost in 8, 8 and 8 rounds with the
       error on R, 7, 3 and 5 with it between R and W, none with it after W
   * - ``alert_sre``
     - 1
     - Pass
     - 4 corrupted SREs, none executed by the device, 81 REF over 77
       intervals, at most 1 postponed and 7 pulled in
   * - ``alert_ref_1x``
     - 1, 2
     - Pass
     - 10 recoveries each (the pull-in REF and three each of PREA, REF and
       a command inside tRFC). At most 1 REF postponed and 1 pulled in
       (seed 1), none postponed and at most 6 pulled in (seed 2)
   * - ``alert_ref_2x``
     - 1
     - Pass
     - 10 recoveries, at most 11 refreshes postponed and none pulled in
       (limit 16)
   * - ``alert_window_min``, ``alert_window_mid``, ``alert_window_max``
     - 1
     - Pass
     - Six recoveries each at windows 8, 13 and 18, the four writes outside
       the range refused
   * - ``alert_mr5_rank``
     - 1
     - Pass
     - Rank 0 holds MR5 0x00003 and rank 1 0x000C3 after three recoveries
   * - ``alert_urgent``
     - 1
     - Pass
     - At most 113 cycles from AR over the 55 urgent reads with a
       recovery term (largest bound 223), least margin 110 cycles, and 69
       over the 2,361 outside recoveries (limit 128). Model bound from entry
       at most 229, least margin 66 cycles
   * - ``alert_urgent``
     - 2
     - Pass
     - At most 133 cycles from AR over the 52 urgent reads with a
       recovery term (largest bound 223), least margin 90 cycles, and 69
       over the 2,345 outside recoveries (limit 128). Model bound from entry
       at most 229, least margin 66 cycles. The model takes the recovery
       term at the programmed window of 8 (95 cycles)
   * - ``ref_replay_sre_2x``
     - 1
     - Pass
     - 4 REF that the device had executed were lost and issued again, in 7
       rounds, pulled in at most 5 (limit 16)
   * - ``ref_replay_sre_4x``
     - 1
     - Pass
     - 2 REF that the device had executed were lost and issued again, in
       10 rounds, pulled in at most 2 (limit 32)
   * - ``alert_ref_sre_2x``
     - 1
     - Pass
     - Three SRE after a lost REF with 3 or 5 REF2x on the device, two
       extra REF at SRX + 144 and + 248 cycles after each. Before the
       refresh fix one REF followed SRX and the device model failed
   * - ``alert_ref_sre_4x``
     - 1
     - Pass
     - Three such SRE, four extra REF from SRX + 144, 64 cycles apart.
       Before the refresh fix one or two REF followed SRX
   * - ``lost_sre_2x``, ``lost_sre_4x``
     - 1
     - Pass
     - Four SREs lost in a row, all ignored. At most 13 of 16 (2x) and 26 of
       32 (4x) pulled in, at most 7 and 10 postponed
   * - ``lost_sre_mixed_2x``
     - 1, 2
     - Pass
     - Three lost in a row, one and three executed. Rank 0 at most 6 and 7
       of 16 postponed, 14 and 13 pulled in. Rank 1 at most 14 pulled in
   * - ``lost_sre_mixed_4x``
     - 1
     - Pass
     - Three lost in a row, one executed. Rank 0 at most 10 of 32
       postponed, 27 pulled in. Rank 1 at most 28 pulled in
   * - ``lost_sre_mixed_4x``
     - 2
     - Pass
     - Three lost in a row, five lost SREs executed in all. Rank 0 at most
       25 of 32 postponed, 27 pulled in. Rank 1 at most 28 pulled in. It
       failed its earlier wait of four intervals for a REF to lose, which
       the room of a REF can exceed once the spare count has grown
   * - ``lost_sre_odd_2x``, ``lost_sre_odd_4x``
     - 1
     - Pass
     - Four rounds each. In two of each the device ignored the SRE at a
       count that owed extras, owed them at the next entry and got them
       after its SRX
   * - ``lost_ref_blocked_2x``
     - 1
     - Pass
     - Three REF of rank 0 lost to alerts after lost SREs, at most 14 of 16
       pulled in on rank 0
   * - ``lost_ref_blocked_4x``
     - 1
     - Pass
     - Three REF of rank 0 lost to alerts after lost SREs, at most 30 of 32
       pulled in on rank 0
   * - ``lost_sre_worst_2x``, ``lost_sre_worst_4x``
     - 1
     - Pass
     - In 2x mode one run, 14 SREs lost (five executed), self-refresh
       withheld after 13 lost in a row after the lost REF. In 4x mode two
       runs, the first ended by an SRE that settled after nine lost in a
       row, 14 SREs lost (six executed), self-refresh withheld after three
       lost in a row in the second run. Rank 0 at most 14 of 16 and 30 of
       32 pulled in, 0 and 1 postponed
   * - ``lost_sre_rank1_2x``
     - 1, 2
     - Pass
     - Three lost in a row, one and two executed. Rank 1 at most 14 and 15
       of 16 pulled in, 6 and 7 postponed
   * - ``lost_sre_rank1_4x``
     - 1, 2
     - Pass
     - Three lost in a row, one and two executed, in seed 2 after a first
       SRE that settled. Rank 1 at most 27 and 28 of 32 pulled in, 11 and 19
       postponed
   * - ``lost_ref_blocked_rank1_2x``
     - 1
     - Pass
     - Rank 1 at most 15 of 16 pulled in
   * - ``lost_ref_blocked_rank1_2x``
     - 2
     - Pass
     - Rank 1 at most 15 of 16 pulled in. An earlier run on the RTL before
       the one-hot write pick reported 17 REF2x pulled in at 83222 nCK, and
       the difference has not been traced
   * - ``lost_ref_blocked_rank1_4x``
     - 1, 2
     - Pass
     - Rank 1 at most 31 and 30 of 32 pulled in
   * - ``lost_sre_worst_rank1_2x``
     - 1, 2
     - Pass
     - Seed 1 in one run, 14 SREs lost (five executed), self-refresh
       withheld after 13 lost in a row after the lost REF. Seed 2 in two
       runs, the first ended by an SRE that settled, 14 SREs lost (six
       executed), self-refresh withheld after nine in a row in the second
       run. Rank 1 at most 14 and 15 of 16 pulled in, 0 and 1 postponed
   * - ``lost_sre_worst_rank1_4x``
     - 1
     - Pass
     - One run, 15 SREs lost, five executed, then self-refresh withheld
       after 14 in a row. Rank 1 at most 30 of 32 pulled in, none postponed
   * - ``lost_sre_worst_rank1_4x``
     - 2
     - Pass
     - Two runs, the first ended by an SRE that settled. 15 SREs lost, six
       executed, two REF lost. In the second run self-refresh was withheld
       at the first entry after its lost SRE and lost REF. Rank 1 at most
       30 of 32 pulled in, none postponed
   * - ``lost_sre_both_2x``
     - 1, 2
     - Pass
     - Four SREs of rank 1 lost and ignored with rank 0 asleep, 20 short
       wakes. At most 13 (rank 0) and 15 and 14 (rank 1) of 16 pulled in,
       none postponed
   * - ``lost_sre_both_4x``
     - 1, 2
     - Pass
     - Four SREs of rank 1 lost and ignored with rank 0 asleep, 36 short
       wakes, each followed by sleep of both ranks within the nine
       intervals that the test allows in 4x mode. At most 27 (rank 0) and
       29 and 30 (rank 1) of 32 pulled in, at most 1 postponed
   * - ``reset_in_recovery``
     - 1, 2
     - Pass
     - Reset 15 and 22 cycles after the alert sample with 48 requests open,
       268 and 250 reads checked after reset

With ``+ALERT_WINDOW=2`` the device drops commands that the controller does
not replay, and ``alert_basic`` and ``alert_1600`` fail on the read data and
the device contents, as they must.

The failures of ``alert_ref_sre_2x`` and ``alert_ref_sre_4x`` before the
refresh fix were measured with ``+verilator+error+limit+1000``, because the
first device model error otherwise stops the run.

The rows of the lost SRE tests are from the run of the list on the current
RTL. On the RTL before the debt was carried through self-refresh, a lost
SRE cleared a negative debt and moved the dropped credit into the spare
count. These tests were also
run on the design before it, with an earlier form of ``lost_sre_odd`` and
``lost_sre_worst``. ``lost_ref_blocked_4x`` then failed with 33 REF4x pulled
in after a replayed REF and a second lost SRE, and ``lost_sre_mixed_4x``
seed 2 with 33 REF4x postponed after three executed SREs at a count that
owed extras, so the pull-in and postpone checks of the device count fire on
these cases. The check of extras still owed after SRX fires in the model
self-test, also after an SRE that the device ignored.

The device model keeps one refresh account per rank, after JEDEC DDR4 SDRAM,
sections Refresh Command and Fine Granularity Refresh Mode. A REF is required
every refresh interval on average, at most 8 REF may be postponed, and at most
8 additional REF may be issued in advance (pulled in), beyond the regular REF
of the current interval. The interval is tREFI in 1x mode, tREFI/2 in 2x mode
and tREFI/4 in 4x mode, and the limit of 8 becomes 16 and 32 REF of the mode.
The intervals are counted from the end of initialization, tZQinit after the
ZQCL, with no rounding, and the extra REFs owed after an SRX are not counted.
With k intervals completed, a rank may have executed at most k + 1 + 8 REF at
any instant of interval k + 1, and at least k - 8 at the end of interval k.

The upper limit is checked on the clock of each REF, with that REF counted. An
interval counts as completed from the first clock of the next one, so a REF on
that clock is allowed one more. The lower limit is checked on every clock
outside self-refresh, before a REF of that clock is counted, so it fails on the
first clock of the next interval even when a REF falls on that clock. From SRE
to SRX the interval count stops and the REF count is kept, so postponed and
pulled-in refreshes both carry through self-refresh, and at SRX the count
resumes in the same phase of its interval. With ``+SR_FORGETS_CREDIT`` a REF
count above the intervals completed is cut down to them at SRX instead,
which models a device that forgets pulled-in refreshes. No list line uses
it. The standard also says that REF commands
pulled in beyond 8 do not further reduce the regular REF commands required
later, so the device gives them no credit and a count beyond the upper limit
cannot by itself leave a device short of refresh.

The model self-test issues nine REF in the first interval (k + 1 + 8 with k =
0), which pass, a tenth on the first clock of the second interval, which
passes, and an eleventh inside that interval (k + 1 + 9), which fails. It then
shortens the interval so that the eleven REF stand at k - 8 at the end of the
nineteenth interval, which passes, and places a REF on the first clock after
the twentieth, which fails at k - 9. The self-test fails on each copy of the
model with one change: the former check, which rounded the intervals up for
the upper limit and checked the lower one only on clocks without a command
(the tenth REF fails and k - 9 passes), the upper limit one lower (k + 8, the ninth REF
fails) or one higher (k + 1 + 9 passes), the lower limit one higher (k - 7) or
one lower (k - 9 passes), and the lower limit checked only on clocks without a
command (the REF on the first clock of the interval hides k - 9).

The refresh counts in the rows of this table were measured with this
account, and a pulled-in count is the number of REF beyond the regular REF of
the current interval.

12.4 Refresh counts under repeated alerts
-----------------------------------------

The tests of this section count the REF commands that each device executed
from the DFI and hold the count to the rule of the DDR4 standard, section
Refresh Command. At any cycle of interval k + 1, after k intervals of the
controller grid, a device may have executed at most k + 1 + 8 REF in 1x
units, which is at most 8 REF1x or 16 REF2x pulled in beyond the regular REF
of the current interval. At the end of interval k it must have executed at
least k - 8. The count is kept beside the checks of the device model
(section 12.3).

The standard gives a REF pulled in beyond 8 no credit, because it does not
reduce the regular REF required later. The tests therefore also keep a
credited count, in which a REF executed while the credited count already
stands at k + 1 + 8 is not counted, and hold the postpone limit on that
count. This is the condition that keeps the data, and it must hold in every
run. The pull-in limit is a bound of the project and fails a run as well.
Every run reports, for each rank, the most REF pulled in and the smallest
credited postpone margin, which is 8 REF1x less the credited REF postponed.

The intervals are those of the controller grid (Microarchitecture, section
5.1). Rank 0 gains one interval at every multiple of ``TIM5.refi / 4`` (1x)
or ``TIM5.refi / 8`` (2x) cycles after ``STATUS.init_done`` rises, and rank 1
half an interval earlier. The tests poll ``STATUS`` with back-to-back APB
reads during initialization, so the rise lies between two reads a few cycles
apart. The pull-in count and the credit limit are taken against the early
bound and the postponed count against the late one, so this uncertainty
never raises an error.

At the SRX of a rank the count drops the executed and uncertain REF above
the intervals completed at the SRE, cuts the credited count to the
intervals due at the SRE, and moves the intervals of that rank by the cycles
it spent in self-refresh. The SRE and SRX are taken from the command counts
of the device model. This step follows a device that forgets pulled-in
refreshes, as the model did by default before it kept both counts. It is
not reached on the current RTL, because every test of this section keeps
``PWR2.sr_en`` clear and the forced self-refresh of earlier RTL is
removed.

A device ignores the command that carries a parity error and every command
that reaches it within tPAR_ALERT_ON + tPAR_ALERT_PW(max) after it, and it
may or may not have executed the commands of the last tPAR_UNKNOWN before it.
Such an uncertain REF counts toward the pull-in but earns no credit, so both
possible devices are held to both limits. A REF of a rank on the DFI in the
lost cycles of an alert (section 12.1) is owed again by the controller, and
the next REF of that rank after the alert is taken as the one that repays
it. Every other REF belongs to the schedule, and one issued while the debt
rebuilt from these counts is at the postpone limit is reported as forced.

The plusarg ``+REF_GRID_SHIFT=n`` moves the grid of the count n intervals
early. It is a fault of the testbench only, which shows that the postpone
check can fire, and no list line uses it.

The tests are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beside those of section 12.1
   * - ``alert_ref_twice_1x``, ``alert_ref_twice_2x``
     - Two ranks in 1x or 2x mode, tREFI 3120 nCK, pull-in on,
       ``ALERT.window`` 12. Random traffic keeps one rank busy, and the
       idle rank (rank 0, or rank 1 with ``+REF_RANK=1``) pulls in its
       full credit. In each of three rounds its next REF is followed three
       cycles later by a parity error on the next command, and so is the
       next REF of that rank after each alert, up to three alerts in a
       row (``+REF_LOSSES``). The idle rank then stays idle for the postpone
       limit plus four intervals
     - Pull-in and credited postpone limits on both ranks at every cycle, at
       least one REF lost twice in a row, no fatal stop, the device model
       checks, every line as last written, a DFI gap of 40 cycles at the end
   * - ``alert_ref_no_sr_1x``, ``alert_ref_no_sr_2x``
     - Two ranks in 1x or 2x mode, tREFI 3120 nCK, pull-in on,
       ``PWR2.sr_en`` at its reset value (clear), so no self-refresh is
       taken, ``ALERT.window`` 12.
       Random bursts with gaps on both ranks for 240,000 cycles
       (``+RUN_CYCLES``, 400,000 in the list). About one REF in ten is
       followed two to four cycles later by a parity error on the next
       command, at least 400 cycles after the previous alert
     - Pull-in and credited postpone limits on both ranks at every cycle, at
       least one REF lost, refresh totals as in ``refresh``. The forced REF
       of each rank are reported. A fatal stop must come after the lost REF
       that takes a rank past 2L - 1, with ``STATUS.fatal`` set and no DFI
       command in the 200 cycles after it
   * - ``alert_ref_storm_1x``, ``alert_ref_storm_4x``
     - One rank in 1x or 4x mode, tREFI 12480 nCK, ``ALERT.window`` 12,
       ``INT_ENABLE.fatal`` set. Random traffic on four ports keeps the rank
       busy for the postpone limit plus two intervals, so its REF are
       forced. A REF issued with the postpone limit owed on the controller
       grid carries a parity error, and so does every later REF of the rank
       up to the next tick of the grid. A REF found to be early is hit once
       and the search starts again, up to six times
     - ``irq_o`` rises between the early bound of that tick and 20 cycles
       after its late bound, or, when 2L REF are hit before it, within 300
       cycles of the REF that takes the spare count past 2L - 1,
       ``STATUS.fatal`` and ``INT_STATUS.fatal`` set,
       no DFI command from four cycles after the rise for two intervals,
       exactly one postponed refresh reported by the device model of the
       rank, one parity error per REF hit, ``ALERT_CNT`` equal to the alerts
       or one less, ECC counters zero. The end checks of section 12.1 and
       the DFI count of this section are not used
   * - ``alert_ref_pull_worst_1x``, ``alert_ref_pull_worst_2x``,
       ``alert_ref_pull_worst_4x``
     - Two ranks in 1x, 2x or 4x mode, tREFI 3120 nCK times the mode (780
       cycles per interval), pull-in on, ``PWR2.sr_en`` at its reset value
       (clear), ``ALERT.window`` 12, ``INT_ENABLE.fatal`` set. Random
       traffic in phases of three to eight intervals keeps rank 0, rank 1
       or both busy. Nine REF in ten (``+HIT_PCT``) are followed two to
       four cycles later by a parity error on the next command, at least
       300 cycles after the previous alert, and the error is withdrawn when
       no command comes within five cycles of the REF. The phases end once
       each rank has lost 2.5L REF (``+LOST_TARGET``) or after 600,000
       cycles (``+RUN_CYCLES``), and the ranks then stay idle for the
       postpone limit plus four intervals
     - The device model checks, and its most REF pulled in is reported.
       No SRE is issued, so the uncertain REF of a rank count from reset,
       and a run in which a rank loses 2L REF ends in the fatal stop. The
       stop must come at the uncertain REF that takes the count past
       2L - 1, with ``STATUS.fatal`` set and no DFI command in the 200
       cycles after it. A run that ends without it must have lost fewer
       than 2L REF on each rank, with every line as last written, refresh
       totals as in ``refresh`` and the end status of section 12.1
   * - ``alert_ref_budget_1x``, ``alert_ref_budget_4x``
     - A rank in 1x or 4x mode loses REF to alerts, executed by its device,
       until its uncertain REF pass the 15 or 63 that a reset allows
     - No fatal stop up to 2L - 1 uncertain REF, the fatal stop at the
       uncertain REF that takes the count past 2L - 1, ``STATUS.fatal`` and
       ``INT_STATUS.fatal`` set, no DFI command after the stop, and the
       pull-in and credited postpone limits on both ranks at every cycle
       before it
   * - ``ref_enable_locked``
     - Two ranks, 1x mode. After initialization ``REF`` is written with
       ``enable`` clear, then with ``enable`` and ``pull_in`` clear
     - Both writes complete with ``pslverr`` and leave ``REF`` as it was,
       ``STATUS.locked`` set, at least five REF per rank in the six
       intervals that follow

The storm tests provoke the refresh overrun of Microarchitecture, section
5.1. A REF granted before a tick and marked lost after it is an overrun at
its lost mark, at most ``ALERT.window`` + 1 cycles after the grant, and the
fatal stop reaches ``irq_o`` four cycles after the overrun, which gives the
bound of 20 cycles. The device of the rank is then one REF
past the postpone limit, and the test sets the device model to expect
exactly that one report (Models section).

The pull-worst tests count the uncertain REF of each rank from the DFI log,
where L is the postpone limit. A REF or SRE is
lost when it lies in the lost cycles of an alert (section 12.1), and a
settled SRE is one that is not lost. Each lost REF counts one. In 2x and 4x
mode an SRX after a lost REF loads two or four extras, which count as well,
and the first REF of the rank after its SRE are taken as those extras. A
lost extra is not counted as a lost REF. The count runs from reset,
because a settled SRE no longer lowers the spare count (Microarchitecture,
section 5.1). The test code still starts the count again at a settled SRE,
which a test with ``PWR2.sr_en`` clear never sees. This count is the least
the spare count of the controller can have gained, so reaching 2L without a
fatal stop is an error. The fatal stop is allowed only when the count, plus
one for each lost extra, whose replacement adds one, and L for each lost
SRE, which is more than the lag of one recovery adds, exceeds 2L - 1. The DFI
count of this section is not
used, because it does not follow the device grid through self-refresh. The
plusarg ``+WORST_TRACE`` prints every REF and SRE of the count as it is
taken.

The list lines of the tests of this section carry
``+verilator+error+limit+1000``, because the first device model error
otherwise stops the run before its results are printed. An assertion failure
or device model error still fails the run (section 7).

The results of the top-level list of ``make test`` on the current RTL are
listed in the table below. Pull-in counts come from the DFI count of this
section unless the device model is named, margins are the smallest
credited postpone margin of each rank, and the busy rank of the twice tests
is the one at the postpone limit.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Result
     - Measured
   * - ``alert_ref_twice_1x``
     - 1, 2 (rank 1)
     - Pass
     - 9 and 7 alerts, one REF lost up to three times in a row. At most 7
       REF1x pulled in (limit 8), 0 without credit. Credited margin 8 and 7
       on the lost rank, 0 on the busy rank, 5 s
   * - ``alert_ref_twice_2x``
     - 1, 2 (rank 1)
     - Pass
     - 9 and 7 alerts, one REF lost up to three times in a row. At most 13
       REF2x pulled in (limit 16), 0 without credit. Credited margin 15 and
       14 on the lost rank, 0 on the busy rank, 3 to 4 s
   * - ``alert_ref_no_sr_1x``
     - 2, ``+RUN_CYCLES=400000``
     - Pass
     - Fatal stop at cycle 211,283, 12 cycles after the 16th lost REF of
       rank 0 (limit 15). Before it 48 alerts, 16 and 15 REF lost (11 and 8
       ignored by the device), at most 6 and 7 REF1x pulled in (limit 8), 0
       without credit, credited margin 3 and 5, 44 s
   * - ``alert_ref_no_sr_2x``
     - 2, ``+RUN_CYCLES=400000``
     - Pass
     - Fatal stop at cycle 188,283, 12 cycles after the 32nd lost REF of
       rank 0 (limit 31). Before it 77 alerts, 32 and 21 REF lost (24 and 16
       ignored by the device), at most 6 and 10 REF2x pulled in (limit 16),
       0 without credit, credited margin 4 and 7, 38 s
   * - ``alert_ref_storm_1x``
     - 1, 2
     - Pass
     - 16 REF hit from cycles 38,106 and 38,101. The 16th takes the spare
       count past 15 before the tick at 41,203, and ``irq_o`` rises 8 cycles
       after it. The device is late once, at the first tick after the stop,
       9 s each
   * - ``alert_ref_storm_4x``
     - 1, 2
     - Pass
     - 10 REF hit from cycles 28,736 and 28,746, ``irq_o`` at 29,507 within
       the tick at 29,503 to 29,510, one late refresh, 6 s each
   * - ``alert_ref_pull_worst_1x``
     - 1, 4
     - Pass
     - No SRE, and both seeds end in the fatal stop at the 16th lost REF of
       rank 1 (limit 15). Seed 1: 31 alerts, 15 and 16 REF lost, stop at
       cycle 23,701, at most 7 and 8 REF1x pulled in by the device model, 4
       s. Seed 4: 18 alerts, 2 and 16 REF lost, stop at cycle 17,451, at
       most 1 and 8 pulled in, 3 s
   * - ``alert_ref_pull_worst_2x``
     - 1, 10
     - Pass (1), fail (10)
     - No SRE, and both seeds end in the fatal stop at the 32nd lost REF of
       a rank (limit 31). Seed 1: 63 alerts, 31 and 32 REF lost, stop at
       cycle 52,551, at most 15 and 16 REF2x pulled in by the device model,
       9 s. Seed 10: 42 alerts, 32 and 10 REF lost, stop at cycle 31,894,
       at most 15 and 2 pulled in, 6 s. Seed 10 fails on ``a_w_held`` of
       port 0 at cycle 32,133, because the test drops its open transfers
       after the stop and lowers WVALID of a beat that the stopped
       controller never takes (known issue)
   * - ``alert_ref_pull_worst_4x``
     - 1, 2
     - Pass
     - No SRE, and both seeds end in the fatal stop at the 64th lost REF of
       rank 1 (limit 63), at cycles 97,792 and 100,913. 99 and 103 alerts,
       35 and 39 REF lost on rank 0, at most 27 and 32 REF4x pulled in by
       the device model, 22 and 23 s
   * - ``alert_ref_budget_1x``, ``alert_ref_budget_4x``
     - 1, 2
     - Pass
     - In 1x mode the fatal stop comes at cycles 36,232 and 28,432, at
       alerts 27 and 20, when rank 1 reaches 16 uncertain REF (rank 0 at 12
       and 7). The devices were at most 8 and 7 REF pulled in and 8 and 2
       postponed (limit 8), 12 and 10 s. In 4x mode it comes at cycles
       145,441 and 162,593, at alerts 123 and 100, when rank 1 reaches 64
       (rank 0 at 59 and 42). The devices were at most 32 and 27 pulled in
       and 8 and 0 postponed (limit 32), 41 and 43 s. No late refresh after
       the stop and no alert after the reset that follows it
   * - ``ref_enable_locked``
     - 1
     - Pass
     - Both writes refused with ``pslverr``, six REF per rank in the six
       intervals after them

The pull-worst tests were written for the forced self-refresh of earlier
RTL, which took a rank into self-refresh at a spare count of L. On the RTL
before it, the pull-worst tests failed with seeds 1 and 2 in every mode. A
rank reached 2L uncertain REF without a self-refresh or a fatal stop, and
the device model then reported 9 REF1x, 17 REF2x and 33 REF4x pulled in
against 8, 16 and 32, up to 30, 31 and 104 by the end of the run. On the RTL
with it, seeds 3 to 12 of each mode, run once outside the list, passed as
well. Three of them ended in the fatal stop: 1x seed 4, and 2x seeds 5 and
10, in which rank 1 and rank 0 took no SRE at all before their 32nd lost
REF, rank 0 of seed 10 while idle. In 1x seed 4 and 2x seed 10 the rank was
idle beside a busy one and took one REF per interval, at the tick, and every
one of them was lost, from the spare count of L on (cycles 22,932 to 29,172
on rank 1 of 1x seed 4, 10,810 to 20,181 on rank 0 of 2x seed 10, where the
count of 2P = 28 then withheld self-refresh). On the current RTL no SRE is
issued in these tests, so every seed whose rank loses 2L REF ends in the
fatal stop, as all six seeds of the list do.

``alert_ref_twice_1x`` seed 3 with ``+REF_GRID_SHIFT=9``, run once outside
the list, failed the credited postpone check on both ranks at cycles 657
and 664, as it must.

On earlier RTL, which replayed a lost REF, a REF lost again after its
replay was executed by the device up to four times and counted once by the
controller, and the twice tests and ``alert_ref_no_sr_2x`` seed 2 failed the
pull-in limit. On the current RTL a lost REF is not replayed and counts
toward the pull-in limit (Microarchitecture, section 5.1), and these tests
pass. ``alert_ref_no_sr_1x`` seed 2 failed the pull-in limit of the device
model by one REF1x on the RTL before the self-refresh changes of the
Microarchitecture, section 5.4, after 25 lost REF of rank 1 saturated the
spare count. With the forced self-refresh of earlier RTL, the run lost 23
and 27 REF on the two ranks and passed. That is more than the 15 uncertain
REF that a reset now allows in 1x mode, and the 75 and 59 lost REF of
``alert_ref_no_sr_2x`` are more than its 31. On the current RTL both runs
end in the fatal stop, at the 16th and the 32nd lost REF of rank 0, and
pass.
``alert_ref_twice_1x`` seed 1 loses nine REF of rank 0 that the device
executed. On the RTL with the forced self-refresh its spare count reached 8
in the third round, so the rank took a forced self-refresh with
``PWR2.sr_en`` clear, and its DFI count failed with 9 REF1x pulled in until
it followed that self-refresh as the device model then did. On the current
RTL the nine uncertain REF stay within the 15 that a reset allows, and no
self-refresh is taken. The standard gives a REF
pulled in beyond 8 no credit, so such a count leaves no device short of its
required REF. No run left a credited margin below 0.
``REF`` is locked from ``CTRL.init_start`` on, so the state in which a rank
stays out of self-refresh until ``REF.enable`` is cleared (Interface
Specification, section 7.5) can only be left by a reset.

13. Formal proofs of the read queue
===================================

SymbiYosys proves that ``opd_rd_queue`` loses, duplicates and starves no
read. The harness ``opd_rd_queue_harness`` places the queue beside a
reference queue that holds every written read by slot, with its payload, the
age of its burst, its rank in burst-age order and in write order, its
forward state and its same-line dependency. A read is written as the
youngest in both orders. At the end of its CAM cycle it moves ahead of every
held read whose burst age is smaller, and reads of equal age keep their
write order. The same-line dependency follows the write order. When the
read is not forwarded and waits for the newest DRAM read of its line, and
that read has a smaller burst age, that read is its heir. The heir takes
the burst age of the read and moves with it to the place just ahead of
it. From the
reference the harness predicts the CAS, miss and forward candidate of every
group one cycle ahead. The prediction takes the eligible read with the
highest key and the oldest burst of equal keys, drops the read picked in
that cycle and places the read being written in an empty slot. The harness
reads ``ins_idx``, ``valid_q``, ``hit_q``, ``aged_q`` and ``lent_q`` of the
design directly, so row tracking and the aging flag are taken from the
design and not checked against a model. The burst age of every entry is
checked against the reference.

Every task builds a queue of four entries through the parameter ``Depth`` of
``opd_rd_queue`` (default ``RdqDepth``). The 64-entry queue is covered by
simulation only.

13.1 Environment
----------------

The scheduler model may drive every input within the rules below. The rules
are assumptions in the proofs and assertions on the stimulus in simulation.

.. list-table::
   :header-rows: 1

   * - Rule
     - Tasks
   * - The first cycle is in reset
     - All
   * - A read is written only while ``free_o`` is not zero, with class
       normal, urgent or scrub. Its age (``ins_i.age``) is free
     - All
   * - A line is written at most 8 cycles after its AR (``LateAge``), so its
       age is at most 8
     - ``present``, ``live``, ``urgent``, ``cover``
   * - In the CAM cycle of a read that is not forwarded, every held DRAM read
       of its line that is not picked in that cycle, the one it waits for
       aside, has a burst age at least that of the read
     - ``present``, ``live``, ``urgent``, ``cover``
   * - ``ins_hit_i`` is ``row_hit_next`` of ``ins_hit_fill_i`` and the pick
       of the cycle, as in ``opd_cmd_queue``
     - All
   * - ``cam_fwd_i`` is set only for a pending read that is not a scrub read
     - All
   * - ``QopRead`` names a valid CAS candidate, and never a fresh one that
       its CAM cancels. ``QopFwd`` names the valid forward candidate
     - All
   * - No urgent read is written
     - ``present``, ``live``, ``cover``
   * - Every read written is urgent
     - ``urgent``
   * - The read and scrub aging thresholds are constant and at most 3
     - ``present``, ``live``, ``urgent``, ``cover``
   * - The urgent aging threshold is constant and at most 3
     - ``urgent``
   * - In every 3 cycles each bank has one cycle in which its read bit and
       its ACT or PRE bit of ``ready_i`` are set
     - ``present``, ``live``, ``urgent``, ``cover``
   * - A forward waits at most 3 cycles for its ``merge_done_i``
     - ``present``, ``live``, ``urgent``, ``cover``
   * - The oldest read is picked by its fourth presentation as a candidate
       after it became the oldest
     - ``live``, ``urgent``, ``cover``

The bundle ``pick_i``, the other readiness bits, the write probe and the
forward index are free. The task ``prove`` writes normal, urgent and scrub
reads, so its properties hold for urgent reads too, including the urgent
class in the candidate key. An aged urgent read overtakes an aged normal read
by design, so ``live`` writes no urgent read, and a bound for normal reads
needs a limit on urgent traffic, which lies outside the queue. The task
``urgent`` runs the same bound on a queue that holds urgent reads only, with
the oldest urgent read as the one the pick rule serves. A bound for an
urgent read that shares the queue with aged normal reads is not proven. The
entries that the port arbiter keeps free for urgent reads are outside the
queue and are checked by the assertion ``a_rq_reserve`` of
``opd_port_arb`` in simulation only.

The age of a line is the age of its AR, so a line can be written older than
reads already held and pass them. The two rules on late lines bound these
passes. A read can only be passed while it is younger than 8 cycles, so it
is passed at most 7 times. A line that is older than the read of its line
that it waits for is allowed, because that read is its heir and moves with
it. The heir moves one level only, and the reads that the heir waits for
keep their place. A line that is older than one of those would move ahead
of it together with its heir, and the oldest read would then wait for a
younger read that the pick rule never forces out. A bounded search of 12
cycles without the second rule reaches such an oldest read after 6 cycles,
with three reads of one line. Lines of that kind are excluded from the fair
tasks, so no bound is proven for them. The task ``prove`` places no limit on
ages.

13.2 Properties
---------------

The checked properties are listed below. The invariants ``a_order``,
``a_matrix``, ``a_entry_state``, ``a_pend``, ``a_age``, ``a_fair_state``,
``a_line_order``, ``a_oldest_counts``, ``a_oldest_young``,
``a_oldest_shown``, ``a_oldest_gap``, ``a_stay_credit`` and ``a_credit`` tie
the design state to the reference and make the properties inductive.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
     - Tasks
   * - ``a_ins_free``
     - A read is written into a free slot
     - All
   * - ``a_valid_match``
     - The valid entries change only by a write or a pick
     - All
   * - ``a_payload_kept``
     - Address, class, port and ROB slot of a held read never change
     - All
   * - ``a_pick_held``
     - Every pick names a held read, so a read is picked at most once per
       write and a free slot is never picked
     - All
   * - ``a_cands_held``
     - A valid candidate names a held read and carries its address, port,
       ROB slot, scrub flag and forward entry
     - All
   * - ``a_cands_unique``
     - No read is presented by two candidates
     - All
   * - ``a_free_count``
     - ``free_o`` equals the depth minus the held reads
     - All
   * - ``a_read_in_order``
     - A DRAM read is picked only when no older DRAM read of its line is
       held, and never after its CAM chose a forward
     - All
   * - ``a_fwd_pick_ready``
     - A forward is picked only after its merge
     - All
   * - ``a_cands_ordered``
     - Every candidate equals the predicted one
     - All
   * - ``a_age_order``
     - No held read sits behind a read whose burst age is smaller in the
       age matrix of the design, the pending read aside
     - All
   * - ``a_cands_by_age``
     - No candidate that is not fresh names a read while an eligible read
       of its group with the same key and a larger burst age existed in the
       cycle in which the candidate was chosen
     - All
   * - ``a_pick_by_age``
     - The same for every CAS and forward pick
     - All
   * - ``a_oldest_presented``
     - The oldest read is presented at least once in every 8 cycles
     - ``present``, ``live``, ``urgent``
   * - ``a_picked_in_time``
     - Every read is picked within 800 cycles of its write
     - ``live``, ``urgent``

13.3 Bounds
-----------

The oldest read is aged and eligible at most 3 cycles after its write, the
larger of the aging threshold and the merge wait. From then on it wins its
group in every cycle in which its bank is ready, so it goes unpresented for
less than 3 + 3 + 2 = 8 cycles. Under the pick rule it leaves within
4 × 8 = 32 cycles of becoming the oldest. A read has at most three older
reads at its move. Each of the at most 7 late lines that pass it adds the
line and its heir ahead of it and can also restart the oldest read, three
departures of the oldest of up to 32 cycles each, so it is picked within
(4 + 3 × 7) × 32 = 800 cycles. The same argument holds in the task ``urgent``, where every read
carries the urgent key. These bounds are proven but not shown to be tight.
The cover task reaches an oldest read unpresented for 3 cycles, a pick 6
cycles after the write, a late line that passes a read of its group with
the same key and is picked first, and a late line whose heir moves with it
past another read.

13.4 Running the proofs
-----------------------

``formal/rd_queue/run.sh <work folder>`` runs the tasks of
``formal/rd_queue/rd_queue.sby`` from the repository root, two solver
processes at a time, and exits non-zero on a failed or undecided task. Tasks
can be named after the folder. The tasks and their last results are listed
in the table below, with the time of each task. The whole run took 276 s on
the shared machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Environment
     - Method
     - Result
   * - ``prove``
     - Legal scheduler
     - k-induction, depth 2
     - Pass, unbounded (102 s)
   * - ``present``
     - Fair, no pick rule
     - k-induction, depth 2
     - Pass, unbounded (117 s)
   * - ``live``
     - Fair with the pick rule
     - k-induction, depth 2
     - Pass, unbounded (210 s)
   * - ``urgent``
     - Fair with the pick rule, urgent reads only
     - k-induction, depth 2
     - Pass, unbounded (223 s)
   * - ``cover``
     - Fair with the pick rule
     - Cover search, bounded at 10 cycles
     - All 12 covers reached by cycle 9 (276 s)

Each defect below was planted in a copy of the design and reported by a
bounded search of 6 to 16 cycles. The last row was run on the task
``urgent`` as a bounded search of depth 12.

.. list-table::
   :header-rows: 1

   * - Planted defect
     - Reported by
   * - Free count ignores picks
     - ``a_free_count``
   * - Slot 0 always taken as free
     - ``a_ins_free``
   * - A read pick leaves the entry valid
     - ``a_valid_match``
   * - The picked read stays in its candidate slot
     - ``a_cands_held``
   * - The age matrix never marks an older entry
     - ``a_matrix``
   * - Youngest first among equal keys
     - ``a_cands_ordered``
   * - Readiness ranked above priority in the CAS key
     - ``a_cands_ordered``
   * - The same-line dependency is never set
     - ``a_entry_state``
   * - A forward is eligible before its merge
     - ``a_cands_ordered``
   * - A written read always replaces the candidate of its group, with
       ``a_cands_ordered`` and two invariants removed
     - ``a_oldest_presented`` after 12 cycles
   * - An urgent read is written with the aging class of a normal read
     - ``a_fair_state`` after 3 cycles
   * - The pending read is never moved
     - ``a_matrix``, ``a_age_order``, ``a_cands_by_age``, ``a_pick_by_age``
   * - The pending read moves ahead of reads of older bursts
     - ``a_matrix``, ``a_age_order``, ``a_cands_by_age``, ``a_pick_by_age``
   * - The move writes the inverse order into the age matrix
     - ``a_matrix``, ``a_age_order``, ``a_cands_by_age``, ``a_pick_by_age``
   * - The pending read also moves ahead of reads of equal age
     - ``a_matrix``, ``a_cands_ordered``
   * - A read is written with age zero instead of ``ins_i.age``
     - ``a_age``, ``a_matrix``, ``a_age_order``, ``a_cands_by_age``
   * - No read is made an heir
     - ``a_age``, ``a_matrix``, ``a_age_order``, ``a_cands_by_age``
   * - The heir moves but keeps its own age
     - ``a_age``, ``a_matrix``, ``a_age_order``, ``a_cands_by_age``
   * - The heir takes the age but is not moved
     - ``a_matrix``, ``a_age_order``, ``a_cands_ordered``, ``a_cands_by_age``
   * - A read that is forwarded still makes an heir
     - ``a_age``, ``a_matrix``, ``a_age_order``, ``a_cands_by_age``

13.5 Simulation
---------------

``formal/rd_queue/sim.sh [build folder]`` builds the harness with the random
scheduler ``opd_rd_queue_tb`` in Verilator, where every property is a
concurrent assertion. The four builds are a queue of four entries, a queue
of 64 entries, a queue of four entries with a fair scheduler that passes
the oldest read over as often as the rules allow, and the same with urgent
reads only. A line is written with a random age of at most 8 cycles, and one
line in four takes the address of a held read, so that reads of one line
form chains. Without the fair scheduler, one line in 20 carries a saturated
or random 16-bit age instead. The fair scheduler lowers the age of a line to
that of every held read of its line except the read that it will wait for,
which is the pending read when that is of the line and the newest DRAM read
of the line otherwise. Each build runs 20000 cycles (``CYCLES``) with seeds
1 to 3 and fails unless read, fresh and forward picks, passes by late lines
and an heir that moves ahead of a read all occurred. The results below are
from one run of the script, in which all 12 runs passed.

.. list-table::
   :header-rows: 1

   * - Build
     - Result
     - Longest wait from write to pick
   * - Four entries
     - Pass, 3 seeds
     - 117 cycles
   * - 64 entries
     - Pass, 3 seeds
     - 713 cycles
   * - Four entries, fair scheduler
     - Pass, 3 seeds
     - 17 cycles
   * - Four entries, fair scheduler, urgent reads only
     - Pass, 3 seeds
     - 16 cycles

13.6 Age matrix
---------------

``formal/age_matrix/run.sh <work folder>`` proves ``opd_age_matrix`` on six
entries with free inputs, the only rule being that the move vector
(``fix_i``) never marks the entry written in the same cycle. Any number of
entries can be marked. The harness ``opd_age_matrix_harness`` checks the
properties below. The task ``prove`` is a k-induction of depth 2 and passed
in 1 s. The task ``cover`` reaches a move in the cycle of a write, and a move
of two marked entries or more in the cycle of a write that places them
ahead of another entry. With the order among marked entries not kept in a
planted defect, ``a_fix_among`` fails in a bounded search of 5 cycles.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_pairs``
     - Every pair of entries is ordered one way, and no entry is older than
       itself
   * - ``a_slot``
     - The same-slot order is the order masked by a slot compare
   * - ``a_ins_youngest``
     - A written entry is younger than every other entry
   * - ``a_fix_order``
     - A marked entry is younger than exactly the unmarked entries it was
       not older than, the entry written in the same cycle aside
   * - ``a_fix_among``
     - Pairs of marked entries keep their order
   * - ``a_order_kept``
     - Pairs without a written or marked entry keep their order

14. Feature tests
=================

14.1 Handshake drivers
----------------------

The feature tests answer ``dfi_ctrlupd_req_o`` and ``dfi_lp_ctrl_req_o``
from the testbench by forcing the acknowledge inputs of ``opd_top``, so that
each request can take its own acknowledge behaviour. The PHY model is told
while the update acknowledge is forced, and it then leaves the controller
update to the test (Models section). The acknowledge of each request is drawn
from the behaviours listed below.

.. list-table::
   :header-rows: 1

   * - Behaviour
     - Controller update
     - DFI low power
   * - Normal
     - Acknowledge 1 to 8 cycles after the request, held 1 to 12 cycles
     - Acknowledge 1 to 4 cycles after the request, dropped 0 to 2 cycles
       after the request falls
   * - Delayed
     - Held 20 to 60 cycles
     - Acknowledge 20 to 40 cycles after the request
   * - Never
     - No acknowledge
     - No acknowledge
   * - Lingering
     - 
     - Dropped 10 to 30 cycles after the request falls

At every falling clock edge the testbench checks that no phase carries a
command (CS_n low) and that no write enable, read enable or read valid is
high while the update request or its acknowledge is high. While the
low-power request or its acknowledge is high, no phase may carry a command
and CKE must keep the value of the last phase of the cycle before.

14.2 Tests
----------

The tests are listed below. Every test also applies the common checks of
section 5.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion beyond the common checks
   * - ``regulators``
     - Open policy, every port keeps 32 one-line reads open in its own bank.
       Rates 16, 32, 48 and 64 with bursts 8, 16, 4 and 32 for 20,000
       cycles. Then rate 8 with bursts 4, 12, 24 and 48 after an idle spell
       of 2036 cycles. Then port 0 disabled, the others at rate 26
     - Lines completed per port within the tolerances of the Oropendola-DMC
       Interface Specification (section 6.6). Port 0 exceeds the rate limit
       once its regulator is disabled
   * - ``regulated_bound``
     - Open policy. Port 0 at rate 1 and burst 4 keeps eight requests open,
       four-line reads and (one in three) two-line writes. Port 1 at rate 3
       keeps 32 one-line reads of one ID open, port 2 writes without a
       regulator, for 20,000 cycles
     - Every request within its class bound plus the regulator term of
       specification section 6.4, and a read of port 0 waiting past its
       class bound alone, so the term is exercised
   * - ``idle_drain``
     - Open policy, port 1 urgent, power-down after 64 idle cycles. Four
       partial and four full writes to one row of a bank, a normal write to
       another row of that bank, then an urgent write of the same line, and
       no reads
     - Every line on the device within ``(tRCD + CL + CWL + tWR + tRP +
       tRCD + CWL + 11) / 4 + 20 + tRFC + 64`` cycles of the last B, with the
       timings in nCK and tRFC in cycles (262 at DDR4-3200), and a PDE at most ``PWR.pd_idle + 32`` cycles after that
       bound
   * - ``runtime_mrs``
     - Two ranks, random bursts on four ports. A go before initialization,
       then seven ``MRS_CMD`` writes (MR6, MR1, MR2, MR5 with A16:A14 set in
       the value, MR6 to no rank, MR6 and MR4), each rank mask, a second go
       while busy
     - ``pslverr`` for the early and the busy go, one MRS per selected rank
       with the MR number and A17, A13:A0 of the value, A16:A14 low, no
       command to the rank within tMOD after its MRS, ``mrs_done`` set, mode
       registers of both device ranks equal to the expected image
   * - ``ctrlupd``
     - ``CTRLUPD.interval`` 1500 (``+INTERVAL``), six intervals idle, ten
       under random bursts with PHY update requests, then three intervals
       disabled. Mixed acknowledge behaviours
     - No DFI command or data enable while the update is open. An
       unacknowledged request high for exactly 16 cycles, an acknowledged
       one held until the acknowledge falls and dropped within 2 cycles.
       Requests ``interval`` apart within ``tRFC + 64`` cycles less, or that
       plus the previous update more. None after disable
   * - ``upd_phy_hold``
     - Two ranks, reset values otherwise, no AXI traffic. Four PHY update
       requests, each held 4000 cycles after the acknowledge (``+HOLD``,
       ``+UPDATES``), with random gaps of up to one refresh interval of the
       mode. The first request comes in the cycle after initialization,
       while both ranks pull in REF. Seed 1 in 1x mode, seed 2 in 4x mode
       (``+REF_MODE=4``)
     - No command on the DFI while ``dfi_phyupd_ack_o`` is high. Every
       request acknowledged within ``tRP`` plus one ``tRFC`` for each REF of
       the postpone limit (8, 16 or 32) plus ``ALERT.window`` + 14 cycles
       (specification section 7.6, 1,150 cycles in 1x and 2,078 in 4x
       mode), the acknowledge held until the request falls. Refresh checks
       of section 9.1 with the refresh account of the device model
   * - ``upd_phy_longest``
     - Two ranks, ``REF.pull_in`` clear. Two rounds of random bursts to both
       ranks, each followed by a PHY update held for the longest handshake
       of the mode less four cycles (21,836 cycles in 1x mode and 24,176 in
       4x mode). Seed 1 in 1x mode, seed 2 in 4x mode (``+REF_MODE=4``)
     - Checks of ``upd_phy_hold``, with the refresh account of the device
       model kept within the postpone limit of the mode
   * - ``upd_ctrl_hold``
     - One rank, reset values otherwise. ``CTRLUPD`` is enabled with an
       interval of 200 cycles after initialization and set to 6000 cycles
       once the first request rises. The PHY holds each acknowledge for 3000
       to 4000 cycles. Four updates on an idle bus, then random bursts
     - No command on the DFI while ``dfi_ctrlupd_req_o`` is high, and the
       request held until the acknowledge falls. Four updates acknowledged,
       one acknowledge of at least 3000 cycles. Refresh checks of section
       9.1
   * - ``rand_updates``
     - Random bursts on four ports for 30,000 cycles (``+CYCLES``). PHY
       update requests 300 to 1500 cycles apart and controller updates every
       2500 cycles, each held 4 to 200 cycles by the PHY. Two ranks with odd
       seeds, the page policy by seed
     - Update checks of the PHY model. At least ``cycles / 2500 - 2``
       controller and ``cycles / 1500 - 2`` PHY updates. Refresh checks of
       section 9.1, ``EVT0`` to ``EVT4`` against the DFI
   * - ``status_quiesced``
     - One rank, reset values. 3000 idle cycles after initialization. Then
       256 one-line reads of distinct lines in eight rows of four banks,
       eight open per port, and 128 one-line writes to the same rows, each
       phase followed by 1000 idle cycles. ``STATUS`` is polled throughout
     - ``STATUS`` reads 0x26 in every poll of the idle spans. ``quiesced``
       is clear in every poll during which a read had no read CAS on the
       DFI, from six cycles after its AR to the end of the poll (at least 20
       such polls), or a written line was not yet in the device, from its B
       to the end of the poll (at least 5). It is set again within 64 cycles
       of the last R and within 4000 cycles of the last B
   * - ``irq_counters``
     - One rank, port 2 urgent by port, QoS enabled. Isolated partial
       writes, 12,000 cycles of full-line reads and writes on four ports,
       correctable and uncorrectable errors flipped in the device, two
       parity alerts with port 2 still urgent, then failed recoveries up to
       the fatal stop
     - ``EVT0`` to ``EVT4`` against the DFI, ``EVT6`` equal to the partial
       writes, forwards plus demand reads equal to the AXI read lines,
       ``EVT7`` equal to the reads of port 2. ECC counters per bad code word,
       the log held until cleared, ``ALERT_CNT`` per fall of ALERT_n. For
       each of the six ``INT_STATUS`` sources, ``irq_o`` under three
       enable masks, no clear without the byte strobe, W1C clear. Every
       urgent read of the alert traffic within its bound with the recovery
       term D_A of specification section 6.4, and at least one of them
       within D_A cycles of an alert sample
   * - ``dfi_lp``
     - Two ranks. Four rounds of traffic and idle gaps with power-down only,
       eight with self-refresh only (each acknowledge behaviour in turn),
       four with both
     - Handshake checks of section 14.1, one low-power request per
       self-refresh gap, an unacknowledged request and a lingering
       acknowledge seen, refresh checks of section 9.1. After the last
       traffic each rank has as many SRX as SRE, or one SRE more while the
       device is in self-refresh. A read is then sent to each rank, and
       every rank must have as many SRX as SRE once it completes
   * - ``urgent_qos``
     - ``QOS.qos_en`` set, no urgent port. Ports 0 to 2 write random lines
       over the whole rank with AxQOS at or below the threshold, 16 open
       each. Port 3 keeps four reads open to random lines with AxQOS above
       it. Threshold 11 and then 6, 15,000 cycles each (``+CYCLES``)
     - Every urgent read within its bound of specification section 6.4 as
       the model computes it (128 cycles plus tRFC for a REF in its interval
       and the load terms), at least 100 urgent reads, ``EVT7`` unchanged.
       The maximum, the largest bound and the least margin are printed

The specification leaves the points below open. The tests take the stated
reading.

* The meaning of the ``REGULp`` fields was not given. Section 6.6 now
  defines them as a token bucket with ``rate`` in 1/256 line per cycle and
  ``burst`` in lines.
* The specification has no ``dfi_lp_data_req``. The test checks the
  low-power handshake of section 7.7 with the DFI rules that the command
  interface is idle from the request until the acknowledge falls, and that a
  new request waits for the last acknowledge to fall. It expects a request in every self-refresh gap, as section 9.2
  does, and none is required in power-down.
* The controller-update interval is taken as the spacing of requests, with
  room for the quiet time. A data transfer still open is taken as a busy
  bus.
* ``EVT6`` is taken to count exactly one RMW read per partial write whose
  line has no other write queued.

14.3 Cover points
-----------------

The feature tests reach the cover points below.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Regulated port at its rate, after an idle spell, and disabled
     - ``regulators``
   * - Run-time MRS to each rank mask, with traffic, while busy, before
       initialization
     - ``runtime_mrs``
   * - Controller update acknowledged, held, unacknowledged, beside a PHY
       update
     - ``ctrlupd``
   * - Controller and PHY updates held for thousands of cycles, among
       pulled-in REF, in 1x and 4x mode
     - ``upd_phy_hold``, ``upd_ctrl_hold``
   * - ``STATUS.quiesced`` set when idle, clear with reads or writes queued
     - ``status_quiesced``
   * - Each ``INT_STATUS`` source, masked and unmasked, cleared with and
       without its strobe
     - ``irq_counters``
   * - Every event counter, several bad words in one line, fatal stop
     - ``irq_counters``
   * - DFI low-power request in self-refresh, unacknowledged, delayed and
       lingering acknowledge
     - ``dfi_lp``
   * - Urgent read selected by AxQOS at two thresholds under saturating
       writes
     - ``urgent_qos``

14.4 Results
------------

The results of the top-level list of ``make test`` on the current RTL are
listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``regulators``
     - Pass
     - 1250, 2500, 3750 and 4999 lines in 20,000 cycles against 1250, 2500,
       3750 and 5000. 22, 30, 42 and 66 lines in the first 600 cycles after
       an idle spell against upper limits of 23, 31, 43 and 67. With port 0
       disabled, 2500 lines on port 0 and 508, 508 and 507 on the others
       (rate 26) in 5000 cycles
   * - ``runtime_mrs``
     - Pass
     - 9 MRS for 7 writes of ``MRS_CMD``, ``mrs_busy`` read high 6 times
   * - ``ctrlupd``
     - Pass
     - 16 updates (12 acknowledged, 4 not), requests 1497 to 1511 cycles
       apart (interval 1500), request low in the cycle the acknowledge fell,
       no command or data enable while an update was open
   * - ``irq_counters``
     - Pass
     - ``ECC_CE_CNT`` 12 for 12 corrected words, ``ECC_UE_CNT`` 3 for 3
       uncorrectable words, ``EVT6`` 24 for 24 partial writes, 125 forwards
       plus 2938 demand reads for 3063 read lines, ``EVT7`` 1909 for 1909
       reads of the urgent port, ``ALERT_CNT`` 2 for 2 alerts. In the alert
       traffic, 15 urgent reads within the recovery term of an alert took at
       most 135 cycles from entry (bound 235 there, least margin 100), and
       the 131 others at most 128 cycles (bound 270 there, least margin 59)
   * - ``dfi_lp``
     - Pass
     - 12 low-power requests for 12 self-refresh entries of both ranks, no
       DFI command or CKE change during a handshake. No request in
       power-down, wake-up value 4, 2 to 4 unacknowledged requests and 2 to
       6 lingering acknowledges handled per seed. In seed 9 rank 0 had
       entered self-refresh again 1,147 cycles after its last CAS when the
       counts were taken, and its wake-up read brought SRX. The wake-up
       reads completed in 278 cycles at most
   * - ``urgent_qos``
     - Pass
     - Urgent read at most 202 cycles from AR over 3,952 reads, largest
       bound 274 cycles and least margin 58 cycles, where the bound holds
       tRFC for each REF in the interval of the read. Data-bus occupancy of
       the write load 20.2% and 19.8%

The write load of ``urgent_qos`` keeps 32 writes open on each of three
ports, but random page misses reach only 22% data-bus occupancy, so the
channel is busy rather than saturated. In ``irq_counters`` the urgent
classes stay on through the alerts and the fatal stop, so the model holds
every urgent read of port 2 to its full bound from entry, with one recovery
term for each alert sample from D_A cycles before its entry to its last R
beat. The term is taken at the programmed ``ALERT.window`` of 8 (95
cycles). The reads of the fatal phase are held to the same bound, one term
per failed recovery, and the reads still open at the stop are dropped
unchecked. That traffic differs from the earlier phase of the test in two
ways: port 2 also writes, so urgent writes compete with the urgent reads,
and every port reads and writes the 512 lines that fall into four rows of
each bank.

On the RTL before the registered maintenance hold and the lend change of the
read queue, three urgent reads of the alert traffic that completed before
the first alert took 140 to 148 cycles against bounds of 132 to 136, and the
test failed. A trace of that run places the cause in the mode decision,
which neither change touched. Reads 3957, 3958 and 3960 of port 2 entered
their port tables in cycles 16531 to 16542. In cycle 16563 aged urgent
writes of port 2 outranked the urgent reads and write mode began, and from
cycle 16566 the reads were aged urgent as well. Under the rule then in
force, equal levels kept write mode until ``SCHED.drain_min`` (8) write CAS
had issued. The writes went to four rows of one bank and to one row of
another, 8 to 43 cycles apart, and three of the five had entered after the
reads. Write mode ended in cycle 16658, when no urgent write was left,
after 5 write CAS and no read CAS in 95 cycles. Reads 3957 and 3958 issued
their RD in cycles 16664 and 16666, and read 3960, whose RD had issued in
cycle 16558, waited for read 3958 of its ID on R. The pass on the later RTL
came from changed traffic timing, and the rule was still in the design.
Equal urgent levels now go to the reads at once (Design review, U1), and
``urgent_write_tie`` holds the case.

Each main check was shown to fire once, in a copy of the testbench with a
wrong expectation: the regulator limit at twice the rate, an MRS value off
by one, the update counted open for six cycles after the request fell,
``EVT0`` without RDA, the low-power handshake counted open for eight cycles
after the acknowledge fell, and an urgent bound of 40 cycles. Every one of
the six tests failed on that check.

15. Per-ID read return tests
============================

15.1 Tests
----------

These tests check the per-ID read return of section 2.2 of the
specification and the urgent bounds of its section 6.4. The urgent class is
selected by AxQOS (``QOS.qos_en`` set, ``QOS.qos_thresh`` 11, no urgent
port), so normal and urgent reads share a port. Urgent reads use AxQOS 12 to
15 and normal reads AxQOS 0 to 11. The tests are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion beyond the common checks
   * - ``s6_other_id``
     - Ports 1 to 3 write random lines. Port 0 takes a 64-line read (ID 1,
       AxQOS 0), then a one-line urgent read (ID 2) 1, 4, 16, 40, 80 and
       120 cycles after that AR
     - Urgent read within ``128 + B_R`` cycles of its entry, ``B_R`` at
       most 2
   * - ``s6_same_id``
     - As ``s6_other_id`` with both reads on ID 1
     - Both reads end within ``128 + 128 + B_R`` cycles of the entry of the
       urgent read
   * - ``rand_ids``
     - Random bursts of section 4 on four ports, eight IDs, 16 bursts open
       per port, RREADY and BREADY high 20% to 70% of cycles, about a
       quarter of the bursts urgent by AxQOS
     - Per-ID checks of section 2.1, at least one read returned ahead of an
       older read of another ID
   * - ``urgent_bound_qos``
     - Load of ``urgent_bound``, with port 3 keeping four one-line urgent
       reads (IDs 0 to 3) and four normal reads of 1 to 8 lines (IDs 4 to
       7) open
     - Every urgent read within its bound. The maximum, the largest bound
       and the least margin are printed
   * - ``rob_full_urgent``
     - RREADY low on port 0, four normal reads of eight lines (IDs 1 to 4),
       600 cycles later a one-line urgent read (ID 7), RREADY released 200
       cycles after that
     - Urgent read accepted while RREADY is low, then within its bound
   * - ``urgent_rob_hold``
     - Port 0 urgent with four one-line reads open, ports 2 and 3 random
       one- and two-line bursts (2% long, 15% urgent by AxQOS), RREADY high.
       In each of 16 rounds port 1 opens a normal read of 55 beats over 28
       lines (ID 7), then normal reads of ID 0 of 2, 1 and 32 lines and a
       one-line urgent read of ID 0. Then 20,000 cycles of random bursts
       with 6% long ones on ports 1 to 3
     - Every urgent read within its bound, and every older read of its port
       and ID within the same bound from the entry of the urgent read
   * - ``urgent_defer``
     - Load of ``urgent_rob_hold``. In each of 16 rounds port 1 takes the AR
       of a normal read of 56 beats from byte 32 of a line (29 lines, ID 7),
       normal reads of ID 0 of 2, 1 and 32 lines 19, 22 and 26 cycles later,
       and a one-line urgent read of ID 0 40 cycles after the first AR
       (``+URGENT_AT``), so that the reads ask for every reorder-buffer line
       of the port while the holder has not started on R
     - As ``urgent_rob_hold``. In at least one round the holder has not
       started on R and the 32-line read is open at the urgent entry. The R
       cycles of each round are printed on an ``INFO`` line
   * - ``urgent_defer_ilo``
     - As ``urgent_defer`` with ``QOS.interleave_off`` set for port 1
     - As ``urgent_defer``
   * - ``urgent_defer_two``
     - As ``urgent_defer`` with two holders, 26 beats of ID 7 (14 lines) and
       28 beats of ID 6 (15 lines) 6 cycles later
     - As ``urgent_defer``
   * - ``urgent_defer_narrow``
     - As ``urgent_defer`` with a holder of 228 beats of 8 bytes (29 lines),
       so that it holds R for 228 cycles while B_R allows 8 beats
     - As ``urgent_defer``
   * - ``urgent_pass_parked``
     - Two ranks, RREADY high. In each of 4 rounds on port 1, a REF to
       rank 0 starts a normal read N of 64 lines in rank 1 (ID 5). Once N
       is on R, a one-line urgent read A of rank 0 (ID 1) takes its AR, and
       a few cycles later an urgent read B of 256 beats of 16 bytes over
       one page of rank 1 (ID 2)
     - Read A within its bound, in which neither ``B_U`` nor ``B_R`` holds
       beats of B. In at least one round B took R from N before the RD of
       A, entered after A and had two lines left 14 cycles after that RD,
       with no other REF of rank 0 in the bound of A. Each round is printed
       on an ``INFO`` line
   * - ``urgent_mix``
     - Reset values (closed pages) with port 0 urgent, one rank, RREADY
       high. Port 0 keeps four one-line reads open. Ports 2 and 3 keep eight
       random bursts of up to four beats open over six IDs, 2% of them long
       and 15% at AxQOS 15. Port 1 keeps 12 normal reads
       open (``+LEND_OPEN``) over four IDs, of which one is replaced every
       500 to 2,000 cycles. Its reads are 40% one line, 25% two lines and
       35% 3 to 32 lines, half of the longer ones from byte 32 of a line.
       A read of 16 lines or more is followed 20 to 100 cycles later by a
       one-line AxQOS 15 read of its ID (``+URGENT_PCT``, 100%), and one
       read in 50 is such a read of any ID with reads open. Port 1 holds one
       urgent read at a time, and no new read takes its ID until it is done.
       Ports 0 and 1 read eight pages (``+PAGES``) and ports 2 and 3 a
       second row in the banks of each, so that no urgent or lent read of
       ports 0 and 1 waits for a queued write of its line. 100,000 cycles
       (``+CYCLES``)
     - Every read and write within its bound of section 3.4, and every
       older read of an urgent ID within the bound of the urgent read. No
       read waits for the read limits. Per 3,000 cycles at least one urgent
       read of port 1 behind older reads of its ID, per 10,000 cycles one
       with ``B_old`` of 32 beats or more, and per 500 cycles one burst at
       AxQOS 15. The worst urgent margin with its terms and the measures of
       section 1.4 are printed
   * - ``urgent_lent_late``
     - Reset values (closed pages) with port 0 urgent, one rank, RREADY
       high. Each of six regions of 64 lines holds one row of bank 0 or 1
       in every bank group. Ports 2 and 3 keep eight normal reads of 4 to 8
       lines open in bank 3 (``+LOAD_OPEN``). In each of 24 rounds
       (``+ROUNDS``) port 1 opens ``+HOLDERS`` normal reads of 8 lines of
       other IDs (none by default), then two normal reads of ID 0 over the
       64 lines of two regions in banks 0 and 1 (``+LONG_READS``,
       ``+LONG_LINES``) and, 4 to 40 cycles after the entry of the second,
       a one-line AxQOS 15 read of ID 0 in bank 2. Port 0 keeps one-line
       reads open (``+PORT0_OPEN``, 4 by default) in ``+PORT0_ROWS`` other
       rows of the banks of the last ``+TAIL`` lines of the second region
       (16 by default). The list runs one bank and eight reads of port 0,
       so the late lines of the long reads are lent the class after younger
       reads of port 0 have entered the read queue for their bank
     - Every read within its bound of section 3.4, the long reads within
       the bound of the urgent read, and every data beat. In at least half
       of the rounds the second long read has half of its lines still to
       send at the urgent entry, and at least one port 0 read whose AR
       follows the urgent entry ends before it. The worst directed margin
       with its terms and the measures of section 1.4 are printed
   * - ``lend_chain``
     - Port 2 reads a pool of two pages to keep read mode. Port 1 writes a
       partial line, port 0 then reads that line (ID 5, AxQOS 0), and 4 to
       12 cycles later takes a one-line urgent read of another line (ID 5),
       12 rounds
     - The older read ends within ``128 + B_old + B_U + B_R`` cycles of the
       entry of the urgent read. The partial write is still queued at the
       urgent AR in at least one round
   * - ``reset_mid_ids``
     - Random traffic with eight IDs until a port is part-way through a
       burst with three read IDs open, then reset. An APB read, a write and
       three reads of three IDs start in the first cycle after reset
     - APB read in its first access phase, no AXI transfer before init,
       random traffic after init
   * - ``alert_mid_ids``
     - Random traffic with eight IDs, closed pages. The next RD is corrupted
       once a port is part-way through a burst with three read IDs open
     - One alert recovery as in ``alert_basic``, every read returns once
       with correct data in per-ID order
   * - ``admit_at_limit``
     - Port 1 only, RREADY low. One-line reads fill the normal burst
       limit, then the normal ID limit (seven normal IDs and an eighth held
       by an urgent read) and then the urgent burst limit, and one more
       read beyond the limit follows each time. RREADY rises 300 cycles
       later
     - The read beyond each limit is accepted, and the AR check of section
       2.1
   * - ``admit_lend_pairs``
     - Port 1 only, RREADY always high. In each of 12 rounds (``+ROUNDS``)
       a 64-line normal read of ID 0 at the start of a page, then 40 pairs
       of a one-line normal read and a one-line AxQOS 15 read of IDs 1 to 6
       in turn, each AR as soon as ARREADY allows
     - AR check of section 2.1. In some round at least as many one-line
       reads as the normal burst limit complete before the 64-line read.
       The refusals beyond the limits and the longest are printed
   * - ``admit_rand``
     - Port 1 keeps 48 reads open over eight IDs: 6% normal reads of 16 to
       64 lines, 54% normal reads of one or two lines and 40% one-line
       urgent reads, RREADY high 90% to 100% of cycles. Ports 0, 2 and 3
       run random bursts of section 4 with 8 open. 40,000 cycles
       (``+CYCLES``). Meant for ``TB_SIZES=small`` as well
     - AR check of section 2.1. At least one read waited for the limits

15.2 Cover points
-----------------

The master counts the events below, which are printed on ``COVER`` lines.
``rand_ids`` also prints the first on a ``MEASURE`` line and fails when it
is zero.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Read passed an older read of another ID
     - ``rand_ids``, ``s6_other_id``
   * - Urgent burst interleaved on R
     - ``s6_other_id``, ``urgent_bound_qos``, ``rand_ids``
   * - Read waited for admission
     - ``rand_ids``
   * - Urgent bound extended by ``B_old``, ``B_U`` or ``B_R``
     - ``s6_same_id``, ``urgent_bound_qos``
   * - Urgent bound extended by the urgent load (``L_U`` above 3)
     - ``rand_ids``, ``irq_counters``
   * - Urgent bound counted queued writes of a waited line
     - ``admit_rand``, ``lend_rob_long``, ``urgent_rob_hold``

15.3 Results
------------

The results of the top-level list of ``make test`` on the current RTL, in
which a lent read also lends its class to the older read of its line that it
waits for, with the urgent load term (``L_U``) in the model, are listed in
the table below.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - ``s6_other_id``
     - Pass
     - Urgent read at most 42 cycles from AR to last R, least margin 87
       cycles
   * - ``s6_same_id``
     - Pass
     - Both reads at most 195 cycles from the entry of the urgent read
   * - ``rand_ids`` seeds 1 and 2
     - Pass
     - 1038 and 1049 reads returned ahead of an older read of another ID,
       no refusal of the AR check
   * - ``urgent_bound_qos``
     - Pass
     - Urgent read at most 82 cycles over 2,440 reads, largest bound 232
       cycles, least margin 67 cycles
   * - ``rob_full_urgent``
     - Pass
     - 2 cycles counted, 200 with RREADY low, bound 130
   * - ``lend_chain``
     - Pass
     - Older read at most 45 and urgent read at most 47 cycles from the
       entry of the urgent read, bounds 130 to 134. The partial write was
       still queued at the urgent AR in 12 of 12 rounds
   * - ``urgent_rob_hold`` seeds 1 to 3
     - Pass
     - Directed urgent read at most 155, 207 and 194 cycles from its entry,
       against bounds of 332, 324 and 344 there
   * - ``urgent_defer`` seeds 1 and 2
     - Pass
     - Directed urgent read at most 162 and 200 cycles from its entry,
       against bounds of 328 and 338 there. The setup held in 16 of 16
       rounds of each seed. On the RTL with the lend to the holders of
       buffer lines and the urgent read 141 cycles after the first AR, seed
       2 failed at 214 cycles against 204
   * - ``urgent_defer_ilo`` seeds 1 to 4
     - Pass
     - At most 224, 238, 219 and 187 cycles against bounds of 314, 430, 510
       and 374 there. The setup held in 16, 16, 16 and 15 of 16 rounds
   * - ``urgent_defer_two`` seeds 1 and 2
     - Pass
     - At most 164 and 167 cycles against bounds of 266 and 202 there. The
       setup held in 16 of 16 rounds of each seed
   * - ``urgent_defer_narrow`` seeds 1 and 2
     - Pass
     - At most 182 and 194 cycles against bounds of 342 and 326 there. The
       setup held in 16 and 15 of 16 rounds. On the RTL with the lend to the
       holders of buffer lines and the urgent read 141 cycles after the
       first AR, 5 and 11 of 16 directed reads were over their bounds, at
       most 389 cycles against 326
   * - ``reset_mid_ids``
     - Pass
     - 
   * - ``alert_mid_ids`` seed 1
     - Pass
     - 
   * - ``alert_mid_ids`` seed 3
     - Pass
     - Urgent read at most 68 cycles over 7 reads
   * - ``admit_at_limit``
     - Pass
     - The read beyond each of the three limits accepted, no refusal beyond
       the limits
   * - ``admit_lend_pairs``
     - Pass
     - No refusal beyond the limits. On the RTL before the split list, 42
       refusals, longest 156 cycles
   * - ``admit_rand`` seeds 1 and 2
     - Pass
     - No refusal beyond the limits and no read over its bound. On the RTL
       before the split list, 238 and 265 refusals, longest 304 and 612
       cycles
   * - ``admit_rand`` seed 7
     - Pass
     - No read over its bound. On the RTL before the pass of a burst that
       cannot send in full, three urgent reads took 965 to 971 cycles
       against bounds of 502 to 554
   * - ``admit_rand`` seed 8
     - Pass
     - No read over its bound. 3,108 queued writes counted in ``L_U`` over
       764 urgent reads, at most 20 in one. On the RTL before the row
       guards, the urgent read that waited for the writes of a line of an
       older burst of its ID took 356 cycles against 354 without the count
   * - ``urgent_pass_parked`` seeds 1 to 3
     - Pass
     - Read A at most 120 cycles from its entry against a bound of 270, the
       setup reached in 4 of 4 rounds of each seed. On the RTL before the
       park stack, 317 and 318 cycles in every round
   * - ``urgent_mix`` seeds 4, 7, 10, 11, 12, 13, 15, 16 and 17
     - Pass
     - Least urgent margin 28, 57, 56, 54, 23, 52, 47, 57 and 5 cycles. On
       the RTL before the row guards and the park stack, seeds 7, 10, 12,
       13, 16 and 17 failed by 2 to 98 cycles. Seed 11 failed before the
       burst-age order of the read queue (328 cycles against 308), seeds 15
       and 17 failed with that order before the REF fence (by 114 and 13
       cycles), and seeds 4 and 12 with the bank restraint before the REF
       fence (by 54 and 11 cycles)
   * - ``urgent_mix`` seed 27
     - Fail (known issue)
     - An older read of the urgent read's ID, lent the class, ends past the
       bound of the urgent read, which takes 267 cycles against 244 (least
       margin -23). Its lines wait for the 12 reorder-buffer lines kept for
       urgent lines (README, known issues)

Before the lend to the older read of the line, ``rand_ids`` seeds 1 and 2,
``irq_counters`` and ``alert_mid_ids`` seed 3 failed the urgent bound. In
``irq_counters`` the older read of the urgent read's ID was lent the class
but waited in the read queue behind a normal read of the same line from
another port, and completed only when that read aged (read 1705, 946 cycles
after its entry against 166 from the entry of the urgent read).
``alert_mid_ids`` seed 3 was not traced, so its failure is not shown to have
the same cause.

Over the list without the ``admit_*`` runs, the AR check of section 2.1
failed on the RTL before the split list only in ``rand_ids`` seed 1 and in
``read_bound_urgent`` seed 2 (251 cycles with 15 bursts in use), a known
issue for its bound. Both have urgent reads by AxQOS on the refusing port.
The refusal of ``rand_ids`` seed 1 was traced. The read accepted before the
refused AR found 15 bursts in use and its ID already a normal ID, so it
fitted both limits.

The urgent load term was shown to fire once, in a copy of the testbench
that subtracts it instead of adding it. ``rand_ids`` seed 1 then reported
33 urgent reads over their bound instead of 2. ``urgent_bound`` keeps its
own check of the 128-cycle figure outside a refresh, and none of its reads
has more than three lines in ``L_U``.

The count of queued writes in ``L_U`` was shown to matter on the RTL before
the row guards, in a copy of the testbench that leaves it out of the bound:
``admit_rand`` seed 8 then failed one urgent read, 356 cycles against 354,
and it passed with the count as first written, which took every write of
the waited lines not yet issued at the urgent entry. The count of the
current model takes only the writes issued while the urgent read is open,
and its effect was not shown again.

16. Coverage
============

``make coverage`` builds the top-level testbench with Verilator line
coverage (``--coverage-line``), runs every line of
``dv/tests/cases/top.list`` with one coverage data file per test, and merges
the files with ``verilator_coverage``. Only files under ``rtl/`` are counted.
The script ``dv/coverage.py`` prints the lines and branches hit per file and
in total, and fails when either total is below 90%, when a cover point of
the plan is missed, or when a test left no data file or no verdict file. A
cover point hit only in tests whose verdict file (section 7) does not hold
PASS is marked as hit in failing tests only. The unit testbenches are not
part of the figure.

16.1 Lines and branches
-----------------------

A line is a source line that carries at least one coverage point of
Verilator (a statement block, a case item or an ``else if`` arm), and it is
hit when any of its points is. A branch is one arm of an ``if`` statement or
of a conditional operator. Verilator 5.052 reports both arms of such a
choice at the line of its condition (``if`` and ``else``, ``cond_then`` and
``cond_else`` in the BRDA records of ``--write-info``), including an
``if`` without ``else``, whose second arm is the fall-through. An ``if``
whose ``else`` holds another ``if`` is reported as a line point, and so is
a case item, so neither counts as a branch. Block points that share a line
with a branch are counted as lines only.

Every exclusion is listed with its reason in
``dv/tests/cases/coverage_exclusions.tsv``. An entry names a file and a
pattern of the source line, and removes every point of the lines that
match. An entry that no longer matches is printed.

16.2 Cover points
-----------------

Each cover point of section 6 and each corner case of the requirements is
listed in ``dv/tests/cases/cover_points.tsv`` with the tests whose logs can
show it and a pattern of a ``COVER``, ``RESULT`` or ``MEASURE`` line. A point
is hit when the pattern matches a line of one of those logs. A point that is
only hit in the log of a failing test is reported as such. The urgent CAS
event is printed by ``urgent_bound`` as well as by the random tests. The
tCCD_L points need the closest CAS pair in one bank group to equal tCCD_L at
DDR4-3200, and only the 1600 value in force at DDR4-1600, because the
controller placed same-group CAS commands 8 nCK apart there (tCCD_L 5). The
points of sections 9.3, 14.3 and 15.2 count as reached when one of their
tests ends with its result line, because those tests check their cases
themselves. Their counts are not read.

16.3 Results
------------

The figures below come from the coverage build of the test list in one whole
``.ci/run`` on the landed design, over all 99 tests of the list (the known
failing tests included). Every cover point of the list was hit, and one
point is excluded with its reason in the exclusion file.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - Lines of ``rtl/``
     - 90%
     - 96.2% (3349 of 3483)
   * - Branches of ``rtl/``
     - 90%
     - 96.5% (1355 of 1404)
   * - Cover points hit
     - All
     - All 69 of the list

17. Mutants
===========

17.1 Method
-----------

``mutants/table.tsv`` holds 30 one-line faults of the RTL, each with its old
text, its new text and the test that must catch it. Rows after them are not
drawn. Each is a deliberate test bug placed by hand on a chosen line, to
show that a named check of the testbench fires on it. Such a row has an id
starting with D and the kind ``directed``, and it runs and counts like a
drawn row. ``make mutants``
(``mutants/run.sh``) applies every row to a copy of ``rtl/``, ``dv/`` and
``formal/``, builds the copy and runs the named test on it, ``MUTANT_JOBS``
rows at a time. A moved line is found by its text, nearest to its recorded
number. ``mutants/check.py`` applies every row to a scratch copy with
``mutants/apply.py`` and fails when the old text of a row is not on its
recorded line. The verdict of each row is one of the following.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Condition
   * - KILLED
     - The test prints its FAIL line, ends without a result (assertion,
       device model error, crash, watchdog or time-out), or prints its PASS
       line after a simulator error
   * - SURVIVED
     - The test passes by the rule of section 7
   * - NORESULT
     - Neither, or the build of the copy was stopped by a signal (for
       example out of memory) twice, which fails the run
   * - GONE, NOBUILD
     - The line is no longer in the file, or the copy does not build

A run passes when every row is killed, not applicable, proved equivalent in
the same run, or waived in ``mutants/waivers.tsv`` (two at most), and when
every top-level test named in the table passes on the unmutated design. That
reference run is made by the mutant run itself, so a test that fails for
another reason never counts as a kill.

A mutant build starts from the objects of the unmutated coverage build
(``BASE_OBJ``, see section 7). A one-line fault changes one to four of the
86 generated C++ files, so only those are compiled. A fault that adds or
removes a signal of the model changes its root header, and every file is
then compiled again (M21 does this). Such a build took up to 1,107 s and
about 9 GB with three compile jobs, so a directed row keeps every register
of the design live.

Each mutant build holds a lock file of the output folder shared. A build
stopped by a signal is made once more with the lock held exclusively, so
that no other row builds beside it, and with two compile jobs instead of
three, and the log of the stopped build is kept as ``stopped.log``. Only a
second stop gives NORESULT. Top-level tests run with
``+STOP_AT_ERROR``, so a killed mutant ends at its first failed check. A
mutant that hangs is stopped by the testbench watchdog (20,000 cycles
without progress) or by the cycle limit of its test.

The survivors listed as equivalent are proved again in every run by
``mutants/equiv/run.sh`` with eqy, on the current RTL. The sources of the
proof are the module of the mutated line and its submodules, with the RAM
wrapper as a black box on both sides.

17.2 Results
------------

``make mutants`` ran in full as the mutant step of one whole ``.ci/run`` on
commit c95cde6 on two cores, after the test list and from its coverage
build (``MUTANT_BASE``), in 2,939 s. Every one of the 41 rows applied, 37
were killed, M19 and M28 survived and were proved equivalent again in the
same run, and M14 and M21 survived as the two waived rows. The mutant step of the
CI run on commit 7dcb4ea gave the same verdict for every row in 1,429 s.
Rows other than
D10 give the figures of earlier runs where the table below says so. The table below gives each row's result.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Result
     - Build and test wall time
   * - M01
     - Killed
     - build 2151 s, test 19 s
   * - M02
     - Killed
     - build 222 s, test 20 s
   * - M03
     - Killed
     - build 227 s, test 46 s
   * - M04
     - Killed
     - build 218 s, test 31 s
   * - M05
     - Killed
     - build 230 s, test 21 s
   * - M06
     - Killed
     - build 102 s, test 24 s
   * - M07
     - Killed
     - build 80 s, test 19 s
   * - M08
     - Killed
     - build 219 s, test 11 s
   * - M09
     - Killed
     - build 204 s, test 19 s
   * - M10
     - Killed
     - unit testbench 105 s
   * - M11
     - Killed
     - unit testbench 160 s
   * - M12
     - Killed
     - unit testbench 135 s
   * - M13
     - Killed
     - build 110 s, test 61 s
   * - M14
     - Survived, waived
     - build 200 s, test 250 s
   * - M15
     - Killed
     - build 156 s, test 390 s
   * - M16
     - Killed
     - build 165 s, test 202 s
   * - M17
     - Killed
     - build 33 s, test 0 s
   * - M18
     - Killed
     - build 34 s, test 2 s
   * - M19
     - Survived, proved equivalent
     - build 248 s, test 176 s
   * - M20
     - Killed
     - build 134 s, test 2 s
   * - M21
     - Survived, waived
     - build 975 s, test 55 s
   * - M22
     - Killed
     - build 39 s, test 3 s
   * - M23
     - Killed
     - build 139 s, test 59 s
   * - M24
     - Killed
     - build 38 s, test 75 s
   * - M25
     - Killed
     - build 98 s, test 38 s
   * - M26
     - Killed
     - build 88 s, test 17 s
   * - M27
     - Killed
     - build 38 s, test 2 s
   * - M28
     - Survived, proved equivalent
     - build 37 s, test 7 s
   * - M29
     - Killed
     - build 34 s, test 6 s
   * - M30
     - Killed
     - build 38 s, test 6 s

M01 took the longest build because it was the first to need the root file of
the model rebuilt, before the object cache held it.

The rows of ``opd_maint``, ``opd_maint_rank`` and ``opd_refresh`` (M23,
M24, D01 to D03 and D06 to D11) were run on the RTL that carries the refresh
debt through self-refresh, with the steps of ``mutants/run_one.sh`` and from
the objects of a coverage build of the unmutated design (``BASE_OBJ``). The
copies were built one after another, and their tests ran afterwards, three
at a time. Every named test that is in the test list passed on the
unmutated build. M23 was killed by the device model in ``refresh`` seed 1
(nine refreshes postponed), and M24 by the check of ``zq`` seed 1 for two
ZQCS under traffic. D04 was run alone on the design of the queue changes,
and D05 was run by ``mutants/run.sh`` on a copy whose table held D05 and M29
alone, with ``MUTANT_BASE`` and ``MUTANT_REFERENCE`` naming a coverage build
of the design with the register checks. The results of the directed rows and
the checks that stopped the tests are listed below.

An earlier D01 loaded no extras at SRX (``extra_q <= '0`` in place of
``extra_at_exit``). That made ``extra_q`` a constant, which Verilator
removes, so the root header changed and every file was compiled again. Its
build took up to 1,107 s, and in one CI run its compiler was stopped for
lack of memory. D01 now drops the extras that are still owed once the first
of them is granted, which keeps the register and builds in about 30 s. It
names ``lost_sre_mixed_4x`` seed 2, in which the device executed the lost
SRE and is owed four extras. Under ``lost_sre_odd_2x`` seed 1, its earlier
test, the mutant is also killed, but only by the test's own check that an
SRE owing extras was reached, because the device there ignored the SRE and
owes no extras. D01 was run under both tests on the RTL before the debt was
carried through self-refresh, and under ``lost_sre_mixed_4x`` seed 2 alone
on the current RTL.

D02 named ``ref_replay_sre_2x`` seed 1 at first. Once SRE waited for a debt
that is no longer negative after a lost SRE, that seed no longer reached an
SRE after a replayed REF, and ``make ci`` found D02 surviving it. The row
now names ``alert_ref_sre_2x`` seed 1, the test built for an SRE after a
lost REF that the device executed.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Result
     - Build and test wall time
     - Check that fired
   * - D01
     - The extras still owed after SRX are dropped at the first extra REF
     - Killed
     - build 65 s, test 5 s
     - The device model in ``lost_sre_mixed_4x`` 2: three extra REF still
       owed one refresh interval after SRX
   * - D02
     - A lost REF does not put the count in doubt
     - Killed
     - build 44 s, test 15 s
     - ``alert_ref_sre_2x`` 1: no SRE followed a replayed REF with a device
       count that owes extras
   * - D03
     - One extra REF instead of two after SRX in 2x mode
     - Killed
     - build 33 s, test 64 s
     - The device model in ``lost_sre_odd_2x`` 1: one extra REF still owed
       one refresh interval after SRX. Under ``sr_reenter_2x`` 1, its
       earlier test, the mutant survives, because an SRE comes at a whole
       count and no extras follow its SRX
   * - D04
     - The older queued reads of a line do not inherit the class of an
       urgent read at its probe
     - Killed
     - build 522 s, test 1 s
     - The per-read urgent bound of the reference model in ``urgent_promote``
   * - D05
     - The reset value of the REF register word sets a reserved bit
     - Killed
     - build 49 s, test 0 s
     - The reserved-bit check of the register words (``a_reserved_zero`` in
       ``opd_regs_cfg``), right after reset
   * - D06
     - The refresh overrun of one rank does not reach the fatal stop unless
       every rank overruns (``&`` in place of ``|``)
     - Killed
     - build 65 s, test 47 s
     - ``alert_ref_storm_1x`` 1: no fatal stop after the refresh overrun
   * - D07
     - The REF count is restarted by an MRS to every register but MR3
     - Killed
     - build 96 s, test 4 s
     - The device model in ``mrs_mr3_refresh_2x`` 1: two extra REF still
       owed one refresh interval after SRX
   * - D08
     - The spare count stops the controller past 2L in place of 2L - 1
     - Killed
     - build 32 s, test 5 s
     - ``alert_ref_pull_worst_1x`` 4: the 16th uncertain REF of rank 1
       without a fatal stop
   * - D09
     - An SRE grant clears a negative debt
     - Killed
     - build 862 s, test 16 s
     - The device model in ``maint_race_sr`` 1: nine refreshes pulled in,
       limit 8
   * - D10
     - A lost SRE adds none of its lag to the spare count
     - Killed
     - build 54 s, test 20 s
     - ``lost_sre_credit_4x`` 3: rank 0 device 29 REF pulled in, the
       controller debt may reach -28
   * - D11
     - The spare count is cleared when a self-refresh settles
     - Killed
     - build 41 s, test 19 s
     - The device model in ``lost_sre_odd_2x`` 1: 17 refreshes pulled in,
       limit 16

D08 to D11 cover the spare count and the debt of a rank across
self-refresh. The earlier D08 removed the forced self-refresh, which is no
longer in the design, and the row now raises the spare count limit of the
fatal stop from 2L - 1 to 2L (``spare_max_q``). It names
``alert_ref_pull_worst_1x`` seed 4, in which rank 1 reaches 16 uncertain
REF with self-refresh off. The unmutated controller stops at that REF, and
under the fault the test finds it sent without the stop.

D09 clears a negative debt in the cycle of the SRE grant, as the controller
did while a device was taken to forget pulled-in refreshes. The pull-in sum
follows the debt, so no assertion of ``opd_refresh`` sees the change, and
the device model, which keeps its credit through self-refresh, finds a
pull-in past the limit. Its conditional adds coverage points and a
temporary to the model, so its build compiles every file again.

D10 keeps the lag count of lost SREs from ever adding to the spare count
(``<=`` to ``>`` in its saturation), so a device that executed the SRE may be
one REF further ahead than the spare count allows for. It survived
``lost_sre_credit_2x`` seed 1 in the previous CI run, whose three lost SREs
moved the device grid by about 700 nCK of a 6,240 nCK interval. It names
``lost_sre_credit_4x`` seed 3, whose 16 executed lost SREs move the grid by
3,720 nCK of a 3,120 nCK interval, and which fails on a copy with the fault
in its keep check, with the device 29 REF ahead. ``lost_sre_credit_2x``
seed 3 (30 lost SREs, 6,888 nCK) fails on that copy as well. It also survived ``lost_sre_2x``, ``lost_sre_4x`` and ``lost_sre_odd_4x``
seed 1, ``lost_sre_mixed_2x`` and ``lost_sre_mixed_4x`` seed 2,
``lost_sre_worst_2x`` and ``lost_sre_worst_4x`` seed 1,
``lost_sre_both_2x`` seeds 1 and 2 and ``maint_race_alert`` seed 2. The
fault shows only when a tick falls inside the window of a lost SRE that the
device executed and the rank later pulls in to the limit.

D11 clears the spare count when a self-refresh settles. After the SRX the
rank pulls in as if no REF were uncertain, while the device may still be
ahead by every uncertain REF counted before. It survived ``alert_ref_sre_2x`` and
``alert_ref_sre_4x`` seed 1, ``lost_sre_mixed_4x`` seed 2,
``mrs_mr3_refresh_2x`` seed 1 and ``sr_pull_credit`` seed 3, and it is
killed by ``lost_sre_odd_2x`` seed 1.

D06 and D07 cover the refresh overrun and the decode of an MRS to MR3. No
assertion of the RTL fired on either, so each was found by the testbench. In
the storm test only rank 0 overruns, so the AND over the ranks stays low.
The results of D02 and D07 were measured on the RTL in which an MRS to MR3
set the doubt flag, where D02 also kept that MRS from setting it and D07 set
the flag at an MRS to any other register. On the current RTL an MRS to MR3
restarts the REF count of its rank instead (Microarchitecture, section 5.4),
so under D07 an MRS to MR3 leaves the count running and an MRS to any other
register restarts it. Both rows were killed on the current RTL in the CI
run of section 18.4.

The rebuild of a stopped build was checked on D06 and D07, run two at a
time with an empty object cache. The compiler of D06 was killed (SIGKILL)
in its first build. D06 was then built again with the lock held
exclusively and was killed by its test, with 60 s for both builds.

D04 stops an urgent read from lending its class to the older queued reads of
its line at its probe in ``opd_rd_queue``. The urgent read still waits for
the older normal read, so every line stays correct and only its latency
changes. The first urgent read behind a normal read took 1038 cycles from
entry against a bound of 156, and the test stopped there.

17.3 Equivalence proofs
-----------------------

The proofs below were run with ``mutants/equiv/run.sh`` on the RTL before
the alert-recovery and queue changes, twice each (alone and within the
mutant run). Both were run again on an earlier RTL (M28 with 171
partitions), and on commit 7dcb4ea, the current RTL, where they hold with
224 partitions (M19) and 172 partitions (M28).

.. list-table::
   :header-rows: 1

   * - Mutant
     - Change
     - Reason
     - Result
   * - M19
     - ``>=`` to ``>`` in the clamp of the write fetch slot
       (``opd_wr_path``)
     - At equality both arms give a zero slot
     - Proved, 223 partitions
   * - M28
     - ``>`` to ``>=`` in the clamp of the read hold (``opd_rd_path``)
     - At equality both arms give a zero hold
     - Proved, 164 partitions

17.4 Port assertions
--------------------

A port keeps its write line in a head register and its read line in an offer
register (Oropendola-DMC Microarchitecture, sections 3.1 and 3.6). Each
assertion that guards the two registers was shown to fire on a copy of the
RTL with one planted fault, built with the port unit testbench described
here. The copies were made outside the repository and are not rows of
``mutants/table.tsv``.

The unit testbench ``tb_axi_port`` (``dv/unit/axi_port``) places
``opd_axi_port`` as port 0 in front of ``opd_port_arb``, whose other three
ports offer nothing. A random AXI master sends INCR and WRAP bursts of six
IDs over 256 lines. INCR bursts may be narrow or unaligned, 3% of the bursts
fall outside the configured capacity (DECERR), and write strobes are full,
partial or empty. W beats are driven independently of AW. A memory model
returns every read line granted by the arbiter on ``rret``, in random order
and at least 8 cycles after its grant, with its tag on ``rret_next`` one
cycle ahead. The free counts of both queues change in spells of 64 cycles
and ``wdb_stall`` is high in 5% of the cycles, so lines wait in both offer
registers. In spells of single read bursts with RREADY high the read split
goes idle, and the first line of a burst takes the early path
(Oropendola-DMC Microarchitecture, section 3.1). ``make unit`` runs it in
four settings with seeds 1 to 3 (12 runs of 50,000 cycles, about 35 s).
Besides every assertion of the design, the testbench makes the checks
listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Condition
   * - R beats
     - Response, data of every byte lane the beat covers and RLAST, in AR
       order per ID. The data is a function of the byte address
   * - B responses
     - OKAY, or DECERR for a burst out of range, in AW order per ID
   * - Write lines
     - At least one strobe, and every strobed byte equal to the byte the
       master wrote at its address
   * - Written bytes
     - At the end, as many strobed bytes in the write lines as in the
       bursts in range
   * - ROB slots
     - No slot offered again while its line is outstanding
   * - Progress
     - An AXI transfer at least every 5,000 cycles

``dv/unit/axi_port/run.sh [build folder]`` builds the testbench with
Verilator (``--binary --timing --assert``) and runs three seeds of each
setting below, with 50,000 cycles of traffic (``CYCLES``). ``RTL_DIR`` names
another copy of ``rtl/`` to build instead. The plusarg ``+noassert`` turns the
assertions of the design off, so that the checks of the testbench are seen on
their own. Outside the spells of single bursts, a rate is the chance per cycle
of a new burst while fewer than two wait to be sent.

.. list-table::
   :header-rows: 1

   * - Setting
     - Urgent reads (AxQOS above 11)
     - AR rate
     - AW rate
     - ``QOS.interleave_off``
   * - 1
     - 20%
     - 30%
     - 20%
     - 0
   * - 2
     - 60%
     - 30%
     - 20%
     - 0
   * - 3
     - 20%
     - 50%
     - 0
     - 0
   * - 4
     - 60%
     - 30%
     - 20%
     - 1

All 12 runs pass on the current RTL. Setting 1 seed 1 completed 5,412 reads
and 3,840 writes. It loaded 371 first lines from the AR channel, 160 of them
on an ID with bursts open, and 33 of those urgent by their ID alone. A read
line waited in the offer register for 5,866 cycles and a write line in the
head for 12,414 cycles, 84 waiting read lines were raised to urgent, and
1,144 write lines were dropped from the head.

Each broken copy below changes one line, except the class fault, which
replaces the raise of a waiting line by one assignment. Every copy was built
as ``run.sh`` builds the testbench and run with its 12 runs, each stopping at
its first failed assertion. The arbiter copy ran on past the failures of the
arbiter's own assertion. The message is Verilator's ``Assertion failed in``
with the path of the assertion, and the cycle is that of the testbench,
counted from the first rising edge after reset.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Broken change
     - Runs that fired
     - First failure, setting 1 seed 1
   * - ``a_head_offer`` (``opd_axi_wr_split``)
     - A line loaded straight into the head is offered even when it is to be
       dropped (``wdb_push`` without ``!wdb_in.drop``)
     - 9 of 12, none in setting 3, which has no writes
     - Cycle 152, ``u_port.u_wr_split.a_head_offer``
   * - ``a_head_first``
     - The head loads only when its line leaves (``head_load = wdb_pop``), so
       lines pile up behind an empty head
     - 9 of 12
     - Cycle 24, ``u_port.u_wr_split.a_head_first``
   * - ``a_line_stable``
     - The head data loads whenever a line arrives, also while its line waits
       for the arbiter
     - 9 of 12
     - Cycle 27, ``u_port.u_wr_split.a_line_stable``
   * - ``a_grant_offered`` (``opd_axi_rd_split``)
     - The normal read request of the arbiter is not masked by the line
       valid (``opd_port_arb``)
     - 12 of 12
     - Cycle 241, ``u_port.u_rd_split.a_grant_offered``. ``a_rd_gnt_valid``
       of the arbiter fired first, at cycle 66
   * - ``a_early_fresh``
     - The early line takes the free ID entry even when its AR ID is open
     - 12 of 12
     - Cycle 101, ``u_port.u_rd_split.a_early_fresh``
   * - ``a_early_class``
     - The early line takes the class of its AxQOS only, not that of its
       open ID (``early_line.urgent = ar_urgent``)
     - 12 of 12
     - Cycle 533, ``u_port.u_rd_split.a_early_class``
   * - ``a_early_alone``
     - The idle condition of the split leaves out the input register
     - 12 of 12
     - Cycle 298, ``u_port.u_rd_split.a_early_alone``
   * - ``a_held_line``
     - The offer register loads while its line waits
       (``line_load = !early_q``)
     - 12 of 12
     - Cycle 25, ``u_port.u_rd_split.a_held_line``
   * - ``a_held_line``
     - A waiting line takes its raise condition as its class every cycle, so
       an urgent line can fall back to normal
     - 8 of 12
     - Cycle 27,906, ``u_port.u_rd_split.a_held_line``

The class fault of ``a_held_line`` needs a waiting urgent line whose ID is no
longer urgent and with no urgent line behind it. Such a line waits in 16
cycles of setting 1 seed 1, and the copy failed there only after 27,906
cycles.

The same copies were run again with ``+noassert``. The checks of the
testbench then stopped the drop fault (a write line without strobes at
cycle 152), the head data fault (a B with no write open at cycle 70), the
head that never fills and the overwritten read line (no progress), and the
idle fault of the split (a ROB slot sent twice at cycle 299). The faults of
``a_grant_offered``, ``a_early_fresh`` and ``a_early_class`` and the class
fault passed every run. A grant to an empty offer register changes nothing in
the port, and the ID entry and class of a line matter only to the read queue,
which the testbench leaves out. Copies of the testbench
with a wrong expectation failed their own checks. Read data of the next line
failed the R data check at cycle 88, OKAY expected for every B failed at the
first DECERR (cycle 585), and the read pattern expected in the write lines
failed at cycle 65.

``a_held_line`` leaves out the cycle after an early load, because
``held_q`` requires ``!early_q``. A copy that drops an early line which is
not granted in that cycle (``rd_line_ready_i || early_q`` in the hold
branch) passed the assertion in all 12 runs. Only the progress check stopped
them, at the end of the traffic in settings 1, 2 and 4 and after 5,617 to
7,705 cycles in setting 3. With ``held_q`` set by ``line_valid_q &&
!rd_line_ready_i`` alone, the same copy fails ``a_held_line`` in all 12 runs
(cycle 24 in setting 1 seed 1), and the RTL with only that change to the
assertion passes all 12. The RTL now sets ``held_q`` that way. The
register is checking logic only, outside synthesis, so the netlist of the
read split is unchanged.

18. CI run time
===============

18.1 Schedule
-------------

``make ci`` builds the top-level testbench once, with line coverage, and
takes the test results, the coverage report and the reference verdicts of
the mutant run from its tests. Lint, elab, formal and the unit testbenches
run one after another in the background from the start, and their output is
printed at the end. The foreground steps are listed below in order, with the
line that each prints for its wall time.

.. list-table::
   :header-rows: 1

   * - Step
     - Parallel jobs
     - Printed line
   * - Coverage build and test list (``dv/run_tests.sh``)
     - ``JOBS`` (``nproc``) compile jobs, then ``JOBS`` tests, longest first
     - ``build: N s``, ``ci: test build and list took N s``
   * - Coverage report (``dv/coverage.py``)
     - One
     - ``ci: coverage report took N s``
   * - Mutants (``make mutants`` with ``MUTANT_BASE`` and
       ``MUTANT_REFERENCE``)
     - ``MUTANT_JOBS`` rows, the smaller of ``nproc`` and 3
     - ``ci: mutants took N s``
   * - Lint, elab, formal, unit testbenches, in the background
     - One target at a time
     - ``ci: <target> took N s``

The mutants follow the test list, so the verdicts of the tests that the
mutant table names are read from the verdict files of the list (section 7)
instead of being run a second time. A named test that is missing from the list, or did not pass
there, fails the mutant run. Without ``MUTANT_REFERENCE`` the mutant run makes
its own reference run as before.

18.2 Compiler levels and profile
--------------------------------

The generated C++ of the testbench is compiled at ``-O2`` (``TB_OPT``). Each
test task carries Verilator's ``no_inline_task`` mark, so it becomes a
function of its own instead of part of one coroutine that held every test
sequence. The generated files are then at most 1.5 MB each, about 71 MB in
all, and the build of the design and testbench took 311 s on four jobs with
a largest compiler process of 0.6 GB. Before, the test sequences formed one
coroutine of about 567,000 lines, and the build took 2,049 s on two cores
with a compiler process of about 10 GB. A generated file above 8 MB would
still stay at ``-O0``, because GCC at a higher level would take far longer on
it than the tests gain. Such a file reads the plain header instead of the
precompiled one, because GCC rejects a precompiled header made at another
level.

A mutant build compiles the files that differ from the base at ``-O0``. A
fault that adds or removes a signal or a temporary of the model changes the
root header, which every file includes, so every file is compiled again,
and the build then compiles all of them and the precompiled header at
``-O0``. A survey that verilated every row of the table found this for M01,
M02, M21 and the earlier D01 (and M11, which runs on the unit testbench).
The directed rows D01 to D03, D06 and D07 of the current table each change
one generated file of the root class and no header.

A profile of ``rand_4port`` seed 4 at ``-O2`` (``perf``, 7,700 samples) put
84% of the time in the evaluation of the design, 3% in the reference model,
2% in the bus models, 1% in the DRAM and PHY models and 1% in the coverage
runtime. At ``-O0`` a quarter of the time went to Verilator's small inline
helpers (array index, sign extension, multiply), which ``-O2`` inlines. The
one testbench cost that grew faster than the test length was the lending
scan of the reference model, which walked every request of the port from the
last 100,000 cycles for each read. It took 33% of a ``seq_bw`` run at 20
refresh intervals after 45 s. The scan is now skipped when neither the read
nor any held request of its port is urgent, because it then changes nothing.
``seq_bw`` seed 1 keeps its result at 20 refresh intervals (96.9%, 14 REF),
and the whole list passed on the new build (section 18.3).

The urgent load term was profiled in the same way on the coverage build of
``make ci``, with
``perf`` call graphs on ``urgent_promote`` seed 1 (5,617 samples) and flat
profiles of ``urgent_bound`` seed 1 and ``seq_bw`` seed 1. The results are
given in the table below. The search of reads lent the class by a line
(``lend_time``) stays below 1%, so it was left as it is. The cost lies in
the walk over every request kept for the four ports at each urgent
completion (``urgent_lines_ahead``) and in the lending scan of each new read
(``note_lend``), together with the reference counting of the requests that
they copy.

.. list-table::
   :header-rows: 1

   * - Test
     - ``lend_time``
     - ``urgent_lines_ahead``
     - ``note_lend``
   * - ``urgent_promote`` seed 1, with callees
     - 0.6%
     - 33.9%
     - 8.0%
   * - ``urgent_bound`` seed 1, own time
     - 0.1%
     - 27.7%
     - 10.5%
   * - ``seq_bw`` seed 1, own time
     - not sampled
     - not sampled
     - not sampled

18.3 Measured parts
-------------------

The parts below were measured on two cores of the 8-core development machine
(``taskset -c 0,1``), from a clean clone with an empty ``HOME`` and an empty
object cache. The other six cores ran other builds and layouts at a load
average of 15 to 32, and the machine was short of memory at times, so the
figures are upper bounds for an idle 2-core machine. Lint, elab and formal
were timed on the other six cores, and only their CPU time is given.

.. list-table::
   :header-rows: 1

   * - Part
     - Wall, 2 cores
     - CPU
   * - Coverage build before the change (``-O0``, no ``ccache``)
     - 434 s
     - Not recorded
   * - Coverage build at ``-O2``, test sequences at ``-O0``, peak 5.7 GB
     - 593 s
     - 1,107 s
   * - ``alert_1600`` seed 102, ``-O0`` and ``-O2``
     - 33 s and 5 s
     - 28.4 s and 4.5 s
   * - ``seq_bw`` seed 1 at 5 refresh intervals, ``-O0`` and ``-O2``
     - 192 s and 35 s
     - 153 s and 34 s
   * - ``seq_bw`` seed 1 at 20 refresh intervals, ``-O2``, before and after
       the lending scan is skipped
     - Stopped past 400 s
     - Over 400 s and 34.7 s
   * - ``seq_bw`` seed 2 (two ranks) at 5 refresh intervals, ``-O2``, before
       and after
     - 39 s and 10 s
     - 38.8 s and 10.0 s
   * - ``rand_4port`` seed 4 at ``-O2``
     - Other cores
     - 7.6 s
   * - Mutant build and test from the base objects, 3 files (M03)
     - 44 s
     - 50 s
   * - Mutant build with a changed root header (M01), partly beside two tests
     - 689 s
     - 601 s
   * - ``mutants/run.sh`` with M03 and M22 only, from a base build, with
       ``MUTANT_REFERENCE``
     - 50 s
     - 91 s
   * - Test list at ``-O2``, 110 tests, ``JOBS=2``, all passed
     - 393 s
     - 751 s
   * - ``dv/coverage.py`` on the list (lines 96.2%, branches 96.3%, 69 cover
       points hit)
     - 9 s
     - 9 s
   * - ``apt-get update`` of ``.ci/run``
     - 9 s
     - 1 s
   * - ``make lint``
     - Other cores
     - 40 s
   * - ``make elab``
     - Other cores
     - 129 s
   * - ``make formal``
     - Other cores
     - 329 s
   * - ``make unit`` (16 and 34 checks passed)
     - 621 s
     - 651 s

18.4 Whole run on two cores
---------------------------

The latest whole ``.ci/run`` ran on commit c95cde6 on two cores
(``taskset -c 0,1``), from a clean clone with an empty ``HOME``, while
``make netlist`` ran on other cores. It exited 0 after 4,916 s (81.9
minutes). Lint took 19 s, elab 69 s, formal 215 s and the unit testbenches
357 s beside the test build and list, which took 1,968 s (203 passed and the
3 known failures). Coverage was 98.2% of lines and 97.2% of branches over
206 tests, and the mutant step took 2,939 s. The run before it, on commit
0cf2e54, failed its mutant step because D10 survived (section 17.2).

An earlier whole ``.ci/run`` was timed on two cores (``taskset -c 0,1``) of the
development machine, from a clean clone with an empty ``HOME``, while a
full synthesis, unit layouts and netlist checks ran on the other six cores.
It took 73.7 minutes of wall time. The run was made on the design with a
just-in-time urgent preemption and a narrower queue select, which were taken
out afterwards (Microarchitecture, section 8.2), so the current design has
three tests fewer. The parts are listed in the table below, as printed by
``make ci``.

.. list-table::
   :header-rows: 1

   * - Part
     - Wall, 2 cores
   * - Package install and the coverage build
     - 779 s of build after the install
   * - Test list, 115 tests, all passed
     - 822 s
   * - Coverage report (lines 96.3%, branches 96.2%)
     - 6 s
   * - Mutants, 33 rows
     - 2,808 s
   * - Lint, elab, formal and unit testbenches, in the background
     - 44 s, 145 s, 308 s and 960 s

The run failed on one mutant row. M16 had survived because three new lines
of the scheduler moved its line, and ``mutants/apply.py`` then mutated the
nearest line of the same text, which is another branch. M09 was reported as
not applicable, because the read queue had been reformatted. After the
table was pointed at both lines again, M09 and M16 were run alone from the
objects of that build and were killed. The whole run was not repeated after
the table fix. The rows M01, M21 and the earlier D01, which change the root
header, took 1,047 s, 865 s and 772 s to build, and they set the length of
the mutant step.

On eight cores the whole run has not been timed on an idle machine. From the
CPU time of the parts in section 18.3 it is estimated at about 39 minutes.
One run of ``.ci/run`` on eight cores, from a clean clone with an empty HOME,
took 3,757 s beside a full synthesis, a unit layout and other test builds.
The table below gives its parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Wall, 8 cores, loaded
   * - Coverage build and test list, 110 tests, all passed
     - 1,603 s
   * - Coverage report (lines 95.4%, branches 96.0%)
     - 14 s
   * - Mutants, 34 rows
     - 2,134 s
   * - Lint, elab, formal and unit testbenches, in the background
     - 105 s, 480 s, 373 s and 1,658 s

That run failed on the cover point of a full write followed by a partial one
in ``same_line_race``, which its seeds 1 and 2 no longer reached, and on D02,
which survived ``ref_replay_sre_2x`` seed 1. Seed 4 of ``same_line_race`` was
added for the cover point, and D02 now names ``alert_ref_sre_2x`` seed 1,
which kills it. Both were rerun alone, and the whole run was not repeated.

19. Urgent preemption tests
===========================

19.1 Checker
------------

The preemption tests check the rule under which a write drain goes on while
an urgent read waits for its row. The checker works on the DFI command log
after the traffic and takes each urgent one-line read that reached the
DRAM. A bundle is the pick cycle of a command, two cycles before the DFI
cycle that carries it. The RD of the read is the first RD of its line after
the AR handshake, and R is its bundle. The ACT of the read is the last ACT
of its row before R that lies after its entry into the port tables, and its
PRE is the command that closed the bank between the entry and that ACT.
The first pick P cannot be seen on the DFI. It is taken as the entry + 3
(the AR handshake + 4), or the bundle of the read's first own command when
that is earlier. Under load the ACT of a read whose bank was ready often
comes in that bundle and not earlier, so the first pick is not earlier
either. A later P only widens the tolerance of a write in the bundle of P.

The write-to-read distance D of a write W and a read U is given in the table
below, in bundles from W to U, at DDR4-3200 with the register reset values.

.. list-table::
   :header-rows: 1

   * - W and U
     - Formula
     - D
   * - Same rank and bank group
     - ``ceil((AL + CWL + PL + 4 + tWTR_L + wr_phase - rd_phase) / 4)``
     - 10
   * - Same rank, other bank group
     - The same with ``tWTR_S``
     - 8
   * - Other rank
     - ``ceil((TURN.wtr_rank + wr_phase - rd_phase) / 4)``
     - 2

A write counts as aged when its DFI bundle is at least ``AGE.write``
cycles after its AW or last W, whichever is later. That is the earliest cycle
in which its line can have entered the write queue, so the age is never
underestimated. Aged writes are exempt from the checks of writes and are
counted. The checks are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - Write sets the RD
     - A normal WR or WRA to U's rank in a bundle t with P < t < R has
       t + D = R, R is later than the bundle that the device rules allow
       with the writes of the rank from P + 1 to R - 1 left out, and the RD
       phase was free in one of the bundles between. The allowed bundle
       comes from the device timing model, replayed over the 400 cycles
       before the RD
   * - Write to U's bank
     - A normal WR or WRA to U's bank lies in a bundle t with P < t < R
   * - Normal ACT
     - With no other urgent read outstanding from P to R, an ACT to U's
       rank that opens no waiting urgent read's row lies after U's PRE, or
       in the 5 bundles before U's ACT, and after P
   * - Drain goes on
     - U waits alone 6 bundles or more from P to its PRE, no write CAS is on
       the DFI in that wait, and a write to an open row of another bank was
       answered with B before the wait and issued after it. Reads within 64
       cycles of a REF of the rank, or with a maintenance command in their
       interval, are left out. Another urgent read whose row is open
       preempts the drain, so a read that waits beside one is left out

The PRE and ACT of U are also timed against the device rules, from P and
from the last maintenance command of the rank. Their lag is printed, not
failed, because the rule asks for the earliest bundle that the controller's
timing checker allows, which can be a cycle or two after the device rules,
and the unchanged design already shows lags of up to 2 bundles.

The rule names three tolerances of the implementation. Two are counted in
lines of their own rather than failed: a write that sets the RD of one of
two urgent reads of a bank group that wait at once, and a drain that stops
while U waits for its ACT. A write in the bundle of P stays in the replay
that gives the allowed bundle, so it is neither failed nor counted. The counts are printed as ``MEASURE`` lines, together with the
number of urgent reads in each case (row hit, closed bank, other row open,
inside a refresh) and the largest distance between R and the bundle the
other rules allow.

19.2 Tests
----------

Every test runs at DDR4-3200 in one rank, with port 3 urgent by port and
AxQOS above 11 urgent on the other ports. Writes of ports 0 to 2 carry AxQOS
0. The tests are listed in the table below, and each fails on any check of
section 19.1 besides the common checks of section 5.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Further pass criterion
   * - ``urgent_preempt_row``
     - Open policy, refresh off. 32 rounds, one per bank. The drain writes
       row X of the bank and random rows of the other banks, half of them
       to one home row per bank. After 1 to 6 writes of row X are on the
       DFI, and 0 to 3 cycles more, an urgent read of row Y of that bank
       arrives while the drain goes on
     - 
   * - ``urgent_preempt_group``
     - As ``urgent_preempt_row``, with two banks of one bank group written
       at rows X1 and X2, and urgent reads of rows Y1 and Y2 of those banks
       0 to 3 cycles apart, on port 3 and on port 2 with AxQOS 15
     - 
   * - ``urgent_preempt_aged``
     - Closed policy, refresh off, ``AGE.write`` 256. The load of
       ``urgent_bound`` (64 writes of random lines open on each of ports 0
       to 2, four urgent reads of random lines open on port 3) for 8,000
       cycles
     - At least one aged write picked while an urgent read waited
   * - ``urgent_preempt_refresh``
     - Open policy, tREFI 3,120 nCK (a REF every 780 cycles). The same load
       for 8,000 cycles
     - At least one urgent read inside a refresh
   * - ``urgent_preempt_load``
     - tREFI 12,480 nCK. The same load for three refresh intervals, closed
       policy (seed 1) and open policy (seed 2, ``+OPEN_PAGE``)
     - 

In ``urgent_preempt_aged`` the model does not hold the urgent reads to the
urgent bound, which assumes the reset ``AGE`` values. The other tests keep
those values, so the model checks every urgent read against its bound of
specification section 6.4. The plusargs ``ROUNDS`` and ``CYCLES`` change the
length of a run.

19.3 Results
------------

The tests were run on this design, which has no preemption rule, in the
top-level list of ``make test`` on the current RTL, and on RTL with the
second form of the rule (Microarchitecture, section 4.4), which was built
into this testbench through ``RTL_LIST`` and is not in the design. The
results are listed in the table below. On this design a write picked in the
bundle after the urgent read's first own command still sets its RD, 2 to 4
cycles late in the errors printed. The rule forbids such writes, so the
three runs that fail on it are listed in
``dv/tests/cases/known_issues.list``. No urgent read of the three failing
runs exceeded its bound of specification section 6.4.

.. list-table::
   :header-rows: 1

   * - Test
     - This design
     - With the rule
   * - ``urgent_preempt_row``
     - Pass, 32 reads, RD never after the allowed bundle
     - Pass, 32 reads, RD never after the allowed bundle
   * - ``urgent_preempt_group``
     - Pass, RD at most 1 cycle after the allowed bundle
     - Pass, 11 writes counted under the bank group tolerance, RD at most
       4 cycles after the allowed bundle
   * - ``urgent_preempt_aged``
     - Pass on the RTL with the registered line offers, occupancy 27.2%.
       Before them it failed, 1 write set an urgent RD, and the urgent PRE
       came up to 11 cycles after the device rules allowed it
     - Pass, 3,925 aged writes picked while an urgent read waited. Urgent
       PRE up to 18 cycles after the device rules allowed it, occupancy
       28.9% against 26.7%
   * - ``urgent_preempt_refresh``
     - Fail, 32 writes set an urgent RD. Occupancy 17.9%, 33 urgent reads
       inside a refresh
     - Pass, 28 reads inside a refresh, 4 writes under the bank group
       tolerance
   * - ``urgent_preempt_load`` seeds 1 and 2
     - Fail, 49 and 29 writes set an urgent RD. Occupancy 19.4% and 18.2%
     - Pass, 2 and 8 writes under the bank group tolerance, occupancy 21.4%
       and 22.2%

In a first run with the rule, with P taken as the entry + 2, 1 to 54
writes per test were picked in the bundle after P and set the RD 1 to 2
cycles after the bundle the other rules allowed. In the cases shown, the
read's own ACT came in that bundle or the next. In the one traced, its bank
was ready a bundle earlier, so the read reached the scheduler no earlier
than the entry + 3. P was moved there, and these writes now fall under the
tolerance of a write in the bundle of P. If the first pick is the entry +
2, they break the rule. The PRE and ACT of an urgent read lag the device
rules by at most 2 cycles in every test except ``urgent_preempt_aged``.
