Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. A second review of the
plan followed. Each row below gives the failing case they showed, its
severity, the fix that went into the specification, and the test or run that
covers it. A row whose test does not exist yet says so, and the test plan
lists it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The DQS tree slows by one tap and holds. Tracking added the absolute
       offset to the codes in every window, so they ran away by one tap per
       window.
     - High
     - The target code is the trained code plus the rounded product of the
       count delta and the gain, and the active code moves toward it. The
       baseline never moves.
     - ``trk_step_hold``, both builds, steps of 3 taps up and down: the
       residual is checked for 200 us after the step, and every tracking
       code is matched to the reference model after every window. Each row
       runs with and without command bus training before the baseline.
   * - Each rank's oscillator was read every 16 us from a run 16 us old, and
       the gate moved one tap per 16 us, equal to the drift rate, so the
       large build lagged about three taps.
     - High
     - Every window reads and restarts every rank's oscillator and samples
       every rank's DQS edge with its own tracking sampler.
     - ``trk_residual``, both builds, both directions: 1 ms at one tap per
       16 us on every rank of every channel with the 8 us period, the
       residual checked against the models' true positions, with and without
       command bus training before the baseline.
   * - A REFab or WRITE just before the acknowledge holds the first command of
       the window, which the window budget ignored.
     - High
     - The timing counters see the controller's commands. At the acknowledge
       the pending wait plus the program's worst case is compared with the
       limit, and the window is released at once when it does not fit.
     - ``trk_pre_ack`` with a REFab, a WRITE and a READ right before every
       acknowledge, both builds, and the blackout target printed by every
       tracking run. ``trk_ctrlupd`` offers ctrlupd windows right after
       REFab and PRE commands, which the block must refuse or take by the
       fit rule. ``init_after_traffic`` covers the same gaps before an
       initialization.
   * - No pass at any VREF, or a watchdog expiry at a row outside the CA
       eye, left the CA codes and VREF(CA) at sweep values, so the exit
       commands were not decodable and the device stayed in CBT.
     - High
     - While CKE is still low, cleanup restores the CA and CS codes, drives
       and strobes the saved VREF(CA) and waits ``T_VREFCA_LONG`` before the
       exit commands.
     - ``abort_worst`` with the CS code, every CA code or the VREF(CA) row far
       outside the eye, ``watchdog_worst``, and ``cbt_eye_stop`` and
       ``cbt_no_eye`` after a complete sweep, both builds.
   * - ``rst_n`` pulses in mid-CBT with ``dfi_init_start`` held high, the
       table flops clear and training restarts with zero timings while table
       writes are refused.
     - High
     - A ``TABLE_VALID`` bit that reset clears. No initialization is accepted
       until it is set, and the table is writable while no channel trains.
     - ``reset_mid_cbt``, ``first_clock`` and ``cbt_reset_phase`` (reset in
       the sweep, the eye job and the re-centering), both builds.
   * - The training budget left out device power-up and paced CBT probes
       faster than ``tCACD`` allows.
     - High
     - The default test table keeps JEDEC-derived values for every repeated
       time and lists its shortened power-up waits. CBT pulses are paced by
       ``T_CACD`` from the table.
     - ``cbt_budget``, both builds and both set points: 64 VREF(CA) rows with
       the default table, every channel started in the same clock so that the
       eye jobs queue,
       the DFI clocks of each rank's CBT printed and held to 400,000. The
       full-training target needs the remaining steps.
   * - Two-dimensional sweeps set every bit to one absolute delay, so the
       composite eye of skewed bits shrank to their overlap.
     - Medium
     - Every 2-D sweep follows a per-bit deskew and sweeps a common offset.
     - For CBT, ``cbt_accuracy`` on the review's case (``skew30`` rows, eyes
       40 taps wide with 30 taps of CA skew) and on seeded eyes of every
       shape with 30 taps of skew, both builds. For the read and write DQ
       and DBI groups, ``dqt_train`` (``read``, ``write`` and ``accuracy``
       rows, both builds) with 30 taps of skew over the 18 lanes of each
       group, every trial matched to the reference model and the accuracy
       target held in the ``accuracy`` rows.
   * - The argmax picked the VREF row by the single longest run, so noise
       chose the row on flat-topped eyes.
     - Medium
     - Rows within a run margin of the best form a tie set, and the chosen
       row is the middle of its first and last rows.
     - ``cbt_accuracy`` on the review's case (``ellipse60`` rows, elliptical
       eyes 60 taps wide and 32 rows tall) and on elliptical, diamond and
       flat-topped eyes, all with 5% edge noise and every miss printed, both
       builds. Eyes centred within a few rows of the first swept row are
       chosen 2 to 3 rows high, because the tie set is cut there
       (``accuracy_edge`` rows, a listed known issue).
   * - A retrain at 4x refresh stopped refresh for hundreds of microseconds.
     - Medium
     - A warm start issues REFab at the scaled ``tREFI`` between probes and
       leaves write leveling and CBT to refresh when the owed count nears the
       postponement limit. CBT also leaves while its eye job waits. On the
       way back it enters CBT again and writes every CS and CA code that the
       step has written with its last value.
     - ``dqt_refresh``, both builds: a warm retrain of the DQ steps with
       MR4 at four times the nominal rate at each set point, the owed count
       of every rank checked by the testbench and the device model in every
       clock, and the ``wl_leave`` rows, in which write leveling must leave
       its mode to refresh. The ``cbt`` rows retrain with command bus
       training as well, which leaves CBT 40 to 53 times per rank and is
       replayed through the reference model as one session per rank. In
       the small build a rank owes 8 refreshes, the limit, so that case
       passes with no margin.
   * - A late phyupd acknowledge held the stagger grant with no bound, and a
       ctrlupd window could leave a phyupd request behind.
     - Medium
     - A request is withdrawn after ``T_PHYUPD_RESP`` with a protocol error,
       a ctrlupd is not acknowledged while the channel's own request is
       pending, and a late acknowledge is ignored and flagged.
     - ``trk_late_ack`` with channel 0 acknowledging after 240 and 300
       clocks and never, both builds, with the residual target on the other
       channels, and ``trk_ctrlupd``, in which every channel must take
       ctrlupd windows while the checker holds the grant and the pending
       phyupd rule. The top-level monitor checks that no two channels are in
       a window at once in every test.
   * - A window asked for at once to finish a step-limited change re-read the
       oscillator before its run had ended.
     - Medium
     - Such a window applies the remainder only.
     - ``trk_step_limit``, both builds, a step of 6 taps with a step limit
       of 1, with the device model flagging any count read before its run
       has ended, with and without command bus training before the
       baseline.
   * - Smaller cases without a worked example: tracking state per set point,
       an abort that must cancel a queued eye job, saturation of tracked
       codes, and APB reads with at least one wait state.
     - Low
     - Each is in the specification.
     - APB wait states in ``regs``. The abort of a queued or running eye job
       in ``cbt_eye_stop``. Tracking state per set point in
       ``trk_other_sp``, which tracks set point 0 with its own baseline and
       returns to the state of set point 1. ``trk_saturate`` holds the
       write DQ targets at 127 and checks the flag. ``trk_edge_sat`` holds
       every sampler at combined tap 0 and checks the flag.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - First training of the 4266 MT/s set point with the CA eye far from
       the default codes. The MRW that enters CBT is sent at full rate over
       the untrained bus and is misread, and so is the cleanup's exit.
     - High
     - A cold start that names set point 1 trains it at a borrowed clock. The
       CBT entry and exit go out at the set point 0 clock with the codes of
       the step start, and the trained codes are put back with CKE low before
       the operating switch.
     - ``cbt_far_eye``, both builds, two seeds, with the checks of
       ``sp_cold``.
   * - The block sent commands while the controller was still changing the
       clock after dropping ``dfi_init_complete``.
     - High
     - Every initialization follows the DFI frequency-change sequence. The
       block sends nothing while ``dfi_init_start`` is high and starts work
       only after it falls.
     - The controller model holds ``dfi_init_start`` high for a random time
       in every test and checks that no command is sent meanwhile.
   * - On return to a tracked set point after a long stay at the other one,
       traffic resumes with stale drift correction.
     - High
     - A restore of a tracked set point runs each rank's oscillator, applies
       the full write offset and searches the read DQS edge again before
       ``dfi_init_complete``. The rule is in the unit specification.
     - ``trk_other_sp``, both builds: 320 us at set point 0 while the model
       drifts, counted from the departure, then the residual checked from
       the first clock of traffic back at set point 1, and the re-acquired
       write codes matched to the reference model's offset. The ``default``
       rows train set point 0 with command bus training inside the stay.
       ``trk_stop`` aborts the re-acquire or stops it with
       ``dfi_init_start`` and checks the re-acquire that follows.
   * - After a cleanup timeout the devices were reset but later treated as
       initialized, and the other set point was restored onto them.
     - High
     - The reset fallback runs the full device initialization and clears the
       trained flags of both set points. The step unit is drained before the
       sequencer takes the engines back.
     - ``cleanup_timeout``, both builds, with the cleanup bound cut at three
       points of the cleanup.
   * - A failed warm retrain restored untrained defaults and let traffic
       resume on them.
     - High
     - A failed or aborted run restores the set point's last complete result
       set when one exists, and uses defaults only when none does.
     - ``retrain_fail``, both builds. ``restore_full`` checks every code of a
       restore against the stored set.
   * - The read gate's tracked edge stops at fine tap 127 although the coarse
       field could carry it.
     - Medium
     - Taps per CK are a table value per set point. Tracking carries and
       borrows between the coarse and fine fields of the gate and the
       tracking sampler and saturates only at the ends of the combined range.
     - ``trk_gate_carry``, both builds: edges near fine tap 117 drifting
       later past 127 and back, matched to the reference model's carry after
       every window. ``trk_borrow`` carries the edges into the coarse field
       at set point 0 and drifts them back until every byte borrows below
       fine tap 0.

