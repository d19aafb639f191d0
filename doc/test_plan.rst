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
of the design. ``make test`` runs the CI set of ``dv/tests/tests.txt`` and
``make regress`` the whole list (see `CI set and regression`_). Both end with
a line ``N passed, N failed``.

The rows ``tb_regs_s81_large_verilator`` and ``tb_regs_s81_small_verilator``
run the register test under Verilator, one per build (the large one only in
``make regress``), and
``eye_unit_1_large_verilator`` and ``eye_unit_4_small_verilator`` do the same
for the eye engine's own testbench, so that the testbenches stay ready for line
and branch coverage.

Start state
-----------

The simulator starts every register and memory below the testbench's ``dut``
instance from a value drawn from the row's seed (``tools/sim.sh``). Verilator
rows start every variable of the model that has no initial value from a
random value, in the testbench too (``tools/verilate.sh``). Every top-level
row therefore meets its first reset with the whole of ``pgw_top`` in a random
state, the map RAM and the results RAM included, and a register that reset
does not set keeps its random value until the design writes it. A later reset in the same run starts
from the state that the run left, not from a random one.

These rows do not start the whole design under test from a random state.

==============================  ==================================================
Rows                            Why
==============================  ==================================================
``ram_sp_large``                Only the first of the three ``pgw_ram_sp``
                                instances is named ``dut``. The other two do not
                                start from random values.
``dqt_probe_unit_*``            ``pgw_dqt_probe`` is ``dut`` and starts random.
                                The ``pgw_pat``, ``pgw_dfi_cmd`` and
                                ``pgw_dfi_mux`` around it serve as its
                                environment and are not randomized.
``clkunit_model_*``,            These test the testbench models alone, and no
``dq_model_*``                  RTL takes part.
==============================  ==================================================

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
                          saved VREF(CA). With set point 1's eyes alone closed
                          (``no_pass_sp1``) set point 0 trains, and every
                          attempt of the borrowed step fails inside one CBT
                          entry, each replayed from ``DEFAULT_CODE`` and
                          ``START``, before the devices are held in reset
``cbt_island``            a pass island of 1 to 3 codes beside every eye, with the
                          hysteresis ``k`` above the island length: the training
                          matches the model and centres the eye
``cbt_reset_phase``       reset in the sweep, in the eye job and in the
                          re-centering, each followed by an APB transfer and
                          ``dfi_init_start`` in the first clock: the devices leave
                          CBT, the table is reloaded and the training completes
``cbt_eye_stop``          software abort of every other channel while its eye job
                          waits or runs, the others training both set points to
                          the end, and a watchdog expiry in the eye job with
                          retries, both in the set point 0 training of a cold
                          start that names set point 1: the job is cancelled,
                          ``CH_EYE`` keeps its value, the cleanup loads the saved
                          VREF(CA) and the stopped channels complete with the
                          reset held code after the operating switch
``cbt_borrow_watchdog``   a step watchdog expiry at the borrowed clock in a cold
                          start that names set point 1 after set point 0 has
                          trained (finding 17). One channel's eye job queues last
                          behind the
                          other channels' jobs, and the bound, timed in a first
                          run, lets the others finish while it expires. Its job
                          is cancelled once, and at the set point 1 clock with
                          CKE low on every rank it loads the saved VREF(CA) with
                          the codes of the step start. Only then does the clock
                          switch back, and CKE rises on rank 0 and then rank 1,
                          the exit MRW clears ``F_CBT`` and ``F_VREF_CA`` gets the
                          saved code. The devices are then held in reset across
                          every later switch, in the large build through the
                          other channels' rank 1 training, and the others
                          complete at set point 1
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
                          retries, with a short ``WDOG[9]`` in the ``w4k`` row
``cfg_refused``           table and configuration writes refused during training
``regs``                  reset values, access types, refusals and wait states
``cbt_far_eye``           CA eye far from the default codes at set point 1, trained
                          at the borrowed clock in a cold start that names set
                          point 1, with every check of ``sp_cold``
``cleanup_timeout``       cleanup exceeds its bound: device reset and trained
                          flags cleared. At set point 0 the run is a retrain at
                          the set point 0 clock and the devices are initialized
                          again, and the refresh owed after that initialization
                          must go out although the killed step left a probe
                          unanswered. At set point 1 the run is a cold start whose
                          borrowed CBT times out, and the devices stay in reset
                          with the reset held code. Both set points then train
                          again in cold starts
``retrain_fail``          a retrain whose CS centering finds no pass restores the
                          last complete set
``restore``               a return to a trained set point restores it without CBT
``restore_full``          every PHY code after a cold start and restore equals the
                          stored set, not the new defaults
``restore_watchdog``      a restore stopped by the cleanup bound ``WDOG[9]`` fails
                          with step 10, takes the defaults and leaves the stored
                          set and the trained flag alone. At set point 0
                          (``+sp=0``) it ends with the watchdog code and the
                          devices out of reset. At set point 1 (the default) it
                          ends with the reset held code and the devices in
                          reset, and no command may go out at that clock once
                          the codes are the defaults. The next start restores
                          every code again, at set point 1 as a cold start that
                          initializes every device. In the large build a refresh
                          falls due inside the restore at set point 1
``init_after_traffic``    controller reads still in flight and a REFab, WRITE or
                          READ as the last command before a warm retrain. The
                          block's first command must be an MRW, an MRR or a
                          REFab of the pull-in, and it must keep the class gap
                          of every last command class of the controller
``edge_unit``             ``pgw_edge`` alone against the reference model on random
                          eyes with noise, islands, clipping and probe bounds
``pat_unit``              ``pgw_pat`` alone against the reference model's
                          patterns, with backpressure, corruption, clears and
                          empty runs
``dly_unit``              ``pgw_dly`` alone against a model of every request, the
                          window rule and the reset values, with VREF commits
                          drawn between requests and every mirror checked in
                          every clock
``eye_unit``              ``pgw_eye`` alone against the reference model: random
                          row stores (ellipses, diamonds, flat tops, islands,
                          twin eyes, empty and all-full maps, raw entries),
                          default, asymmetric, negative, split and random taps,
                          every result and the whole filtered map compared, row
                          stores read every clock, locks, round-robin picks,
                          cancels queued, running and in the pick clock, reset
                          mid-job, and the exact job length. The ``reset`` rows
                          (``+resets=30``) reset 30 times, in the first clocks of
                          a phase or anywhere in a job and at times again during
                          the clear, then check the cleared map and run every
                          channel's job straight after
``dqt_probe_unit``        ``pgw_dqt_probe`` with ``pgw_pat`` and the command engine
                          against the bench's own device, PHY and ``pgw_dly``
                          models: random probes of all four kinds with random
                          trials, latencies and patterns, some stopped, with the
                          counts, the write-data clocks, the FIFO and the VREF
                          waits checked
``seq_ref_unit``          ``pgw_seq_ref`` against its own count of the owed
                          refreshes: ``ref_due`` and ``ref_urgent`` every clock,
                          the MR4 reads, at most ``REF_POSTPONE`` owed with a
                          training-mode owner that leaves, and at most one owed at
                          the end
``dq_model``              the DQ device and PHY models without the design:
                          calibration data, closed eyes, FIFO order, the settling
                          and write-latency rules and the refresh rules
========================  ========================================================

A top-level run with ``+mirror_chk`` compares the VREF(CA) and VREF(DQ)
mirror of every rank and FSP copy in ``pgw_dly`` with the device model's mode
registers whenever a channel raises ``dfi_init_complete`` with its devices out
of reset. A field that the devices still hold at their reset value while its
mirror holds the ``BOOT`` field is counted apart, because the test then
programs a ``BOOT`` value that the initial list does not write. The test list
sets it on 16 small rows of ``restore``, ``restore_full``, ``dqt_restore``,
``rel_store_abort``, ``rel_sweep_watchdog``, ``dqt_abort`` (steps 6 and 7),
``cbt_2d``, ``rel_cold_again``, ``sp_untrained``, ``cleanup_timeout`` and
``wl_abort``.

Fault-kill tests
~~~~~~~~~~~~~~~~

These rows are written from the specification for planted faults that the
other tests let through. The new tests are the tasks of
``dv/tb/tb_tests_kill.svh`` (``fault_`` rows), and the others are further
rows of existing tests. Every row runs in the small build, and you can run one
with ``dv/run_tests.py --only``.

======================================  =====  ===============================================
Row                                     Fault  What it shows
======================================  =====  ===============================================
``tb_fault_vca_field_sp0_s901_small``   M0202  The ``F_VREF_CA`` descriptor is widened to all
                                               eight bits of MR12 (entry 0x45 = 0x00700C),
                                               which the table format allows. After command
                                               bus training at set point 0, the whole MR12
                                               byte of FSP copy 0 of each device must equal
                                               the stored VREF(CA) code of slot 51, so bit 7
                                               is clear. The checks of ``cbt_2d`` run too
``tb_kill_trk_mrr_b3_s802_small``       M0091  ``kill_trk_mrr`` for 100 us with
                                               ``TRK_CTRL.BURSTS`` 3, so that a full window
                                               of one rank is seven commands and the count
                                               reads of back-to-back windows line up. The
                                               codes after each window are compared with the
                                               reference model
======================================  =====  ===============================================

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

=========================  =====  =====  ======================================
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
slow each other down, which was not measured. Runs at higher loads took up to
three times as long, so the figures move with the load.

Tracking tests
--------------

Every tracking test starts cold with tracking enabled, at set point 1 unless
its row says otherwise. Every test but the stretched ``T_MRR`` row runs with
two sets of training steps. The plain rows enable device initialization and the oscillator baseline only
(``STEP_EN`` 0x101, and ``+trk_cbt`` adds command bus training), so that no
drift runs during a long training. The rows named ``default`` write the reset
value of ``STEP_EN`` back and check the value read, which enables command bus
training before the baseline as the reset configuration does. The test then
drifts the device model's read DQS edges, write DQ eye centres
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
``kill_trk_mrr``        300 us of drift at set point 0 with ``T_RDLAT`` 2 and
                        ``T_MRR`` 8, so that the read responses run out between
                        the two oscillator count reads of a rank while the window
                        still fits the blackout limit. It runs in the small build
                        only, because the window of two ranks does not fit
``trk_late_ack``        channel 0 acknowledges after 240 or 300 clocks or never,
                        past ``T_PHYUPD_RESP`` with a late acknowledge, while the
                        other channels meet the residual target. Checks the
                        time-out and late-acknowledge counts
``trk_pre_ack``         a REFab, WRITE or READ right before every acknowledge. After
                        a REFab the window must be released without a fit, after a
                        WRITE or READ it must fit
``trk_ctrlupd``         the controller offers a ctrlupd window in one idle clock in 16
                        and holds it 40 clocks, so that an offer is often up when an
                        update falls due. The block takes it then, every channel must
                        take at least one, and both sides count the same windows
``trk_all_due``         every channel due at once with acknowledges 40 clocks short
                        of the limit, windows shared out evenly
``trk_step_hold``       a drift step of 3 taps that then holds for 200 us
``trk_step_limit``      a step of 6 taps with a step limit of 1, finished in
                        remainder windows, with the oscillator run time checked
``trk_other_sp``        a 320 us stay at set point 0 while drifting, counted from the
                        departure so that the training at set point 0 is part of it,
                        the residual checked from the first clock of traffic back at
                        set point 1
``trk_regate``          with read gate training on (``STEP_EN`` 0x109), a stay at set
                        point 0 that moves set point 1's read DQS edges past
                        ``DIST``, 320 us with a bound of 12 probes in the small row
                        and 700 us with the bound of 32 in the large one, so that
                        the first re-acquire ends at its bound. A regression row
                        keeps the bound of 32 with the 320 us stay, so that the
                        edge is past ``DIST`` but within the bound. At each
                        ``dfi_init_complete`` every sampler and every gate plus
                        ``GATE_OFFSET`` must lie within 2 taps of the device
                        model's read DQS edge, the write codes must match the
                        reference model's offset, ``CH_TRK.RETRAIN`` and the
                        retrain interrupt must stay clear, and ``CH_TRK.BOUND``
                        must be set exactly when the edges moved past the bound
``trk_gate_carry``      read DQS edges near fine tap 117 drifting past 127, so the
                        gate and sampler carry into the coarse field, and back
``trk_mr4``             MR4 at each threshold and one step past it, with the retrain
                        status, its interrupt and the reference model
``trk_mid_window``      a software abort, a ``dfi_init_start`` and a reset in the
                        middle of a window, with an APB read and ``dfi_init_start``
                        in the first clock after the reset. The cold start after the
                        reset begins with the drift stopped and the edges where the
                        first start found them, because the baseline search starts at
                        the default code and reaches ``TRK_CTRL.BOUND`` taps
``trk_saturate``        an oversized gain drives every write DQ target to the end
                        of the range, where it holds with ``CH_TRK.SAT`` set
``trk_stop``            a software abort (``+stop=abort``) or a ``dfi_init_start``
                        held 1 to 40 clocks (``+stop=start``) in the oscillator
                        baseline of a cold start or in the re-acquire after a restore
                        (``+step=reacq``), 0 to 150 clocks after ``CH_STATE`` shows
                        the step. In the first clock after the abort write, or after
                        the stopping ``dfi_init_start`` falls, ``dfi_init_start``
                        rises, and an APB read of ``CH_STATE`` follows right
                        behind and must show INIT and busy. The first baseline of
                        the cold start is set point 0's, so the stop leaves the
                        devices in reset. The restarted run is then a cold start
                        naming set point 1 at its clock, whose gather gives up with
                        the clock code. Every channel then recovers with a cold
                        start that names set point 0 and one that names set point
                        1. After a stopped re-acquire the restarted run must pass
                        with its write codes matched to the reference model.
                        Tracking must then meet the residual target.
                        ``+stop=kill`` cuts ``WDOG[8]`` to 40 to 200 clocks and
                        ``WDOG[9]`` to 1 to 4, so that the sequencer kills set
                        point 0's baseline on every channel. Each channel must end
                        with the reset held code at step 8, its devices in reset
                        and no trained set point, a ``dfi_init_start`` in the
                        first clock after ``dfi_init_complete`` must end with the
                        clock code as such a cold start, and with the bounds
                        restored every channel must recover, train and track
``trk_borrow``          at set point 0, with 85 taps per CK, read DQS edges at fine
                        taps 128 and 129 that the baseline carries into the coarse
                        field, then 800 us of falling drift until every gate and
                        sampler borrows back below fine tap 0
``trk_edge_sat``        read DQS edges a few taps above 0 drifting below it, so that
                        every sampler holds at combined tap 0 with ``CH_TRK.SAT`` set
======================  ============================================================

The 102 tracking rows were run two at a time on the shared machine. They
took 48 minutes of wall time and 5,603 seconds of run time in all, and the
longest row, the large ``default`` row of the killed baseline, took 175
seconds. The ``default`` rows took 1.1 to 4.7 times as long as the plain
ones because of command bus training.

The ``trk_other_sp`` rows restore set point 0 rather than retrain it, so the
channels are away for the 320 us stay only. At one tap per 16 us the edges
move about 20 taps, within the re-acquire's bound, and every ``trk_other_sp``
row passes (``trk_other_sp_default_s371_large`` in 166 s of run time). These
rows run without read gate training, so they check the retrain request that a
far re-acquire raises then. The two ``trk_regate`` rows took 21 s (small) and
106 s (large) of run time.

``CH_TRK.SAT`` is expected from the reference model, set by any full window
whose write targets or edge moves saturated and cleared when an initialization
starts. A move past the top of the combined gate and sampler range (coarse
field 15) needs far more drift than any test runs, so only the reference
model's self-test covers it. The training tests above run
with ``STEP_EN`` at 0x003 and tracking off, so that their expectations stay
those of command bus training alone.

The planted faults of ``pgw_trk`` (M0060 to M0067) and the stagger-request
fault M0021 run against ``trk_step_limit``, ``trk_all_due`` and ``regs``.
M0090 to M0095 were drawn from ``pgw_trk`` and ``pgw_dfi`` for the stop and
ctrlupd tests. M0090, M0092 and M0093 are killed there. M0094 and M0095 are
proved equivalent (see Planted faults). M0091 survived three tracking tests,
among them ``trk_residual_mrr_sp0``, which runs at set point 0 with
``T_MRR`` stretched to 12 and one calibration burst, so that a full window
just fits the limit. It needs three calibration bursts a window, and
``tb_kill_trk_mrr_b3_s802_small`` kills it.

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
must train set point 0 first and then set point 1, with every CBT entry and
exit at the set point 0 clock and every device at FSP-OP 1 and FSP-WR 1 at the
end. The replay starts every attempt at the borrowed clock from
``DEFAULT_CODE`` and ``START``, also an attempt that follows a failed one
inside the same CBT entry, and checks each attempt's row-store writes and eye
job on their own.

