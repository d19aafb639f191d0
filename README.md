# Pungwe-CBT

Pungwe-CBT is an LPDDR4/4X training block that sits on the DFI between a
memory controller and a four-channel, two-rank PHY. It owns the command path
during initialization, passes controller traffic through a registered mux with
a constant delay of one clock at all other times, and is configured over APB4.
Every mode-register address, opcode field, lane and timing value comes from a
table that software loads. Production timing values come from the JEDEC
LPDDR4 specification.

```
                 APB4                               irq
                   |                                 ^
             +-----------+   table, configuration     |
             |  pgw_csr  |----------------------------+
             | (results  |                            |
             |   store)  |                            |
             +-----------+                            |
                   |                                  |
   +---------------+----------------------------------+--------+
   | pgw_chan x NUM_CH                                          |
   |   pgw_seq ---- pgw_cbt                                     |
   |      |           |    \                                    |
   |   pgw_dfi     pgw_pat  pgw_edge      pgw_dly               |
   +------------------------------------------------------------+
     ^ DFI (controller)    v DFI (PHY)    v delay/VREF codes   ^ sampled DQ
```

## Features

The current release contains:

- DFI ownership per channel (reset, initialization, pass-through, update
  window) with a registered one-clock mux in both directions and read returns
  routed to their issuer,
- the DFI frequency-change sequence for every initialization, with the
  table-valid rule after reset,
- a command engine for MRW, MRR, MPC, CBT pulses, CKE and RESET, timed by the
  table and by the controller's own last commands,
- device initialization on a cold start, and a sequencer with a cycle watchdog
  on every step, retries, software abort, cleanup and a device-reset fallback,
- command bus training of one CA bit at one VREF(CA) for every rank, with the
  full CBT entry, VREF(CA) update, exit and cleanup,
- PRBS7, PRBS15, PRBS23 and walking-one patterns with per-bit compare,
- a per-lane edge search (coarse, binary, linear with hysteresis, probe bound)
  for up to 18 lanes in lockstep,
- shadow, active and snapshot delay registers that change only in granted
  windows,
- APB4 registers, the table, status, interrupt and a results store for two
  set points,
- the eye engine, shared by the channels: a row store per channel, the map of
  64 by 128 pass counts in one RAM macro, the separable 5x5 filter on one
  pipelined multiply-accumulate datapath, the argmax with its value margin and
  run-margin tie set, round-robin jobs with lock and cancel, and debug windows
  of the map and the row stores.

Not yet built: write leveling, read gate training, DQ deskew
and VREF sweeps, drift tracking, and the update-window requests. See the known
issues below.

## Builds

| Build | Channels | Ranks | File list |
|---|---|---|---|
| large | 4 | 2 | `rtl/pgw_large.f` |
| small | 2 | 1 | `rtl/pgw_small.f` |

## Use

Run `make lint test elab` from the repository root. The tests print a closing
line `N passed, N failed`. `bash .ci/run` runs the same checks as CI. The tools
behind each target and their versions are listed in `tools/README.rst`.

The specification is in `doc/interface.rst` (ports, registers, table, results)
and `doc/units.rst` (unit behaviour). Software includes `sw/pgw_regs.h`.

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| 2-D CBT, CA and CS codes within 2 taps and VREF(CA) row within one row of the device model's true centres | 367 of 368 seeded eyes (elliptical, diamond, flat-topped, 30 taps of CA skew, 5% edge noise) | 95% of seeded eyes | `make test`, `cbt_accuracy` and `skew30` rows |
| 2-D CBT against the C reference model (pulses, row stores, eye results, filtered map of the last job, codes, result slots) | equal in every top-level test | bit for bit | `make test`, every top-level CBT row |
| CBT per rank, 64 VREF(CA) rows, default table, eye jobs queued | 166,946 to 223,639 DFI clocks at set point 1, 92,531 to 149,030 at set point 0 | at most 400,000 per rank and set point | `make test`, `cbt_budget` rows |
| Worst setup slack at 1876 ps, slow corner, large build | +31.5 ps (synthesis estimate, ideal clocks) | no negative slack | `make synth` |
| Worst setup slack at 1876 ps, slow corner, small build | +166.7 ps (synthesis estimate, ideal clocks) | no negative slack | `make synth` |
| Cells and registers, large build | about 135,000 and 24,700 | | `make synth` |
| Tracking residual, write DQ and read DQS against the device model's true centres, 1 ms at one tap per 16 us, 8 us period, every rank of every channel | at most 1.58 taps | within 2 taps | `make test`, `tb_trk_*` rows print `residual:` lines |
| Tracking blackout, longest update window at the DFI, worst case over all tracking runs | 58 DFI clocks (large), 56 (small) | at most 64 | `make test`, every `tb_trk_*` run prints `blackout: chN max M clocks` |
| Tracking codes against the C reference model after every window | equal after every window of every run | bit for bit | `make test`, `tb_trk_*` rows |
| Planted faults (39 drawn, 1 dropped as unbuildable) | 27 killed, 7 proved equivalent, 4 waived | every fault killed, proved equivalent or (at most two) waived | `make mutants`, `dv/mutants/equiv` |

