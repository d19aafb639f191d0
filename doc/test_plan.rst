Test plan
=========

The testbench drives ``pgw_top`` through its ports only. A controller model
sends traffic and the DFI handshakes, a PHY model turns the delay and VREF
codes into positions on the device models' eyes, and one LPDDR4X device model
per rank decodes every command, checks it against the table and answers
training. A C reference model over DPI, written from the specification,
receives the same trial stream and computes what the block must report. The
bound checkers in ``dv/checkers`` carry the unit and block invariants and are
active in every test.

Every test runs on both builds with fixed seeds, from a random initial state
of the design. ``make test`` runs the list in ``dv/tests/tests.txt`` and ends
with a line ``N passed, N failed``.

The rows ``tb_regs_s81_large_verilator`` and ``tb_regs_s81_small_verilator``
run the register test under Verilator, one per build, and
``eye_unit_1_large_verilator`` and ``eye_unit_4_small_verilator`` do the same
for the eye engine's own testbench, so that the testbenches stay ready for line
and branch coverage.

Tests in the current release
----------------------------

========================  ========================================================
Test                      What it shows
========================  ========================================================
``cbt_2d``                full CBT of every channel and rank over three or four
                          VREF(CA) rows with per-bit skew: every pulse, edge, row
                          store entry, eye job result and code matches the
                          reference model, the codes lie within 3 taps of the
                          device model's true centres, and the results store,
                          ``CH_EDGE``, ``CH_EYE`` and the row-store window agree.
                          Prints the DFI clocks of each rank
``cbt_accuracy``          the accuracy target on seeded elliptical, diamond and
                          flat-topped eyes with 30 taps of CA skew and 5% edge
                          noise, one cold start after another: every CA and CS
                          code within 2 taps and the VREF(CA) row within one row
                          of the true centres for at least 95% of the eyes. Prints
                          every miss and the figure per shape. The rows
                          ``skew30`` (eyes 40 taps wide, finding 7) and
                          ``ellipse60`` (elliptical eyes 60 taps wide and 32 rows
                          tall, finding 8) run the same test on the review's cases
``cbt_budget``            64 VREF(CA) rows with the default table and
                          configuration, every channel started in the same clock
                          so that the eye jobs queue. Prints the DFI clocks of
                          each rank's CBT and fails above 400,000
``cbt_wide_eye``          every eye wider than the delay range: every search clips
                          at both ends, every code is 63, the clipped flags are
                          stored and the chosen column is 63
``cbt_no_eye``            every eye closed at the swept rows (``no_pass``): each
                          attempt fails with no pass after the sweep and asks for
                          no eye job. With an eye minimum above any map value
                          (``no_eye_min``) each attempt fails with no eye and
                          ``CH_EYE`` reports it. The devices leave CBT with the
                          saved VREF(CA)
``cbt_island``            a pass island of 1 to 3 codes beside every eye: the
                          training matches the model and centres the eye
``cbt_reset_phase``       reset in the sweep, in the eye job and in the
                          re-centering, each followed by an APB transfer and
                          ``dfi_init_start`` in the first clock: the devices leave
                          CBT, the table is reloaded and the training completes
``cbt_eye_stop``          software abort of every other channel while its eye job
                          waits or runs, the others training to the end, and a
                          watchdog expiry in the eye job with retries: the job is
                          cancelled, ``CH_EYE`` keeps its value and the devices
                          leave CBT with the saved VREF(CA)
``passthrough``           random controller traffic before and after training,
                          with the one-clock checker on every signal in both
                          directions
``reset_mid_cbt``         reset during CS centering with ``dfi_init_start`` held
                          high: the devices leave CBT, the table must be reloaded,
                          training then completes
``first_clock``           an APB access and ``dfi_init_start`` in the first clock
                          after reset
``abort_worst``           software abort while the CS code (``cs``), every CA code
                          (``deskew``) or the VREF(CA) row (``sweep``) is far
                          outside the eye: the cleanup loads the saved VREF(CA)
                          with CKE low, the devices leave CBT, codes restored
``watchdog_worst``        the same with a step watchdog expiry in CS centering and
                          retries
``cfg_refused``           table and configuration writes refused during training
``regs``                  reset values, access types, refusals and wait states
``cbt_far_eye``           CA eye far from the default codes at set point 1, trained
                          at the borrowed clock in a cold start that names set
                          point 1, with every check of ``sp_cold``
