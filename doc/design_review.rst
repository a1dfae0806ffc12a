=====================
Design Review Record
=====================

1. Method
=========

The plan was checked before any design work against the requirements and
the plan alone. Concrete cases were worked through it (operations
that meet on the same state, full queues, errors and resets in mid-operation)
and its budgets were recomputed. Each finding below names its failing case, its
severity, the change made and the test or run that covers it. A second set of
cases, found later by reading the plan against the requirements, is recorded
in section 3.

2. Findings on the plan
=======================

The findings of the first review are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A full write and a partial write to one line, then a read of the line.
       The read waits for the merge, the merge waits for the full write, and
       the full write waits for a write mode that the waiting read prevents
     - High
     - A read waiting on a write lends its class to the line's whole write
       chain, also when the read is promoted to the urgent class after it
       entered the queue, and write mode is entered when no read-class
       candidate is eligible or a write is aged. A partial write behind a
       queued full write of its line takes its old line from that write's
       WDB word, so the chain needs no DRAM access before the read is
       answered
     - ``r1_chain`` (two variants), ``urgent_chain``, ``lend_chain``
   * - R2
     - During a drain held above the high watermark, an urgent read misses on
       a bank just written. The preemption lasts one bundle and the read is
       never ready before the drain ends
     - High
     - The preemption holds until the urgent CAS issues, with bank, rank and
       tFAW blocks for other commands, and a drain has a maximum length
     - ``urgent_bound``, ``urgent_preempt_row`` and
       ``urgent_preempt_group``, which pass on the current RTL
       (Oropendola-DMC Verification, section 19.3)
   * - R3
     - RMW reads issued in read mode, then a drain. Write fetches take the WDB
       read port every cycle, the merge FIFO fills and a returned old line has
       nowhere to go
     - High
     - RMW reads issue only against merge-FIFO credit, and the merge FIFO
       reads the WDB in every cycle without a write fetch
     - ``rand_4port`` seed 7 (``+STRESS``), which passes, and assertion
       ``a_merge_overflow`` in ``opd_wr_path``. Seeds 9 and 27 of the same stress mix, run
       outside the list, fail the read bound on bursts of more than 32
       lines (Oropendola-DMC Verification, section 8)
   * - R4
     - A forwarded line and a DRAM line reach the single decoder in the same
       cycle
     - High
     - A forward takes the CAS slot of its bundle, sends no command and
       returns in that bundle's read-return slot
     - ``r4_fwd_stream``, one-line-per-cycle assertion in ``opd_rd_path``
   * - R5
     - A write-queue slot is freed in the cycle a read's CAM hit on it
       registers, and a new write reuses the slot
     - High
     - Two-step retire, the entry leaves the CAM one cycle before its slot is
       released
     - Queue unit test ``r5_retire``, which places the read at every
       offset from the write CAS. Seed 1 and seed 12 with random timings
       pass (Oropendola-DMC Verification, section 10.5). The top-level ``r5_retire`` times the
       read from the B and does not aim at the retire. Assertion
       ``a_fwd_target_live`` in ``opd_wr_queue``
   * - R6
     - A write lost to a parity error is freed before its replay, and its
       slot is reused
     - High
     - A lost mark pins the entry and its WDB word, and the window is measured
       from the latest issue
     - ``model/pipeline.m`` (Oropendola-DMC Ordering Models, sections 6
       and 7). ``alert_32banks`` corrupts a WR, so a write is always lost,
       while ``alert_basic`` corrupts a random RD, WR, ACT or PRE. Neither
       test ensures or checks that a new write takes a freed slot during
       recovery, so that case is not covered
   * - R7
     - At DDR4-1600 the alert latency exceeds the read latency, so a line
       lost to an alert reaches the master before the alert is seen
     - High
     - Issue halts on the first low sample, and returned lines wait until
       their CAS is older than the alert horizon
     - ``alert_1600``
   * - R8
     - An SRE with a parity error is ignored by the device while the
       controller stops refreshing the rank
     - High
     - A rank counts as self-refreshing only once its SRE has left the
       window, and recovery drops a lost SRE after waking the rank. The
       refresh counters keep running until then, and pulled-in credit is
       forfeited when an SRE is dropped
     - ``alert_sre``, assertions in ``opd_maint_rank``
   * - R9
     - In 2x refresh mode, a tRFC scaled from tRFC1 releases ACT 34 cycles
       early
     - High
     - Separate tRFC1, tRFC2 and tRFC4 registers chosen by the refresh mode
     - Proof of ``opd_bank_timing`` by k-induction in ``make formal``
       (measured results of the README, Microarchitecture, section 4.8).
       ``refresh``, ``refresh_2x`` and ``refresh_4x`` in 1x, 2x and 4x mode
       (Verification, section 9.4)
   * - R10
     - DBI enabled by run-time MRS one rank at a time under two-rank traffic
     - High
     - Write DBI, read DBI and the parity latency change only by a
       channel-wide MRS, which holds both ranks, waits until no data or read
       return is in flight and the alert window is clear, writes both ranks
       and then switches the controller settings. A per-rank MRS that would
       change them is refused
     - ``mrs_channel``
   * - R11
     - The single-cycle scheduler loop is about 32 gate levels
     - High
     - Two-stage pick with registered candidates
     - ``make synth``, scheduler path (Microarchitecture, section 8.2)
   * - R12
     - The insertion cycle is about 33 gate levels
     - High
     - Address map per port beside the arbiter, CAM in the next cycle. The
       port offer is built from registers with one-hot selects
       (Microarchitecture, section 3.6). The open-row lookup and the line compare
       of the new entry stay in the insertion cycle, which fits behind an
       insertion arriving at 700 ps
     - ``make synth``, insertion path (Microarchitecture, section 8.2),
       the ad hoc unit timing of ``opd_cmd_queue`` and of the port read
       side (Microarchitecture, sections 3.5 and 3.6), and
       ``idle_latency``
   * - R13
     - Two sequential streams in different ranks make oldest-first alternate
       ranks and lose a data cycle per switch
     - High
     - The current rank comes first within each non-aged group until it has
       no ready candidate or its run length is reached
     - ``seq_bw`` with the two streams in different ranks, ``rand_bw``