Review of set-point clock switching
-----------------------------------

A third review covered the plan's rule that the block chooses the clock. Its
rows give the failing case, the severity, the fix and the test that covers
it. The tests are listed in the test plan under set-point clock switching.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Four channels move to untrained set point 1 and channel 2 fails CBT.
       It exits at set point 0 and enters MC while the others still need the
       switch to set point 1, which is never made while a channel is in MC,
       or it waits and enters MC at the set point 1 clock with FSP-OP 0 and
       untrained codes.
     - High
     - A change runs in phases with a barrier before every switch, and no
       channel raises ``dfi_init_complete`` before the operating switch. A
       channel that could not train the target keeps its devices in reset
       and completes with the reset held code.
     - ``sp_stop`` with one channel failing CBT (``fail``), aborted
       (``abort``) or timing out its cleanup (``cleanup``) at the borrowed
       clock during a cold start that names set point 1, both builds. The
       other channels must complete at set point 1 with both set points
       trained, and every completion must follow the last switch.
   * - The controller starts channel 0 three clocks before channels 1 to 3.
       Each side sees the other in MC and gives up, and every channel
       completes at set point 0 while the controller moves to set point 1.
     - High
     - A change gathers every channel, opens no new update window and gives
       up with the clock error only after ``T_SKEW`` plus ``T_PHYUPD_RESP``
       plus ``BLACKOUT_LIMIT`` clocks.
     - ``sp_change`` with init starts skewed up to the limit (``skew`` rows),
       ``sp_phyupd`` with one channel inside a phyupd window when the change
       starts, and ``sp_skew_past`` with one channel late past the limit,
       both builds. The reference model's rule decides when the change must
       give up. ``sp_switch_late`` stalls a switch past ``T_SW_MAX``.
   * - Channel 0 retrains at set point 1 while the controller starts a change
       to set point 0 on the other channels. The clock drops under channel 0
       in the middle of its CA sweep, or the coordinator alternates between
       the two set points.
     - High
     - One target at a time. An initialization that names another set
       point waits for the running change, and a retraining channel whose
       ``dfi_init_start`` rises again is cleaned up at its own clock first.
     - ``sp_sweep``, both builds: the change to set point 0 starts in channel
       0's sweep. No device may be in CBT at the switch, channel 0 must
       leave CBT at the set point 1 clock, and its stored set point 1 result
       must stay as it was. ``sp_restart``, both builds, raises
       ``dfi_init_start`` of one channel again after the operating switch of
       a change. Its new initialization must wait for the change to end and
       restore without a switch.
   * - A first training of set point 1 in a warm start cannot refresh the
       ranks that wait while another rank trains at the borrowed clock,
       because their CA bus is untrained there.
     - High
     - A set point above 0 is first trained only in a cold start, which
       trains set point 0 first when it is untrained. Outside a cold start
       such an initialization fails at once with the untrained code.
     - ``sp_untrained``, both builds: set point 1 named after a cold start at
       set point 0 must fail at once without a command or a switch, a cold
       start that names set point 1 must then train set point 1 alone, and
       a second one at the set point 1 clock must be refused with the clock
       code. ``sp_cold`` and ``cbt_far_eye`` check a cold start that trains
       both set points and ends with every device at FSP-OP 1.
   * - Set point 1 is left for 100 us and restored. The read DQS edge comes
       back about 6 taps off and closes at one tap per 16 us.
     - High
     - A restore of a tracked set point re-acquires before
       ``dfi_init_complete``.
     - ``trk_other_sp``, listed with the tracking tests. The changes between
       trained set points in ``sp_change`` check every restored code against
       the stored set.
   * - Another channel's device initialization at set point 0 takes 2.2 ms
       with production power-up waits, longer than the stated bound on a
       channel's wait for a switch.
     - Medium
     - Channels reach each barrier within their own step watchdogs, and the
       watchdog of a borrowed CBT step stops while its channel waits at a
       barrier.
     - ``cbt_borrow_watchdog``, both builds: one channel's borrowed step
       expires in its eye job, queued behind the other channels' jobs. The
       test checks the cancel, the cleanup at the set point 1 clock with CKE
       low, the switch back only after it, the exit and the reset hold, and
       that the other channels complete at set point 1. Because the
       watchdogs are block-wide and restart at every barrier, no other
       channel is still working at the borrowed clock when the bound
       expires. ``cleanup_timeout`` at set point 1 checks that the fallback
       reset comes within the watchdog bounds plus one switch.
   * - Each channel's CBT exits were spaced by the eye queue, so the switch
       budget counted one switch per channel.
     - Low
     - With barriers every switch is shared by all channels, two per rank
       and one operating switch per cold start that names set point 1.
     - Every test of a cold start that names set point 1 checks the number
       of switches against the reference model. The full-training target is
       not measured, because the remaining training steps are not built.