The power-up waits of the default test table are shortened. With production
values (200 us, 2 ms and 2 us) a cold start takes about 1.17 million more DFI
clocks at 533 MHz. The CBT figures above cover command bus training only, so
they say nothing yet about the full-training target of 2,000,000 clocks.

## Known issues

- The MRW writes of device initialization and of CBT entry and exit go out at
  the untrained default CA codes. If the CA eye at the high set point lies far
  from those codes, the devices misread them and CBT fails. The test
  `cbt_far_eye` shows it and is listed as a known failure. The fix (entry and
  exit at the low set point with a frequency-set-point switch while CKE is low)
  needs a clock-change handshake that is not designed yet.
- Not built: write leveling, read gate training, read and
  write DQ deskew, the host and DRAM VREF sweeps, drift tracking and the
  update-window requests. CBT trains one CA bit at one VREF(CA) row. The
  targets for full training, the tracking blackout, the tracking residual and
  the 2-D accuracy are therefore not measured.
- Two planted faults are waived rather than killed or proved: M0017 (a reset
  value in the sequencer, whose miter proof stayed undecided) and M0021 (the
  stagger request, which has no effect until tracking is built). Their
  reasons are in `dv/mutants/mutants.tsv`.
- Not built: the eye engine, write leveling, read gate training, read and
  write DQ deskew and the host and DRAM VREF sweeps. CBT trains one CA bit at
  one VREF(CA) row. The targets for full training and the 2-D accuracy are
  therefore not measured. Tracking works from the default write DQ codes, and
  the tracking tests place the device model's write DQ eye centres on them in
  place of write DQ training.
- The tracking residual and blackout figures come from the fixed-seed
  `tb_trk_*` runs, not from a sweep of seeds. A borrow of the read gate from
  its coarse field is checked only by the reference model's self-test,
  because no short run drifts far enough. The tracking tests run the PHY at
  one clock, so a stay at set point 0 is timed in clocks of the set point 1
  period.
- Four planted faults are waived rather than killed or proved, two more
  than the target allows: M0017 (a reset value in the sequencer, whose miter
  proof stayed undecided) and M0064, M0066 and M0067 (padding bits of the
  tracking unit's requests to `pgw_dly`, which `pgw_dly` never reads, so no
  port can see them). No equivalence proof was run for the three. Their
  reasons are in `dv/mutants/mutants.tsv`. M0021 (the stagger request) is now
  killed by `tb_trk_all_due_s341_small`.
- Hold at the fast corner is not met before layout (about -48 ps on input
  paths with ideal clocks). Layout, which repairs hold, and the equivalence
  check of the netlist have not been run.
- Coverage, formal proofs of the block's properties and the Verilator run of
  the top-level testbench are not part of CI yet. The unit and top-level
  testbenches were run in Verilator by hand for some seeds only.
- Some values of the default test table (tCAEXT, tXCBT, tVREFCA_SHORT,
  tRFCab and the controller-to-block gaps) were typed in without a copy of the
  JEDEC standard at hand and are not checked against it.
- The device model does not check the controller-to-block gaps (`T_RD_GAP`,
  `T_WR_GAP`, `T_ACT_GAP`, `T_PRE_GAP`) or refresh intervals, because a device
  cannot tell the block's commands from the controller's. The test
  `init_after_traffic` checks the first of them from the command stream.
- A controller command that addresses both ranks in one phase gets rank 0's
  CA codes in the PHY model. The tests send commands to one rank at a time.