A warm start can leave CBT for refresh in the middle of a step. The replay
counts a CBT entry as the continuation of the rank's session when, in the
same initialization, the rank has left CBT since the session started and a
REFab of the channel has gone out since that exit. Every other entry opens a
new session. A retry after a cleanup can also follow a REFab, so the replay
takes such an entry as the start of a new session when the model's attempt
had already failed before it. An eye job that ends while its rank is out of CBT belongs to the
session that asked for it. The model compares every code of every pulse, so
a code that the way back leaves at another value than before the leave is a
mismatch, also on a lane whose search has ended. The first pulse after a way
back must be the unscored one, with ``~CS_PATTERN`` at the codes written last
before the leave, and the probe that was due must then run whole. A way back
that the model finds inside a probe fails the replay.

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
``sp_restart``          ``mc_dfi_init_start`` of one channel rises again 1 to 137
                        clocks after the operating switch of a change to set point
                        0. The channel's new initialization must complete after
                        every other channel, with no further switch, and every
                        channel must restore set point 0 from the store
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
refused. The ``cbt_eye_stop`` rows stop the set point 0 training of such a
cold start, and the stopped channels end with the reset held code.

Write leveling and read gate tests
----------------------------------

These tests run device initialization, write leveling and read gate
training (``STEP_EN`` 0x00D, or 0x00F with ``+cbt``) with tracking off. Before
each cold start the device model draws a write DQS skew and a read DQS edge
for every rank and byte, and every sample has 5% edge noise. The reference
model ``dv/model/pgw_ref_wl.c`` takes every write leveling sample and every
gate sample of the read calibration bursts, checks each code and gate
position that the block probes, and computes the edges, the gate placement
and the outcome of every attempt. After each run the write DQS, gate, coarse
and sampler codes at the PHY and in slots 7 to 14 must equal the model's, and
a run that the model fails must fail with its step, error code and retry
count. After every run no device may be left in write leveling or drive a
feedback lane.

======================  ============================================================
Test                    What it shows
======================  ============================================================
``wl_accuracy``         the accuracy target for write DQS and the gate over cold
                        starts with new skews and edges at set point 1 and at set
                        point 0, with five trials, a coarse step of 5 and a
                        hysteresis of 1 (``cfg``), and one cold start with command
                        bus training (``+cbt``). A write DQS code counts when it lies within 2
                        taps of a code at which the DQS edge meets a CK rising
                        edge, a gate when the sampler's combined position lies
                        within 2 taps of the read DQS edge. A failed run counts
                        every byte as a miss. Every miss is printed
``wl_abort``            a software abort of every channel while rank 0 is in write
                        leveling (``+step=2``) or in read gate training
                        (``+step=3``): the aborted status, the leveling field
                        clear in both FSP copies, no feedback lane driven and
                        every code at its default. The ``at1`` rows abort set
                        point 1's own step after the operating switch, so set
                        point 0 stays trained, and with no stored set of set
                        point 1 the devices are held in reset as in the rows at
                        set point 0
``wl_watchdog``         the step watchdog expiring mid-search with retries, with
                        the same checks and the watchdog code. With a cleanup
                        bound of 2 clocks (``cleanup_timeout``) the cleanup runs
                        out too, the devices are reset and the run fails with the
                        cleanup timeout code and no retry
``wl_model``            outcomes that the model decides: no feedback at all
                        (``no_feedback``, every attempt fails with no pass),
                        no feedback in the first attempt only (``retry_pass``,
                        each rank passes on its retry), read DQS edges beyond the
                        coarse scan (``gate_far``) and inside the burst at position
                        0 (``gate_early``), both failing read gate training with
                        no pass, and a probe bound of 6 (``bound``), which fails
                        write leveling with the bound code
``wl_restore``          both set points trained and stored, then each restored:
                        slots 7 to 14 return to the PHY, no leveling entry and no
                        read burst during the restore, the stored sets unchanged
======================  ============================================================

In the rows at set point 1 the cold start trains set point 0 first, and the
failure that a row provokes usually happens there. A failure at set point 1's
own clock (``gate_far`` and the ``at1`` rows) finds no stored set of set point
1. Either run ends with the reset held code, the failed step and the devices
in reset, and the retry count covers the retries of both set points.

The device model draws write DQS skews over the whole delay range for
``wl_accuracy`` and read DQS edges from 8 taps to 15 CK periods. The other
tests keep the skews between 8 and 20 taps. Write leveling may align DQS to
the CK rising edge one period above the first one when a high run reaches
code 0, so the accuracy check takes the rising edge nearest to the trained
code, and the reference model checks the choice itself.

The accuracy rows gave these counts of eyes within 2 taps.

==================================  ==============  ==============
Row                                 Write DQS       Gate
==================================  ==============  ==============
``wl_accuracy_s401``, large         96 of 96        96 of 96
``wl_accuracy_s401``, small         24 of 24        24 of 24
``wl_accuracy_sp0_s402``, large     93 of 96        95 of 96
``wl_accuracy_sp0_s402``, small     23 of 24        24 of 24
``wl_accuracy_cbt_s403``, large     16 of 16        16 of 16
``wl_accuracy_cbt_s403``, small     4 of 4          4 of 4
``wl_accuracy_cfg_s404``, large     48 of 48        48 of 48
``wl_accuracy_cfg_s404``, small     12 of 12        12 of 12
==================================  ==============  ==============

Every miss lies 2.5 taps above the true edge at set point 0, where the edge
noise reaches 2.1 taps. The left linear phase of the search climbs only from
the lowest passing point of the binary phase, so one noisy fail just above the
edge leaves the edge late. At set point 0 the rows therefore clear the target
by a small margin.

The planted faults of ``pgw_wlvl`` M0068 to M0074 and M0076 run against
``tb_wl_retry_pass_sp0_s432_small``, and M0075 and M0077 against
``tb_wl_accuracy_s401_small``. Eight are killed. M0073, which changes only the
probe counts of lanes that write leveling never enables, is proved equivalent
at the other outputs, and M0077, which holds the sampler code at 127 from a
sum of 127, is proved equivalent at every output.

DQ training and refresh tests
-----------------------------

These tests run device initialization, write leveling, read gate training and
the DQ steps up to the step that a row names (``+upto``, or ``+step`` for the
corner and stop rows), with tracking off. Before each cold start the PHY model
draws a read eye for every rank and lane in read DQ code and host VREF code,
and the device model draws a write eye in write DQ code and VREF(DQ) code. The
centres of the 18 lanes of a group are spread over 30 taps, as in the review's
case for finding 7, and every trial has 5% edge noise. The eyes' VREF centres
sit in the middle of the swept rows. ``VREF_DQ_MAP.BOOT`` must equal the
VREF(DQ) of the initial mode-register list, and the rows stop below code 128.
In the accuracy rows (``+judge``) the host read VREF and VREF(DQ) sweeps start
24 rows below their ``BOOT`` values (host VREF code 45 and the list's
VREF(DQ)), so the swept rows bracket every eye and the boot value lies apart
from the first row. Such a run fails when a widest composite row is not
strictly between the first and the last swept row. The other DQ rows sweep
from ``BOOT``. ``+boot_below=N`` places the sweeps ``N`` rows below instead
and moves the VREF(CA) sweep down by as many rows too.

The reference model ``dv/model/pgw_ref_dq.c`` takes every read calibration
burst and every read-FIFO burst, with the 18 codes, the VREF code and the
lanes that passed. It checks each trial's codes and VREF, and computes the
edges, the row store entries, the eye job, the chosen VREF and column and the
final codes of every deskew, sweep and re-centering. After each run the read
and write DQ codes at the PHY, the host VREF code and the devices' VREF(DQ)
must equal the model's, and slots 15 to 32, 33 to 50, 52 and 53 must hold
them.

======================  ============================================================
Test                    What it shows
======================  ============================================================
``dqt_train``           the read steps (``read`` rows, steps 4 and 5) and every DQ
                        step (``write`` rows) against the model, at set point 1
                        after set point 0 in the same cold start, and at set point
                        0 alone (``sp0``). With ``+judge`` (``accuracy`` rows) it
                        holds the accuracy target over several cold starts: every
                        read and write DQ and DBI code within 2 taps of its lane's
                        true centre, the host read VREF and each rank's VREF(DQ)
                        within one row of the widest composite row, and the write
                        DQS and gate codes as in ``wl_accuracy``. The
                        ``accuracy_cbt_sp0`` rows add command bus training and
                        judge the CA, CS and VREF(CA) codes too. Every miss is
                        printed
``dqt_budget``          a cold start that names set point 1 with every step on
                        every channel, which trains both set points. Prints the
                        DFI clocks from the initialization request to each
                        channel's ``mc_dfi_init_complete`` and fails above
                        2,000,000
``dqt_corner``          for each of steps 4 to 7: eyes wider than the delay range
                        (``wide``, a deskew ends with every lane at 63), no pass at
                        any VREF (``no_pass``) and a pass island of 1 to 3 codes 8
                        to 14 taps beside every eye (``island``, trained as the
                        model says and within target). In a ``no_pass`` deskew
                        every eye of the group is closed, so it finds no code. A
                        deskew runs at a swept row, so a ``no_pass`` sweep runs
                        after its deskew (step 4 before 5, step 6 before 7) and
                        the group's eyes close on a channel only when the model
                        has passed the deskew of the channel's last rank. The
                        sweep then starts from the deskewed codes and finds no
                        row. Every attempt fails with no pass, every deskew
                        before it passed, and the devices keep their VREF(DQ).
                        The ``s553`` and ``s573`` rows (``+no_deskew``) run the
                        sweep without its deskew, from the default codes
``dqt_stop``            a software abort of every channel in the step (``abort``)
                        and the step watchdog expiring with a retry
                        (``watchdog``), for each of steps 4 to 7 at set point 0:
                        the aborted or watchdog status, the step failed, the
                        devices' VREF(DQ) at its boot value in both FSP copies, no
                        device in write leveling or CBT, and every code and the
                        host VREF at its default