3. Cases from the second review
===============================

The second set of cases is listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An urgent read to a line held by an unissued full and partial write
       pair blocks the bank that the writes need, and both wait forever
     - High
     - A read that waits on a write raises no preemption and no bank or rank
       block. The writes and RMW reads that inherit its class preempt in its
       place. The partial write merges from the full write's WDB word instead
       of reading the devices, which keeps the read within the urgent bound
     - ``urgent_chain`` and the queue unit tests ``r1_chain_urgent`` and
       ``urgent_chain``
   * - S2
     - Two same-ID reads of one line return new data and then old data,
       because the older read issues after a drain and the younger was
       forwarded earlier
     - High
     - Same-line reads issue in insertion order, and a write may not issue
       before an older same-line read. Every read then returns exactly the
       newest write that entered before it
     - ``same_id_order``, queue unit test ``s2``, ``model/ordering.m``
       (Ordering Models, sections 6 and 7)
   * - S3
     - A steady urgent stream defers writes, ZQCS, controller updates and
       scrubbing without limit
     - Medium
     - Each gets a bounded slot (specification section 6.4). An aged write
       kept out of write mode for 64 cycles gets a write slot of at most 32
       cycles. A due ZQCS takes its own hold while urgent work is queued. A
       due scrub read is never skipped, and a controller update is never
       deferred. The urgent bound includes the write slot and the scrub read,
       while a ZQCS slot or an update is added like a refresh
     - ``urgent_stream``, ``zq``, ``urgent_bound``. The scrub count of
       ``urgent_stream`` was wrong until case D1 was fixed
   * - S4
     - The alert window omits the PHY command delay, so a lost write can lie
       outside the window
     - High
     - The window formula includes the PHY command and alert delays
       (Microarchitecture, section 6.2.2)
     - ``alert_basic`` and ``alert_1600`` check the lost range and the
       replay with the window for zero PHY delay. The delay terms are not
       exercised, because the testbench PHY has no delay (Verification,
       section 12.1)
   * - S5
     - Reads after self-refresh exit do not wait for tXSDLL
     - High
     - A tXSDLL register and a rank rule from SRX to any read CAS
     - Proof of ``opd_bank_timing`` by k-induction in ``make formal``
       (measured results of the README), ``selfrefresh`` with the device
       model's tXSDLL check (first read 1028 nCK after SRX, Verification,
       section 9.4)
   * - S6
     - A read made urgent by its AxQOS waits behind the normal reads of its
       own port
     - Medium
     - The port tracks reads by ID. An urgent line is offered ahead of the
       normal lines of its port, takes reserved ROB slots, and lends its
       class to the older reads of its ID (architecture section 7)
     - ``s6_other_id``, ``s6_same_id``

4. Cases from the protocol models
=================================

The Murphi models of ordering, replay and the queue pipeline found the cases
below before the queues were written. They are described in full in the model
document.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Two full writes to one line retire out of order, and a read forwards
       from the older one
     - High
     - An entry stops matching the CAM once a newer write to its line has
       had its CAM check
     - Queue unit test ``o1``
   * - O2
     - A write executed by the device while an older read of its line was
       lost to an alert, so the replayed read returns the newer data
     - High
     - A write CAS waits W cycles after the pick of the newest older read of
       its line, or after the last read CAS to its bank when no such read is
       queued, and no write CAS issues during the retirement hold after a
       recovery
     - ``alert_war`` (three seeds), ``model/pipeline.m`` and
       ``model/ordering.m`` (Ordering Models, sections 5 and 7), assertion
       in ``opd_wr_queue``
   * - P1
     - A new write records a read slot that is freed in the same cycle and
       waits on it forever
     - High
     - The write's CAM ignores read slots freed in the same cycle
     - Queue unit test ``p1``
   * - P2
     - A write links to an older write in the cycle that one leaves the CAM
     - High
     - A link is recorded only while the older write CAS is unissued and not
       picked in that cycle
     - Queue unit test ``p2``
   * - P3
     - A read's CAM hits a write in the cycle it leaves the CAM, and the slot
       is freed while the forward still points at it
     - High
     - The second retire step waits for every forward hit to be read
     - Queue unit test ``p3``

5. Findings on the per-ID read return
=====================================

