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

* Tracking: drift step that then holds (residual for 200 us), maximum drift
  rate on every rank, late and missing phyupd acknowledges, windows after
  REFab, WRITE and READ, step-limited changes, a long stay at the other set
  point, and a gate edge drifting past fine tap 127.
* 2-D sweeps: 30 taps of per-bit skew, the accuracy target over seeded eyes
  (elliptical, diamond and flat-topped) with 5% edge noise, no passing point
  at any VREF.
* Warm retrain at 4x refresh with refresh intervals checked.
* Full training of all channels at both set points against the 2,000,000
  clock target, and CBT against the 400,000 clock target per rank and set
  point.