``kill_dqt``            the step watchdog expiring in each of steps 4 to 7 at set
                        point 0 with a cleanup bound (``WDOG[9]``) of 1 to 3
                        clocks, so that the cleanup overruns it and the sequencer
                        kills the step: the cleanup timeout code with no retry,
                        the step failed, two device resets after the step start
                        (the fallback's ``RST_LO`` and then the device
                        initialization's), the first within the step's bound plus
                        the cleanup bound, every mode register of both FSP copies
                        back at the initial lists (VREF(DQ) included), no device
                        in write leveling or CBT, CKE high, and every code and the
                        host VREF at its default
``dqt_reset``           reset during each of steps 4 to 7 with an APB read and
                        ``dfi_init_start`` in the first clock after it: the devices
                        come back with their default VREF(DQ), every code at its
                        reset value, ``TABLE_VALID`` clear, and after the reload
                        the training completes and matches the model
``dqt_restore``         both set points trained in one cold start and stored, then
                        each restored: every read and write DQ code, the host VREF
                        code and the devices' VREF(DQ) come back from slots 15 to
                        53, with no read calibration burst, steps 4 to 7 not run
                        and both stored sets unchanged
``dqt_refresh``         a cold start, which must send no REFab, then a warm retrain
                        with MR4 at four times the nominal refresh rate: every
                        REFab is all-bank, no rank owes more than ``REF_POSTPONE``
                        refreshes in any clock or more than one at
                        ``mc_dfi_init_complete``, and the device model checks the
                        same bound. ``wl_leave`` retrains write leveling and the
                        gate alone with a postponement limit of 2, so write
                        leveling must leave its mode to refresh, and no REFab may
                        reach a device in write leveling. ``cbt`` retrains with
                        command bus training as well, which must leave CBT to
                        refresh at least once, and replays each rank's CBT as one
                        session across its leaves, with the result slots equal
                        to the model's
======================  ============================================================

The accuracy rows gave these counts of eyes within target at set point 1,
every eye with 30 taps of skew in its group and 5% edge noise, and both DQ
sweeps starting 24 rows below their boot values. The ``mixed`` rows draw
elliptical, diamond and flat-topped eyes.

==================================  ==========  ==========  ==========  ========
Row                                 Read DQ     Write DQ    Host VREF   VREF(DQ)
==================================  ==========  ==========  ==========  ========
``dqt_accuracy_s521``, large        288 of 288  288 of 288  8 of 8      16 of 16
``dqt_accuracy_s521``, small        144 of 144  144 of 144  8 of 8      8 of 8
``dqt_accuracy_mixed_s522``, large  288 of 288  288 of 288  8 of 8      16 of 16
``dqt_accuracy_mixed_s522``, small  72 of 72    72 of 72    4 of 4      4 of 4
==================================  ==========  ==========  ==========  ========

The write DQS and gate codes of the same runs were all within 2 taps (64 of
64 each in the large rows, 24 of 24 in the small rows). The
``dqt_accuracy_cbt_sp0`` rows, which train every step up to 7 at set point 0
with command bus training, gave read DQ 360 of 360, write DQ 360 of 360, host
read VREF 12 of 12, VREF(DQ) 20 of 20, write DQS 39 of 40, gate 40 of 40, CA
and CS 140 of 140 and VREF(CA) 20 of 20 within target. ``dqt_budget`` took
1,460,770 DFI clocks in the large build and 757,080 in the small build. In the
warm retrains at four times the nominal refresh rate no rank owed more than 6
refreshes at set point 1 or 7 at set point 0, against a limit of 8, and none
was owed at ``mc_dfi_init_complete``. With command bus training in the warm
retrain (``dqt_refresh_4x_cbt``) CBT left its mode 51 to 53 times per rank in
the large build and 40 to 41 times in the small build. A rank owed at most 7
refreshes in the large build and 8, the limit itself, in the small build, and
the replay matched every pulse.

The planted faults of ``pgw_dqt`` and ``pgw_dqt_probe`` (M0110 to M0115) run
against ``tb_dqt_write_sp0_s512_small`` (M0110 and M0115),
``dqt_probe_unit_1_large`` (M0111 and M0112) and ``tb_dqt_read_s501_small``
(M0113 and M0114). Four are killed. M0115, a clamp
compare that gives the same value either way, is proved equivalent by
``dv/mutants/equiv/equiv.py``. M0110, the reset value of a code register that
is loaded before every use, survives its test. The unit drives that register
on its code output while no request is up, so its miter compares the codes
only on the requests that read them, and it is proved equivalent (see Planted
faults).

CI set and regression
---------------------

``make test`` runs the CI set, which is every row of ``dv/tests/tests.txt``
without the word ``regress`` after its status, and CI runs it. ``make
regress`` runs every row, the regression-only rows and the known issues
included, and writes its results to ``build/regress``. Both print the same
closing lines, ``known issues: N ran, N failed`` and ``N passed, N failed``,
and both fail when a row with status ``pass`` fails. You run ``make regress``
before a change to the RTL or the testbench is merged. A row is in the CI set
unless it carries the mark, so a new row lands in CI.

The CI set is sized to a budget, so that a landing fits a machine with two
cores. The whole of ``bash .ci/run`` may use at most 170 processor-minutes,
as its summary prints them, and its test step at most 100 of those, because
a run held to two cores (``taskset -c 0,1``) must finish in under 100
minutes, within CI's limit of 120. The test runner prints the processor time
of the CI set's rows at the end of ``make test``.

A test is the row name without its seed and build, so
``tb_cbt_2d_s11_large`` and ``tb_cbt_2d_s12_small`` are rows of
``tb_cbt_2d``, and the Verilator rows form tests of their own
(``tb_regs_verilator``). The rows are chosen by these rules.

* Every test keeps at least one row in the CI set. The runner refuses a list
  in which every row of a test is marked.
* Each figure of the measured results in the README keeps one row in the CI
  set, in the large build where the README gives the figure for the large
  build. These rows run with the default test table and their full eye
  counts. They are listed in the table below.
* A row that ``dv/mutants/mutants.tsv`` or ``dv/tests/coverage.txt`` names
  stays in the CI set, because ``make mutants-ci`` and ``make coverage`` take
  its clean run from ``build/test``.
* The unit and model testbenches and the Verilator rows keep every CI row.
  The Verilator rows build the models that ``make coverage`` reuses.
* Any other test keeps one row, the named row where there is one, otherwise
  the row with the lowest processor time in the last ``make test``, which is
  the small build, or that row's shortened twin. The large rows of
  ``abort_worst`` and ``watchdog_worst_r0`` stay as well, because they run in
  about 6 seconds and keep a large-build stop in CI. So does
  ``tb_watchdog_worst_w4k_s65_small``, the only row in which
  ``a_step_bound`` can see a step outlive its watchdog.

Every row that leaves the CI set keeps running, unchanged, in ``make
regress``. The further rows of each figure, the small accuracy and budget
rows included, therefore count toward the README's figures only in ``make
regress``.

=============================  ==================================
Figure                         Row in the CI set
=============================  ==================================
CBT accuracy                   ``tb_cbt_accuracy_s301_large``
CBT budget                     ``tb_cbt_budget_s401_large``
Leveling accuracy              ``tb_wl_accuracy_s401_large``
DQ accuracy                    ``tb_dqt_accuracy_s521_large``
Full-training budget           ``tb_dqt_budget_s531_large``
Refresh at four times          ``tb_dqt_refresh_4x_s611_small``
Tracking residual, blackout    ``tb_trk_residual_up_s301_large``
=============================  ==================================

Every top-level run checks the blackout limit, so the blackout figure is
checked in every tracking row of the set, not only in the row above. The
large refresh row ``tb_dqt_refresh_4x_s611_large`` runs in ``make regress``
only, because it used about 8 processor-minutes of a CI run that was over
its budget, and its figure comes from there.

``rel_refresh_4x_cbt_owed`` and ``trk_ctrlupd_cbt`` each have a small row
with the seed and plusargs of their large row
(``tb_rel_refresh_4x_cbt_owed_s713_small`` and
``tb_trk_ctrlupd_cbt_s331_small``), and the large rows run in ``make
regress``. The small refresh row is in the CI set. The small control-update
row runs in ``make regress`` too, because its twin below stands in for it.

A row that is not the CI row of its figure can have a shortened twin in the
CI set, with the same test, mode and checks and fewer VREF rows, trials,
iterations or steps. The original row then runs unchanged in ``make
regress``. A twin takes the original's seed plus 1000 and is named with it,
so the runner counts it as a row of the original's test. A name with a word
of its own would form a new test, and the original's test would then have no
row in the CI set. The twins are these.

=========================================  ==========================================
Originals                                  Twin in the CI set
=========================================  ==========================================
The tracking rows that run command bus     16 VREF(CA) rows instead of 64
training in their cold start (the          (``+trk_rows=16``), with the same seed
``_default`` rows, ``ctrlupd_cbt`` and     plus 1000
``mid_window_cbt``, 25 in all)
``cbt_accuracy_edge``, ``cbt_skew30`` and  4 iterations instead of 16, with the
``cbt_accuracy_ellipse60``                 original's testbench seed
``cbt_accuracy_boot``, ``cbt_cs_range``    2 iterations instead of 8, with the
and ``cbt_cs_narrow_skew30``               original's testbench seed
``cbt_cs_lockout_cs00`` and                1 iteration instead of 4, with the
``cbt_cs_lockout_cs3f``                    original's testbench seed
``dqt_accuracy_mixed``,                    one run instead of two, with the
``dqt_accuracy_cbt_sp0`` and               original's testbench seed
``rel_dqt_accuracy_boot``
``rel_refresh_cs00`` and                   training stops after command bus
``rel_refresh_cs3f``                       training (``+upto=1``), the only step
                                           that sends the CS pattern
=========================================  ==========================================

A twin of an accuracy row judges its own eyes against the same 95% target,
but the README's accuracy figures count only the full rows, so those of the
small builds come from ``make regress``. Halving the tracking run time of
other tracking rows was tried and dropped, because most of them require a
number of full windows that the shorter run cannot reach, and the rest saved
only a few seconds each. The Verilator rows of the model testbenches, whose
models ``make coverage`` does not reuse, build their models at ``-O0``.

Budget
~~~~~~

The table gives the processor seconds of the CI set's rows in a run of
``bash .ci/run`` on the 8-core machine, in a clean clone with an empty HOME,
with each run held to one processor and the simulator's build on one thread.

=====================================  =====  =========
Rows of the CI set                     Rows   Seconds
=====================================  =====  =========
CI rows of the figures                 7      1,689
Twins                                  36     1,391
Other top-level rows                   165    3,080
Verilator rows                         5      598
Unit and model testbenches             38     68
Total                                  251    6,826
=====================================  =====  =========

The CI set holds 333 of the 801 rows. The table above comes from a run of
251 rows and was not measured again for the present set. The README gives
the processor time of the last CI run, which grows with the machine's load.
The same row can differ by a quarter between two runs (``tb_cbt_2d_sp0_s14_small`` took
11.9 and 8.8 seconds), so a figure of one run is no better than a few minutes.
Every top-level row also spends about 3 processor seconds in the simulator's
build before it runs, about 10 minutes over the set.

The runner starts the longest rows first. It reads the processor time of each
row from the last ``make test`` and ``make regress`` when their results are in
``build``, and otherwise guesses it from the build and the row's kind.

Each planted fault runs against the test that ``dv/mutants/mutants.tsv``
names, the shortest of the tests that were run with the fault in place and
failed. Only a few shorter tests were tried for each fault. ``make mutants-ci`` takes each test's clean run from ``build/test``
when the sources have not changed since, and plants the faults proved
equivalent or waived without running their tests.

Release tests
-------------

These tests cover the release changes and the findings of the fourth review.
They are the tasks of ``dv/tb/tb_tests_rel.svh`` (``rel_`` rows) and further
rows of the CBT, DQ and tracking tests. The rows that name ``+owed_chk`` turn
on ``pgw_owed_chk``, which counts the refreshes owed to each rank from the
fall of ``dfi_init_start`` to ``dfi_init_complete`` with the quarter
interval of the clock's set point, the weight of each device's MR4 refresh
rate and every REFab on the PHY side. Its rules are given under Refresh in
warm runs below.

Where a test sets the boot VREF apart (``+start_below``), the VREF maps carry
``BOOT`` at the initial mode-register list's value and ``START`` the given
number of rows below it, and the seeded eyes are drawn from the boot value.

========================  ========================================================
Test                      What it shows
========================  ========================================================
``rel_step_en``           ``STEP_EN`` reads 0x1FF after reset, and a cold start
                          that never writes it runs every step: each field of
                          ``CH_STEP_STATUS`` reads ok and the DQ steps match the
                          reference model
``rel_cbt_record``        after a cold start that names set point 1, a restore
                          and a retrain of each set point with command bus
                          training off (write leveling on, so a set is written)
                          leave slots 54 to 62 of both set points as they were,
                          read over APB
``rel_cold_again``        a second cold start that names set point 1 at its own
                          clock runs as a change through set point 0 with the
                          switches of the reference model's plan, restores both
                          set points (or trains set point 1 again with
                          ``+retrain``, matched to the reference model) and ends
                          with every device at FSP-OP 1. The FSP 1 VREF(CA) and
                          VREF(DQ) fields at the operating switch equal the
                          stored set. ``+from0`` starts from the set point 0
                          clock, ``+mc_ch`` leaves one channel in MC so that the
                          gather gives up with the clock error, and
                          ``+reset_mid`` resets the block at the set point 0
                          clock with ``dfi_init_start`` held, after which the
                          start trains both set points
``rel_warm_stopped``      a restore at set point 1 stopped by ``WDOG[9]``, which
                          must hold the devices with the reset held code and
                          step 10, then cold starts naming set point 0 and set
                          point 1 that must restore both stored sets, then a
                          warm retrain at four times the nominal refresh rate.
                          The CA eyes of set point 1 exclude the default codes,
                          so a command with untrained codes fails the device
                          model. Every CBT pulse is matched to the reference
                          model and the owed checker must judge one warm run per
                          channel
``rel_sweep_watchdog``    the CBT bound placed inside the first or the last row of
                          a sweep that brackets the eye (the rows of both ends
                          are closed), timed from a clean run without edge
                          noise. Every device must leave CBT with the committed
                          VREF(CA) of the copy that the step writes, and at set
                          point 1 the other copy must keep its value
``rel_store_abort``       aborts of every channel spread over a retrain at set
                          point 0 around the end of its steps, alternating between
                          two eye placements, each followed by a restore. The clean
                          runs poll ``CH_STATE.STEP`` of every channel to find
                          where the channels leave their last step, and the aborts
                          then run from ``+span`` clocks before the earliest end
                          to ``+span`` clocks after the latest, ``+stride`` apart.
                          Every rank's stored set equals one whole set of a clean
                          run, the PHY codes after the restore equal it, and the
                          aborts must land on both sides of the write. The aborts
                          go to every channel at once, and the channels end their
                          steps far apart, so the sweep skips the clocks between
                          the earliest and the latest end. It does not show that
                          an abort fell inside a write, because an abort there
                          leaves the same set as one after it
========================  ========================================================

Rows of other tests:

* ``cbt_accuracy_boot`` and ``cbt_accuracy_edge`` sweep rows that start 16
  rows below the boot VREF(CA), so that the rows bracket every eye.
* ``cbt_cs_narrow_skew30`` draws elliptical eyes with 30 taps of CA skew
  whose centres sit 75% to 85% of the half-height above the boot VREF(CA),
  so that the eye is narrow where CS centering runs.
* ``cbt_cs_range`` draws the CS eyes anywhere between codes 20 and 107.
  Every ``cbt_accuracy`` row prints the CS codes within 2 taps of the true
  centre on their own line.
* ``cbt_cs_lockout_cs00`` and ``cbt_cs_lockout_cs3f`` centre set point 1's
  CS eyes at codes 34 to 36, 40 to 44 taps wide, with ``CS_PATTERN`` 0x00
  and 0x3F. The borrowed step's priming pulse at ``DEFAULT_CODE`` is then
  missed, and the CS search starts from lanes that it did not set.
* ``rel_refresh_4x_cbt_owed``, ``rel_refresh_cs00`` and ``rel_refresh_cs3f``
  run ``dqt_refresh`` with command bus training at four times the nominal
  rate with the owed checker, the last two with ``CS_PATTERN`` 0x00 and
  0x3F.
* ``rel_trk_residual_full`` runs ``trk_residual`` for 600 us after a cold
  start that keeps ``STEP_EN`` at its reset value, so that write DQ training
  runs before the baseline. As in the other tracking rows, the write eyes of
  the tracking model are then centred on the codes that training left, so the
  row measures tracking after the full sequence and not the write DQ
  accuracy. A longer run would drift the trained write codes of the highest
  lanes past code 127.

FSP copy, VREF mirror and CS lock-out tests
-------------------------------------------

These tests cover the write of set point 1's stored VREF fields into FSP copy
1, the committed VREF(CA) mirror and the CS patterns of CS centering. They are
the tasks of ``dv/tb/tb_tests_rev.svh`` (``rev_`` rows). The expected values
come from the device model and the reference model, never from the design. The
FSP 1 VREF(CA) and VREF(DQ) fields of every device are read from the device
model in the clock in which ``clk_sp_req`` first rises in the run. A channel
whose devices are held in reset then is not judged there. Each test fails
with a message when the case that it targets does not occur, for example when
no stored VREF(CA) differs from the value that a wrong copy would leave.

=====================  ===========================================================
Test                   What it shows
=====================  ===========================================================
``rev_fsp_first``      the first cold start after reset that names set point 1
                       leaves FSP 1 at the initial list's VREF fields up to the
                       first switch, and then trains both set points. With
                       ``+pretrain`` both set points are trained before the
                       reset, so that the store holds a set point 1 set whose
                       VREF(CA) differs from the initial value
``rev_fsp_copy``       a cold start that names set point 1 with both set points
                       stored, at the set point 1 clock or with ``+from0`` at
                       the set point 0 clock. With ``+via0`` a cold start names
                       set point 0 first, which must leave FSP 1 at the initial
                       fields, and a change to set point 1 follows. With
                       ``+mode=abort`` one channel (``+ch``, or one drawn among
                       those whose copy shows) is aborted a few clocks after its
                       rank 0 FSP 1 VREF(CA) takes the stored value. With
                       ``+mode=wdog`` the copy step's bound ``WDOG[+copy_wdog]``
                       is set to ``+copy_bound`` clocks (2 unless given), so
                       that every channel's copy step expires. ``+mode=none``
                       injects nothing. A failed channel must complete failed
                       with the reset held code (or ``+copy_err``), the failed
                       step ``+copy_step`` when given and ``ABORTED`` for an
                       abort, with its devices in reset at the operating switch
                       and at the end. Every other channel must hold the stored
                       FSP 1 fields before the switch, restore the stored codes
                       and end at FSP-OP 1 with both stored sets unchanged
``rev_fsp_fallback``   a change to set point 1 after the device-reset fallback.
                       Both set points are trained, the clock moves to set point
                       0, and a retrain there whose CBT bound expires inside the
                       search and whose cleanup bound is a few clocks ends in
                       the fallback. The change then follows the reference
                       model's plan for the trained flags that ``CH_STATE``
                       shows. With set point 1 trained, FSP 1 must hold the
                       stored fields before the switch. With set point 1
                       untrained, the change is refused with the untrained code
                       and no switch, and a cold start naming set point 1 must
                       keep the initial fields up to its first switch
``rev_vref_restore``   a cold start naming set point 0 with its stored set,
                       whose restore is stopped after it applied the stored
                       codes and before the devices took the stored VREF(CA),
                       judged on ch0 rank 0. With ``+stop=abort`` (the
                       default) a first cold start without a stop measures the
                       clocks from the rank's defaults to its stored codes on
                       the PHY code outputs, and each later cold start writes
                       ``ABORT`` for every channel one clock earlier, from that
                       apply clock back by up to 16 clocks, until ch0 takes
                       the stored codes and not the stored VREF(CA). With
                       ``+stop=wdog`` the stop is ``WDOG[9]``, whose bound is
                       found by halving, one cold start a try. The test prints
                       each channel that reached the gap and fails when ch0
                       did not. A channel that reached it must then hold the
                       boot VREF(CA). The next start retrains with
                       ``RETRAIN`` and every channel is aborted while ch0 rank
                       0 is in CBT at the VREF(CA) of row 3. Every device must
                       leave CBT with the VREF(CA) field that it held at its
                       CBT entry
``rev_vref_warm``      a cold training whose chosen VREF(CA) row differs from
                       the boot row, then a warm retrain of the same set point
                       (``+sp``) aborted at row 3. Every device must leave CBT
                       with the chosen VREF(CA) that it held at its CBT entry,
                       and at set point 1 the FSP 0 copy must keep its stored
                       value
``rev_cs_cold``        a cold start naming set point 1 whose set point 1 CS eye
                       (36 to 44 taps wide) lies at least 12 taps off
                       ``DEFAULT_CODE``, where CS centering starts, so that the
                       priming pulse is missed. ``+cs_pattern`` sets
                       ``CS_PATTERN``
``rev_cs_warm``        a cold start at set point 0 with CS eyes ``+width`` taps
                       wide (24 unless given), then a warm retrain with CS
                       centering seeded 10 taps beyond the eye above
                       ``DEFAULT_CODE`` and refresh leaves of CBT (``+rate`` 3
                       and ``+postpone`` 2 unless given), so that the unscored
                       pulse of a way back can go out at a missed CS code. The
                       retrain must leave CBT for refresh, miss at least one
                       unscored pulse, keep one CBT session per rank and match
                       every pulse to the reference model
=====================  ===========================================================

Both VREF tests read the field of the step's FSP copy in the clock in which a
device first enters CBT in the run and in the clock of its last exit, which is
the exit of the cleanup, and not at the end of the run, because a failed
training is followed by a restore of the stored set, which writes the stored
VREF(CA) again. A warm retrain can leave CBT for refresh before the abort, so
the earlier exits are printed and not judged.

Both CS tests judge every CS code against the device model's true centre
within 2 taps and walk every CS pulse: the priming pulses, the scored pulses
of CS centering and CS re-centering and the unscored pulse of every way back,
each named by the reference model. The feedback lanes that each pulse meets
are read from ``phy_dq_sample`` at the pulse's clock, and they must equal the
lanes rebuilt from the device model, which clears them at every CBT entry and
every return after a refresh leave and keeps them on a missed pulse. Every CS
pulse must carry a pattern other than the one that the lanes hold (the scored
pulses and the priming and unscored pulses are counted apart), and its CA bus
must keep that pattern on every phase from the pulse's clock for ``T_CACD``
clocks. The ``cs_cold`` rows must also miss a priming pulse.

The runs below were made on the RTL of this release. Every failing row is a
listed known issue (status ``known``).

=================================  ======  ====================================================
Rows                               Result  What was seen
=================================  ======  ====================================================
``rev_fsp_first``, s731 small and  pass    FSP 1 held the initial VREF fields at the first
s751 large                                 switch, and the cold start trained both set points
``rev_fsp_copy``, abort, s732 and  fail    the aborted channel (ch1 in the small rows, ch2
s733 small, s752 large                     in s752) switched to set point 1 out of reset
                                           and completed without failure (``CH_STATE``
                                           0x070002f2). The abort came 3 clocks after its
                                           first field write, while ``CH_STATE.STEP`` read
                                           15
``rev_fsp_copy``, watchdog, s734   fail    the write of ``WDOG[10]`` is refused, because the
and s735 small, s753 large                 copy step has no bound of its own
``rev_fsp_copy``, ``+via0``, s744  pass    FSP 1 held the stored fields at the switch of the
small and s746 large                       change that followed a cold start naming set
                                           point 0
``rev_fsp_copy``, abort with       fail    as the other aborts: ch1 switched out of reset and
``+via0``, s745 small                      completed without failure
``rev_fsp_fallback``, s736 small   pass    the fallback clears the trained flags of both set
and s754 large                             points, so the change was refused with the
                                           untrained code, and the cold start after it kept
                                           FSP 1 at the initial fields. The warm change into a
                                           trained set point 1 is not reached on this RTL
``rev_vref_restore``, abort, s737  pass    ch0 stopped after its apply and before its VREF
small and s755 large                       field writes, with the abort written 1 clock
                                           (s737) and 3 clocks (s755) before ch0 took the
                                           stored codes. Every channel completed with the
                                           abort code, ``FAIL_STEP`` 10 and ``ABORTED``.
                                           The aborted retrain that follows left every
                                           device with the boot VREF(CA) that it held at
                                           its entry
``rev_vref_restore``, watchdog,    fail    no restore bound falls between the apply and the
s747 small                                 VREF(CA) write: ``WDOG[9]`` 535 stops both and 536
                                           lets both through (ch0). After a restore stopped
                                           before its apply, every device left CBT with the
                                           boot VREF(CA) that it held at its entry
``rev_vref_warm``, s738 and s743   pass    every device left CBT at its last exit with the
small (set point 0 and 1), s756            chosen VREF(CA) of before the step, because this
large (set point 1)                        RTL commits the chosen row at the apply of the
                                           final codes
``rev_cs_cold``, 0x00 and 0x3F,    pass    CS of every rank within 2 taps, and no CS pulse on
s739 and s740 small, s757 and              the lanes' value. Every rank missed its priming
s758 large                                 pulse (8 in each large row)
``rev_cs_warm``, 0x00 and 0x3F,    fail    no unscored pulse went out at a missed CS code
s741 and s742 small, s759 and              (s759 and s760: 16 ways back, none in CS
s760 large                                 centering), so the lock-out case is not reached.
                                           CS of every rank within 2 taps, one session per
                                           rank, no CS pulse on the lanes' value
``rev_cs_warm``, 0x00 and 0x3F,    pass    CS of every rank within 2 taps and no CS pulse on
``+rate`` 5, ``+postpone`` 1,              the lanes' value. 30 ways back in each small row
``+width`` 12 or 16, s775 to               with 2 to 4 unscored pulses missed, and 120 in each
s778 small, s779 and s780 large            large row with 15 and 16 missed
=================================  ======  ====================================================

The table gives runs of the ``rev_cs`` rows on the RTL that masks CS pulses.
On RTL without the mask, s739 to s742 failed on CS pulses that carried the
lanes' value. ``rev_vref_warm`` passes
on this RTL, so it does not show the fault of the chosen row that is not
committed.

CS pattern tests
----------------

No CS pulse may carry the value that the feedback lanes hold (see the CS
centering of the unit specification). The CBT monitor records the lanes of
``phy_dq_sample`` at the clock of every pulse, and every replay of a rank's
pulses hands the reference model that value before the first pulse of each
start or retry and before the unscored pulse of each way back. For every
other pulse the model takes the feedback of the pulse before it, and the
replay fails when the recorded lanes before a CS pulse differ from it. The
model then expects the pattern chosen by the earlier rules XOR a mask when
that pattern equals the lanes, and the replay compares every pulse bit for
bit as before.

The reference model's self-test feeds hand-worked sequences of masked pulses
with 7 and 8 trials per probe, so that the unscored pulse of a way back
follows an odd and an even number of masked scored pulses and must take 0x15
after both. It also runs whole searches with a missed priming pulse, inverted
CA bits and four leaves for five values of ``CS_PATTERN``, and every run must
centre CS within 2 taps with no CS pulse on the lanes' value.

``csp_patterns`` is in ``dv/tb/tb_tests_csp.svh``. It draws a configuration
with three or four VREF(CA) rows and makes one cold start naming set point 1
for each value of ``CS_PATTERN`` in 0x00, 0x3F, 0x15, 0x2A and ``+random``
drawn values (2 unless given). Set point 0 keeps every eye around
``DEFAULT_CODE``. At set point 1 each start takes one of three cases in turn,
or all three with ``+every_case``.

=======================  ===========================================================
Case                     Set point 1 eyes
=======================  ===========================================================
missed priming           the nearer edge of the CS eye (36 to 44 taps wide) lies 8
                         to 14 taps from ``DEFAULT_CODE``, on either side
inverted CA              the eyes of some CA bits lie as far off, so that the device
                         captures those bits inverted at the step-start codes. The
                         bits are all six or a drawn set, in turns that give both
                         to this case and the next
both                     both of the above
=======================  ===========================================================

After each start the test replays the pulses of both set points in the
reference model, which must match every pulse and complete every rank. It
walks every CS pulse against the lanes that the PHY presents before it and
fails on each pulse that carries the lanes' value. A missed pulse must find
the device's last capture on the lanes. The checks of a cold start naming set
point 1 then run, and every rank's CS code at both set points must lie
within 2 taps of the device model's true centre. The test fails when set
point 1 shows no missed priming pulse in a missed-priming case or no CS
pulse captured with inverted CA bits in an inverted case. It prints the
masked pulses that the model expected with each mask.

The rows below were run on the RTL that masks CS pulses. On RTL without the
mask, s771 and s773 failed with another draw of the inverted bits, on CS
pulses that carried the lanes' value: ``CS_PATTERN`` 0x00 after a missed
priming pulse, 0x3F on lanes at zero, and every pattern with all six CA bits
inverted.

===========================  ===============================  ======  ===================================
Rows                         Runs                             Result  What was seen
===========================  ===============================  ======  ===================================
``csp_patterns``, s771       six patterns, one case each, in  pass    about 55 processor seconds. 398
small                        the CI set                               pulses masked with 0x15 and 393
                                                                      with 0x2A at set point 1
``csp_patterns``, s772       seven patterns, every case       pass    1,426 pulses masked with 0x15 and
small                                                                 1,403 with 0x2A at set point 1
``csp_patterns``, s773       six patterns, one case each      pass    CS of every rank within 2 taps at
large                                                                 both set points
``csp_patterns``, s774       six patterns, every case, with   pass    18 starts in about 740 processor
large                        ``+max_cycles`` 8,000,000                seconds, CS of every rank within 2
                                                                      taps
===========================  ===============================  ======  ===================================

In these runs only the starts in which the device inverts every CA bit show
0x2A, because only there do scored pulses need a mask twice in a row. The tests make no refresh leave, so
a masked unscored pulse is shown only by the ``rev_cs_warm`` rows with
``CS_PATTERN`` 0x3F, where the device model has cleared its lanes at the
return.

``csp_mask_leave`` makes refresh leave inside a CS centering while the device
inverts every CA bit. It trains set point 1 (``+sp``, 1 by default) cold with
wide eyes, then retrains it warm with ``CTRL.RETRAIN`` at the MR4 rate of
``+rate``, with ``REF_POSTPONE`` from ``+postpone`` and ``REF_PULLIN`` from
``+pullin``. ``TRIALS`` is made odd, because with an even count every probe
would end with the mask sequence back at 0x15 and a missing restart would not
show. A warm retrain sends its CBT entry, its exit and the REFab of every
leave at the step-start codes, which must therefore decode. The test instead
moves the CA eyes of a rank 40 taps away from its step-start codes while the
device is in CBT with CKE low and no CA code of the rank has left its
step-start value, and puts them back when CKE rises or when the deskew
applies its first CA code. Every CA bit of every CS centering pulse is then
captured inverted, so every scored pulse after a captured one is masked.

Every rank's pulses are replayed in the reference model, which must match
every pulse, and every way back that starts with an unscored pulse inside the
CS centering is printed with the masked scored pulses before and after it.
The test fails when a captured CS centering pulse has a CA bit as sent, when
a CS pulse carries the lanes' value, when no pulse is masked with 0x2A, when
no way back has masked scored pulses on both sides, or when none follows an
odd number of them, where the sequence must start again at 0x15 rather than
go on with 0x2A. The rows run with ``+owed_chk`` and ``+mirror_chk``.

=============================  ===========================  ======  ===================================
Rows                           Runs                         Result  What was seen
=============================  ===========================  ======  ===================================
``csp_mask_leave``, s782       ``CS_PATTERN`` 0x3F, rate    pass    5 scored pulses per probe, 41 ways
small, CI                      5, postpone 1, pull-in 1             back in the CS centering, 34 with
                                                                    masked pulses on both sides after
                                                                    an odd count, about 20 seconds
``csp_mask_leave``, s787       ``CS_PATTERN`` 0x00, rate    pass    42 ways back in the CS centering,
small, CI                      5, postpone 2, pull-in 1             37 after an odd count
``csp_mask_leave``, s788       ``CS_PATTERN`` 0x3F, rate    pass    7 scored pulses per probe, 148
large                          5, postpone 2, pull-in 1             ways back in the CS centering, 117
                                                                    after an odd count, about 150
                                                                    seconds
=============================  ===========================  ======  ===================================

The planted fault that drops the restart has not been run against these
rows. That they would catch it is read from the logs: after each way back
that follows an odd count the first masked pulse carries 0x15, which the
model requires, where the fault would send 0x2A.

Sequencer start and stop tests
------------------------------

These tests cover how a run starts and how it ends when it is stopped early:
a stop inside the device initialization, the consumption of the
``CTRL.COLD_START`` mark, the device initialization of a start whose devices
were never initialized since their last reset, and the codes that a channel
keeps at the set point 1 clock after a failure. They are the tasks of
``dv/tb/tb_tests_port.svh`` (``port_`` rows).

The device model logs the first commands that each device receives after its
reset. A device counts as initialized when it is out of reset with CKE high and
its log begins with the whole device initialization, built from the table:
``F_FSP_WR`` = 1, the list of set point 1, ``F_FSP_WR`` = 0, the list of set
point 0, ZQ start and ZQ latch. A monitor at the PHY side counts ``RST_LO``
and ``RST_HI``, the rises of ``phy_dfi_reset_n`` in MC and every clock with a
CS bit high while ``phy_dfi_reset_n`` is low. The device model flags the same
commands itself (rule ``RESET``, CS or CKE high while ``RESET_n`` is low), and
its ``CMD_EYE`` rule flags a command that it cannot decode through the CA eye
of the clock's set point. Every test fails on a hit of either rule.

The controller model takes a run that drops ``phy_dfi_reset_n`` and completes
with it low as a reset hold, and then checks that RESET_n and CKE stay low in
MC. A hold that starts while the devices are still in reset from the block's
reset shows no ``RST_LO`` at the port, so ``port_devinit_stop`` tells the
model which channels may complete into a hold with ``phy_dfi_reset_n`` low.

=====================  ===========================================================
Test                   What it shows
=====================  ===========================================================
``port_devinit_stop``  the first start after reset naming set point 0 with
                       ``STEP_EN`` = 0x1. With ``+stop=abort`` ch0 is aborted
                       ``+at`` clocks after the fall of its ``mc_dfi_init_start``
                       (drawn from 1 to 1,100), and with ``+stop=wdog``
                       ``WDOG[0]`` is set to ``+wdog_bound`` clocks (drawn from
                       5 to 1,000). With ``+again`` a cold start first trains
                       and stores set point 0, and the abort hits the second
                       cold start 5 to 190 clocks after the fall, before its
                       ``RST_HI``. A stopped channel must either hold its
                       devices in reset (reset held code, ``FAIL_STEP`` 0,
                       ``ABORTED`` for an abort, ``phy_dfi_reset_n`` and CKE
                       low, still low 500 clocks into MC) or have initialized
                       devices, completed without failure or with the stop's
                       code and ``FAIL_STEP`` 0. ``+expect=held`` or
                       ``+expect=init`` allows one outcome alone, except that a
                       run may complete without failure when the abort, or
                       the watchdog's expiry counted from the fall, comes after
                       the device initialization's last command. A cold start
                       then must initialize every channel and consume every
                       mark
``port_cold_mark``     two set points trained (``+sp=1``) or set point 0 alone
                       (``+sp=0``), the clock at ``+sp``. After ``CTRL`` = 3,
                       ch1 alone names set point 1, and the gather gives up with
                       the clock code. ``CTRL`` must still read 3. A start of
                       ch1 naming the clock's set point must then be warm: no
                       ``RST_LO``, no CBT pulse, no switch, the stored codes
                       and VREF(CA) restored and no step run. At set point 0
                       the other channels then start cold, which must
                       initialize their devices and clear ``COLD_START``
``port_cold_first``    a start with ``STEP_EN`` = ``+step_en`` (0x2 in the
                       rows) whose devices were never initialized: the first
                       start after reset, the same with ``mc_dfi_init_start``
                       raised again 1 to 600 clocks after ch0's ``RST_HI``
                       (``+restart``), or a start without the mark after a
                       cold start naming set point 1 that was aborted in set
                       point 0's command bus training and left every channel
                       held in reset (``+after_hold``), or a start without the
                       mark at the set point 1 clock after a warm retrain of
                       set point 1 that ended in the device-reset fallback
                       (``+after_fallback``, with the bounds of
                       ``rev_fsp_fallback``). Every channel must send
                       ``RST_HI``, initialize its devices, train set point 0
                       and store it
``port_sp1_codes``     a cold start naming set point 1 with ``STEP_EN`` = 0x7,
                       ``DEFAULT_CODE`` 64 and set point 1 CA eyes 40 to 46
                       taps wide whose centres lie 6 to 10 taps beyond the eye
                       edge from code 64. Every channel is aborted 30 clocks
                       (``+at``) into write leveling at the set point 1 clock.
                       With ``+stored`` the cold start runs to its end first
                       and a warm retrain of set point 1 with ``RETRAIN`` is
                       aborted instead. Each channel must complete failed and
                       aborted with ``FAIL_STEP`` 2, and either hold its
                       devices in reset with the reset held code
                       (``+expect=held``) or keep CA and CS codes inside the set
                       point 1 eyes with the abort code (``+expect=kept``),
                       which with ``+stored`` are the stored codes. A cold
                       start naming set point 0 must then complete at set
                       point 0 with initialized devices
=====================  ===========================================================

The runs below were made on the RTL of this release, and every row passed.

=================================  ======  ====================================================
Rows                               Result  What was seen
=================================  ======  ====================================================
``port_devinit_stop``, abort,      pass    ch0 completed with the reset held code,
s951 small and large                       ``FAIL_STEP`` 0 and ``ABORTED``, and its devices
                                           stayed in reset in MC until the next cold start
``port_devinit_stop``, abort with  pass    the abort came 36 clocks after the fall, after
``+again``, s952 small                     ``RST_LO`` and before ``RST_HI``. No command went
                                           out in reset, and ch0 was held
``port_devinit_stop``, watchdog,   pass    ``WDOG[0]`` of 72 clocks expired before any
s953 small and large                       command, and every channel was held
``port_devinit_stop``, abort at    pass    the ``ABORT`` write completed 3 clocks after the
``+at=1``, s954 small                      fall, and ch0 was held with the reset held code
``port_cold_mark``, s961 and s962  pass    the start after the abandoned one was warm at
small and large                            either set point, and ``COLD_START`` read 1 while
                                           any channel held its mark
``port_cold_first``, s971 small    pass    every channel ran the device initialization
and large, s972 small, s973 small          before set point 0's command bus training, also
and large, s974 small                      after a restart, after a reset hold and after the
                                           fallback
``port_sp1_codes``, s981 small     pass    both channels were held in reset with the reset
                                           held code and ``FAIL_STEP`` 2, and the cold start
                                           naming set point 0 sent no command at the set
                                           point 1 clock
``port_sp1_codes``, ``+stored``,   pass    both channels completed with ``ERR`` 4 and the
s982 small                                 stored set point 1 codes, which the devices
                                           decoded in the change to set point 0
=================================  ======  ====================================================

Refresh in warm runs
--------------------

A warm run starts with every rank's refresh current and must hand every rank
back the same way. ``pgw_owed_chk``, which a row turns on with ``+owed_chk``,
checks this from the DFI side. In the first clock in which
``dfi_init_start`` is low after a rise outside an open run it sets each rank's
count to zero. A rise while the run is open is a restart, unless
``dfi_init_complete`` rises before its fall, and the count and its quarter
timer go on through it, except that after a cold run the count starts at the
restart's fall. The checker decides
whether the run after a restart is cold from the start rules (the cold-start
mark written over APB and a device initialization that has not completed),
never from the design. It counts in quarters of ``T_REFI`` at the set point that the clock runs
at, adds the weight of the device's MR4 refresh-rate field at each quarter
tick (1 at the nominal rate or slower, 2 at twice and 4 at four times the
nominal rate) and takes 4 off for each REFab to the rank with CKE high. A
pulled-in REFab makes the count negative. The checker fails

* in the first clock in which a rank owes more than ``REF_POSTPONE`` whole
  refreshes, before any device reset of the run (a reset clears the count,
  and the devices then hold no data until the run hands them back),
* in the first clock in which a rank is ahead by more than ``REF_PULLIN``
  whole refreshes (entry 0xB3),
* when ``dfi_init_complete`` rises with a whole refresh owed or a whole
  refresh of credit left,
* on a REFab while ``dfi_init_start`` is high, past the clock of its rise.

Whole refreshes are rounded toward zero. The block weighs every tick as 4
until its MR4 value has returned, so at the nominal and twice the nominal rate
its own count runs above the checker's, by three quarters when the value
returns after the first tick, and part of one REFab either way is current. A device reset clears the count, because the
devices then hold no data. A run whose devices go into reset before the block
has sent any command is a cold start and must send no REFab. The checker also
keeps an exact count in clocks, which it prints but does not judge, and the
device model's refresh check runs beside it in every row below.

At the end of every warm run the checker prints one line per rank, for
example ``owed: ch0 rank 0 worst 16/4 tREFI, most ahead 32/4 tREFI, 0/4 tREFI
at the hand-back``. The closing line gives the worst count of the whole row.

The rows cover command bus training, write leveling and a warm set-point
change at MR4 refresh rates 3, 4 and 5 (the nominal rate, twice and four
times the nominal rate) with ``REF_POSTPONE`` set to 2, 4 and 8 (``+rate`` and
``+postpone``), in both builds. The seed names the row. Its first digit is the
kind (9 CBT, 8 write leveling, 7 set-point change, 6 a warm channel held
through a borrowed training), the second the rate multiplier and the third the
limit, so ``tb_ref_cbt_s942_small`` trains CBT at four times the nominal rate
with a limit of 2. A fourth digit gives ``REF_PULLIN`` (``+pullin``) where the
row writes it, otherwise the table's value holds. The CI set holds the small rows at four times the nominal
rate, one small stopped restore, the small fallback row and the small
borrowed row at the nominal rate, and every other row is a regression row.

====================  ==============================================================
Rows                  What they show
====================  ==============================================================
``tb_ref_cbt``        ``dqt_refresh`` with command bus training, write leveling and
                      gate training at set point 0 over four VREF(CA) rows. At four
                      times the nominal rate the warm retrain must leave CBT for
                      refresh, and every pulse must match the reference model across
                      the leaves
``tb_ref_wl``         ``dqt_refresh`` with write leveling and gate training at set
                      point 0
``tb_ref_sp_change``  ``ref_sp_change``, a cold start that names set point 1, then
                      warm changes to set point 0 and back to 1, each a restore with
                      every check of ``sp_change``. The owed checker must judge one
                      warm run per channel in each change
``tb_ref_stopped``    ``ref_stopped``, a warm change to the set point that ``+sp``
                      names, whose restore is stopped by ``WDOG[9]`` at a third of a
                      plain restore's time after the switch. Every channel must hand
                      its ranks back at zero. At set point 0 it must end with the
                      watchdog code and its devices out of reset. At set point 1 it
                      must end with the reset held code, step 10 and its devices in
                      reset after exactly one device reset
``tb_ref_fallback``   ``ref_fallback``, a warm retrain at set point 0 whose step
                      bound expires early in command bus training and whose cleanup
                      bound is shorter than any cleanup, so that the run ends in the
                      device-reset fallback with the cleanup timeout code, two
                      device resets and the devices initialized again, and every
                      rank handed back at zero
``tb_ref_borrowed``   ``ref_borrowed``, with 17 VREF(CA) rows (``+rows``). A cold
                      start names set point 1 and a warm change brings the clock
                      back to set point 0. A cold start of ch0 alone then takes
                      its cold mark, and ``CTRL.COLD_START`` must still read 1
                      for the other channels. A change to set point 1 with
                      ``RETRAIN`` follows, in which ch0 is warm and every other
                      channel needs the borrowed CBT step. The block must abandon
                      it at the gather. Every channel completes at set point 0
                      with the clock error code, the failed interrupt, no step
                      run, no CBT pulse and no device reset, and both stored sets
                      stay as they were. The owed checker is off for the first
                      two runs, which other rows judge. In the change it judges
                      the run of every channel, because no channel resets its
                      devices, and no rank may owe more than ``REF_POSTPONE`` in
                      any clock. A cold start with ``RETRAIN`` of every channel
                      naming set point 1 then recovers, and every channel must
                      complete at set point 1 without error, with set point 1
                      trained and the clock at set point 1
====================  ==============================================================

Refresh leave and store write tests
-----------------------------------

These tests are the tasks of ``dv/tb/tb_tests_leave.svh`` (``leave_`` rows).

``leave_search`` trains cold with the VREF(CA) eyes centred at the first swept
row, moves the eyes to the last row and retrains warm at four times the
nominal refresh rate, so that the warm step chooses a row other than the
VREF(CA) it starts from. The sweep has six rows one code apart (``+rows``),
starting two codes below the boot VREF(CA), because the device initialization
must decode at the boot value inside every eye (``+height``, 8 by default).
``+postpone``, ``+pullin`` and ``+back_cbt`` write ``REF_POSTPONE``,
``REF_PULLIN`` and ``REF_BACK_CBT``. With ``REF_PULLIN`` 1, ``REF_POSTPONE`` 2
and the table's ``REF_BACK_CBT`` of 1, ``4*B`` is not less than ``P + A``, so
the unit leaves CBT again after the one probe that follows each way back and
every search phase gets its leaves. With ``REF_PULLIN`` 3 the rule holds and
the unit leaves every few probes.

Every pulse of the retrain is replayed through the reference model, which
starts from the codes and the VREF(CA) that the cold start stored. The log
names the model's phase and search part at every way back (``back in CBT at
cycle N in deskew, binary search``) and closes with a count per rank and part.
The row fails unless ways back fall inside the coarse, binary and linear
parts of a CS search and of a CA search. It checks the PHY codes, every record
slot against the model, the chosen VREF(CA) in slot 51 and in the device's
copy of the set point, and after a restore the device's VREF(CA) again and
every PHY code against the stored set. With ``+need_late`` the row also fails
unless a rank left CBT during its CS re-centering with a chosen row whose code
differs from the VREF(CA) of the step start, because only such a way back has
to write the chosen code back into the VREF(CA) slot. That is what kills
M0382.