``cleanup_timeout``       cleanup exceeds its bound: device reset and trained
                          flags cleared. At set point 0 the run is a retrain at
                          the set point 0 clock and the devices are initialized
                          again. At set point 1 the run is a cold start whose
                          borrowed CBT times out, and the devices stay in reset
                          with the reset held code. Both set points then train
                          again in cold starts
``retrain_fail``          a retrain whose CS centering finds no pass restores the
                          last complete set
``restore``               a return to a trained set point restores it without CBT
``restore_full``          every PHY code after a cold start and restore equals the
                          stored set, not the new defaults
``restore_watchdog``      a restore stopped by the cleanup bound ``WDOG[9]`` fails
                          with the watchdog code and step 10, takes the defaults
                          and leaves the stored set and the trained flag alone,
                          so the next start restores every code again
``init_after_traffic``    controller reads still in flight and a REFab, WRITE or
                          READ as the last command before an initialization
``edge_unit``             ``pgw_edge`` alone against the reference model on random
                          eyes with noise, islands, clipping and probe bounds
``pat_unit``              ``pgw_pat`` alone against the reference model's
                          patterns, with backpressure, corruption, clears and
                          empty runs
``dly_unit``              ``pgw_dly`` alone against a model of every request, the
                          window rule and the reset values
``eye_unit``              ``pgw_eye`` alone against the reference model: random
                          row stores (ellipses, diamonds, flat tops, islands,
                          twin eyes, empty and all-full maps, raw entries),
                          default, asymmetric, negative, split and random taps,
                          every result and the whole filtered map compared, row
                          stores read every clock, locks, round-robin picks,
                          cancels queued, running and in the pick clock, reset
                          mid-job, and the exact job length
========================  ========================================================

Accuracy and budget runs
------------------------

``cbt_accuracy`` resets the block before every run, draws new eyes for every
rank and trains all channels from a cold start. An eye here is the CA bus of
one rank, and it counts as within the target only when all six CA codes and
the CS code lie within 2 taps of the device model's true centres and the
chosen row lies within one row of the device model's widest composite row. A
run with a failed training counts every rank as a miss.

The eyes of one rank share one VREF(CA) centre. CS centering runs at the
start code with every CA bit at its default code, so the default code must
stay inside every skewed eye there. The test therefore keeps ``START`` at the
value that the initial MRW list writes and puts the VREF(CA) centre 45% to 60%
of the half-height above it (a diamond eye 4 rows above it), far enough that
the tie set is not cut by the first row.

=========================  =====  =====  ===============================
Rows                       Build  Eyes   Eyes drawn
=========================  =====  =====  ======================================
``accuracy_s301``          large  64     mixed shapes, 30 taps of CA skew,
                                         56 to 64 taps wide, 18 to 24 rows of
                                         half-height, 32 rows swept
``accuracy_s302``          large  64     as above
``accuracy_s303``          small  48     as above
``accuracy_ellipse60``     both   96     elliptical, 60 taps wide, 32 rows tall,
                                         no skew (design-review finding 8)
``skew30``                 both   96     elliptical, 46 to 48 taps wide, 30 taps
                                         of CA skew (design-review finding 7)
=========================  =====  =====  ======================================

The rows cover 368 eyes, each with 5% edge noise. The ``accuracy_edge`` rows,
a listed known issue, put elliptical eyes only 15% to 25% of the half-height
(3 to 6 rows) above the first row. There the tie set is cut by the first row,
the chosen row lands 2 to 3 rows above the true centre, and only 17 of 64
eyes meet the target. Because ``START`` must equal the VREF(CA) that the
initial MRW list writes and the sweep cannot go below ``START``, an eye centred
close to that value is chosen high. ``cbt_budget`` trains 64
rows with the default table and configuration on every rank of both builds at
both set points, 20 ranks in all. The four rank-0 jobs of the large build
queue behind each other, which shows as steps of about 18,800 clocks between
the channels' figures.

Run time
~~~~~~~~

The 115 top-level rows run by the simulator were run two at a time on a shared
8-core machine whose load average stayed between 17 and 22. They took 1,441
seconds of wall time in all, and the longest row, the large ``skew30`` row,
took 78 seconds. At eight jobs that is about three minutes if the jobs do not
slow each other down, which was not measured. Earlier runs at higher loads
took up to three times as long, so the figures move with the load.
=======
Tracking tests
--------------