The plan for per-ID read return (architecture section 7) was reviewed in the
same way before its RTL was written. The findings are listed in the table
below. The rows are named I1 to I13, because P1 to P3 are used above. Row
I11 was found later by a failing top-level test, and row I13 by the
testbench built at reduced sizes.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - A 64-line normal burst on R with lines still to split takes every
       slot that R frees and the reserved slots, so a one-line urgent read
       of another ID is first offered 130 cycles after its AR
     - High
     - The urgent cursor is offered first. A normal burst on R stays in the
       normal share while it holds an unsent slot, and the two-free guard
       applies only while the burst on R holds none
     - ``urgent_bound_qos``, ``rob_full_urgent``
   * - I2
     - A one-line urgent read waits for a 256-beat urgent burst of another
       ID on the same port, about 257 cycles
     - High
     - The urgent bound adds B_U, the beats of older urgent bursts of other
       IDs on the port. A burst counts as urgent while its ID has an urgent
       read outstanding or has been lent the class
     - ``urgent_bound_qos``
   * - I3
     - Seven normal IDs and normal bursts attached to the ID of an urgent
       read leave no ID entry for a new urgent read once the urgent read
       completes
     - High
     - An ID entry counts as normal while it holds a normal burst, and a
       normal burst that would make an eighth normal ID waits, also on an
       urgent-only ID
     - ``rob_full_urgent``
   * - I4
     - A normal read that waits for a free ID entry can exceed the normal
       bound before it enters the tables
     - High
     - The bounds count from the cycle the burst enters the port tables.
       The admission wait is stated on its own in specification section 2.2
     - Specification change. The reference model counts every read bound
       from table entry, with the admission wait left out (``rand_ids``,
       ``rob_full_urgent``)
   * - I5
     - Round robin over the normal IDs on R lets five other IDs pass a read
       that has used its whole aging allowance
     - High
     - Normal IDs are picked for R oldest first, by an age matrix over the
       burst entries. The normal bound adds B_N, every older outstanding
       burst of another normal ID
     - ``rand_ids``
   * - I6
     - Back-to-back 64-byte reads of one ID leave two idle R cycles after
       every burst, which caps data-bus occupancy at 50%
     - High
     - At its last beat the sequencer loads the next complete burst of the
       same ID directly, when it is older or more urgent than the pick
     - ``seq_bw``, ``rand_bw``
   * - I7
     - The registered R pick can name a burst that was loaded in the cycle
       before, so a short burst is sent twice
     - Medium
     - An ID loaded in a cycle is masked from that cycle's pick, and a pick
       whose ID is on R or parked is dropped
     - Assertions ``a_load_head`` and ``a_burst_contiguous`` in
       ``opd_rob``, ``rand_ids``
   * - I8
     - An idle burst whose first line is already in the ROB needs a RAM
       address through three lookups in one cycle to keep the 3-cycle return
     - Medium
     - A per-slot register holds the first slot of the slot's burst, so the
       early notice reads the RAM through one 32-to-1 mux and the first beat
       enters the R register straight from the RAM output
     - ``idle_latency``
   * - I9
     - After one wrap of the 16-bit age counter a line can carry a small age
       and wait up to ``AGE.read`` again in the queue
     - Low
     - The age saturates when the wrap count is 2 or more, or 1 with the
       counter at or above the stamp
     - Not covered by a test, because it needs RREADY low for 65,536 cycles
   * - I10
     - An urgent AR behind a normal AR that waits for admission is not
       handshaken until a burst completes
     - Low
     - Stated in specification section 2.2. No bound is broken, because the
       bounds start at table entry
     - ``rob_full_urgent`` stops the normal reads at the limits
   * - I11
     - An urgent read lends its class to an older read of its ID, which waits
       in the read queue behind an older read of the same line from another
       port. That read stays normal, so the lent read completed only when it
       aged (``irq_counters``, 946 cycles after its entry against a bound of
       166 from the entry of the urgent read)
     - High
     - A lent read passes the class to the older read of its line that it
       waits for, one read per cycle through a registered index, so a chain
       of reads of one line is promoted link by link
     - ``irq_counters``, ``rand_ids``
   * - I12
     - With about a quarter of the bursts of four ports urgent by AxQOS and
       lending spreading the class to whole IDs, all 64 read-queue entries
       were urgent at once, and urgent reads deferred each other far beyond
       128 cycles (``rand_ids``, 597 cycles against 151). The bound named
       no term for older urgent work of other ports
     - Medium
     - The urgent bound adds ``4 max(0, L_U - 3)`` for the older urgent and
       lent lines of the channel (specification section 6.4), which adds
       nothing at the load of acceptance B
     - ``rand_ids``, ``urgent_bound``
   * - I13
     - With 16 ROB slots a normal burst of more than 12 lines holds the 12
       slots outside the urgent reserve and never reaches the 16 filled
       lines it needs to start on R. R stays idle and the port stops
       (``rand_1port`` seed 1 at the reduced sizes, 8 reads never
       completed). Two partly split bursts below the threshold can fill
       the ROB the same way whenever the threshold exceeds half the slots
     - High
     - The start threshold is the smaller of ``LongStart``, half the slots
       rounded up and the slots outside the urgent reserve, which leaves
       the default size unchanged. The assertion ``a_start_reachable`` in
       ``opd_rob`` fires when R is idle, no burst can start and no cursor
       can take a slot
     - ``a_start_reachable``, and ``rand_1port``, ``rand_4port`` and
       ``rand_ids`` with ``TB_SIZES=small`` (Oropendola-DMC
       Microarchitecture, section 2.1)

6. Findings on alert recovery
=============================