=====================================  ============================================
Row                                    Settings
=====================================  ============================================
``tb_leave_search_s771_small``         set point 0, ``REF_PULLIN`` 1,
                                       ``REF_POSTPONE`` 2, CI set
``tb_leave_search_s772_small``         set point 0, ``REF_PULLIN`` 3,
                                       ``REF_POSTPONE`` 2
``tb_leave_search_s773_large``         set point 0, ``REF_PULLIN`` 1,
                                       ``REF_POSTPONE`` 2
``tb_leave_search_sp1_s775_small``     set point 1, ``REF_PULLIN`` 1,
                                       ``REF_POSTPONE`` 2, CI set
``tb_leave_search_sp1_s776_large``     set point 1, ``REF_PULLIN`` 3,
                                       ``REF_POSTPONE`` 2
``tb_leave_search_sp1_s777_large``     set point 1, ``REF_PULLIN`` 1,
                                       ``REF_POSTPONE`` 4
=====================================  ============================================

Every row turns on the owed checker and ``+mirror_chk``. The rows
``tb_rel_refresh_leaves_s718_small``
and ``tb_rel_refresh_leaves_s719_large`` stay known and unchanged. They run
at the nominal rate with the table's ``REF_PULLIN`` of 8, so the pull-in at
every entry leaves no way back inside the coarse part of a CS search.