Review of the release changes
-----------------------------

A fourth review covered the changes of this release: the cold start that
names set point 1 at its own clock, CS re-centred at the chosen VREF(CA), the
boot VREF apart from the first swept row and the CBT record kept per set
point. The tests are listed in the test plan under the release tests.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A warm retrain at set point 1 waits with its eye job queued behind
       three others for about 80,000 clocks in CBT, with no row or probe
       boundary, and refresh is lost.
     - High
     - A cold start waits in CBT during the eye job. A warm start leaves
       CBT while its job waits.
     - ``dqt_refresh`` with ``+cbt`` at four times the nominal rate, every
       channel's eye job queued together, the device model checking the
       refresh intervals, and ``rel_refresh_4x_cbt_owed`` with the owed
       checker ``pgw_owed_chk`` built from the DFI command stream.
   * - Every CS pulse carries one pattern. A coarse step moves CS out of its
       window, the feedback lanes still hold the pattern and the probe
       passes, so CS lands near the top of the range.
     - High
     - Each scored CS pulse carries the complement of the last pattern that
       the device captured, and passes only when every feedback bit differs
       from what the lanes held before it, so a missed pulse fails. CS is
       centred again at the chosen VREF(CA).
     - ``cbt_cs_range``, CS eyes drawn across codes 20 to 107, with the CS
       accuracy printed. The device model keeps its feedback lanes at the
       last captured value when it misses a pulse, and the replay matches
       every pulse's pattern to the reference model. The small row meets
       the target on the released RTL (16 of 16 eyes), and in
       ``cbt_cs_narrow_skew30`` (30 taps of CA skew, the eye narrow at the
       boot VREF(CA)) the borrowed step still fails in 10 of 16 eyes, a
       listed known failure whose cause is not isolated.
   * - After a device reset the FSP 1 copy holds the boot VREF values while
       the stored codes of set point 1 are restored, and the restore's first
       commands go out at set point 1 at an untrained VREF.
     - High
     - Device initialization marks both copies as holding initial values,
       and before a switch into a marked set point each channel writes the
       stored VREF fields into that copy at set point 0.
     - ``rel_cold_again`` from the set point 1 clock and with ``+from0``
       from the set point 0 clock: the FSP 1 VREF(CA) and VREF(DQ) fields of
       every device at the operating switch must equal the stored set. A
       change to set point 1 after the device-reset fallback is not tested.
   * - A re-centering search leaves CBT for refresh in mid-search and drops
       its pass state, runs to the end of the range and stores a code about
       25 taps off. The rest of the row is measured at the exit VREF(CA).
     - High
     - The search keeps its state across the leave. The way back drives the
       row's VREF(CA) and the probe codes again, sends one unscored pulse and
       repeats the interrupted probe.
     - ``dqt_refresh`` with ``+cbt`` at four times the nominal rate, with
       ``CS_PATTERN`` drawn and set to 0x00 and 0x3F (``rel_refresh_cs00``,
       ``rel_refresh_cs3f``): every pulse, the unscored one included, is
       matched to the reference model, and the replay prints the phase of
       every leave. Since the pull-in before every entry no such leave falls
       in the coarse part of a CS search there (``rel_refresh_leaves``, a
       listed known failure), so ``leave_search`` runs with ``REF_PULLIN`` 1
       and 3 and fails unless ways back fall in the coarse, binary and linear
       parts of both a CS and a CA search, at set point 0 and 1, both builds.
   * - A watchdog expiry at a row outside the eye drives that row's VREF(CA)
       in the cleanup, so the exit is not decoded, or a retrain at set point
       1 restores set point 0's VREF(CA) into FSP 1.
     - High
     - A committed VREF mirror per rank and FSP copy, set to the boot value
       at device initialization and changed only by committed values. The
       cleanup restores the value of the copy that the step writes.
     - ``rel_sweep_watchdog``: an expiry at the first and at the last row of
       a sweep that brackets the eye, in a cold start at set point 0 and in
       a warm retrain at set point 1. Every device must be out of CBT with
       the committed VREF(CA) in the copy of the step, and the other copy
       unchanged.
   * - Software aborts while a retrain of set point 1 writes its result set,
       after the new CA codes and before the VREF(CA) row slot, and every
       later restore mixes new codes with the old row.
     - Medium
     - The write of a set completes before an abort, a watchdog expiry or a
       new ``dfi_init_start`` takes effect.
     - ``rel_store_abort``: aborts of every channel at clocks spread over
       the end of a retrain, each followed by a restore. Every rank's stored
       set must equal one whole set of the two eye placements, and the PHY
       codes after the restore must equal it. ``leave_store_abort`` finds
       the clocks of the write from the result store unit's ``store_busy``
       and lands an abort, and in other runs a rise of ``dfi_init_start``,
       in every clock of it (257 clocks in the small build, a spread in the
       CI row and the large row), each followed by a restore of one whole set.