The cases below were found by directed top-level tests of alert recovery
after the design had landed. They are listed in the table below with the
change made for each.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A parity error on the PREA or REF of a refresh, or on a command inside
       tRFC, while reads and writes wait for the rank. Recovery replays an
       ACT to a rank that the refresh unit holds, and the run stops on
       ``a_held_rank_act`` of ``opd_scheduler`` 73 cycles after the alert
     - High
     - The held-rank assertions apply to queue commands only. A replayed ACT
       or CAS to a held rank comes from the lost range, which also holds the
       PRE or PREA that the refresh unit issued after it, so the rank is
       closed again before the refresh unit continues
     - ``alert_ref_1x``, ``alert_ref_2x``
   * - A2
     - ``ALERT.window`` 32 at DDR4-3200 needs a read return hold of 22
       cycles, more than the 16-word hold buffer and the 16-entry forward
       buffer of ``opd_rd_path`` cover, and the run stops on ``a_latency``
     - Medium
     - The window is limited to 2 to 18, the range in which the hold and
       forward buffers suffice for every accepted latency setting. A write
       outside the range is refused with ``pslverr``
     - ``alert_window_min``, ``alert_window_mid``, ``alert_window_max``
   * - A3
     - A per-rank MRS changes RTT_PARK of rank 1. The next recovery writes
       the ``MR5`` register to both ranks and undoes the change
     - Medium
     - Recovery sends each rank the MR5 opcode last issued to it, captured
       from the issue bundle
     - ``alert_mr5_rank``
   * - A4
     - An urgent read that meets a recovery waits for the quiet time, PREA,
       MRS and the whole replay. Each replayed record waited tRCD for its own
       ACT, one record after the other
     - Medium
     - The lost range is read during the quiet time, and the rows that the
       replay needs are opened after the MRS, paced only by tRRD and tFAW.
       The quiet time ends as soon as tPAR_ALERT_ON + tPAR_ALERT_PW(max)
       allow, records with nothing left to send take no replay cycle, and a
       lost ACT that no lost CAS follows is not sent again. Both seeds
       pass on the current RTL
     - ``alert_urgent``
   * - A5
     - A parity error on a command inside tRFC of an idle rank that has
       pulled in eight refreshes. The REF is in the window, the device has
       executed it, and its replay makes a ninth REF ahead of the schedule
     - Medium
     - A REF granted within the window before an alert lowers the pull-in
       limit of its rank by one until self-refresh. The debt still counts it
       once, which keeps the postpone limit safe. Superseded by D17
     - ``alert_ref_1x`` (seed 2 met the case before the change)
   * - A6
     - The first lost bundle holds a PRE and a forward. ``ALERT_LOG.first``
       reads 1 (RD), because the forward fills the CAS field
     - Low
     - A forward does not count as the first command of its bundle
     - ``alert_window_max``

7. Findings on maintenance deadlines
====================================

The cases below were found later, by running the maintenance tests against
the specification and by reading the refresh and self-refresh plan against
the device rules. The table gives each with its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Under an urgent read every 8 cycles, ``urgent_stream`` counted 5 scrub
       reads where 15 were due, with gaps of up to 4,873 cycles against
       2,290. The command trace shows every scrub read issued within 100
       cycles of its entry into the read queue, one per interval. The test
       watched the scrub row in one bank only, while consecutive lines of
       the scrub page lie in four bank groups, so it saw one read in four
     - Low
     - The test counts the reads of the scrub row in all four banks and
       keeps the urgent reads off that row in each of them. The design is
       unchanged
     - ``urgent_stream``
   * - D2
     - An urgent read whose AR came just after a REF of its rank waited
       for the rest of tRFC, but the bound added tRFC only for a REF issued
       after the AR (163 and 176 cycles against 134)
     - Low
     - A REF that is still running at the address handshake adds tRFC like
       one issued after it (specification section 6.4). The figure for a
       REF after the handshake is unchanged
     - ``refresh_urgent``
   * - D3
     - In 2x or 4x mode an SRE lost to an alert after an odd count of
       REF2x (or a count of REF4x that is not a multiple of four) is
       followed by a recovery SRX without the extra refreshes, which a
       device that executed the SRE needs
     - High
     - The recovery SRX restarts the count and loads the extras like any
       SRX. Pull-in stops two or four short of the postpone limit, so a
       device that ignored the SRE and takes the extras as pulled-in
       refreshes is no more than the postpone limit ahead
     - ``alert_sre_2x``
   * - D4
     - The device model's check against an SRE while extra refreshes are
       owed could not fire in the self-refresh tests, because every SRE
       follows a full pull-in and those REF commands settle any missing
       extras
     - Low
     - A test without pull-in wakes the rank briefly after an entry that
       owes extras, so the next SRE comes before any scheduled REF. The check
       fired there on the directed mutant D03, which sends one of the two
       extras. Now that SRE waits for a whole count, D03 passes that test,
       and the check fires on it in ``lost_sre_mixed_2x`` seed 2 and
       ``lost_sre_worst_2x`` seed 1
     - ``sr_reenter_2x``
   * - D5
     - A port held back by its bandwidth regulator misses the class bounds
       (a four-line read at rate 1 took 3,616 cycles from entry against
       2,056)
     - Medium
     - The bound of a normal request of a regulated port adds
       ``ceil(256 (n + L + 1) / rate)`` cycles for the lines that the bucket
       has to pass (specification section 6.4)
     - ``regulated_bound``, ``regulators``
   * - D6
     - An urgent write chained behind an older normal write of its line
       claimed its bank for the urgent class. The claim stopped the normal
       row hits of the bank, which still guarded the open row against the
       PRE that the older write needed, so the queue stalled with an idle
       bus until the older write aged (``alert_mid_ids`` seed 3, about 840
       idle cycles)
     - High
     - A write that waits for an older write of its line claims no bank
     - ``idle_drain``
   * - D7
     - A REF inside the alert window that the device has executed is
       replayed, so the device counts two REF where the rank sequencer counts
       one. In 2x mode with an even count at the next SRE, the device owes
       two extra REF2x after SRX and the controller sends none
     - Medium
     - A lost mark within ``ALERT.window`` + 1 cycles of a REF grant sets a
       flag in the rank sequencer, and the next SRX sends the extras of the
       mode whatever the count. A device that does not owe them takes them as
       pulled-in refreshes, for which the pull-in limit leaves room
     - ``ref_replay_sre_2x``, ``ref_replay_sre_4x``
   * - D8
     - A refresh tick that lands while SRE waits in ``RankSre`` for its
       timing (tRFC after the last REF) raises the debt a cycle later, and in
       that cycle SRE was still offered and could be granted with one
       refresh owed. ``alert_sre_2x`` hit the assertion against it once the
       hold before PREA had moved the sequence by a cycle
     - Medium
     - SRE is not offered while the rank owes a refresh, and the sequence
       turns back to REF in the next cycle. With this fix the test ran on
       into a third lost SRE and found D9
     - ``alert_sre_2x``
   * - D9
     - The extras after a lost SRE were left out of the debt, and the room
       of two (2x) or four (4x) below the postpone limit covers them only
       once. A device that ignores every SRE counts the extras of each
       recovery as pulled-in refreshes. In ``alert_sre_2x`` seed 1 the third
       lost SRE took it to 17 REF2x pulled in (14 before the first SRE, two
       extras each after the second and third)
     - High
     - While pull-in is blocked after a lost SRE, the extras are paid off
       the debt, the forced limit drops to the pull-in limit, and SRE waits
       until the debt is no longer negative. Replaced by the rules of D10 to
       D14, because a device that executed two such SREs fell behind the
       debt by two sets of extras
     - ``alert_sre_2x``