``leave_store_abort`` aborts or restarts one channel (``+ch``) at chosen clocks
of its result set write. Its eyes alternate between two placements as in
``rel_store_abort``, and the other channels stay in MC, so that no other
channel's eye job moves the channel's timing. Clean retrains to each placement
repeat until both directions give the same write clocks and the same sets
twice. The write's clocks come from ``store_go_write`` and ``store_busy`` of
the channel's ``pgw_seq_res``, which the test reads by hierarchical reference.
The first write clock is the one in which ``store_go_write`` is high without
``store_go_restore``, and the last is the final clock with ``store_busy``
high. In the small build the write takes 257 clocks and in the large build
513.

Each run retrains toward the placement that is not stored and then either
writes ``ABORT`` for the channel or raises its ``dfi_init_start`` for 1 to
twice the write's length in clocks, so that the block samples it at the
chosen clock after the fall of ``dfi_init_start``. The clock at which the
event lands is measured in the same run and printed as a write clock. After
every run each rank stores one whole placement set, and both ranks the same
one. For an event inside the write:

* the new placement is stored,
* after an abort the channel has neither failed nor been aborted,
* after a rise of ``dfi_init_start``, ``CH_TIME`` is no longer than the time
  from the rise to ``dfi_init_complete``, so a new run followed the write.

A restore follows every abort, and the run that a rise starts is itself a
restore. The PHY codes after it must equal the stored set. The row fails when
an aimed clock inside the write was not hit. Events up to three clocks before
and after the write are placed too but are judged only by the whole-set
check. In the runs so far an abort one or two clocks before the first write
clock and a rise one clock before it also left the new set, because the block
ignores an abort with no running step, and a rise two clocks before it left
the old one.

=====================================  ============================================
Row                                    Clocks
=====================================  ============================================
``tb_leave_store_abort_s781_small``    ch0, 9 clocks spread over the write and 2
                                       on each side, both kinds, CI set
``tb_leave_store_abort_s783_small``    ch0, every clock and 3 on each side,
                                       aborts
``tb_leave_store_abort_s784_small``    ch0, every clock and 3 on each side,
                                       rises of ``dfi_init_start``
``tb_leave_store_abort_s785_small``    ch1, 17 clocks spread, both kinds
``tb_leave_store_abort_s786_large``    ch3, 9 clocks spread, both kinds
=====================================  ============================================

The large build's write is not run at every clock, because its 1,030 runs
would take about 8 processor seconds each.

Race tests
----------

These tests place a legal request on the clock at which it meets another one.
They are the tasks of ``dv/tb/tb_tests_race.svh`` (``race_`` rows). The
initializations are started by raising ``mc_dfi_init_start`` on every channel
at once, so that a single write of ``ABORT`` meets every channel at the same
clock after the fall of ``mc_dfi_init_start``. At every rise of
``mc_dfi_init_complete`` in the leveling tests each rank of the device model
must be out of write leveling with ``F_WRLEV`` clear in both FSP copies, and
the device model fails every command other than MRW that reaches a rank in
write leveling.

=====================  ===========================================================
Test                   What it shows
=====================  ===========================================================
``race_wl_abort``      a cold start with write leveling and read gate training
                       (``STEP_EN`` 0xD) at the set point that ``+sp`` names (0
                       unless given). A whole warm retrain with ``RETRAIN``
                       gives the clock of rank 0's first leveling MRW after the
                       fall of ``mc_dfi_init_start``, which the pull-in of
                       refresh moves, and must pass. Then ``+runs`` retrains
                       are each aborted one clock later than the last, from
                       ``+abort_lo`` to ``+abort_hi`` clocks from that entry.
                       The test fails when the first abort would come less than
                       5 clocks after the fall. A run in which a rank entered write
                       leveling before the abort must end aborted in step 2 with
                       the aborted code, and a run in which none did must end
                       aborted or, when no step ran yet, passed. The test fails
                       unless aborts land both before and after the first entry.
                       With ``+state_first`` a read of ch0's ``CH_STATE`` goes
                       right before each abort, and a run whose read shows step
                       2 running must end aborted
``race_wl_reentry``    the same cold start, then retrains with MR4 at four times
                       the nominal refresh rate, so that write leveling leaves the
                       mode for refresh and enters it again. A whole retrain gives
                       the clock of rank 0's re-entry, and each further retrain is
                       aborted at a random clock from ``T_RFCAB`` plus 8 clocks
                       before that re-entry to 8 clocks after it, while the
                       re-entry MRW waits out the gap of the last REFab. At least
                       one retrain must end aborted, and in at least one the
                       re-entry must come no earlier than 4 clocks before the
                       abort
``race_upd_start``     tracking (``STEP_EN`` 0x101) at the set point that ``+sp``
                       names (1 unless given), with ``+starts`` starts that cycle
                       through ``mc_dfi_init_start`` held for 1, 3 and 60 clocks,
                       raised 2 to 10 clocks into a phyupd window and then into a
                       ctrlupd window, naming the set point that the clock runs
                       at (``+start_len`` fixes the length and ``+upd_kind`` the
                       kind). ``mc_dfi_init_complete`` must fall within 2,000 clocks,
                       the window must be closed a clock later, and the
                       initialization must complete without failure. At least
                       one start must wait for the window's commands, that is,
                       be accepted more than 2 clocks after it rose
``race_trk_len``       tracking at set point 0 with ``TRK_CTRL.BURSTS`` from
                       ``+trk_bursts`` and ``T_RDLAT`` from ``+t_rdlat`` when
                       given. Every window program is timed at the window
                       handshake of ``pgw_trk``, a full one from the acceptance
                       of its first command and a remainder one from
                       ``dfi_upd_go``, to ``trk_upd_done``. It must end within
                       ``W - 4`` clocks, with ``W`` computed in the test from the
                       worst-case length formula of the drift tracking unit and
                       the table, and the ``W`` that the unit reports must equal
                       it. At least one full program per 10 us of the run must
                       be timed on every channel. With ``+trk_step`` the drift
                       steps by that many taps instead of drifting, so that
                       remainder windows follow, and every channel must time at
                       least one remainder program
=====================  ===========================================================

Every row also runs the usual checks of a top-level run, among them the
blackout limit of 64 clocks for every window and the bound checkers. At set
point 1 the default table gives write leveling no leave for refresh in the
small build, and the re-entry test then fails for want of a re-entry, so its
rows run at set point 0.

The runs below were made on the RTL of this release, and every row passes.

===============================  ===============================================================
Rows                             What was seen
===============================  ===============================================================
``race_wl_abort``                s951 small and large, s952 small. After the pull-in, rank 0
                                 enters write leveling 480 (small) and 1,053 (large) clocks
                                 after the fall of ``mc_dfi_init_start``. The aborts were
                                 written from 11 clocks before that entry to 14 clocks after
                                 it in s951 and from 5 before to 9 after it in s952, one clock
                                 apart. Every run ended aborted in step 2 with each rank out
                                 of write leveling. The entry MRW went out in every run, even
                                 when the abort was written 11 clocks before it. In s952 every
                                 read showed step 2 running, and every run ended aborted
``race_wl_reentry``              s953 small and large. Rank 0 enters write leveling again
                                 1,993 (small) and 2,713 (large) clocks after the fall. In 4
                                 of 5 and 8 of 11 aborted retrains the re-entry MRW went out
                                 within 4 clocks of the abort or after it, and the devices
                                 still left the mode
``race_upd_start``               s955 small and large. Every start was accepted 1 to 16
                                 clocks after it rose and every initialization completed.
                                 The longest window was 45 clocks (large)
``race_trk_len``                 s961 to s965, small and large. The longest full program took
                                 exactly ``W - 4`` clocks in the small rows with one burst
                                 (27) and with ``T_RDLAT`` 2 (21). The other rows ended 2 to 4
                                 clocks inside the bound, for example 37 of 41 clocks in the
                                 large row with three bursts
===============================  ===============================================================

Sequencer hold tests
--------------------

The task ``port_seq_restore_stop`` of ``dv/tb/tb_tests_port_seq.svh`` trains
both set points with the CA eyes of set point 1 away from the default codes
and stops a restore at the set point 1 clock with a third of its measured
time as ``WDOG[9]``. Every channel must complete with the reset held code,
``FAIL_STEP`` 10 and its devices in reset, the device model must decode every
command, and no command may go out with ``phy_dfi_reset_n`` low. The devices
must stay in reset while controller traffic passes in MC. Every channel then
starts naming set point 0, without ``CTRL.COLD_START`` (the hold makes it a
cold start) or with it (``+cold``). No channel may send a command at the set
point 1 clock, and every channel must initialize its devices and complete
with the stored set of set point 0. A cold start naming set point 1 must then
restore the stored set of set point 1. The rows are
``tb_port_seq_restore_stop_s991_small`` and
``tb_port_seq_restore_stop_cold_s992_small`` (CI) and the large row of the
first (regression).

Stop tests
----------

The tasks of ``dv/tb/tb_tests_stop.svh`` stop restores and the FSP copy step
at chosen clocks and judge the result against "Initialization and frequency
change", "FSP copy step" and the table of meeting requests in the interface
specification. Each trains both set points first with a cold start naming set
point 1, with ``DEFAULT_CODE`` at its reset value (64), ``STEP_EN`` = 0x3 and
17 VREF(CA) rows.

``stop_sp1_restore`` keeps every set point 1 CA and CS eye at least 6 taps
clear of code 64 and the set point 0 eyes around it. It writes 19 into
``WDOG[9]`` and raises ``mc_dfi_init_start`` for three clocks naming set point
1, a restore with no change. Every channel must complete with ``ERR`` 9,
``FAIL_STEP`` 10, ``ABORTED`` clear, both ``TRAINED`` bits and its devices in
reset. From then on ``phy_dfi_reset_n`` and every ``phy_dfi_cke`` bit must
stay low in MC while the controller model drives them high, and an ACT, a WR,
a PRE and a REFab of every rank must pass to the PHY without a decode fault in
the device model. The devices count the CS clocks that reach them in reset
(``reset_cs_ok``) instead of reporting them, because the interface lets every
signal but RESET_n and CKE pass during a hold. A cold start naming set point 0
and then one naming set point 1 must each complete without failure, with the
whole device initialization, no CBT pulse, the PHY codes and both VREF fields
of the stored set and both stored sets unchanged.