Review of the refresh pull-in and the VREF commit rules
-------------------------------------------------------

A fifth review covered the refresh pull-in before every mode that blocks
refresh, the commit of a VREF mirror by the command that sets the device, and
the FSP copy write as a step of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At four times the refresh rate the controller has postponed 8
       refreshes when it raises ``dfi_init_start``. The block counts from
       0, pulls in and leaves CBT at its own count, so the true count passes
       the limit. A warm retrain that ends in the device-reset fallback owes
       refreshes that can never be paid.
     - High
     - The interface asks for each rank's refresh to be current at
       ``dfi_init_start``. The block pulls in up to ``REF_PULLIN`` before
       every entry into CBT or write-leveling mode and every way back,
       leaves the mode when the count plus the way back would reach
       ``REF_POSTPONE``, and hands every rank back at zero, waiting out
       credit. A device reset clears the count.
     - ``ref_cbt`` and ``ref_wl`` at 1x, 2x and 4x with limits 2, 4 and 8,
       ``ref_fallback`` and ``ref_stopped``, both builds, with the owed
       checker failing past either limit and on anything but zero at
       ``dfi_init_complete``. A restore at the set point 1 clock applies the
       CA and CS codes of every rank first and opens refresh then, so
       ``ref_sp_change_s742_large`` (4x, limit 2) stays within the limit, and
       a restore stopped there holds the devices in reset, which clears the
       count (``ref_stopped_s7612``, pull-in limit 2).
   * - A warm change from set point 0 to 1 at four times the rate with a
       limit of 4. Each channel dropped CKE at count 0, and the barrier wait
       and switch took about 5.2 tREFI.
     - High
     - Channels wait at a barrier with CKE high and refreshing, and pull in
       and drop CKE only once every gathered channel has arrived.
     - ``ref_sp_change`` at 1x, 2x and 4x with limits 2, 4 and 8, both
       builds.
   * - The first cold start after power-up names set point 1. Device
       initialization marks both FSP copies, and the switch into the
       untrained set point 1 first writes its stored VREF fields, which were
       never written.
     - High
     - The copy is written only for a set point with a valid stored set. An
       untrained set point keeps the values of the initial MRW list, which
       match its mirror.
     - ``rev_fsp_first``: the first cold start after reset that names set
       point 1, with the device's FSP 1 VREF fields checked before the first
       switch. ``rel_cold_again`` covers the write for a trained set point 1
       from both clocks.
   * - Software aborts a channel's FSP copy step after its MR12 write. The
       cleanup restores the boot values, and the channel switches to set
       point 1 with codes trained at the stored VREF(CA).
     - Medium
     - The copy write and the wait for the set point 0 clock before it are
       step 13 under ``WDOG[10]``. A channel whose copy step is aborted or
       passes its bound holds its devices in reset across the switch and
       completes with the reset held code and failed step 13.
     - ``rev_fsp_copy``: an abort of the copy step in a cold start naming
       set point 1 at the set point 1 clock, from set point 0 and through set
       point 0, and ``WDOG[10]`` expiries, in both builds. The stopped
       channel must complete held in reset with error 9 and failed step 13,
       and the others normally. ``pgw_step_bound_chk`` times both parts.
   * - The eye job picks VREF(CA) row 34 and the block sets it over DQ in
       CBT mode, but no mode-register write carries it, so the mirror keeps
       the boot row 20. An abort in the next warm retrain restores row 20
       under CA codes trained at row 34.
     - High
     - A value is committed in the clock in which the command that sets it
       in the devices is issued. The strobe that sets the chosen VREF(CA)
       over DQ in CBT mode commits it, as the field writes of a restore and
       the chosen VREF(DQ) write do, and a sweep row never commits.
     - ``rev_vref_warm``: a warm retrain aborted in mid-sweep after a cold
       training whose chosen row differs from the boot row, with the
       device's VREF(CA) after the cleanup checked. ``dly_unit`` and
       ``seq_res_unit``: commits, restores of the step's copy and boot
       loads against a model in every clock, and each field write of a
       restore committing in its issue clock. An abort and the restore bound
       stop a restore before its next request, so ``rev_vref_restore`` stops
       one between its apply and its VREF field writes (an abort in s737 and
       the large s755, the bound in s747) and then aborts the next CBT step
       in mid-sweep, and ``stop_restore_abort`` aborts restores at every
       clock with the mirrors compared with the devices.