8. Findings on refresh counts after alerts
==========================================

The cases below were found by writing the debt and the device's own count
as bounds on every device that agrees with the commands sent, and checking
each event of the rank sequencer against them. They were confirmed with a
unit bench of ``opd_maint`` that drives a random device (each lost SRE and
each lost REF executed or ignored) and checks the device's postponed and
pulled-in counts (``dv/unit/maint``). Until D17 the bench had the device
execute each replayed REF once or twice. The fix is described in the
Oropendola-DMC Microarchitecture, sections 5.1 and 5.4. D23 and D24 were
found by tracing failing top-level tests through the rank sequencers and
the refresh counters. D30 to D35 follow the change of D28. D31 was found on
the unit bench. D30 and D32 were found by reasoning on the design,
and D33 to D35 by reading the refresh documents against the bounds
above. None of these five was reproduced on the bench.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D10
     - Three or more lost SREs in a row in 2x or 4x mode. With the extras
       paid off the debt, a device that executed two lost SREs at an odd
       count did not count either set of extras and fell four REF2x behind
       the debt, so a refresh forced at 14 left it 18 postponed. A device
       behind the debt stays behind through self-refresh
     - High
     - SRE waits for a whole REF count, so no device owes extras after a
       lost SRE. Extras, when sent, are outside the debt and raise the spare
       count. The debt is never above what any device has seen, and the
       refresh is forced at the postpone limit again
     - ``lost_sre_2x``, ``lost_sre_4x``, ``lost_sre_mixed_2x``,
       ``lost_sre_mixed_4x``, ``alert_sre_2x``
   * - D11
     - A device that ignored an SRE at an odd REF2x count, or at a REF4x
       count that was not a multiple of four, kept its count while the
       recovery cleared the controller's. At the next settled SRE the two
       counts differed modulo the mode and the device was owed extras that
       were not sent
     - High
     - The whole count at SRE leaves both devices with a count of zero
       modulo the mode. A count in doubt after a replayed REF stays in doubt
       through recoveries and is cleared only by a settled SRX
     - ``lost_sre_odd_2x``, ``lost_sre_odd_4x``, ``sr_exit_2x``,
       ``sr_exit_4x``
   * - D12
     - A REF replayed while pull-in was blocked after a lost SRE was not
       counted anywhere. After a full pull-in and an ignored SRE, one such
       REF and the extras of a second lost SRE left the device 17 REF2x
       ahead
     - High
     - Each replayed REF raises the spare count at any time, and pull-in and
       SRE wait on floors that include it, so pull-in need not be blocked.
       The counting of a lost REF is superseded by D17
     - ``lost_ref_blocked_2x``, ``lost_ref_blocked_4x``
   * - D13
     - Self-refresh restarted the interval counter at SRX, so the part of an
       interval before SRE was lost each time. A rank with short wakes
       between self-refresh entries drifted behind on the device (9 postponed
       in 1x mode after about 30 entries on the unit bench)
     - High
     - The interval counter is stopped in self-refresh and resumes from its
       value at the SRE grant, and a positive debt is carried through
       self-refresh, as the device does
     - ``sr_short_wakes_1x``, ``sr_short_wakes_2x`` (short wakes, three
       times the postpone limit in a row), ``sr_reenter_2x`` (short wakes,
       does not reach the drift)
   * - D14
     - Further cases of the sequencer state: replayed REF without a
       self-refresh to clear them, and lost SREs with the count in doubt,
       can take the spare count past the room of the limits
     - Medium
     - REF waits for a debt above the spare count minus L, and SRE is
       withheld while its floor is at the pull-in limit or above. The worst
       cases are stated in the Oropendola-DMC Microarchitecture, section
       5.1. The 1x case of a replayed REF executed twice is closed by D17.
       The threshold of the SRE floor is L - 1 since D34 and D35
     - ``lost_sre_worst_2x``, ``lost_sre_worst_4x`` (self-refresh withheld),
       unit bench (saturation)
   * - D15
     - One alert lost both a pull-in REF and the SRE granted a few cycles
       after it. The replayed REF raised the spare count and set the doubt
       after the SRE floor had been checked, so the extras of the recovery
       left a device that ignored the SRE 17 REF2x ahead
     - High
     - SRE waits until the last REF of the rank is out of the alert window
     - unit bench, 2x seed 1 before the change
   * - D16
     - Without extras after SRX, a rank woken by one read entered
       self-refresh again before any REF, which the device rules forbid
       (``sr_reenter_2x`` seed 1, device model error at 22782 nCK)
     - Medium
     - SRE also waits for a REF since the last SRX, issued as a pull-in like
       the REF that make the count whole
     - ``sr_reenter_2x``, unit bench
   * - D17
     - A REF lost to an alert was replayed and could reach the device twice.
       The REF that completed a full pull-in then left a 1x device 9 ahead,
       and a replay lost again in a second alert was not counted at all
       (``alert_ref_twice_1x`` and ``_2x``, 9 and 17 REF pulled in)
     - High
     - A lost REF is not replayed. It is owed again in the debt and raises
       the spare count, so it counts as not executed toward the postpone
       limit and as executed toward the pull-in limit, and the room left
       for pull-in never shrinks with it
     - ``alert_ref_twice_1x``, ``alert_ref_twice_2x``,
       ``alert_ref_no_sr_1x``, ``alert_ref_no_sr_2x``, unit bench
   * - D18
     - With lost REF owed again, a lost extra REF after SRX was offered
       again with no regard to the pull-in room. A device that ignored a
       lost SRE and took its extras reached 33 REF4x ahead (unit bench, 4x
       seed 4)
     - High
     - An extra is issued only while the debt leaves room for a regular
       REF, and a lost extra waits for a tick otherwise. SRE is not offered
       while an extra is owed
     - unit bench, 4x seed 4 before the change
   * - D19
     - A lost REF that was the only REF since SRX let the next SRE go out
       with no REF since SRX on a device that ignored it (unit bench, 1x
       seed 1)
     - Medium
     - A lost REF does not count as the REF since SRX
     - unit bench, 1x seed 1 before the change
   * - D20
     - The maintenance request reached the scheduler's pick in the cycle it
       was formed from the refresh floors, so two unit pairs kept less than
       the 280 ps that a unit loses from synthesis to routed timing
       (+47.1 ps into the command queue and +165.7 ps into the timing
       checker)
     - Medium
     - The request leaves ``opd_maint`` from a register. A rank offers only
       from a state that holds without a grant, and the refresh limits are
       decoded into registers
     - On the RTL of that change, ``make synth`` (+304.0 ps, no path
       between two units within 400 ps of the clock, Microarchitecture,
       section 8.2), maintenance unit bench (16 runs) and the top-level test
       list (163 passed and the 7 known failures of that time, Verification,
       section 8)
   * - D21
     - 2x mode with the count in doubt: the SRE floor is 2, and every tick
       that raises the debt to 1 leaves room for a REF. If room made the
       REF owed, the debt would never reach the floor and SRE would never
       be issued
     - Low
     - None needed in the design, whose owed floor already includes the SRE
       floor. Section 5.1 of the microarchitecture now defines the owed
       floor, which it did not before
     - Reasoning on the specification, ``lost_sre_odd_2x``,
       ``alert_ref_sre_2x``
   * - D22
     - The forced REF of a rank at the postpone limit is lost to an alert,
       and a run of alerts hits every later attempt until the next tick
       (about 8 alerts in 4x mode, 30 in 1x mode). The debt stays at L
       across each lost attempt, and the tick makes the device L + 1
       behind. Each recovery completes, so ``ALERT.retry`` never reaches the
       fatal stop
     - High (a refresh postponed past the limit)
     - ``opd_refresh`` flags a refresh overrun when a tick or a lost REF
       would take the debt past L, and ``opd_alert_replay`` takes the fatal
       stop on it (Microarchitecture, sections 5.1 and 6.3.4). The debt
       holds at L + 1, and no command follows the stop
     - ``alert_ref_storm_1x``, ``alert_ref_storm_4x``, which fail on the
       earlier RTL with no fatal stop
   * - D23
     - A rank woken from self-refresh by one read started a pull-in
       sequence after 8 idle cycles and went on pulling in after
       ``PWR.sr_idle`` had passed. In 4x mode it took 30 REF4x that the
       device dropped at the next SRE, and at the pull-in floor the two REF
       that made the count whole each waited for a tick. SRE came 3,185
       cycles after SRX, past the four intervals (3,120 cycles) of
       ``lost_sre_both_4x``, in 22 and 24 of its 36 short wakes
     - Medium
     - A refresh or power-down sequence is released once self-refresh
       entry is due, after its owed refreshes and ZQCS, and the self-refresh
       sequence starts from ``RankAwake``
     - ``lost_sre_both_4x``, ``lost_sre_both_2x``, ``maint_race_sr`` (REF
       per self-refresh entry)
   * - D24
     - ``lost_sre_worst_rank1_4x`` seed 2 expected self-refresh to be
       withheld after at most 16 SRE entries, but two SREs that were to be
       lost settled, because the command that carried the parity error came
       11 cycles after them. Each settled self-refresh set the spare count
       to the carried debt and cleared the count doubt, as specified, so the
       SRE floor stayed at -4 for the ten lost SREs that followed. The RTL
       was right and the test expected more than the specification promises
     - Low
     - The test starts its run again, with a full pull-in, an ignored lost
       SRE and a lost REF, after each SRE that settles, up to three
       runs, and still requires self-refresh to be withheld. Superseded by
       the fix of D28, under which a settled self-refresh leaves the spare
       count as it is. Its SRX still clears the count doubt and so lowers
       the SRE floor, and the restarts of the test are kept
     - ``lost_sre_worst_rank1_2x``, ``lost_sre_worst_rank1_4x``. Both seeds
       of each pass on the current RTL (``make test``), and seed 2 of each
       took a second run after an SRE that settled
   * - D25
     - An idle rank pulled in REF after 8 idle cycles, long before
       ``PWR.sr_idle``, and entered self-refresh with its pull-in credit
       full, which the design then took the device to forget.
       ``maint_race_sr`` counted 9 to
       10 REF per self-refresh entry in 1x mode, 20 to 22 in 2x and 44 to 48
       in 4x
     - Low
     - With ``PWR2.sr_en`` set, a REF is pulled in only while the interval
       tick that uses its credit comes before the self-refresh entry is due
       (Oropendola-DMC Microarchitecture, section 5.1)
     - ``maint_race_sr``, now 1 REF per entry in 1x mode, 2 in 2x and 4
       in 4x. Assertion ``a_pull_in_used_before_sre``, which fires on the
       unit bench without the rule
   * - D26
     - A run-time MRS to MR3 in 2x or 4x mode restarts the device's REF count
       and not the sequencer's. After an MRS at an odd REF2x count, or a
       REF4x count that is not a multiple of four, SRE at the sequencer's
       whole count left the device owing extras that were never sent
       (``mrs_mr3_refresh_2x`` seed 1, MRS at count 1, one extra REF2x
       still owed one interval after SRX at 19826 nCK). With
       ``REF.pull_in`` set the pull-ins after SRX paid them
     - High
     - A granted MRS to MR3 restarts the REF count of its rank, as the
       device does, so SRE at a whole count leaves no extras owed. The grant
       reaches the rank through a register while the run-time MRS source
       still holds it, so no REF of the rank is granted in between
       (assertions ``a_mr3_write_restarts_count`` and
       ``a_mr3_write_alone``). The first fix set the doubt flag of the rank
       instead, which made every run-time MR3 write cost the extras of the
       next SRX (D33)
     - ``mrs_mr3_refresh_2x``, ``mrs_mr3_refresh_4x`` (per-rank, and
       channel-wide with ``+CHANNEL``). Both seeds of each pass on the
       current RTL (``make test``), with no extras owed after any SRE
   * - D27
     - Nothing but a settled self-refresh lowered the spare count. With
       ``PWR2.sr_en`` clear or a rank that was never idle, lost REF that the
       device executed raised it to its saturation at 2L - 1, and each
       further one could put the device one REF past the pull-in limit (the
       former README entry, reached by ``alert_ref_no_sr_1x`` on earlier RTL)
     - High (a protocol limit passed)
     - A rank whose spare count reaches L takes a forced self-refresh,
       whatever ``PWR2.sr_en`` and with requests queued, and an uncertain REF
       that would still take the count past 2L - 1 is a refresh overrun with
       the fatal stop. Superseded by the fix of D28, which removes the
       forced self-refresh, because a self-refresh does not lower the
       refresh count of a device and so cannot settle the spare count. The
       overrun of the spare count is kept, and its budget is D29
     - Before the fix of D28: maintenance unit bench, forced self-refresh
       runs (self-refresh off, one REF in eleven lost, 5 to 57 forced SRE
       per run, no device past either limit) and alert storm runs (one REF
       in four lost, a legal overrun in 2x seed 2); pulled-in check of the
       bench without the former exemption at saturation;
       ``alert_ref_pull_worst_1x``, ``_2x``, ``_4x`` at the top level
   * - D28
     - The refresh accounting took a device to forget pulled-in refreshes
       in self-refresh. The JEDEC DDR4 SDRAM standard, section Refresh
       Command, is recalled as keeping both counts through self-refresh, as
       the DDR3 standard does, and the DDR4 copies that were read end
       before that paragraph. A device that keeps them holds the REF needed
       after each SRX, pulled in before the next SRE, as credit that the
       controller drops. With the device model set to keep its credit, 6
       of 12 self-refresh tests passed the pull-in limit, up to 42 REF1x
       against 8 in ``maint_race_sr`` seed 1 and 78 REF2x against 16 in
       ``sr_short_wakes_2x``
     - High (a protocol limit passed in operation without alerts)
     - Once the SRE has settled, the interval counter and the debt of
       either sign return to their values at the SRE grant and hold until
       SRX, and self-refresh leaves the spare count as it is. A lost SRE
       leaves the debt as it is and adds to the spare count the intervals
       of its lag (D31, D32). The forced
       self-refresh of D27 is removed, so only reset lowers the spare
       count. The device model keeps both counts by default
       (Microarchitecture, sections 5.1 and 5.4). SRE at a debt of zero or
       above, tried first, removed the pull-in errors, but a short wake
       then stayed awake up to one interval longer, and refresh and
       self-refresh tests of the top-level list failed their timing
       expectations
     - ``sr_credit_kept_1x``, ``sr_credit_kept_2x``, ``sr_credit_kept_4x``,
       ``lost_sre_credit_2x``, ``lost_sre_credit_4x``. Every seed of each
       passes on the current RTL (``make test``), seed 3 with the device
       grid moved past one interval by lost SREs
   * - D29
     - With the fix of D28 nothing but reset lowers the spare count, so REF
       of uncertain execution add up for the life of a reset. Each lost
       REF adds one, each extra REF after an SRX one, and lost SREs one for
       each interval that the sum of their windows reaches into (D31, D32). Past 2L - 1 (15, 31 or 63 in 1x, 2x
       or 4x mode) no REF schedule keeps every device within both limits
     - Medium (a fatal stop that needs a reset, after many alerts in one
       reset, with no device past either limit)
     - An uncertain REF that takes the spare count past 2L - 1 is a refresh
       overrun with the fatal stop (Microarchitecture, section 5.1). The
       budget is listed in the README known issues
     - ``alert_ref_budget_1x``, ``alert_ref_budget_4x``, whose seeds 1 and
       2 pass on the current RTL (``make test``) with the fatal stop at the
       16th and 64th uncertain REF of rank 1. No budget test runs in 2x
       mode, where ``alert_ref_no_sr_2x`` and ``alert_ref_pull_worst_2x``
       reach the fatal stop at the 32nd lost REF of a rank without
       self-refresh
   * - D30
     - The intervals counted from an SRE grant for the spare count stopped
       at L, on the ground that a further tick overruns the debt anyway.
       That holds only for an SRE at a debt of zero or above. After an SRE
       at a debt of -k, a recovery of L + 1 to L + k intervals leaves the
       debt at L or below without an overrun, and the spare count took L
       where a device that executed the SRE had missed more, so the room
       rule could let it pass the pull-in limit
     - Low (a protocol limit passed, after a recovery longer than L
       intervals)
     - The count stops at 2L, which takes any spare count past 2L - 1 into
       the overrun. Assertion ``a_lost_sre_alone`` checks that a lost SRE
       never comes with a lost REF or an extra grant, which keeps the sum
       within the width of the spare count
     - Found by reasoning on the design. Not reached in the maintenance unit bench, whose
       recoveries are far shorter than an interval, and no test reaches it
   * - D31
     - A device that executed a lost SRE resumes its interval count later
       than the ticks by the cycles of the window, and the lags of several
       lost SREs add up. The spare count took only the ticks inside each
       window. In the maintenance unit bench, 4x mode with an interval of
       150 cycles and a device that executes every lost REF and SRE,
       windows of 23 to 119 cycles added no tick, and at cycle 36896 of
       seed 1 the device had 33 REF4x pulled in against the limit of 32
     - High (a protocol limit passed)
     - The window cycles are counted on from the lag left by earlier lost
       SREs, modulo the interval, and each interval of the sum adds one to
       the spare count at the recovery. The remainder is kept until reset,
       and a settled SRE leaves it unchanged (Microarchitecture, section
       5.1). Whole intervals at first, and part intervals since D32
     - Maintenance unit bench (``make unit``), runs ``maint 4x lost SRE
       executed`` seeds 1 to 4. The bench passed all 32 of its runs on the
       current RTL. Only that count was reported, and no run log was read
   * - D32
     - With the lag of D31 counted in whole intervals, a device that
       executed lost SREs sees each tick later than the controller by the
       sum of their windows. Between a controller tick and the device's,
       the device is one REF further ahead than the whole intervals of the
       sum allow, so a REF in that gap could take it past the pull-in limit
     - High (a protocol limit passed)
     - Each interval that the sum reaches into adds one, so a part
       interval counts as a whole one, and the first lost SRE after reset
       adds one (Microarchitecture, section 5.1)
     - Found by reasoning on the design. No test isolates the gap. The
       maintenance unit bench (``make unit``) passed all 32 of its runs on
       the current RTL, of which only the count was reported, and no run log
       was read
   * - D33
     - With the fix of D26 each granted MRS to MR3 set the doubt flag, so
       the next SRX loaded the extras, each of which raised the spare
       count. Run-time MR3 writes, for example to read the MPR, spent the
       budget of uncertain REF without any alert. In 4x mode 14 such
       episodes take the spare count to 56, and the doubt flag of the next
       MR3 write then puts the SRE floor at the pull-in limit, so the rank
       stays out of self-refresh until reset
     - Medium
     - Fixed. A granted MRS to MR3 restarts the REF count of its rank
       instead of setting the doubt flag (D26), so no extras follow it
     - ``mrs_mr3_refresh_2x``, ``mrs_mr3_refresh_4x`` for the count. No
       test counts the spare count over MR3 writes. Both seeds of each pass
       on the current RTL (``make test``)
   * - D34
     - SRE was withheld only while its floor was at P or above. In 1x mode
       that is a spare count of 16, which the overrun past 2L - 1 = 15
       never lets it reach, so a rank with a spare count of 15 entered self-refresh at a debt of 7. A
       lost SRE with a tick in its window then took the spare count to 16,
       a refresh overrun with the fatal stop, where staying awake would
       have kept every device within both limits
     - Medium (a fatal stop that staying awake avoids)
     - Fixed. SRE is withheld while its floor is at L - 1 or above, which
       in 1x mode is a spare count of 15. Below it a lost SRE whose window
       is shorter than an interval never overruns (Microarchitecture,
       section 5.4)
     - No test reaches self-refresh withheld in 1x mode, so no run has
       exercised the fix in that mode
   * - D35
     - In 2x and 4x mode SRE was withheld once its floor reached P, at
       spare counts of 28 and 56 with the count in doubt and 30 and 60
       without. An entry at those counts can be lost, with a tick in its
       window and the extras of its recovery, without taking the spare
       count past 2L - 1, so self-refresh was withheld up to three spare
       counts early
     - Low
     - Fixed with D34. The floor of L - 1 withholds SRE at 29 and 59 with
       the count in doubt and at 31 and 63 without, exactly the entries
       whose loss, with the extras of its recovery and one tick, could take
       the spare count past 2L - 1
     - ``lost_sre_worst_2x``, ``lost_sre_worst_4x``, which pass on the
       current RTL (``make test``) with self-refresh withheld after 14 and 15
       lost SREs

9. Findings on the urgent class
===============================

The case below was found by tracing a failing top-level test. It is listed
in the table below with its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - In the alert traffic of ``irq_counters`` port 2 writes as well as
       reads. Its aged urgent writes started write mode, and at equal aged
       urgent levels write mode held until ``SCHED.drain_min`` write CAS had
       issued. The writes went to different rows of one bank, so aged
       urgent reads waited 95 cycles without a read CAS, and three took 140
       to 148 cycles against bounds of 132 to 136. Three of the five writes
       had entered after the reads
     - High
     - Equal urgent or aged urgent levels end write mode at once and never
       start it. A write is answered at its entry into the write queue, so
       urgent writes wait for their age and then for the write slot, which
       the 128-cycle budget holds
     - ``urgent_write_tie``