The other two tasks time every stop from an anchor. Four runs without a stop
read ``CH_STATE`` of a channel every four clocks, each one clock later than
the last, which gives ``CH_STATE.STEP`` at every clock. The runs must be
alike: each channel must complete, or request the next clock, at the same
clock from the anchor in every run. An ``ABORT`` whose APB access cycle is
clock ``k`` acts on the step that ``CH_STATE.STEP`` shows at ``k + 2``, because
the write takes effect in the next clock and the field shows a step one clock
after the clock in which an abort counts for it. The shown steps at ``k + 1``
and ``k + 3`` are accepted as well, and the log says where only those matched.
A stop that is ignored needs 12 or 15 there, and a failed run must report the
shown step as ``FAIL_STEP``. Without ``+spread`` a row runs every offset, and
with ``+spread=N`` it runs the offsets within two clocks of a change of the
shown step and ``N`` more spread over the range.

``stop_restore_abort`` raises ``mc_dfi_init_start`` for three clocks naming
the set point that the clock runs at (``+sp``, set point 0 after a warm change)
and writes ``ABORT`` for every channel at each offset from the fall to two
clocks past the last completion. A run that is not stopped must restore the
stored set. A restore stopped at the set point 1 clock must hold the devices
in reset with ``ERR`` 9, ``FAIL_STEP`` 10 and ``ABORTED`` set, and the hold
must last 50 clocks. At the set point 0 clock it must complete with ``ERR`` 4,
``FAIL_STEP`` 10, ``ABORTED`` set, its devices out of reset and every PHY code
at its default. The rows run with ``+mirror_chk``, and at set point 0 every
channel's mirrors must be compared at each completion. After each stop a warm
retrain of set point 0 is aborted while ch0 rank 0 is at the VREF(CA) of row
3, and every device must leave CBT with the VREF(CA) that it held at its
entry. At set point 1 a cold start naming set point 0 comes first and one
naming set point 1 follows, both judged as in ``stop_sp1_restore``.

``stop_copy_step`` starts cold naming set point 1 with both set points
stored, the eyes of ``stop_init_codes`` (every set point 1 CA and CS eye
36 to 42 taps from the default code) and a clock switch of 24 clocks. With ``+mode=abort`` it writes ``ABORT`` for one
channel (``+ch``) at each offset from four clocks before the copy step to its
end, timed from the fall for the wait at the set point 1 clock and from the
RST_HI of the device initialization for the write. The last three clocks
before the switch are not run, because the clock unit shows the new set point
up to two clocks late. With ``+mode=wdog`` it sets ``WDOG[10]`` to every bound
from 1 to 7 clocks past the longest part, for the wait (``+part=wait``) or for
the write of a start at the set point 0 clock (``+part=write``). A channel
must be stopped by a bound shorter than its part and not by a longer one,
within three clocks, because the switch is shown up to two clocks late and
because the channels' writes share the results store's port, so one
channel's stop moves the end of another's write by up to two clocks (seen in
s1011).

In a cold start at the set point 1 clock the same ``WDOG[10]`` bounds the
write that follows the device initialization, so the wait rows also time the
write from the ``RST_HI`` in runs without a stop and judge each part by its
own length. A channel is taken to have stopped in the write when
``phy_dfi_reset_n`` rose in the run and in the wait when it did not. Within
the same three clocks, a bound shorter than the wait must stop the wait, a
bound from the wait's length up to the write's must pass the wait and stop
the write, and a bound at or above both must stop neither. With ``+spread``
every bound within four clocks of either part's length of a channel is run as
well. A stopped channel must
complete with ``ERR`` 9, ``FAIL_STEP`` 13, ``ABORTED`` per cause and its
devices in reset at the last switch. A rank whose devices left reset in the
run must have received the device initialization and then either no command or
exactly the four MRWs of the copy (``F_FSP_WR`` = 1, both VREF fields with the
stored codes, ``F_FSP_WR`` = 0) before the RST_LO of the hold. Every other
channel must complete at set point 1 with the stored set, and FSP 1 of its
devices must hold the stored VREF fields at the first request of the set point
1 clock.

The rows are ``tb_stop_sp1_restore_s1001_small`` (CI) and its large row,
``tb_stop_restore_abort_sp1_s1002_small`` and
``tb_stop_restore_abort_sp0_s1003_small`` (CI, ``+spread=6``) with the rows
s1004 and s1005 of every offset, ``tb_stop_copy_step_abort_s1006_small``,
``tb_stop_copy_step_wait_s1008_small`` and
``tb_stop_copy_step_write_s1010_small`` (CI, spread) with the rows s1007,
s1009 and s1011 of every offset or bound.

In s1008 and s1009 the wait shows 13 for 25 or 26 clocks and the write for 36
(ch0) or 39 (ch1) clocks. Bounds up to 25 stop the wait of both channels, and
bounds from 26 stop the write up to one clock below its length. A channel
whose wait was read as 25 clocks is therefore stopped by a bound of 25, which
"FSP copy step" in Pungwe-CBT units lets pass. The difference is one clock and
within the tolerance.

``stop_init_codes`` trains both set points with set point 0's eyes 3 to 6
taps off the default code (40 to 46 taps wide) and every set point 1 CA and
CS eye 36 to 42 taps from it (28 to 34 taps wide). Before the run it checks
that the device model's decode check is on and that no stored set point 1 CA
or CS code lies within 3 taps of a set point 0 eye widened by the edge noise,
so that a device initialization sent with set point 1's codes must be
reported. It then marks ``CTRL.COLD_START`` and starts every channel naming
set point 1, at the set point 1 clock or, with ``+from=0``, at the set point 0
clock after a warm change to set point 0 (the codes at hand are then set
point 0's). From each ``RST_HI`` until a device has logged the whole device
initialization, every clock in which the PHY side drives CS to that rank must
come at the set point 0 clock with every CA and CS code at ``DEFAULT_CODE``,
and the device model must report no command that it could not decode. The
switches and ``CLK_STATE`` must follow the reference model's plan, and every
channel must complete without failure at set point 1 with the whole device
initialization, no CBT pulse, the stored set's codes and VREF fields and both
stored sets unchanged.

``stop_sp0_slots`` looks for a stored set of set point 0 that takes set point
1's VREF fields from the FSP copy step's write of the VREF mirror slots (51
and 52). It sweeps 17 VREF(CA) rows around the value that a device reset and
both initial lists leave (77 with the default table), with the set point 0
eyes centred 4 codes below it and the set point 1 eyes 4 codes above, 12 codes
high, so that the chosen rows differ. ``VREF_DQ_MAP.BOOT`` is the set point 0
list's VREF(DQ) for the training of set point 0 and 7 less for that of set
point 1, because the VREF(DQ) sweep is disabled and each slot 52 keeps the
boot value. The test trains set point 0 with a cold start naming it and keeps
the VREF(CA) that each device's FSP 0 holds, then trains set point 1 with a
cold start naming it and requires both VREF fields to differ between the
stored sets of every rank. A cold start naming set point 0 follows, then a
warm change to set point 1, in which FSP 1 of every device must hold the
stored set point 1 fields at the first request of the set point 1 clock.
Last comes a warm change to set point 0 with ``STEP_EN`` bits 1 and 7 clear,
a restore, or with ``+retrain`` a retrain with ``CTRL.RETRAIN`` that must
consume the mark. Slots 51 and 52 of set point 0 must then hold the kept
VREF(CA) and the first boot VREF(DQ), FSP 0 of every device must hold the
same values, FSP 1 the stored set point 1 fields, and both stored sets must
be unchanged.

===========================================  ======  ================================================
Rows                                         Result  What was seen
===========================================  ======  ================================================
``tb_stop_init_codes_sp1_s1012_small``       pass    22 command clocks of the device initialization
(CI)                                                 per rank, every one at ``DEFAULT_CODE``
``tb_stop_init_codes_sp0_s1013_small``       pass    as s1012, from the set point 0 clock
(CI)
``tb_stop_init_codes_sp1_s1016_large``       pass    about 75 seconds
``tb_stop_sp0_slots_s1014_small`` (CI)       pass    restore, about 15 seconds
``tb_stop_sp0_slots_retrain_s1015_small``    pass    retrain with every training step disabled
(CI)
===========================================  ======  ================================================

On RTL that kept the codes at hand at the start of a device initialization,
both ``stop_init_codes`` rows failed. From the set
point 1 clock the device initialization went out at the set point 0 clock
with set point 1's trained codes (CA 27 105 101 23 28 27 and CS 22 on ch0 in
s1012) and the device model reported a missed CS on every command. From the
set point 0 clock it went out with set point 0's trained codes (CA 60 70 68
59 60 70 and CS 60 on ch0 in s1013), which decode there but are not
``DEFAULT_CODE``. The ``stop_copy_step`` rows kept their set point 1 eyes
within 6 to 14 taps of the default code until then.

Restart tests
-------------

A restart raises ``dfi_init_start`` again while the channel is in INIT and
the run has not finished. These tests restart runs at chosen points and judge
the refresh count across the restart with ``pgw_owed_chk`` (every row has
``+owed_chk``) and with a count of their own, which follows the interface's
warm-start refresh paragraphs from the ports and the device models. Each test
fails unless its case was reached, for example a rank owing the asked number
of REFab in CBT at the restart's fall. The controller model fails any command
of the block from the clock after a rise on while ``dfi_init_start`` stays
high, and the device models' refresh check carries a rank's state across a
restart's fall. The refresh unit's checker (``pgw_seq_ref_chk``) keeps its own
model of whether the count runs and fails any clock in which the count grows
against it, as well as any count, weight or MR4 state not kept at a restart's
fall.

==========================  ==========================================================
Test                        What it shows
==========================  ==========================================================
``carry_warm_cbt``          a warm retrain at set point 0 restarted for 1 to 6 clocks
                            while a rank is in CBT owing ``+owed`` REFab (1, 4 and 8
                            with ``REF_POSTPONE`` 12), or just after the entry's
                            pull-in (``+ahead``, at every rate). The REFab owed at the
                            fall must still be paid and every rank handed back at zero.
                            The CH_STATE, the devices out of CBT, the stored set and
                            the PHY codes after the restore are checked as well
``carry_cold_init``         a cold start restarted inside CBT after its device
                            initialization, so that the new run is warm and the count
                            runs from the restart's fall, through about 200 clocks of
                            the old run's cleanup
``carry_sp_change``         a warm change to set point 1 in which one channel restarts
                            right after its first REFab. No rank may end more than
                            ``REF_PULLIN`` ahead after the operating switch's pull-in
``carry_warm_cold``         a warm retrain that ends in the reset fallback after a
                            cleanup timeout, restarted 1 to 8 clocks after the
                            fallback's second ``RST_HI``. The fallback's device
                            initialization must run to its end and the new run must
                            be warm, refresh and hand back at zero
``again_warm``              restarts of warm runs in every training step (CBT, write
                            leveling, read gate, read and write DQ, both VREF sweeps),
                            in a plain restore and a restore with re-acquire, in a
                            credit wait before ``dfi_init_complete``, two and three
                            restarts in one run, and pulses of 1 to 6 clocks or one
                            that outlasts the cleanup, with the rank owing, at zero,
                            ahead or pulled in, at the nominal, twice and four times
                            the nominal rate, while the other channel runs its own
                            warm run
``redo_cold_devinit``       a restart inside a cold start's device initialization,
                            after which the new run is cold again and no REFab goes
                            out
``redo_cold_step``          a cold start restarted in CBT, write leveling, read gate
                            or read DQ after its device initialization, at the three
                            rates
``redo_mark``               a write of ``CTRL.COLD_START`` during a warm run, which is
                            refused, so the run after a restart stays warm
``redo_refused``            a restart whose new start names an untrained set point 1,
                            with the rank owing or ahead. The refused run must still
                            hand the rank back at zero
``redo_finish``             rises in every clock from a few clocks before the run
                            finishes up to ``dfi_init_complete``. From the clock of the
                            sequencer's finish on a rise is no restart,
                            ``dfi_init_complete`` is high for one clock and the count
                            of the next run starts at zero. The test takes the
                            finish clock from the sequencer's done signal inside the
                            channel, which the ports do not show
``redo_abort``              a restart in the cleanup of a software abort and in the
                            restore after it
``redo_wdog``               a restart after a restore stopped by ``WDOG[9]``
``redo_credit``             a restart while the rank waits out its credit
``midchange_sp``            one channel restarted in each phase of a warm change to
                            set point 1 (gather, the barrier wait with CKE high, the
                            operating switch's pull-in, the restore after the switch,
                            right after its first REFab) and in a change to set point
                            0, at rates that differ per rank in the large build. The
                            other channels' counts must be left alone, and the
                            restarted channel must complete after the switch with the
                            stored set's codes
``midchange_abandon``       a restart in a change that gives up at the gather, with a
                            REFab owed or credit left at the restart's fall. The run
                            must still pay or wait out the count before it completes
==========================  ==========================================================

The rows are numbered by seed, 2001 to 2042 for ``carry_``, 2111 to 2193 for
``again_``, 2201 to 2270 for ``redo_`` and 2301 to 2315 for ``midchange_``.
One or two small rows of each test are in the CI set, with
``tb_midchange_sp_s2301_large``, and the rest are regression rows. Three rows
are known failures: ``tb_midchange_sp_s2307_large`` and
``tb_midchange_sp_s2311_large``, where a restarted channel waits after the
operating switch for the end of the change with refresh closed and a rank at
four times the rate owes more than ``REF_POSTPONE``, and
``tb_midchange_sp_s2315_small``, where ``CH_STATE.STEP`` reads 15 instead of
12 while a channel waits at the operating switch's barrier.

The refresh unit's bench (``seq_ref_unit`` rows 1 to 8, both builds) drives
``dfi_init_restart`` and ``seq_init_accept`` as ``pgw_dfi`` and the sequencer do,
with restarts of warm and cold runs, falls on a tick, a paid REFab or an MR4
response, gaps before the accept and a second restart before it, and matches
its reference model of the count in every clock. It fails on copies of the
unit with ``dfi_init_restart`` tied low, ``seq_init_accept`` tied low, or
either one clock late (the late accept in four of the eight rows).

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
* Write leveling and read gate training: a pass, a pass on a retry, no pass
  after every retry, an abort and a watchdog expiry in each step, a coarse scan
  that stops at position 0 and one that runs past its last point, and gate
  placements with the coarse field above zero.
* DQ steps 4 to 7: a deskew and a sweep that pass, an eye wider than the
  range, no pass, a pass island, an abort, a watchdog expiry with a retry and
  a reset in each step, and the re-centering of rank 1 at rank 0's host VREF.
* A kill of each DQ step after its cleanup bound, in steps 6 and 7 after a
  VREF(DQ) probe (``kill_dqt``).
* REFab in a warm retrain at four times the nominal rate, none in a cold
  start, and a write-leveling leave for refresh.
* A restart's fall while the refresh count runs with a rank owing or ahead
  (``c_restart_fall`` in ``pgw_seq_ref_chk``).

Coverage
--------

Line and branch coverage is measured by Verilator, because the simulator
counts none. ``make coverage`` runs the rows named in
``dv/tests/coverage.txt`` under Verilator with line and cover point counting,
merges their counts with ``verilator_coverage`` and writes
``build/coverage/report.txt``.

The list was drawn from one small-build row of each top-level test, leaving
out the long accuracy and budget rows, and two rows of each unit testbench.
Only the rows that add a point are run. A row was left out when every line,
branch and cover point that it hit was also hit by the rows kept, and the
rows left out stay in the file with the mark ``full``. You can run the whole
list with ``python3 dv/coverage.py --full``, and you should do so when the RTL
or a test changes, moving back any row that then adds a point. The mark
``quick`` builds a unit testbench's model at ``-O0``, because its rows run for
a few seconds and the C++ compile is nearly all of their cost. The eye unit
rows run for about a minute at ``-O0``, so their model keeps ``-O1``.

Only files under ``rtl/`` are counted. The simulation models of the RAM
macros in ``rtl/model``, the testbench, the device models and the checkers
are left out, except for the checkers' cover points.

The target is 90% of the RTL's lines and 90% of its branches, summed over
every module. A branch is one arm of an ``if``, an ``else``, a ``case`` item or
a conditional operator. A source line is covered when any block that contains
it ran. Points of the same source line are summed over every instance and both
builds.

The report holds three tables. The first gives covered and total lines and
branches per module and in total. The second lists every ``cover property`` of
the checkers (labels ``c_*``) with its hit count. The third lists every branch
that was never taken, by file and line, which is where you look first when the
figure falls.

The run fails when a row fails or writes no counts, when a line of the merged
file cannot be parsed, when the total of lines or branches is below 90%, and
when a cover point has no hit. A shortfall listed in
``dv/tests/coverage_known.txt`` with its reason is printed as a known issue
instead, in the same way as a ``known`` row of the test list.

Exclusions are kept in ``dv/tests/coverage_exclude.txt``, one a line, as a
file, a line list and the reason. The report applies them, and no RTL line
carries a coverage pragma. An exclusion that matches no point fails the run,
so a stale entry is noticed when the RTL moves.

