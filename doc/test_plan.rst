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

Tests in the current release
----------------------------

========================  ========================================================
Test                      What it shows
========================  ========================================================
``cbt_one_bit``           CBT of one CA bit on every channel and rank: the trained
                          code equals the reference model's centre and lies within
                          2 taps of the device model's true centre. The patterns
                          match the specified PRBS. The results store and
                          ``CH_EDGE`` agree. Prints the DFI clocks of each run
``passthrough``           random controller traffic before and after training,
                          with the one-clock checker on every signal in both
                          directions
``reset_mid_cbt``         reset during CBT with ``dfi_init_start`` held high: the
                          devices leave CBT, the table must be reloaded, training
                          then completes
``first_clock``           an APB access and ``dfi_init_start`` in the first clock
                          after reset
``abort_worst``           software abort with the probed code far outside the eye:
                          device out of CBT with the saved VREF(CA), codes
                          restored
``watchdog_worst``        the same with a step watchdog expiry and retries
``cfg_refused``           table and configuration writes refused during training
``regs``                  reset values, access types, refusals and wait states
``cbt_far_eye``           CA eye far from the default codes at the high set point
``cleanup_timeout``       cleanup exceeds its bound: device reset, device
                          initialization, trained flags cleared
``retrain_fail``          a retrain that fails restores the last complete set
``restore``               a return to a trained set point restores it without CBT
``restore_full``          every PHY code after a cold start and restore equals the
                          stored set, not the new defaults
``init_after_traffic``    controller reads still in flight and a REFab, WRITE or
                          READ as the last command before an initialization
``edge_unit``             ``pgw_edge`` alone against the reference model on random
                          eyes with noise, islands, clipping and probe bounds
``pat_unit``              ``pgw_pat`` alone against the reference model's
                          patterns, with backpressure, corruption, clears and
                          empty runs
``dly_unit``              ``pgw_dly`` alone against a model of every request, the
                          window rule and the reset values
========================  ========================================================

Tracking tests
--------------

Every tracking test starts cold at set point 1 with the oscillator baseline
enabled, then drifts the device model's read DQS edges, write DQ eye centres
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

A borrow from the coarse field, and a gate or sampler move that saturates,
need more drift than a short test gives, so only the reference model's
self-test covers them. The training tests above run
with ``STEP_EN`` at 0x003 and tracking off, so that their expectations stay
those of command bus training alone.

The planted faults of ``pgw_trk`` (M0060 to M0067) and the stagger-request
fault M0021 run against ``trk_step_limit``, ``trk_all_due`` and ``regs``.

Cover points
------------

* Every edge search outcome: ok, no pass, clipped low, clipped high, bound.
* Coarse, binary and linear phases each ending on both a pass and a fail.
* An isolated pass island caused by noise.
* An eye wider than the delay range (both edges clipped).
* Abort and watchdog expiry with CKE low and with CKE high.
* Reset during CBT.
* Both set points, cold and warm starts, restore from the store.

Planned with the remaining units
--------------------------------

These tests come with the units that make them possible. Each answers a row
of the design review.

* 2-D sweeps: 30 taps of per-bit skew, the accuracy target over seeded eyes
  (elliptical, diamond and flat-topped) with 5% edge noise, no passing point
  at any VREF.
* Warm retrain at 4x refresh with refresh intervals checked.
* Full training of all channels at both set points against the 2,000,000
  clock target, and CBT against the 400,000 clock target per rank and set
  point.