Every tracking test starts cold at set point 1 with device initialization and
the oscillator baseline enabled and command bus training off (``+trk_cbt``
enables it), then drifts the device model's read DQS edges, write DQ eye centres
and oscillator counts together. After every update window the tracking
reference model takes the window's reads (the oscillator counts, the MR4
value and the sampler levels of each calibration burst) and every write DQ,
gate, coarse and sampler code at the PHY must equal its result. The window
monitor measures every window at the DFI as the block's meter counts it, from
the clock after the acknowledge to the last clock of the phyupd request or
the ctrlupd acknowledge. It fails any two channels in a window at once, and
every run prints ``blackout: chN max M clocks`` and fails above 64. At the
end of a run the test stops tracking and compares ``CH_BLACKOUT``,
``CH_TRK`` and ``CH_UPD`` with the monitor's counts. While a test checks the residual, every write DQ and DBI code must stay
within 2 taps of its eye centre and every sampler position within 2 taps of
the read DQS edge, checked every 16 clocks in MC.

======================  ============================================================
Test                    What it shows
======================  ============================================================
``trk_residual``        1 ms of drift at one tap per 16 us, up or down, on every rank
                        of every channel with controller traffic: the residual target
``trk_late_ack``        channel 0 acknowledges after 240 or 300 clocks or never,
                        past ``T_PHYUPD_RESP`` with a late acknowledge, while the
                        other channels meet the residual target. Checks the
                        time-out and late-acknowledge counts
``trk_pre_ack``         a REFab, WRITE or READ right before every acknowledge. After
                        a REFab the window must be released without a fit, after a
                        WRITE or READ it must fit
``trk_ctrlupd``         the controller offers ctrlupd windows, which the block takes
                        when an update is due, counted on both sides
``trk_all_due``         every channel due at once with acknowledges 40 clocks short
                        of the limit, windows shared out evenly
``trk_step_hold``       a drift step of 3 taps that then holds for 200 us
``trk_step_limit``      a step of 6 taps with a step limit of 1, finished in
                        remainder windows, with the oscillator run time checked
``trk_other_sp``        a 320 us stay at set point 0 while drifting, the residual
                        checked from the first clock of traffic back at set point 1
``trk_gate_carry``      read DQS edges near fine tap 117 drifting past 127, so the
                        gate and sampler carry into the coarse field, and back
``trk_mr4``             MR4 at each threshold and one step past it, with the retrain
                        status, its interrupt and the reference model
``trk_mid_window``      a software abort, a ``dfi_init_start`` and a reset in the
                        middle of a window, with an APB read and ``dfi_init_start``
                        in the first clock after the reset
``trk_saturate``        an oversized gain drives every write DQ target to the end
                        of the range, where it holds with ``CH_TRK.SAT`` set
======================  ============================================================

Three tracking rows are listed known failures. ``trk_ctrlupd_s331_small``
takes no ctrlupd window on channel 1. ``trk_ctrlupd_cbt_s331_large`` and
``trk_mid_window_cbt_s401_small`` run with command bus training before the
baseline, and the first trips the command engine's fit check assertion while
the second finds the baseline search at its probe bound.

A borrow from the coarse field, and a gate or sampler move that saturates,
need more drift than a short test gives, so only the reference model's
self-test covers them. The training tests above run
with ``STEP_EN`` at 0x003 and tracking off, so that their expectations stay
those of command bus training alone.

The planted faults of ``pgw_trk`` (M0060 to M0067) and the stagger-request
fault M0021 run against ``trk_step_limit``, ``trk_all_due`` and ``regs``.

Set-point clock tests
---------------------

The clock unit model switches the clock period when ``clk_sp_req`` changes,
after a random number of running clocks within ``T_SW_MAX``, with the clock
stopped for part of the switch. The device models take the set point of the
clock for their eyes and timing checks. Every set-point test keeps a log of the
clock port and checks the following in every run.

* ``clk_sp_req`` is 0 in reset, and after reset no CS or CKE bit rises until
  ``clk_sp_cur`` reads 0.
* At every change of ``clk_sp_req`` every rank out of reset has had CKE low for
  ``T_SW_CKEL`` clocks, and no CKE rises within ``T_SW_CKEH`` clocks of a
  switch.
* No rank has CKE high while set point 1 is lent for a borrowed CBT.
* No channel raises ``mc_dfi_init_complete`` before the last switch of its
  change.
* The number of switches, the final set point, the set points that train and
  the error code come from the reference model's plan of the initialization.