The run time was measured on the shared eight-core machine, three rows at a
time. The whole list of 70 rows took 42 processor minutes from an empty build
folder, 7.6 of them for the top-level model. The 34 rows of the short list
took 15 processor minutes with that model already built, and gave the same
figures: lines 95.6% (6,194 of 6,476), branches 94.0% (3,073 of 3,269) and
every one of the 58 cover points hit. In CI the test step builds the
top-level model and both eye models for its own Verilator rows, and the
coverage run takes the counts of ``tb_regs_s81_small`` and the two eye rows
from it. Without those, the rows of the whole list took 31 processor minutes
and those of the short list 11.

Planted faults
--------------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs.
``dv/mutants/run.py`` plants each one in a copy of ``rtl/`` and runs the test
that its row names. A fault is killed when that test fails, its cycle
watchdog included. A fault that no test can see needs a proof of equivalence
in ``dv/mutants/equiv``, and at most two faults may stay waived with a reason.
A fault that a reset value carries is best found by a test that uses the
value in the first clocks after reset, and every row starts from a random
state (see above), so a register that reset does not set cannot hide it.
``make mutants-ci`` plants every row of the table, in every unit of
``dv/mutants/units_ci.txt``, and prints the count of each result.

Every fault compiles its own copy of the design. A fault seen in the first
clocks costs about one processor second on a unit testbench and 5 to 15 on a
top-level row, so a fault that its unit testbench kills is given that row. A
fault that stops initialization runs until the testbench's wait of 1,000,000
clocks for ``init_complete`` runs out, about 40 processor seconds on any
top-level row, and a survivor runs its whole row. The wall-clock limit of a
fault's run is five times the clean run of its row and at least 300 seconds.
A run cut by that limit is neither a kill nor a survivor and fails the step.
The faults proved equivalent or waived are planted but not run, and CI takes
the clean runs of the named rows from its test step.

The table has 110 rows: 80 killed, 28 proved equivalent and 2 waived. M0053
and M0054 plant their original faults on the step-start clears of the
training step's mode control (``pgw_cbt_mode``), which do the job of the lines
that they were drawn on. M0104 and M0106 plant theirs on the status line of
``pgw_seq_clk`` that holds both fields. M0018 and M0029 are left out, because
the RTL holds no logic for them (M0018 was killed and M0029 proved equivalent
while it did). M0003 never built. No row was redrawn or rewritten.

M0380 to M0382 are new. M0380 marks the lanes as never changed after a
priming pulse, so that every CS pulse alternates, and
``tb_cbt_cs_lockout_cs00_s1347_small`` kills it with a pattern that differs
from the reference model's. M0381 puts back the rule that every feedback
bit must change, and ``tb_cbt_cs_narrow_skew30_s1345_small`` kills it with a
failed training. M0382 leaves out the VREF(CA) slot write of the way back
from a refresh leave. It survived ``tb_restore_s121_large`` once the pull-in
before every CBT entry came in, because no leave then fell after the final
codes. ``tb_leave_search_s771_small`` kills it at the VREF(CA) result slot
(0x4D against 0x4E), and the devices' VREF(CA) after the restore differs from
the model's chosen code in the same way.

The faults below had neither a killing test nor a proof at the start of this
release, or came back without one.

=====  ==================  =====================================================  =================
Fault  Unit                Test or proof                                          Result
=====  ==================  =====================================================  =================
M0017  ``pgw_seq``         ``prove.py M0017 induct``, every output and register   proved equivalent
                           compared, the stop register only where it is read
M0033  ``pgw_eye_filt``    ``prove.py M0033 lemma``, k-induction with lemmas      proved equivalent
M0036  ``pgw_eye_filt``    ``prove.py M0036 lemma``, k-induction with lemmas      proved equivalent
M0041  ``pgw_eye_argmax``  ``prove.py M0041 lemma``, k-induction with lemmas      proved equivalent
M0046  ``pgw_eye``         ``prove.py M0046``, the map word compared only with    proved equivalent
                           its acknowledge, RAM and row stores as stand-ins
M0047  ``pgw_eye``         ``prove.py M0047``, as for M0046                       proved equivalent
M0053  ``pgw_cbt_mode``    ``tb_cbt_2d_s11_small``                                killed
M0054  ``pgw_cbt_mode``    ``tb_cbt_2d_s11_small``                                killed
M0055  ``pgw_cbt_sweep``   survives ``tb_cbt_2d_s11_small``,                      waived
                           ``tb_abort_worst_s51_small`` and
                           ``tb_cleanup_timeout_w60_s103_small``
M0091  ``pgw_trk_cmd``     ``tb_kill_trk_mrr_b3_s802_small``, three bursts a      killed
                           window, ``T_RDLAT`` 2 and ``T_MRR`` 8
M0094  ``pgw_dfi``         ``prove.py M0094 cut cut_rank1``, both submodules      proved equivalent
                           cut out, two ranks and one
M0104  ``pgw_seq_clk``     ``tb_sp_cold_s601_small``                              killed
M0106  ``pgw_seq_clk``     ``tb_sp_cold_s601_small``                              killed
M0110  ``pgw_dqt``         ``prove.py M0110 scorr scorr_rank1``, the codes        proved equivalent
                           compared only on a write or track request
M0200  ``pgw_cbt_sweep``   ``prove.py M0200``, every output compared              proved equivalent
M0201  ``pgw_cbt_sweep``   ``prove.py M0201``, every output compared              proved equivalent
M0202  ``pgw_cbt``         ``tb_fault_vca_field_sp0_s901_small``, an 8-bit        killed
                           ``F_VREF_CA`` field
M0250  ``pgw_seq_run``     survives ``tb_cbt_2d_s11_small``,                      waived
                           ``tb_restore_full_s131_small``,
                           ``tb_sp_cold_s601_small`` and
                           ``tb_sp_skew_past_s621_small``
=====  ==================  =====================================================  =================

The two waived faults change only a latency. M0055 lets the CBT sweep go on
without waiting for the delay unit's answer. That unit takes no request before
it has answered the last one, so every request and command leaves in the same
order with the same values, up to two clocks sooner after each wait. M0250
lets the step runner's count of its own outstanding responses wrap, so each
of its waits for its own commands ends up to seven clocks later, while the
command engine's idle flag still holds the wait until the last response is
back. The specification gives no clock count for either, so no test written
from it can see the shift, and because the shift reaches the ports no proof
of equivalence can hold.

``dv/mutants/equiv/README.rst`` gives each proof, its assumptions and the
control that shows its miter can fail.

Formal proofs
-------------

``make formal`` proves a few properties of single units with SymbiYosys, at
the sizes of the small build. Each proof has a task file in ``dv/formal`` and
a wrapper module that instantiates the unit, drives its inputs freely within
the assumptions below and holds the assertions as one-expression immediate
assertions, with helper registers for the previous clock. Past values, owners
and counts in a wrapper are tracked from the unit's ports only, except in the
``seq_rules`` wrappers, which read the step runner's ports inside
``pgw_seq``. The proofs
start in reset, and reset stays a free input afterwards, so a reset at any
time is covered.

``dv/formal/run.py`` runs the proofs listed in ``dv/formal/proofs.txt``, two
at a time, prints each one as it starts and ends, and writes the task folders
and logs to ``build/formal``. A proof passes only when SymbiYosys reports a
pass. A failed assertion, an undecided result, a time-out, a missing tool or
a task that does not build fails the run. A proof listed as ``known`` is run
and reported without failing the run, and a ``known`` proof that passes fails
the run until its row is changed. Two proofs of the refresh unit are listed as
``known`` (see below).

Every proof in the table is complete. PDR found an invariant, or k-induction
closed at the depth given, so each property holds for every input sequence of
any length that keeps to the assumptions. Run times are wall-clock on a shared
eight-core machine with two proofs at a time. In the CI run on eight cores
the whole list of 45 proofs took 32 seconds and 3:41 processor-minutes.

====================  ===============  ===============================================  ==========  ==================  ========
Proof                 Unit             Property                                         Size        Engine              Run time
====================  ===============  ===============================================  ==========  ==================  ========
``dfi_mux_stage``     ``pgw_dfi_mux``  The PHY bus is the controller's bus of the        one rank    k-induction, 20     9 s
                                       previous clock in MC and the engine's bus of
                                       the previous clock otherwise, read data passes
                                       in one clock, a block read never returns to
                                       the controller, and the bus is idle in reset
``dfi_mux_reads``     ``pgw_dfi_mux``  While the controller has read phases in flight   one rank    k-induction, 6      3 s
                                       and no block read is out, every PHY return
                                       reaches the controller in the next clock,
                                       outside MC with none in flight nothing does,
                                       and no valid phase is invented
``dly_window``        ``pgw_dly``      No PHY code changes unless the window was open   one rank    PDR                 25 s
                                       in the previous clock
``dly_limit_*``       ``pgw_dly``      While an apply with step limit is in flight,     one rank    PDR                 7-20 s
                                       and in the clock after its answer, a write DQ
                                       code moves by at most ``STEP_LIMIT`` in a clock
``dly_total_*``       ``pgw_dly``      The same for the whole move since the request    one rank    PDR                 36 s
                                       was taken
``dly_port``          ``pgw_dly``      One request at a time, and no response           one rank    PDR                 3 s
                                       without an accepted request
``seq_arb_small``     ``pgw_seq_arb``  At most one grant, only to an asking channel,    two         PDR                 2 s
                                       held while asked for, none new during a          channels
                                       change, a grant whenever one is asked for and
                                       none is blocked, and no waiting channel passed
                                       over ``NUM_CH`` times
``seq_arb_large``     ``pgw_seq_arb``  As ``seq_arb_small``                             four        PDR                 2 s
                                                                                        channels
``edge_bound``        ``pgw_edge``     No lane is probed more than ``B`` times in a     two lanes   k-induction, 8      3 s
                                       search, a search issues at most ``B`` probes,
                                       and every probe holds only enabled lanes of a
                                       running search
``csr_apb``           ``pgw_csr``      ``pready`` only in an access phase, so one       two         PDR                 4 s
                                       response per transfer, ``pslverr`` only with     channels,
                                       ``pready``, a write with no wait state, a        one rank
                                       register read with exactly one, a row-store
                                       read with exactly two, a results read with at
                                       least two and a map read with at least three
``eye_queue``         ``pgw_eye``      A channel is locked exactly while its job is     two         k-induction, 6      3 s
                                       queued or running, a done pulse ends only a      channels
                                       job that was accepted and not cancelled, and
                                       at most one done comes in a clock
``ref_carry``         ``pgw_seq_ref``  At a restart's fall each rank's count becomes    two ranks   k-induction, 2      2 s
                                       the count before with that clock's tick (if
                                       the count runs), paid REFab and MR4 surplus
                                       taken in turn, while it is below 251, and at
                                       every other fall it is zero in the next clock.
                                       Weights and MR4 state are kept at a restart's
                                       fall and reset at a hand-over, and the timer
                                       is kept at a restart's fall when the count
                                       runs
``ref_one_sum``       ``pgw_seq_ref``  With each weight at 1, 2 or 4 and the count      two ranks   k-induction, 1      1 s
                                       below 251, the one-sum update equals the tick,
                                       the paid REFab and the surplus taken in turn,
                                       each held at the ceiling and the pull-in floor
``ref_bounds``        ``pgw_seq_ref``  The stored count and the count that the          two ranks   k-induction, 2      1 s
                                       arbiter reads stay between ``-4*REF_PULLIN``
                                       and 255
``ref_step_pullin``   ``pgw_seq_ref``  With ``REF_PULLIN`` of 1 or more, the update     two ranks   k-induction, 3      2 s
                                       in every clock equals the three taken in turn
                                       while the count is below 251
====================  ===============  ===============================================  ==========  ==================  ========

The refresh unit's proofs take the table entries that the unit reads as
constant from reset, ``dfi_init_restart`` and ``seq_init_accept`` as one-clock
pulses (a restart pulse only after a clock with ``mc_dfi_init_start`` high),
and no command taken while ``mc_dfi_init_start`` is high. Their model of the
weights and the MR4 surplus follows the arbiter's commands at the port, and the
tick is the unit's own timer compare. Each proof fails on a copy of the unit
with the count cleared at every fall, the timer, the weights or the MR4 state
reset at every fall, the floor dropped from the sum or from the arbiter's read,
the surplus doubled or the ceiling at 256.

Two further proofs fail and are listed as ``known``. ``ref_carry_ceiling`` is
``ref_carry`` without its limit of 251. In 76 clocks from reset it reaches a
restart's fall at a count of 255 that meets the give-back of 63 ticks weighed
as 4, where the one-sum update gives 67 and the in-turn rule 66. The RTL
keeps the single sum on purpose, and no run reaches the ceiling below the
postponement limit. ``ref_step`` is ``ref_step_pullin`` with ``REF_PULLIN`` 0
allowed. The arbiter then takes a REFab in the clock of a hand-over, which
lands at a count of 0, is held at the floor and takes the next tick of 4 with
it. That needs refresh open at a hand-over, which the sequencer does not allow
(no warm run is open when the controller hands the channel over), but no proof
of the whole channel shows it.

There is one ``dly_limit`` proof for each of the 18 write DQ and DBI lanes,
``dly_limit_dq0`` to ``dly_limit_dq15``, ``dly_limit_dbi0`` and
``dly_limit_dbi1``, because one proof over all 18 lanes did not finish in 240
seconds. A limited apply that moved a code twice in one request, each time
within the limit, would pass these proofs. ``dly_total_dq0`` and
``dly_total_dbi1`` close that gap for lanes 0 and 17 only, because each takes
about twice as long.

The ``edge_bound`` proof adds helper assertions that name registers inside
``pgw_edge`` and ``pgw_edge_lane``: the sampled bound, the engine state, each
lane's probe count and its probe and busy flags. They are proved along with the
properties and only let k-induction close. PDR on the same wrapper without
them did not finish in 240 seconds. A proof of 18 lanes did not finish in 120
seconds either.

The ``dfi_mux_reads`` proof adds helper assertions on the stage's own count
of controller reads, its zero flag and its issue flag.

The ``eye_queue`` proof does the same with the queue, lock, state and running
channel of ``pgw_eye``. Its map RAM is cut out, so every read of it returns a
free value, which none of the asserted outputs depends on. PDR without the
helper assertions did not finish in 240 seconds.

Assumptions
~~~~~~~~~~~

The assumptions are what the specification promises of each unit's inputs.

================  =================================================================
Unit              Assumptions
================  =================================================================
``pgw_dfi_mux``   Reset is low in the first clock. For ``dfi_mux_reads`` only,
                  the PHY returns no more valid phases than the controller has in
                  flight while ``blk_rd_busy`` is low, and the controller starts no
                  read while it has more than 247 phases in flight.
``pgw_dly``       Reset is low in the first clock. A request is held with its
                  payload until it is taken. Requests name rank 0 in the small
                  build. ``STEP_LIMIT`` does not change while a request waits or
                  is in flight, because the register refuses writes while a
                  channel is busy.
``pgw_seq_arb``   Reset is low in the first clock. Nothing else is assumed.
``pgw_edge``      Reset is low in the first clock. A start comes only while the
                  engine is idle. A probe response comes only while a probe is
                  outstanding, and not in the clock in which a probe is taken.
``pgw_csr``       Reset is low in the first clock and ``psel`` is low in the
                  clock after a reset. The master keeps to APB, so ``penable``
                  comes only with ``psel``, a setup phase is followed by an access
                  phase, an access phase comes only after a setup phase or an
                  access phase without ``pready``, and the address, direction,
                  data and strobes hold until ``pready``. ``eye_map_ack`` comes
                  only while ``csr_eye_map_req`` is high, at least two clocks
                  after the request rose or after the previous acknowledge.
``pgw_eye``       Reset is low in the first clock. Nothing else is assumed.
================  =================================================================

The RAM of the results store is read from its simulation model in
``rtl/model``. None of the asserted outputs depends on its contents.

Concurrent forms and fault checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each property is also a concurrent assertion in a bound checker, so that
simulation checks it in every test at the full size. The register stage has
its own checker, ``pgw_dfi_mux_chk``. The probe bound is ``a_lane_bound`` in
``pgw_edge_chk``. The delay, APB, arbiter and eye queue properties were
already in ``pgw_dly_chk``, ``pgw_csr_chk``, ``pgw_seq_arb_chk`` and
``pgw_eye_chk``, and the read return properties in ``pgw_dfi_chk``. The rows
``tb_cbt_2d_s11_small``, ``tb_passthrough_s22_small``,
``tb_sp_phyupd_s651_small``, ``tb_trk_residual_up_s301_small`` and
``tb_regs_s81_small`` pass with these checkers.