Findings of the CS probe tests
------------------------------

These findings came from top-level tests and probes of the design after the
fourth review, not from a review. The failing cases were run on the RTL
before the fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``CS_PATTERN`` 0x00 and set point 1's CS eye away from
       ``DEFAULT_CODE`` at the boot VREF(CA). The priming pulse of the
       borrowed step is missed, the lanes stay at zero and every scored pulse
       carries 0x00, so each capture reads as a miss. Every attempt ends with
       no pass, and both channels are held in reset.
     - High
     - Until the lanes first change after a priming or unscored pulse,
       every scored CS pulse counts as captured for the choice of the next
       pattern, so the pulses alternate and one of any two captured pulses
       changes the lanes. A first rule, which sent the captured pattern
       itself whenever its complement equalled the lanes, failed
       ``tb_cbt_far_eye_s91_small``, whose CA eyes at set point 1 all lie
       outside the step-start codes, so that the device captures every CA
       bit inverted, and was replaced. Pulses that carried the lanes' value
       remained while the lanes had not yet changed, so every CS pulse
       reads the lanes first and, when its pattern equals them, carries the
       pattern XOR 0x15, or for scored pulses in a row 0x15 and 0x2A in turn,
       so that no captured pulse can reproduce the lanes whichever CA bits
       the device inverts.
     - ``cbt_cs_lockout_cs00`` and ``cbt_cs_lockout_cs3f`` (CS eye centred
       at codes 34 to 36, 40 to 44 taps wide). On the RTL before the fix the
       0x00 row fails all 8 trainings with this lock-out. The 0x3F row fails
       5 of 8, from the flipping CA bits of the next row, because the
       model's lanes read zero after entry and 0x3F cannot lock there. The
       reference model's self-test misses the priming pulse with the lanes
       at the pattern, for 0x00 and 0x3F, and runs the CS centering with
       every CA bit captured inverted. ``rev_cs_cold`` and ``rev_cs_warm``
       (s775 to s780, with a missed unscored pulse) count every CS pulse that
       carries the lanes' value, ``csp_patterns`` runs CS centering over a
       spread of patterns with a missed priming pulse and inverted CA bits,
       and ``csp_mask_leave`` makes ways back inside a CS centering with every
       CA bit inverted, which catches a planted copy that does not restart
       the mask sequence. Each fails on the RTL before the mask rule.
   * - With 30 taps of CA skew and an eye narrow at the boot VREF(CA), a CA
       bit at the step-start code sits at the edge of its eye and flips from
       one capture to the next. A captured CS pulse then fails the rule that
       every feedback bit must change, and set point 1's CS centering finds
       no pass in 10 of 16 eyes. The lock-out above is not the cause, because
       the priming pulse is captured there.
     - High
     - A CS pulse passes when its feedback differs from the lanes in any bit.
     - ``cbt_cs_narrow_skew30``, both builds, with the CS code counted in
       the accuracy target. The reference model's self-test flips a CA bit
       in every other capture of the CS searches.
   * - The command engine drives a CBT pulse's pattern in the pulse's own
       clock only, so a CS delay that moves the device's sample into another
       clock of the ``T_CACD`` slot samples CA zero.
     - Medium
     - The engine holds the pattern on CA, with CS low, until its next
       command other than ``WAIT``.
     - Not covered. The device model samples CA in the pulse's own phase.
   * - A warm start leaves CBT for refresh after the final codes, in the CS
       re-centering. The leave restores the VREF(CA) mirror from its
       snapshot after the final codes had committed row ``R``, so the result
       slot keeps the step-start VREF(CA) (0x60 against 0x65 in
       ``tb_restore_s121_large``).
     - High
     - The way back writes row ``R`` into the mirror slot again before its
       apply.
     - ``tb_restore_s121_large``, whose VREF(CA) slot is checked against
       the chosen row's code and the reference model.