The CBT pulses are tagged with the clock's set point and replayed through the
reference model one set point at a time. A cold start that names set point 1
must train set point 0 first and then set point 1 from the set point 0 codes
and VREF(CA), with every CBT entry and exit at the set point 0 clock and every
device at FSP-OP 1 and FSP-WR 1 at the end.

======================  ============================================================
Test                    What it shows
======================  ============================================================
``sp_cold``             a cold start that names set point 1 trains both set points,
                        each matched to the reference model, and ends at FSP-OP 1
``sp_change``           changes from set point 1 to 0 and back between trained set
                        points restore every PHY code from the store. The ``skew``
                        rows start the channels up to ``T_SKEW`` apart
``sp_skew_past``        one channel starts later than ``T_SKEW`` plus
                        ``T_PHYUPD_RESP`` plus ``BLACKOUT_LIMIT``. The change gives
                        up with the clock code, no switch is made and
                        ``CLK_COUNT`` counts the abandoned change
``sp_untrained``        set point 1 named outside a cold start fails at once with
                        the untrained code and no command. A cold start then
                        trains set point 1 alone, and a second cold start at the
                        set point 1 clock is refused with the clock code
``sp_switch_late``      the clock unit stalls the switch of a change past
                        ``T_SW_MAX``. Every channel completes with the clock code
                        once the clock arrives, and ``CLK_STATE.ERR`` is set
``sp_sweep``            a change to set point 0 starts while channel 0 retrains set
                        point 1 in its sweep. No device is in CBT at the switch,
                        channel 0 leaves CBT at its own clock and keeps its stored
                        set, the other channels retrain set point 0
``sp_phyupd``           a change starts while one channel is inside a phyupd window
                        (tracking on). No window opens during the change
``sp_stop``             one channel fails CBT (``fail``), is aborted (``abort``) or
                        times out its cleanup (``cleanup``) at the borrowed clock,
                        and the others complete at set point 1 while it keeps its
                        devices in reset with the reset held code. With ``reset``
                        the block is reset at the borrowed clock, an APB read and
                        ``mc_dfi_init_start`` come in the first clock, and the cold
                        start then completes
``clkunit_model``       the clock unit model and the device models' switch rules on
                        their own
======================  ============================================================

The older training rows at set point 1 are cold starts that name set point 1,
so set point 0 trains first at its own clock and is checked against the
reference model as well. Where such a row stops the training (``abort_worst``,
``watchdog_worst``, ``cbt_no_eye``), the channel completes with the reset held
code and its devices in reset, and the checks of the stopped session follow
the set point at which it stopped. ``restore`` retrains set point 0 with
``RETRAIN``, and ``restore_full`` restores set point 0 before its cold start
that names set point 1, because a cold start at the set point 1 clock is
refused.
The ``cbt_budget`` rows at set point 1, the small ``cbt_accuracy``,
``ellipse60`` and ``skew30`` rows and the ``cbt_eye_stop`` rows are listed
known failures. In the first three, the borrowed training of set point 1
enters at set point 0's trained VREF(CA), where the drawn eyes fail CS
centering. The large accuracy rows were not run against this release. The
``cbt_eye_stop`` rows still expect a cold start that trains set point 1 alone.

Cover points
------------

* Every edge search outcome: ok, no pass, clipped low, clipped high, bound.
* Coarse, binary and linear phases each ending on both a pass and a fail.
* An isolated pass island beside an eye.
* An eye wider than the delay range (both edges clipped, every row clipped).
* Abort and watchdog expiry with CKE low and with CKE high, in CS centering,
  the deskew, the sweep and the eye job.
* Reset during CBT in CS centering, the sweep, the eye job and the
  re-centering.
* Eye jobs queued behind other channels, a queued or running job cancelled,
  a job with no eye.
* A sweep in which no row passes.
* Both set points, cold and warm starts, restore from the store.

Planned with the remaining units
--------------------------------

These tests come with the units that make them possible. Each answers a row
of the design review.

* The 2-D host read VREF and DRAM DQ VREF sweeps with 30 taps of per-bit
  skew in their groups.
* Warm retrain at 4x refresh with refresh intervals checked.
* Full training of all channels at both set points against the 2,000,000
  clock target.
* A watchdog expiry of one channel's borrowed CBT step while another
  channel is slow. The step watchdogs are block-wide, so the tests cannot
  make one channel expire alone.