Every proof was shown to fail on a faulty copy of its unit, made outside the
repository. The faults were a controller ``CS`` taken outside MC
(``dfi_mux_stage``), an apply that does not wait for the window
(``dly_window``), a step one tap larger than the limit (``dly_limit_dq0``,
``dly_limit_dbi1`` and ``dly_total_dq0``), a request taken while another is in flight
(``dly_port``), a pointer that does not move past the winner
(``seq_arb_small`` and ``seq_arb_large``), a lane bound one probe too high
(``edge_bound``), a read that completes without its wait state
(``csr_apb``), returns dropped once the channel leaves MC
(``dfi_mux_reads``), and a lock that stays high after a cancel (``eye_queue``). A done
pulse that follows a cancel in the finishing clock also makes ``eye_queue``
fail, in its induction step, because no run from reset reaches the end of a
job within six clocks. The controller ``CS`` fault also fails
``tb_cbt_2d_s11_small`` through ``pgw_dfi_mux_chk``.

Set-point change proofs
~~~~~~~~~~~~~~~~~~~~~~~

The rule that every switch happens with CKE low on every rank that is not
held in reset spans the coordinator and the channels, so it is proved in two
parts. The coordinator is proved with the channel's ready rule as an
assumption: a gathered channel that is ready and still in its run stays ready
and in its run while ``clk_sw_busy`` is high. The command engine, where CKE is
driven, is proved to report ``dfi_sw_safe`` only with every CKE low or
``phy_dfi_reset_n`  ` low, and to raise no CKE in INIT while a switch is in
flight. That ``chan_sw_ready`` is ``dfi_sw_safe`` and'ed with the barrier wait
inside ``pgw_chan``, and that the sequencer ends no run during a switch, is
checked only in simulation.

The coordinator wrappers track the gathered channels from ``CLK_STATE``
(``GATHERED``, ``CHANGE``, ``TARGET`` and ``PHASE``) and drop a gathered
channel for the rest of the change once its ``chan_busy`` falls. Further
assertions tie ``GATHERED`` to the ``clk_go`` pulses, so that a field that
left out a channel would fail.

====================  ===============  ===============================================  ==========  ==================  ========
Proof                 Unit             Property                                         Size        Engine              Run time
====================  ===============  ===============================================  ==========  ==================  ========
``seq_clk_order``     ``pgw_seq_clk``  ``clk_sp_req`` changes only in the barrier       two         PDR                 3 s
                                       phase, with ``clk_sw_busy`` low and every        channels
                                       gathered channel ready in the clock before,
                                       every gathered channel stays ready while a
                                       switch is in flight, the target holds through
                                       a change, ``GATHERED`` grows only by
                                       ``clk_go`` with ``clk_chg``, a start in a
                                       change goes only to a join that names the
                                       target and only from the gather phase, and
                                       ``clk_op_done`` comes only at the target
``seq_clk_bound``     ``pgw_seq_clk``  The gather phase lasts at most ``T_SKEW`` plus   two         bounded, 40 clocks  9 s
                                       the larger ``T_PHYUPD_RESP`` plus                channels,
                                       ``BLACKOUT_LIMIT`` plus 2 clocks, and the        entries
                                       switch phase at most ``T_SW_MAX`` plus 3         below 4
                                       clocks
``seq_clk_settle``    ``pgw_seq_clk``  As ``seq_clk_order``, and ``clk_go`` only        two         PDR                 3 s
                                       while ``clk_sw_busy`` was low, from any          channels
                                       ``clk_sp_cur`` at reset
``dfi_switch_safe``   ``pgw_dfi``      ``dfi_sw_safe`` only with every CKE low or       two ranks   bounded, 16 clocks  15 s
                                       ``phy_dfi_reset_n`` low
``dfi_switch_busy``   ``pgw_dfi``      No CKE rises while ``clk_sw_busy`` has been      two ranks   bounded, 24 clocks  17 s
                                       high for two clocks, once the channel has been
                                       in INIT for three clocks and its devices are
                                       out of reset
====================  ===============  ===============================================  ==========  ==================  ========

``seq_clk_order_large`` proves the properties of ``seq_clk_order`` at four
channels, with PDR in 2 seconds.

The bounded proofs hold only for runs of the stated length from reset, and
they are not complete. ``seq_clk_bound`` did not close with PDR in 300
seconds, because of the coordinator's 26-bit timers. At entries below 4 the gather
bound is at most 11 clocks and the switch bound at most 6, so every gather or
switch phase that starts in the first 28 clocks is followed past its bound.
The faulty copies below fail at clock 10, so both phases are reached. Both ``dfi_switch`` properties failed
k-induction at depth 12. ``dfi_switch_safe`` did not reach depth 24 in 110
seconds, so it stays at 16.

``seq_clk_order`` assumes that the clock runs at set point 0 at reset, and
``seq_clk_settle`` and ``seq_clk_bound`` drop that assumption. The
coordinator ends a gather only while no switch is in flight, and the proof
passes. A coordinator without that rule failed ``seq_clk_settle`` in four
clocks. With the clock at set point 1 at reset, ``clk_sp`` still read 0 in
the first clock after reset, a join that named 1 started a change, and
``clk_go`` followed while ``clk_sw_busy`` was high.

================  =================================================================
Unit              Assumptions
================  =================================================================
``pgw_seq_clk``   Reset is low in the first clock. ``clk_sp_cur`` changes only
                  to the value ``clk_sp_req`` had in the clock before, and is 0
                  in reset in ``seq_clk_order`` only. A channel that joins is
                  busy, a busy channel is in INIT, and a channel that got its
                  ``clk_go`` does not join again while it is busy. The ready rule
                  above. For ``seq_clk_bound`` only, the table is zero except the
                  entries 0xA0 to 0xA5 and both ``T_PHYUPD_RESP``, which hold one
                  value below 4 each, ``BLACKOUT_LIMIT`` is below 4, and the
                  clock arrives within ``T_SW_MAX`` clocks of a request.
``pgw_dfi``       Reset is low in the first clock. ``seq_held`` stays low, so
                  the reset hold is not covered. Every other input is free.
================  =================================================================

Each property is also a concurrent assertion in ``pgw_coord_chk``, bound to
``pgw_seq_clk``. Its switch bound is timed from the clock's arrival, at most 2
clocks, because the ``sp_switch_late`` tests keep the clock late on purpose.
The step bound counts from the step start, the last ``cbt_retry`` or the fall
of ``cbt_sw_wait``, and stops while ``cbt_sw_wait`` is high.
``pgw_step_bound_chk`` also times the two parts of the FSP copy step from the
sequencer state. The copy write must end within ``WDOG[10]`` plus ``WDOG[9]``
(``a_copy_write_bound``), and a wait for the set point 0 clock that lasted
more than ``WDOG[10]`` plus 2 clocks must not go on to the device
initialization (``a_copy_wait_bound``), because a stopped wait still ends
only at the set point 0 clock. A copy of ``pgw_seq`` whose copy step never
starts its watchdog fires ``a_copy_wait_bound`` in a cold start that names
set point 1 at the set point 1 clock with ``WDOG[10]`` at 40 (the wait ran
942 clocks). No faulty copy was tried against ``a_copy_write_bound``.

``pgw_coord_chk`` passes with the other checkers in the rows
``tb_sp_cold_s601_small``, ``tb_sp_change_skew_s612_small``,
``tb_sp_stop_abort_s662_small``, ``tb_sp_switch_late_s671_small``,
``tb_watchdog_worst_s61_small`` and ``tb_watchdog_worst_r2_s63_small``. A copy
of ``pgw_seq_clk`` whose barrier passes without every channel ready fails
``tb_sp_cold_s601_small`` through ``a_coord_barrier``.

Each proof was shown to fail on a faulty copy of its unit, made outside the
repository: a barrier that passes without every channel ready
(``seq_clk_order`` and ``seq_clk_order_large``, through the barrier and
busy-ready assertions), a target that flips in the barrier phase
(``seq_clk_order``, target assertion), a
gather timer that never counts down and a switch phase that never ends
(``seq_clk_bound``), a safe report that does not wait for CKE low
(``dfi_switch_safe``) and an engine that takes commands during a switch
(``dfi_switch_busy``). On the coordinator before its latest change, a
change whose target is the current set point did not fail ``seq_clk_order``,
because every property still holds for that target.

Step bound proofs
~~~~~~~~~~~~~~~~~

The step bound is proved in two parts, as the switch rule is. ``seq_run_bound``
proves ``pgw_seq_run`` with the input rules of the unit specification's
section "Step runner" as assumptions, and ``seq_rules`` and
``seq_rules_entry`` check that ``pgw_seq`` drives those rules. The wrapper of
``seq_run_bound`` times every step as ``pgw_step_bound_chk`` does. Its helper
assertions tie the checker's counts to the watchdog's remaining count, the
current step and the re-acquire mark, and they let k-induction close at the
full width of ``WDOG``.

=======================  ===============  ==========================================  ==============  ==================  ========
Proof                    Unit             Property                                    Size            Engine              Run time
=======================  ===============  ==========================================  ==============  ==================  ========
``seq_run_bound``        ``pgw_seq_run``  Only steps 1 to 8 and 11 start. Every step  one rank,       k-induction, 8      18 s
                                          ends within ``WDOG[i] + WDOG[9]`` clocks    every ``WDOG``
                                          of its start, its last ``cbt_retry`` or     entry from 1
                                          the last fall of ``cbt_sw_wait``, and its   to 2**24-1
                                          cleanup within ``WDOG[9]`` clocks of the
                                          abort or the last fall of ``cbt_sw_wait``
``seq_run_bound_rank2``  ``pgw_seq_run``  As ``seq_run_bound``                        two ranks       k-induction, 8      18 s
``seq_rules``            ``pgw_seq``      The rules of reset, of following the        one rank        PDR                 8 s
                                          runner, of quiet loads in the step states
                                          and of the re-acquire mark
``seq_rules_entry``      ``pgw_seq``      The entry rule                              one rank        bounded, 22 clocks  48 s
=======================  ===============  ==========================================  ==============  ==================  ========

The run times are processor seconds of the solvers. ``seq_rules_entry`` is
bounded, so it holds only for runs of 22 clocks from reset. In a retrain
(``RETRAIN`` set, no change) of a trained set point at the set point 1 clock
while ``seq_ca_trained`` does not mark every rank, the sequencer restores
first, and both the proof and ``tb_rel_warm_stopped_s707_small`` pass. A
sequencer that went straight to the training there failed the proof at clock
20 and fired ``a_run_entry`` in that row. Its ``ST_BRANCH`` raised
``run_clear`` and ``wd_clean`` for the restore but moved to ``ST_STEP_NEXT``
without ``run_load``, so the runner went on from the step that the last run
left and the run wrote a result set without training.

PDR on the ``seq_run_bound`` wrapper without the helper assertions (the task
``small`` of ``pgw_seq_run.sby``) proves the same properties for ``WDOG``
entries from 1 to 3 in 65 processor seconds. With entries up to 7 it did not
finish in 11 minutes, and it was not tried at the full width, so it is not in
the list. With entries
of 0 allowed, PDR showed that a step with ``WDOG[i]`` and ``WDOG[9]`` both 0
is killed one clock after the checker's bound, because an expiry takes one
clock. The proofs therefore assume every entry to be at least 1, and the unit
specification says that 0 acts as 1. ``pgw_step_bound_chk`` still uses the
bound as written, so a test that writes 0 into ``WDOG`` would see it fire.

================  =================================================================
Unit              Assumptions
================  =================================================================
``pgw_seq_run``   Reset is low in the first clock. The input rules of the section
                  "Step runner", the ``WDOG`` rule included, which comes from the
                  register file's refusal of writes while a channel is busy.
                  Every ``WDOG`` entry is at least 1. The step unit's inputs
                  (``step_done``, ``cbt_retry``, ``cbt_sw_wait`` and the others)
                  are free, so a retry or a barrier wait can restart the bound
                  without limit.
``pgw_seq``       Reset is low in the first clock and every input is free. The
                  outputs of ``pgw_seq_init``, ``pgw_seq_res`` and
                  ``pgw_seq_keep`` are cut free, so their timing and values are
                  not assumed.
================  =================================================================

Each property is also a concurrent assertion in ``pgw_step_bound_chk``, bound
to ``pgw_seq_run``: ``a_step_named``, ``a_step_bound``, ``a_step_clean_bound``
and the rules as ``a_run_reset``, ``a_run_follow``, ``a_run_entry``,
``a_run_quiet``, ``a_run_reacq_load``, ``a_run_reacq_hold`` and
``a_run_wdog``. The checker ends a step at a ``step_done`` in its start clock
too, as the runner does. It passes in ``tb_sp_cold_s601_small``,
``tb_sp_stop_abort_s662_small``, ``tb_watchdog_worst_s61_small``,
``tb_watchdog_worst_r2_s63_small`` and ``tb_watchdog_worst_w4k_s65_small``.
The last row writes 4,000 into ``WDOG[9]``, so that a step that outlives its
watchdog passes the checker's bound long before the step ends by itself.

A copy of ``pgw_seq_run`` whose watchdog never expires (``wd_expired`` tied
low), run through ``dv/run_tests.py --root`` as the planted faults are, fails
``tb_watchdog_worst_w4k_s65_small`` through ``a_step_bound`` ("step 1 ran 4256
clocks past its last restart, bound 4254"), and ``a_wdog_bound`` of
``pgw_seq_chk`` fires as well. On the same copy ``seq_run_bound`` fails in its
base case at clock 5 on a helper assertion, the task ``small`` fails at clock 8
through ``a_clean_bound``, and with ``a_clean_bound`` left out of a copy of the
wrapper it fails at clock 11 through ``a_step_bound``. A copy of
``pgw_step_bound_chk`` with a bound of 10 clocks fired in
``tb_watchdog_worst_s61_small``.

Not proved
~~~~~~~~~~

Only ``seq_arb_large`` runs at a size of the large build. No proof covers a
whole channel, the top level or the progress of a training step within its
watchdog bound, and none shows that an eye job ends, which takes 18,826
clocks. The number of clocks a results read waits is bounded in simulation by
``a_apb_wait_bound`` of ``pgw_csr_chk`` only. Its proof, the task
``apb_wait`` of ``pgw_csr.sby``, did not finish in 500 seconds, so it is not in
the list. Both register-stage proofs take ``blk_rd_busy`` as a free input, so
they do not show that the command engine raises it exactly while its own reads
are in flight.

Checks that can fail
--------------------

The checkers, the testbench and the models were searched for comparisons that
are skipped when an expected queue is empty, checks that run only after an
event that a fault could stop, and figures with a target that are printed but
not compared. The search covered every queue and size test in
``dv/checkers``, ``dv/tb``, ``dv/models`` and ``dv/unit`` and the figures that
the README's results table gives a target for, and the code around each hit
was read. Not every line of these folders was read.

=============================  ===============================================  ==========================
Place                          Finding                                          Change
=============================  ===============================================  ==========================
``tb_mc`` and ``finish_test``  The controller model counts its read phases      Fixed
                               still to return and fails on a return too
                               many, but a read that never returns was not
                               checked, so the block could swallow returns
                               outside MC unseen
``pgw_step_bound_chk``         A step that ends with ``step_done`` in its       Fixed, and
                               start clock kept the count running, and a        ``a_step_named`` added
                               start that names no step read its bound past
                               the end of ``WDOG``
``pgw_step_bound_chk``         With ``WDOG[9]`` at its reset value no CI row    New row
                               could see a step outlive its watchdog            ``watchdog_worst_w4k``
``pgw_dfi_chk``,               Responses taken only while a command is          No change
``pgw_dqt_probe_chk``,         queued, and compares only while data is
``tb_pat``                     outstanding, but each has an assertion or a
                               failure for a response or a compare with
                               nothing outstanding
``tb_cbt2d``, accuracy,        The replay, the map window, the accuracy         No change
budget, residual and           percentages, the CBT and full-training budgets,
blackout checks                the tracking residual and the blackout limit
                               are compared with their targets, and an empty
                               judged set fails
``pgw_owed_chk``               The owed count is compared with                  No change
                               ``REF_POSTPONE`` in every clock, and a whole
                               refresh owed or ahead at ``dfi_init_complete``
                               fails
Eye job length                 Printed, with "about 20,000" as its target,      No change
                               which gives no limit to compare with
=============================  ===============================================  ==========================

``finish_test`` stops the controller's traffic, waits up to 256 clocks for
every read phase that the controller issued in MC to return, and fails each
channel that still owes one. A copy of ``pgw_dfi_mux`` that returns reads to
the controller only in MC (``rd_to_mc`` without the term for reads still in
flight) passed ``tb_trk_pre_ack_read_s323_small`` with a ``finish_test``
that did not wait for the reads and failed it with this one ("ch0: 96
controller read phases never returned"). Both runs went through ``dv/run_tests.py --root`` on a copy
outside the repository, as the planted faults do. The planted faults for the
step bound checker are given under "Step bound proofs".

The checkers were compiled under Verilator for lint only and not run in a
coverage row.

Planned with the remaining units
--------------------------------

These tests come with the units that make them possible. Each answers a row
of the design review.

* A watchdog expiry of one channel's borrowed CBT step while another
  channel is slow. The step watchdogs are block-wide, so the tests cannot
  make one channel expire alone.