Review of the release tree
--------------------------

A reading of the release tree with a CI run from a clean clone gave the
findings below, beside those of the refresh pull-in, the FSP copy step, the
VREF mirror and the CS lock-out, whose rows are in the sections above.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``tb_sp_untrained_s631_large``, ``tb_sp_untrained_s632_large`` and
       ``tb_sp_untrained_s632_small`` passed before the release changes and
       were then listed ``known`` with no line in the known issues. At the
       time a cold start that named set point 1 at its own clock left FSP 1
       at the boot VREF values before the operating switch.
     - Medium
     - The FSP copy write, which is the copy step, writes the stored fields
       before the switch. The rows pass on the current RTL, and the small
       row, which the earlier change of status missed, is a passing row.
     - The three ``sp_untrained`` rows, run on the current RTL.
   * - Rows were marked ``known`` only because they had not run on the
       released RTL (``rel_step_en``, ``rel_cbt_record``,
       ``rel_store_abort``, ``rel_sweep_watchdog_last_sp1``,
       ``rel_cold_again_retrain`` and ``rel_trk_residual_full``, large).
     - Low
     - Every such row was run. Those that pass are passing rows.
       ``rel_trk_residual_full_s722_large`` failed on the testbench's wait
       for training, which was shorter than the full sequence of the large
       build. The wait is three million clocks. Every row that stays
       ``known`` has its own line in the known issues.
     - The rows themselves, in ``make regress``.
   * - ``pgw_cbt.v`` and ``pgw_seq.v`` held about 750 and 720 lines of
       logic, past the split size of about 600.
     - Low
     - ``pgw_cbt_mode`` holds CBT's mode entry, exit, cleanup and refresh
       leave, and ``pgw_seq_stat`` holds the sequencer's run status and the
       choice of each failure's error code. The step order moved into
       ``pgw_seq_ctl`` (about 530 lines of logic), and ``pgw_seq`` keeps the
       unit instances and the merges of the command and delay-register
       sources (about 330).
     - Each split proved equal to the module before it at its ports with
       the equivalence checker (``tools/equiv_split.sh``), with one and with
       two ranks.

Findings at the ports
---------------------

