5. Maintenance and patrol scrub
===============================

``opd_maint`` is maintenance source 0 of the scheduler. It holds one small
state machine per rank (``opd_maint_rank``) with its refresh and ZQ timers
(``opd_refresh``). The ranks share the single maintenance request, and a
pointer that turns every cycle offers each rank's command in turn, so a rank
whose command waits on its timing delays the other rank by one cycle at most.
``opd_scrub`` is a separate unit that reads lines through the scrub port of
``opd_port_arb`` and writes corrected lines back through its scrub write port.

Every maintenance sequence of a rank starts by raising ``mnt_hold`` for it
and issuing PREA, which is legal with the banks already closed. The commands
that follow (REF, ZQCS, PDE, SRE) are issued with every bank of the rank
closed, so power-down is always precharge power-down. The hold is released
after the last command of the sequence has been granted, and the timing
checker covers tRFC, tZQCS, tXP and tXS from there.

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
     - 16
   * - 4x
     - ``TIM5.refi / 16``
     - ``rfc4``
     - 32
     - 32

The divisions truncate, so the controller refreshes slightly early. Counting
starts when refresh is enabled after initialization. Rank 0 gets its first
unit of debt one interval later and rank 1 half an interval later, so the two
ranks are rarely held at the same time.

A rank with debt is refreshed when it is quiet, which means that no queued
request targets it, no urgent request is queued and the run-time MRS source
does not hold it. While it is busy the refresh is postponed. When the debt
reaches the postpone limit the refresh is forced. The rank is then held,
precharged and refreshed regardless of queued or urgent work, and each forced
REF brings the debt below the limit again, so the debt never exceeds the
limit. When ``REF.pull_in`` is set, a rank that has been quiet for 8 cycles
is refreshed ahead, until the debt reaches minus the pull-in limit. The delay
of 8 cycles keeps a short gap in a stream from closing its rows.

A non-forced sequence ends as soon as the rank stops being quiet. A request
that arrives during a refresh sequence therefore waits for at most the tRFC
of the REF already issued.

5.2 ZQ calibration
------------------

A ZQ timer per rank counts controller cycles while ``ZQ.enable`` is set and is
cleared by each ZQCS to the rank. ZQCS is due once the timer reaches
``ZQ.interval`` and late once it reaches twice that value. A due ZQCS is
issued in the same hold right after a REF of the rank, or alone on a quiet
rank (hold, PREA, ZQCS). While an urgent request is queued a due ZQCS is
deferred, but a late ZQCS goes after the next REF of its rank regardless of
urgent work. Because a busy rank is refreshed at least once every postpone
limit of intervals, ZQCS cannot be starved by a steady urgent stream. An
interval of zero issues no ZQCS.

5.3 Power-down
--------------

A rank enters power-down when ``PWR2.pd_en`` is set and the rank has been
quiet for ``PWR.pd_idle`` cycles. It is held and precharged, and PDE follows.
``STATUS.rank_sleep`` is set from the PDE grant to the PDX grant, and the hold
stays up throughout. The rank leaves power-down with PDX when any of the
following occurs:

* a request for the rank is queued,
* the run-time MRS source holds the rank,
* ``PWR2.pd_en`` is cleared,
* the rank owes a refresh, or
* self-refresh entry becomes due.

After a PDX for a refresh the rank is refreshed and enters power-down again
while it stays quiet. With ``REF.pull_in`` set, the rank pulls in its full
credit before PDE and therefore wakes once per pull-in limit plus one
intervals.

5.4 Self-refresh and DFI low power
----------------------------------

A rank enters self-refresh when ``PWR2.sr_en`` is set and the rank has been
quiet for ``PWR.sr_idle`` cycles. It is held and precharged, every owed
refresh is issued, and SRE follows. SRE is never issued with debt, and a tick
that adds debt before the SRE grant turns the sequence back to REF. No pull-in
is done before SRE. While the rank is in self-refresh its refresh counters are
stopped and cleared, and they restart at zero debt after SRX. The ZQ timer
keeps running. A request for the rank, a hold by the run-time MRS source, or
clearing ``PWR2.sr_en`` brings the rank out with SRX. A rank in power-down
whose self-refresh entry becomes due leaves power-down with PDX first.

``dfi_lp_ctrl_req_o`` is raised one cycle after every configured rank has
reached self-refresh, with ``dfi_lp_ctrl_wakeup_o`` fixed at 4 (256 DFI clock
cycles). It is dropped in the cycle after a rank starts to leave, and SRX is
issued only once the request is low and ``dfi_lp_ctrl_ack_i``, registered, is
low as well. A PHY that never acknowledges does not delay SRX beyond that.

5.5 Rank sequencer
------------------

Each rank has the states listed in the table below. PREA, REF, ZQCS, PDE and
SRE are withdrawn without a grant when the reason for the sequence is gone,
except for a forced refresh. PDX and SRX are offered until granted.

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
     - yes
   * - ``RankSrx``
     - SRX, once the DFI low-power request and acknowledge are low
     - yes
     - yes

With every bank closed, the next step is chosen in this order: a forced or
owed refresh, a due ZQCS, SRE for a self-refresh sequence, a pull-in refresh
for other sequences, PDE for a power-down sequence, and otherwise release.

5.6 Patrol scrubber
-------------------

The scrubber runs while ``SCRUB.enable`` is set and ``STATUS.init_done`` is
high. A free-running timer marks a scrub due every ``SCRUB.interval`` cycles.
An interval that ends while an urgent request is queued is skipped. A due
scrub is issued as one read of the current line address through the scrub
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
       AXI write to the line
   * - Any uncorrectable
     - None. The line is left as it is, and the error is logged by
       ``opd_regs`` from the ECC event

The scrub write is offered after the return and held until it is accepted.
The next read is not issued before then.

5.7 Limitations
---------------

The SRE rule of the alert recovery is not implemented, because alert replay
is not built. A rank counts as self-refreshing from its SRE grant, not from
the time its SRE leaves the replay window, and PDE or SRE may be issued while
another command is inside the window. ``opd_init_seq`` does not consult the
DFI low-power state, so a controller update or a PHY update acknowledge can
occur while ``dfi_lp_ctrl_req_o`` is high. The DFI low-power request is not
held for a minimum response time before it is dropped.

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
     - Configuration, fields ``refresh``, ``tim.refi``, ``pwr``, ``map.two_ranks``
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
   * - ``mnt_req_o``
     - out
     - ``opd_mcmd_t``
     - Maintenance command offered, ``McNone`` when idle
   * - ``mnt_hold_o``
     - out
     - 2
     - No new ACT or CAS to the rank
   * - ``mnt_gnt_i``
     - in
     - 1
     - The offered command is picked in this cycle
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
     - Refresh debt of the rank, 0 when none is owed, saturating at 31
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
   * - ``urgent_pending_i``
     - in
     - 1
     - An urgent request is queued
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