Top-level runs of legal inputs at the ports, in both builds with the default
test table, gave the findings below. Each failing case was run on the RTL
before its fix, and each test fails there.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An abort or a ``WDOG[0]`` expiry inside the device initialization
       ended the run with the devices still in reset or without their
       mode-register list, and no hold followed, so the controller's
       ``dfi_reset_n`` released devices that nobody initialized. After a
       trained first start, the restore then sent an MRW with ``RESET_n``
       low.
     - High
     - A stopped device initialization takes the defaults, drives the
       devices into reset and completes with the reset held code, failed
       step 0 and, for an abort, ``ABORTED``. An abort in the clock in which
       the initialization starts is taken too.
     - ``port_devinit_stop`` (abort from 1 to 1,100 clocks after the fall,
       after a trained start, and ``WDOG[0]`` expiries), both builds.
   * - The software cold-start mark and the devices' need of an
       initialization were one flag. A start abandoned without a command
       kept the mark, so a later warm start reset the devices, and
       ``STEP_EN[0]`` clear made the first start after reset run warm with
       the devices in reset.
     - High
     - The devices' need is its own flag, set by reset, a reset hold and
       the start of every device initialization and cleared when one
       completes, and it forces the initialization. The software mark is
       consumed at the acceptance, and ``STEP_EN[0]`` clear skips only a
       marked start.
     - ``port_cold_mark`` (both clocks) and ``port_cold_first`` (first start,
       restart inside the initialization, after a hold and after the
       fallback), both builds.
   * - A write-leveling failure at the set point 1 clock with no stored set
       entered MC with the default codes, and the next initialization sent
       its MR13 write at that clock with codes that do not decode there. A
       change to set point 0 after a restore stopped at the set point 1 clock
       did the same.
     - High
     - After the operating switch a failure with no stored set holds the
       devices in reset, and a change to set point 0 with codes untrained
       for set point 1 holds the devices instead of writing FSP-OP.
     - ``port_sp1_codes`` and ``port_seq_restore_stop``, with set point 1
       eyes away from the default code.
   * - An abort met the MRW that enters write leveling while the command
       engine still held it. The MRW went out, the cleanup skipped the exit
       write, and MR4 reads and REFab reached the rank in write leveling.
     - High
     - The mode follows the value of each field write that the engine
       takes, and the refresh hold starts in the clock in which the entry
       write is presented.
     - ``race_wl_abort`` (aborts 5 to 30 clocks after the fall, one clock
       apart) and ``race_wl_reentry`` (aborts at the re-entry after a
       refresh leave at four times the rate), both builds.
   * - ``mc_dfi_init_start`` high for one to three clocks inside an update
       window with reads in flight was never accepted, and the channel stayed
       in UPD with its phyupd request high.
     - High
     - A start seen in a window is kept with its set point and accepted once
       the window's commands have returned. Tracking takes no window handed
       over while the start is high, and an owner may withdraw a command in
       the clock after a clock with the start high.
     - ``race_upd_start`` (starts of 1, 3 and 60 clocks in phyupd and
       ctrlupd windows), both builds.
   * - A full tracking program with one rank and one burst ended 29 clocks
       after its first command against ``W - 4`` = 27, because the write
       offset left an eight-clock pipeline late, and with ``T_MPC`` below 4
       the last MPC's response outlasted the formula's term.
     - High
     - The offset pipeline takes six clocks, and ``W`` counts the last MPC
       with ``max(T_MPC, 4)``.
     - ``race_trk_len`` (one to three bursts, ``T_RDLAT`` 2, remainder
       windows), both builds, and ``kill_trk_mrr`` s803 and s804.
   * - A warm channel gathered in a change to set point 1 with a cold channel
       that needs the borrowed CBT step waited with CKE low and no REFab
       through that step (190,000 to 300,000 clocks a rank) and owed 9 to 29
       refreshes against 8.
     - High
     - The coordinator gives up such a change at the gather, with the clock
       error, the failed interrupt and no command. Software then runs a cold
       start on every channel.
     - ``ref_borrowed``, both builds, at 1x and 4x, with the owed checker
       armed and the recovering cold start checked.

Findings of the restore and initialization tests
------------------------------------------------

These findings came from a reading of the restore paths and from the stop
tests written for them. Each failing case was run on the RTL before its fix,
and each test fails there.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Both set points are trained with set point 1's CA and CS eyes away
       from ``DEFAULT_CODE``. A restore of set point 1 at its own clock is
       stopped by ``WDOG[9]`` before it applies its codes. The run completes
       with every CA and CS code at ``DEFAULT_CODE``, the devices out of
       reset at FSP-OP 1, and the controller's next WR and REFab reach
       devices that cannot decode them, so their data is lost.
     - High
     - At the set point 1 clock a run never hands the defaults over. A
       restore stopped there, by its bound or an abort, drives the devices
       into reset and completes with the reset held code, keeping the
       stored set and the trained flag. The device reset clears the owed
       refresh count.
     - ``stop_sp1_restore`` (CI small, large in ``make regress``), with
       controller traffic after the stop and recovering cold starts, and
       ``restore_watchdog``, ``ref_stopped``, ``port_seq_restore_stop`` and
       ``rel_warm_stopped`` at the set point 1 clock.
   * - An ``ABORT`` written while ``CH_STATE.STEP`` shows the restore was
       ignored, and the restore bound ended a restore only before its next
       slot read, so no stop landed between its apply and its VREF field
       writes.
     - Medium
     - An abort and the bound stop a restore before its next command or
       delay request. At the set point 0 clock the run takes the defaults
       and completes aborted, at the set point 1 clock it holds the devices.
     - ``stop_restore_abort``: an abort at every clock of a restore at each
       set point (a spread in CI, every clock in ``make regress``), with the
       mirrors compared with the devices and the next CBT step aborted in
       mid-sweep.
   * - An abort 517 clocks after the start of a restore at the set point 1
       clock, in its wait before the re-acquire, met an MR4 read that the
       refresh unit had taken. The read reached the devices after the
       defaults, at the set point 1 clock, just before the reset hold.
     - Medium
     - A stopped restore at the set point 1 clock closes refresh and takes
       the defaults only once the refresh unit's command has gone out.
     - ``stop_restore_abort`` at every clock (``tb_stop_restore_abort_sp1_s1004_small``,
       which failed in the release regression before the fix), with the
       checker of commands at untrained codes.
   * - A cold start that names set point 1 at the set point 1 clock sent
       the device initialization at the set point 0 clock with set point 1's
       trained CA and CS codes, which the devices missed.
     - High
     - Every device initialization takes the defaults before its first
       command.
     - ``stop_init_codes`` from both clocks, both builds: every command of
       the initialization must carry ``DEFAULT_CODE`` at the set point 0
       clock. A bound checker requires the defaults before every
       initialization.
   * - The bound ``WDOG[10]`` of the copy step's wait for the set point 0
       clock was loaded a clock before ``CH_STATE.STEP`` showed 13.
     - Low
     - The bound loads in the first clock that shows 13, as the write's
       does.
     - ``stop_copy_step`` stops both parts by an abort and by ``WDOG[10]``
       at every clock. Its wait rows (s1008 and s1009) still fail, because
       the test expects one bound to separate the wait from the later
       write, which shares it (a listed known failure).
   * - The FSP copy step writes set point 1's VREF fields into the delay
       unit's VREF slots, which hold set point 0's values then, so a later
       result set of set point 0 could store them.
     - Low
     - No sequence was found that writes set point 0's set after a copy
       without restoring or training it first. No change.
     - ``stop_sp0_slots`` with and without a retrain that writes the set
       with every training step disabled: the stored slots 51 and 52 of set
       point 0 must hold set point 0's own values.

Findings of the restart tests
-----------------------------

These findings came from the restart tests and the refresh unit's proofs. Each
row that names a fix was run on the RTL before it and fails there, unless the
row says otherwise. There, every restart row with a non-zero count at the
restart's fall failed, and the rows that restart at zero passed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A warm retrain at four times the nominal refresh rate is restarted for
       1 to 6 clocks while a rank in CBT owes 4 REFab. The fall cleared the
       count, so the 4 REFab were never sent and the rank was handed back
       owing them, with the controller free to postpone 8 more. A restart
       after a pull-in handed the rank back up to 9 REFab ahead.
     - High
     - A restart hands nothing over. The refresh unit clears its counts,
       weights and MR4 state only at a fall that hands the channel over, and
       the count and its timer run on through the restart.
     - ``carry_warm_cbt``, ``carry_sp_change``, ``again_warm`` and
       ``midchange_sp``, with the owed checker counting across restarts. The
       refresh unit's bench and the proof ``ref_carry``.
   * - A cold start restarted inside CBT after its device initialization
       runs again as a warm start. The ticks of the old run's cleanup were
       not counted, so the rank was handed back owing one REFab.
     - Medium
     - After a cold run the count runs from the restart's fall until the
       sequencer accepts the new run.
     - ``carry_cold_init`` and ``redo_cold_step`` at the three rates.
   * - A restart whose new start is refused, or whose change gives up at the
       gather, completed at once while the rank owed refreshes or was ahead.
     - Medium
     - Such a run still waits for ``ref_idle``, so it pays the count or waits
       out the credit. The interface says so.
     - ``redo_refused`` (owing and ahead) and ``midchange_abandon``.
   * - A command that the block issues in the clock in which
       ``mc_dfi_init_start`` first reads high goes out, although the
       interface said the block sends no command while the signal is high. A
       read burst issued then keeps its second enable clock.
     - Low
     - None in the RTL, which cannot see the rise before the clock edge. The
       interface allows the command and its data enables in the clock of the
       rise only.
     - The controller model and the command engine's checker fail any
       command from the clock after the rise on. ``carry_warm_cbt`` s2003
       and s2004 and ``again_warm`` s2151 and s2173 send one in the clock of
       the rise.
   * - A restart during the reset fallback's device initialization was
       described as making the new run cold. The fallback runs its
       initialization to its end, so the new run is warm.
     - Low
     - The interface and the unit specification say that a restart does not
       stop the fallback's initialization.
     - ``carry_warm_cold``, run on the RTL with the rule in force only.
   * - The interface counted a warm start as gathered for every set-point
       change, while a change through set point 0 gathers only cold starts.
     - Low
     - The interface says that such a change gathers only cold starts and
       that a warm start runs after the change gives up.
     - ``rel_cold_again`` with ``+mc_ch`` covers a channel in MC. No row
       covers a warm start that meets such a change.
   * - The interface recovered a channel left in reset at the set point 1
       clock with one cold start. With another channel in MC, that cold start
       runs as a change through set point 0 and gives up.
     - Low
     - The interface gives the recovery of any reset hold: a cold start that
       names set point 0, then a start that names set point 1.
     - ``port_seq_restore_stop`` and ``rel_warm_stopped`` recover every
       channel of the block in this way. No row recovers one channel while
       another stays in MC. The fix is to the interface alone, so no row
       fails before it.
   * - A channel restarted before the operating switch of a warm change to
       set point 1 waits after the switch until the whole change has ended,
       with set point 0's codes at the set point 1 clock, so refresh stays
       closed. While another channel waits out the credit of a rank at the
       nominal rate, a rank of the restarted channel at four times the rate
       owes up to 19 REFab.
     - High
     - Not fixed. The rows failed on the RTL before the count change as well.
     - ``tb_midchange_sp_s2307_large`` and ``tb_midchange_sp_s2311_large``,
       known failures.
   * - ``CH_STATE.STEP`` reads 15 while a warm channel waits at the operating
       switch's barrier for a cold channel of the change, where the
       interface gives 12.
     - Low
     - Not fixed.
     - ``tb_midchange_sp_s2315_small``, a known failure.
   * - A planted copy of the refresh unit that kept the count running into
       a cold run after a restart passed the ``carry_`` rows, and the unit
       checker did not fire, because it compared its model of whether the
       count runs only at a restart's fall.
     - Low
     - The unit checker compares in every clock whether the count grows
       with its own model (``a_grow_runs``). The fault is a deliberate test
       bug on a copy, not a change of the design.
     - The planted copy fails ``tb_carry_cold_init_s2021_small`` and
       ``tb_redo_cold_s2201_small`` on ``a_grow_runs``.
