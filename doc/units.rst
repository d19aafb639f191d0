Pungwe-CBT units
================

Each channel has one ``pgw_chan``, which holds one instance of every
per-channel unit. ``pgw_top`` holds ``pgw_csr``, the stagger arbiter
``pgw_seq_arb`` and the channels. This page gives each unit's behaviour exactly
enough for a reference model to match it bit for bit. Signals and registers
named here are defined in the interface specification.

Engine ownership
----------------

Inside a channel, the sequencer ``pgw_seq`` grants the channel's engines to one
step unit at a time: itself (device initialization, restore and the reset
fallback), ``pgw_cbt`` or ``pgw_trk`` (the oscillator baseline and the
re-acquire after a restore). Inside an update window ``pgw_trk`` holds the
engines from the clock in which ``pgw_dfi`` hands them over until it reports
that it holds them no longer, while the sequencer is idle. The engines are the command port of ``pgw_dfi``, the
probe port between ``pgw_edge`` and the owner, and the write and apply port of
``pgw_dly``. ``pgw_chan`` routes each engine port to the owner named by
``pgw_seq`` and holds every other unit's requests off. The owner changes only
while no command, probe or code write is in flight.

Command engine (pgw_dfi)
------------------------

The owner sends commands on a valid/ready port. An owner may withdraw a
``WAIT`` that has not been accepted, and holds every other command until it is
accepted. While ``mc_dfi_init_start`` is high the engine accepts nothing, and
an owner may then withdraw any command. Each command has an operation, a rank, a mode-register address or MPC
operand, data, a CA pattern and a wait index. The engine issues every command
in one DFI clock, in the clock after it is accepted, on all four phases as
below. ``CS`` is raised for the addressed rank only. Phases not listed carry
``CS`` low and CA zero.

=============  =====  ====  =============================================
Operation      Phase  CS    CA[5:0]
=============  =====  ====  =============================================
MRW            0      1     ``000110`` with CA5 = OP[7]
               1      0     MA[5:0]
               2      1     ``010110`` with CA5 = OP[6]
               3      0     OP[5:0]
MRR            0      1     ``001110``
               1      0     MA[5:0]
               2      1     ``010010`` (CAS-2, C8 = 0)
               3      0     ``000000``
MPC            0      1     ``000000`` with CA5 = OP[6]
               1      0     OP[5:0]
MPC_RD         0      1     ``000000`` with CA5 = OP[6]
               1      0     OP[5:0]
REFAB          0      1     ``101000`` (all banks)
               1      0     ``000000``
CBT pulse      0      1     pattern
               1-3    0     pattern
=============  =====  ====  =============================================

CA bit ``i`` is bit ``i`` of the 6-bit value, so ``000110`` means CA1 and CA2
high. ``CKE_LO`` and ``CKE_HI`` set the addressed rank's CKE on all phases from
their issue clock on. ``RST_LO`` drives ``phy_dfi_reset_n`` low and every CKE
low, and ``RST_HI`` drives ``phy_dfi_reset_n`` high. ``WAIT`` issues nothing.
MRR and ``MPC_RD`` also drive ``phy_dfi_rddata_en`` to ``4'b1111`` in their
issue clock. ``MPC_RD`` is an MPC that returns a read burst (read DQ
calibration or read FIFO). Like MRR, it issues only once the controller's reads
have returned.

The MPC operand is taken from ``data[6:0]``. The engine decodes every
command on the PHY side, the controller's included, by the first-edge CA of
each phase whose ``CS`` is high. The block's own CBT pulses are left out,
because the device does not decode commands in CBT. ACT-1, RD-1, WR-1 and
MWR-1, MRW-1, MRR-1, MPC, PRE and REF start a command of their class. ACT-2,
CAS-2 and MRW-2 continue one. The block's own ``MPC_RD`` counts as a command
of class MRR, because its burst is as long as an MRR's.

Two kinds of timer hold a command back.

* The class gap. After a command of class MRW, MRR, MPC, REF, PRE, ACT, RD or
  WR appears on the PHY side, the block's next command other than ``WAIT``
  issues at least ``T_MRD``, ``T_MRR``, ``T_MPC``, ``T_RFCAB``, ``T_PRE_GAP``,
  ``T_ACT_GAP``, ``T_RD_GAP`` or ``T_WR_GAP`` clocks later, in that order. The
  gap runs from the clock in which the command appears and keeps the largest
  remainder when commands follow each other.
* The wait index. A command whose wait index names a timing entry issues at
  least that many clocks after the issue clock of the block's previous
  command. ``WAIT`` is issued in the clock that it ends, so a chain of waits
  adds up. Index 31 means no wait.

Both timers use the timing block of the channel's current set point. A
command's issue clock is the clock in which it appears at the ``phy_dfi_*``
outputs.

Every command returns exactly one response, in order. ``WAIT``, MRW, MPC,
REFAB, ``CKE_*`` and ``RST_*`` respond in their issue clock with zero data.
MRR and ``MPC_RD`` respond when their data returns, with ``[7:0]`` taken from
DQ[7:0] of the first beat of the first valid phase. A CBT pulse responds ``T_ADR`` clocks
after its issue clock, with ``phy_dq_sample`` of that clock as ``[15:0]``. The
engine accepts a command while fewer than eight responses are pending, so CBT
pulses can be issued every ``T_CACD`` clocks while their feedback is on the
way, and a window's reads can follow each other while their data is on the
way.

The PHY returns read data for every phase of ``phy_dfi_rddata_en`` exactly
``T_RDLAT`` clocks later, in the same phase.

Pattern generator and compare (pgw_pat)
---------------------------------------

A run is ``N`` trials (``TRIAL_CFG.TRIALS``). Each trial is a burst of ``B``
beats (1 for CA, 8 for DQ) on ``L`` lanes (6 for CA, 18 for DQ). The word of a
trial holds beat ``b`` of lane ``l`` at bit ``b*18 + l``.

Every lane has its own linear feedback shift register of the selected length
``n``. The register shifts once per beat.

=========  ====  ========  =================
Mode       n     Tap t     Polynomial
=========  ====  ========  =================
PRBS7      7     6         x^7 + x^6 + 1
PRBS15     15    14        x^15 + x^14 + 1
PRBS23     23    18        x^23 + x^18 + 1
=========  ====  ========  =================

At each beat the new bit is ``s[n-1] ^ s[t-1]``, it is the lane's data bit for
that beat, and the state becomes ``{s[n-2:0], new}``. At the start of a run,
lane ``l`` is loaded with ``SEED[n-1:0] ^ ((37*l + 1) mod 2^n)``, and a zero
result is replaced by 1.

In walking-one mode, beat ``j`` of the run (counting beats from zero over all
trials) has lane ``l`` high exactly when ``l`` equals ``j mod L``.

``N`` = 0 ends the run at once with zero counts. ``B`` = 0 acts as 1 and a
larger ``B`` than 8 as 8, and ``L`` = 0 acts as 1 and a larger ``L`` than 18 as
18. Lanes at or above ``L`` carry zero and never count.

Every generated trial is pushed into an expected-data FIFO of eight entries,
and generation stalls while the FIFO is full. Each returned trial is compared
with the oldest entry. A lane passes a trial when every one of its ``B`` beats
matches. The unit counts the passing trials of each lane, and the composite
count of trials in which every enabled lane passed. After ``N`` compares it
returns the counts, and it returns counts at no other time (an empty run
answers once, two clocks after its start). The counts read zero from a reset
or a clear until the next start.

Edge search (pgw_edge)
----------------------

The engine searches up to 18 lanes at once. All lanes probe together: one
probe applies one code per searching lane and returns one pass count per lane.
A lane passes a probe when its count is at least ``T``. ``S`` = 0 acts as 1,
and ``k`` = 0 acts as 1. Each lane starts at its seed ``s`` and runs the
following search on its own, with its own codes.

1. Seed. Probe ``s``. On a pass, let ``p = s`` and go to step 3.
2. Scan. Probe 0, ``S``, ``2S`` and so on, and 127 after the last multiple of
   ``S`` below it, until a probe passes. Let ``p`` be that code. If 127 fails,
   the lane ends with no pass.
3. Right coarse. Let ``a = p``. While ``a`` < 127, probe
   ``x = min(a + S, 127)``. On a pass let ``a = x``. On a fail let ``b = x`` and
   go to step 4. If ``a`` reaches 127 with a pass, the right edge is 127, the
   lane is flagged clipped high and goes to step 6.
4. Right binary. While ``b - a`` > 1, probe ``m = (a + b) >> 1`` and set
   ``a = m`` on a pass or ``b = m`` on a fail.
5. Right linear. Let ``c = a`` and a run count of zero. Probe ``c``. A pass
   adds one to the run, and when the run reaches ``k`` the right edge is
   ``c + k - 1``. A fail clears the run. While the edge is not found, ``c``
   drops by one after every probe. If code 0 is probed without finding the
   edge, the lane ends with no pass.
6. Left coarse. Let ``a = p``. While ``a`` > 0, probe ``x = max(a - S, 0)``. On a
   pass let ``a = x``. On a fail let ``b = x`` and go to step 7. If ``a``
   reaches 0 with a pass, the left edge is 0, the lane is flagged clipped low
   and ends.
7. Left binary. While ``a - b`` > 1, probe ``m = (a + b) >> 1`` and set
   ``a = m`` on a pass or ``b = m`` on a fail.
8. Left linear. As step 5 in the other direction: ``c`` starts at ``a`` and
   rises by one after every probe, and the left edge is ``c - (k - 1)``. If
   code 127 is probed without finding the edge, the lane ends with no pass.

The lane ends when its left edge is found or clipped. Its centre is
``(left + right) >> 1``. Every probe that includes the lane counts toward its
bound ``B``. When a lane has been probed ``B`` times without ending, it ends
with the bound flag, and any edge not yet found reads as the seed. A lane that
ends with no pass reports the seed as both edges and centre.

The result of a lane is its left edge, right edge, centre and four status
flags (bit 0 no pass, bit 1 clipped low, bit 2 clipped high, bit 3 bound).
A flag set earlier in the search stays set, so clipped high can come with no
pass or bound. A bound of zero ends every lane at once with the bound flag and
no probe. A lane's centre after the bound is ``(left + right) >> 1`` with any
missing edge read as the seed. A disabled lane reports zero for its edges,
centre and flags. A
probe includes exactly the lanes that are enabled and have not ended, and only
their codes are written for the probe. The search is done when every enabled
lane has ended.

Delay and VREF registers (pgw_dly)
----------------------------------

For each rank the unit holds 54 codes in the order of the results slots 0 to
53, each in a shadow, an active and a snapshot register. The gate coarse
fields are 4 bits and the others 7 bits. The active registers drive the PHY
code outputs. The host VREF code output is slot 53 of rank 0. Slots 51 and 52
mirror the VREF(CA) and VREF(DQ) codes that the devices hold.

========================  ==================================================
Request                   Effect
========================  ==================================================
write                     shadow codes of one group of one rank, lane mask
apply                     active takes shadow for every code
apply with step limit     every write DQ code moves toward its shadow by at
                          most ``STEP_LIMIT``, every other code takes its
                          shadow, and the answer reports whether all arrived
track                     for one rank, the write DQ shadows of the masked
                          lanes take their targets and each byte's gate,
                          coarse and sampler shadows take its move
mark                      the trained copies of the masked write DQ lanes of
                          one rank take their active codes
snapshot                  snapshot takes active for every code of every rank
restore                   shadow and active take the snapshot
defaults                  shadow and active take ``DEFAULT_CODE`` for every
                          delay, zero for the coarse fields, and the map's
                          ``START`` codes for the three VREF slots
read                      one active code by rank and slot, a clock later
========================  ==================================================

Each write DQ and DBI lane of each rank also has a trained copy, which only
``mark`` writes and which reset loads with 64. A ``track`` request carries the
offset in ``codes[7:0]`` as a two's complement number, and the move of byte
``y`` in ``codes[8+2*y +: 2]`` (``01`` one tap later, ``10`` one tap earlier,
anything else none). The target of a masked lane is its trained code plus the
offset, held at 0 or 127.

A move ``d`` of a byte acts on its coarse shadow ``c``, gate fine shadow ``f``
and sampler shadow ``t``, with ``T`` taken from ``dly_taps_per_ck``. Let
``f1 = f + d`` and ``t1 = t + d``.

* When both lie in 0 to 127, the shadows take them.
* When one is above 127 and ``c`` is below 15, the move carries. If
  ``f1 - T`` and ``t1 - T`` both lie in 0 to 127, the shadows take ``c + 1``,
  ``f1 - T`` and ``t1 - T``.
* When one is below 0 and ``c`` is above 0, the move borrows. If ``f1 + T``
  and ``t1 + T`` both lie in 0 to 127, the shadows take ``c - 1``, ``f1 + T``
  and ``t1 + T``.
* Otherwise the byte keeps its shadows and the move saturates.

Both combined positions ``c*T + f`` and ``c*T + t`` therefore move by ``d``.
As long as ``T + |f - t|`` is at most 128, a move saturates only at the ends of
the combined range. The answer to a ``track`` request has ``dly_rsp_sat`` high
when a target was held at 0 or 127 or a move saturated. Every other answer has
it low.

Apply, restore and defaults wait while the channel is in MC or RESET, so an
active code can change only in INIT or UPD. The unit accepts one request at a
time and answers each with one response. Reset loads the shadow, active and
snapshot copies alike: ``DEFAULT_CODE``'s reset value (64) for every delay,
zero for the coarse fields and zero for the three VREF slots. An apply right
after reset therefore changes no code, and the read port reads zero while the
unit is in reset.

Sequencer (pgw_seq)
-------------------

The sequencer starts when ``pgw_dfi`` reports an accepted initialization whose
``mc_dfi_init_start`` has fallen and ``pgw_trk`` no longer holds the engines.
It samples the configuration, records the set point and takes these steps.

1. Device initialization, on a cold start only: ``RST_LO``, wait ``T_INIT1``,
   ``RST_HI``, wait ``T_INIT3``, ``CKE_HI`` on every rank, wait ``T_INIT5``. Then
   for each rank in turn, every valid entry of the set point's initial MRW list
   in index order, an MPC with the ZQ start operand, wait ``T_ZQCAL``, an MPC
   with the ZQ latch operand and wait ``T_ZQLAT``. Then the defaults request to
   ``pgw_dly``.
2. If the set point is trained and ``RETRAIN`` was not set: restore. For each
   rank, slots 0 to 53 are read from the results store into the shadow
   registers and applied, then VREF(CA) and VREF(DQ) are written to the rank's
   devices as field writes with the stored codes. If ``STEP_EN[8]`` is set,
   ``pgw_trk`` then re-acquires the set point as step 11 for rank 0 and then
   rank 1, under the watchdog ``WDOG[8]`` and with the same retries as a
   training step. Then go to step 5.
   A re-acquire that still fails ends the run as failed with the failed step
   8 and keeps the codes that its cleanup left.
3. Training: the enabled and built steps 1 to 8 in order, each for rank 0 and
   then rank 1. ``pgw_cbt`` runs step 1 and ``pgw_trk`` step 8. A step that fails (watchdog, no pass, bound, no
   eye) is cleaned up and tried again up to ``RETRY_CFG`` times. A step that
   still fails, or a software abort, ends the training as failed.
4. On success, the result set of every rank (slots 0 to 53 from
   ``pgw_dly``, slots 54 and 55 from the last CBT search, zero in 56 to 62, and
   the valid mark in 63 last) is written to the results store, and the set
   point is marked trained. On failure, the set point's stored set is restored
   as in step 2 when it is trained, without the re-acquire, and the defaults
   request is used when it is not.
5. ``mc_dfi_init_complete`` rises and the status and interrupt are updated.

Trained flags are cleared by reset, so the first start of each set point after
reset trains it.

Every step, cleanup and restore runs under a cycle watchdog. The bound of step
``i`` is ``WDOG[i]``, counted from the step's start. When it expires, the
sequencer asks the step unit to abort, and the step unit runs its cleanup under
the bound ``WDOG[9]``. If the cleanup does not end in time, the sequencer kills
the step. It takes the engines back only once the step unit is no longer busy
and ``pgw_dfi`` owes no response, and it ignores every response meant for the
killed unit. Then it restores the snapshot, drives ``RST_LO`` for ``T_INIT1``
and ``RST_HI``, runs the device initialization of step 1, clears the trained
flags of both set points and ends the run as failed with the cleanup timeout
code.

Command bus training (pgw_cbt)
------------------------------

The current release trains the delay of one CA bit (``CBT_CFG.BIT``) at one
VREF(CA) row (``CBT_CFG.ROW``) for each rank. VREF(CA) rows map to codes
through ``VREF_CA_MAP``. Field writes use the set point's base entries.

1. Snapshot the codes. Keep the rank's current VREF(CA) mirror as the saved
   value.
2. Write ``F_CBT`` = 1. Drive the CBT mode lane high. After ``T_CACKEL``,
   ``CKE_LO`` for the rank.
3. After ``T_CAENT``, drive the VREF(CA) code of the row on the VREF(CA) lanes
   (bit ``i`` on the lane of entry ``0x96+i``). After ``T_DSTRAIN``, raise
   ``phy_train_dqs`` of the strobe byte for one clock. Wait ``T_DHTRAIN`` and
   then ``T_VREFCA_LONG``.
4. Search the bit with ``pgw_edge``, seeded at ``CBT_CFG.SEED``. For each
   probe, write the CA code, apply it, and send ``N`` CBT pulses with the
   patterns of ``pgw_pat`` (``B`` = 1, ``L`` = 6), each after ``T_CACD``. The
   feedback of CA bit ``i`` is DQ lane ``entry 0x90+i`` of the response.
5. If the lane ended with no pass or the bound flag, the step runs the
   cleanup below and fails with that error, because the last probed code may
   lie outside the eye. Otherwise write and apply the centre as the bit's
   code, and record the VREF(CA) code of the row in the rank's mirror.
6. Exit. ``CKE_HI``, drive the CBT mode lane low, and after ``T_XCBT`` write
   ``F_CBT`` = 0. After ``T_CAEXT`` write ``F_VREF_CA`` with the mirror's code.
   Release every driven DQ lane.

Cleanup after an abort or a watchdog expiry first waits for every response in
flight. If CKE of the rank is low, the CA and CS codes are restored from the
snapshot, the saved VREF(CA) code is driven and strobed as in step 3 and
``T_VREFCA_LONG`` is waited. Then, if CBT was entered, the exit of step 6
follows with the saved VREF(CA) code. Last, every code is restored from the
snapshot and the DQ lanes are released.

A kill from the sequencer ends the step without a cleanup and without
``cbt_done``. The unit cancels the search and the pattern run and starts
nothing new. It withdraws a presented ``WAIT`` that has not been accepted,
holds any other command or ``pgw_dly`` request that it has already presented
until it is taken, and keeps its DQ lanes driven until every response in
flight has returned.

Configuration and status (pgw_csr)
----------------------------------

The table sits in flops and is broadcast to every channel. The results store is
a 1024 by 16-bit logical memory held in one 256 by 64-bit single-port RAM.
Word ``a`` is bits ``[16*a[1:0] +: 16]`` of RAM word ``a[9:2]``. A write reads
the RAM word, merges the slot and writes the word back. The store's port serves
one request at a time, round-robin over APB and the channels.

Drift tracking (pgw_trk)
------------------------

``pgw_trk`` keeps the write DQ codes and the read DQS edge of a trained set
point in place while the channel carries traffic. It holds the engines in two
cases. The sequencer starts it as a step, for the oscillator baseline (step 8)
and for the re-acquire after a restore. ``pgw_dfi`` hands it the engines inside
an update window. In this section ``R`` is ``NUM_RANK``, ``N`` is
``TRK_CTRL.BURSTS`` (0 acts as 1), ``s`` is the set point of the channel's last
tracking step and ``T`` is ``T_TAPS_PER_CK`` of that set point.

Ports
~~~~~

=========================  =====  ===========  ==================================================
Port                       Dir    Width        Description
=========================  =====  ===========  ==================================================
``seq_step_start``         in     1            step start pulse, as for ``pgw_cbt``
``seq_step_id``            in     4            8 baseline, 11 (``PGW_STEP_REACQ``) re-acquire
``seq_step_rank``          in     1            rank of the step
``seq_step_sp``            in     1            set point of the step
``seq_step_abort``         in     1            run the cleanup and end
``seq_step_kill``          in     1            end without cleanup and without ``trk_done``
``trk_done``               out    1            step end pulse
``trk_ok``                 out    1            step passed, valid with ``trk_done``
``trk_err``                out    4            error code, valid with ``trk_done``
``trk_busy``               out    1            a step is running or draining
``trk_upd_due``            out    1            an update window is wanted
``trk_upd_len``            out    8            worst-case length ``W`` of the next window
``dfi_upd_go``             in     1            pulse: the window is open and the engines are
                                               handed over
``trk_upd_done``           out    1            pulse: the window program has ended
``trk_eng``                out    1            ``pgw_trk`` holds the engines
``mc_dfi_init_start``      in     1            stops tracking while high
``dfi_own_state``          in     2            ownership state of the channel
``trk_cmd_valid``          out    1            command port, as for ``pgw_cbt``
``cmd_ready``              in     1            command taken
``trk_cmd_op``             out    4            operation
``trk_cmd_rank``           out    1            rank
``trk_cmd_addr``           out    6            mode-register address
``trk_cmd_data``           out    8            data or MPC operand
``trk_cmd_ca``             out    6            CA pattern, always zero
``trk_cmd_wait_idx``       out    5            wait index
``rsp_valid``              in     1            command response
``rsp_data``               in     16           response data
``trk_dly_req_valid``      out    1            ``pgw_dly`` request
``dly_req_ready``          in     1            request taken
``trk_dly_req_op``         out    3            operation
``trk_dly_req_rank``       out    1            rank
``trk_dly_req_group``      out    4            code group
``trk_dly_req_mask``       out    18           lane mask
``trk_dly_req_codes``      out    18*7         codes
``dly_rsp_valid``          in     1            request answered
``dly_rsp_at_target``      in     1            every active code equals its shadow
``dly_rsp_sat``            in     1            a target or a move saturated
``trk_taps_per_ck``        out    8            ``T`` for the combined moves of ``pgw_dly``
``dly_gate_code``          in     R*2*7        active gate fine codes
``dly_gate_coarse``        in     R*2*4        active gate coarse fields
``dly_trk_code``           in     R*2*7        active tracking sampler codes
``phy_trk_dqs``            in     R*2          tracking sampler levels
``phy_trk_valid``          in     1            the sampler levels are valid
``csr_table``              in     table        timing and mode-register table
``csr_trk_en``             in     1            ``TRK_CTRL.EN``
``csr_trk_bursts``         in     2            ``TRK_CTRL.BURSTS``
``csr_trk_bound``          in     8            ``TRK_CTRL.BOUND``
``csr_trk_dist``           in     8            ``TRK_CTRL.DIST``
``csr_trk_period``         in     32           ``TRK_PERIOD``
``csr_trk_gain``           in     16           ``TRK_GAIN``
``csr_trk_mr4_low``        in     8            ``TRK_MR4.LOW``
``csr_trk_mr4_high``       in     8            ``TRK_MR4.HIGH``
``trk_tracked``            out    1            ``CH_TRK.TRACKED``
``trk_retrain``            out    1            ``CH_TRK.RETRAIN``
``trk_sat``                out    1            ``CH_TRK.SAT``
``trk_bound``              out    1            ``CH_TRK.BOUND``
``trk_rem_due``            out    1            ``CH_TRK.REM``
``trk_mr4``                out    8            ``CH_TRK.MR4``
``trk_full_count``         out    8            ``CH_TRK.FULL_WINS``
``trk_rem_count``          out    8            ``CH_TRK.REM_WINS``
``trk_evt_retrain``        out    1            pulse that sets the retrain request interrupt
=========================  =====  ===========  ==================================================

``pgw_chan`` routes the command and ``pgw_dly`` ports to ``pgw_trk`` while
``trk_eng`` is high or the sequencer names ``pgw_trk`` as the owner.

Steps follow the ``pgw_cbt`` handshake. ``pgw_trk`` starts on
``seq_step_start`` with step 8 or 11, is busy from the next clock, and ends
with one ``trk_done`` pulse. An abort runs the cleanup, which waits for every
response in flight and then restores every code from the snapshot taken at the
step's start, and ends with ``trk_ok`` low and error 4. A kill ends the step at
once without ``trk_done``. The unit then starts nothing new, withdraws a
presented ``WAIT``, holds any other presented request until it is taken, and
stays busy until every response in flight has returned.

Windows use this handshake with ``pgw_dfi``. ``trk_upd_due`` rises when a
window is due (below) and stays high until ``trk_upd_done`` or a stop.
The window's kind, full or remainder, is fixed when ``trk_upd_due`` rises, and
``trk_upd_len`` is the ``W`` of that kind and stays stable while the request is
up. ``dfi_upd_go`` hands the engines over, and ``trk_eng`` is high from that
clock until the program has ended and nothing is in flight. ``trk_upd_done``
pulses once the apply has answered and every command response has returned.
``pgw_dfi`` then releases the window after the class gaps of the last command.
A window that ``pgw_dfi`` does not open (no fit, time-out, back-off) is not
seen by ``pgw_trk``, which keeps its request up.

Tracking state
~~~~~~~~~~~~~~

For each set point the unit keeps a tracked flag, each rank's baseline count,
and each rank's and byte's kept position (gate coarse field, gate fine code and
sampler code). Reset clears the tracked flags. A step other than 8 and 11
that the sequencer starts at a set point clears that set point's flag, because
training changes the codes. Step 8 sets it when it passes on the last rank.

The unit also keeps one run flag per rank, which says that the rank's DQS
oscillator was started after the last ``mc_dfi_init_start``. Step 8 and the
re-acquire set it when they start the rank's run at their end.

Tracking is active while ``TRK_CTRL.EN`` is set, the set point ``s`` is
tracked, every rank's run flag is set and the channel is in MC or UPD.

Stop
~~~~

While ``mc_dfi_init_start`` is high, and whenever the channel is in INIT or
RESET outside a tracking step, tracking is stopped. The unit clears every run
flag, so runs started before the stop are never read, and drops
``trk_upd_due``. A window program in progress is abandoned. The unit sends no
new command or request, withdraws a command that is presented but not accepted
(the engine accepts nothing while ``mc_dfi_init_start`` is high), waits for
the responses in flight and then drops ``trk_eng``. An abandoned window does
not change the kept positions. The sticky status bits ``RETRAIN``, ``SAT`` and
``BOUND`` are cleared when the channel enters INIT.

Period and due
~~~~~~~~~~~~~~

The period timer counts the clocks in which tracking is active. It is cleared
while tracking is not active and in the clock of ``dfi_upd_go`` of every full
window. The run age counts the clocks since the last accepted oscillator start
of any rank.

* A full window is due when the timer has reached ``TRK_PERIOD`` of set point
  ``s`` and the run age has reached ``T_OSC_RUN``.
* A remainder window is due when the last apply of a window answered that a
  code has not reached its target.

When both are due as the request rises, the window is full. A full window also
finishes any remainder.

Window program
~~~~~~~~~~~~~~

A full window sends these commands in this order, each with wait index 31:

1. For each rank ``r`` from 0: MRR of ``F_OSC_LSB`` and MRR of ``F_OSC_MSB``.
2. MRR of the ``F_TEMP`` field (entry 0xA4) on rank ``m``, where ``m`` is the
   number of full windows completed since reset modulo ``R``.
3. For each rank ``r`` from 0: ``N`` MPC read bursts (``MPC_RD``) with the read
   DQ calibration operand (entry 0xAE).
4. For each rank ``r`` from 0: MPC with the oscillator start operand (entry
   0xAA).

A field value is ``(data >> lowest) & (2^(width) - 1)`` with the descriptor's
lowest bit and width. The count of rank ``r`` is ``256 * MSB + LSB`` of its two
fields.

Once rank ``r``'s count and samples are in, the unit sends one ``TRACK``
request for rank ``r`` with the rank's offset, all 18 write DQ lanes and each
byte's move. After the last ``TRACK`` it sends one apply with step limit. The
program ends when that apply has answered and every command response has
returned. The unit then takes the active gate, coarse and sampler codes of
every rank as the kept positions of set point ``s``.

A remainder window sends no command. It sends one apply with step limit and
ends when that apply has answered.

Samples and the edge move
~~~~~~~~~~~~~~~~~~~~~~~~~

Every read of the unit (MRR or ``MPC_RD``) takes a place in its read order,
and each clock with ``phy_trk_valid`` high returns the oldest read still in
it. The samples of an ``MPC_RD`` burst of rank ``r`` are the bits
``phy_trk_dqs[2*r+y]`` of that clock. The samples of MRR reads, and valid
clocks while no read of the unit is in flight, are ignored.

The move of byte ``y`` of rank ``r`` is one tap earlier (-1) when all ``N``
samples are high, one tap later (+1) when all are low, and zero otherwise.

Write offset
~~~~~~~~~~~~

``GAIN`` is ``TRK_GAIN`` as a two's complement number with 8 fraction bits.
The offset of rank ``r`` is

``offset = floor(((count - baseline) * GAIN + 128) / 256)``

computed exactly, so halves round up. ``baseline`` is the rank's baseline count
of set point ``s``. The target of each write DQ and DBI lane is its trained
code plus the offset, held at 0 or 127. The unit sends an offset outside -128
to 127 as its limit, and that counts as saturated. The baseline never moves,
so the offset never accumulates.

MR4
~~~

The ``F_TEMP`` value of each full window is kept as ``CH_TRK.MR4``. A value
above ``TRK_MR4.HIGH`` or below ``TRK_MR4.LOW`` sets ``CH_TRK.RETRAIN``, and
``trk_evt_retrain`` pulses when that sets the bit from zero. Software then
starts a retrain through the controller.

Worst-case length
~~~~~~~~~~~~~~~~~

With the timing block of set point ``s``, let ``g = max(T_MRR, 2)``,
``h = max(T_MPC, 2)`` and ``n = R*(2 + N) + 1`` reads. Then

* full: ``W = (n - 1)*g + max(T_RDLAT + 10, g + R*h) + 6``,
* remainder: ``W = 12``,

each held at 255. ``W`` bounds the clocks from ``dfi_upd_go`` to the release
when no class gap is pending at ``dfi_upd_go``. It includes 2 clocks before
the first command and 2 clocks for the release. A full program therefore ends
within ``W - 4`` clocks of the acceptance of its first command, and a
remainder program within ``W - 4`` clocks of ``dfi_upd_go``. ``pgw_dfi`` adds
the pending class-gap wait at the acknowledge and compares the sum with
``BLACKOUT_LIMIT``. The bound assumes that the command engine accepts a read
while fewer than eight responses are pending, that ``T_RDLAT + 2`` is at most
``8*g``, and that the controller's reads have returned when the first command
can issue, because the engine holds the unit's first MRR until they have.

Edge acquisition
~~~~~~~~~~~~~~~~

Step 8 and the re-acquire search the read DQS edge of one rank with the
tracking sampler, starting from the rank's active codes. Each probe sends
``N`` ``MPC_RD`` bursts to the rank and takes each byte's move as in a window.

* At the first probe, a byte with a zero move has found its edge. Any other
  byte takes the move's sign as its direction and moves.
* At a later probe, a byte moves again while its move keeps that sign, and has
  found its edge at the first probe whose move differs, without moving.

Every move is one ``TRACK`` request with no write DQ lane and the bytes'
moves, followed by a plain apply. The search ends when both bytes have found
their edges, or after ``TRK_CTRL.BOUND`` probes (0 acts as 1), in which case
it ends at the bound and sets ``CH_TRK.BOUND``.

Oscillator baseline (step 8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For rank ``r`` at set point ``s`` the step runs as follows.

1. Snapshot the codes.
2. MPC with the oscillator start operand, ``WAIT`` with index 30
   (``T_OSC_RUN``), then MRR of ``F_OSC_LSB`` and ``F_OSC_MSB``. The count is
   the rank's baseline.
3. Acquire the rank's edge. The gate keeps its distance from the sampler,
   which is its trained offset.
4. ``MARK`` request for the rank, so the active write DQ codes become the
   trained codes.
5. MPC with the oscillator start operand, and set the rank's run flag.
6. Take the rank's active codes as its kept position. On the last rank, mark
   ``s`` tracked.

An acquisition that ends at the bound fails the step with error 6 (bound), and
the sequencer retries it as any failed step.

Re-acquire (step 11)
~~~~~~~~~~~~~~~~~~~~

The sequencer runs step 11 for each rank after the restore of a trained set
point (sequencer step 2) while ``STEP_EN[8]`` is set. If ``s`` is not tracked,
the step passes in the next clock and sends nothing. Otherwise, for rank ``r``:

1. Snapshot the codes.
2. Write the rank's kept position into the gate, coarse and sampler shadows
   and apply it.
3. Run the oscillator as in step 8 item 2, and compute the offset from that
   count and the kept baseline.
4. Acquire the rank's edge. If the acquisition ends at the bound, or a byte
   moved more than ``TRK_CTRL.DIST`` taps, set ``CH_TRK.RETRAIN`` with its
   interrupt. The step still passes. The read gate training that would follow
   is not built in this release.
5. ``MARK`` request for the rank (the restore has loaded the trained codes),
   a ``TRACK`` request with the offset, all 18 write DQ lanes and no move, and
   a plain apply, so the full offset takes effect at once.
6. MPC with the oscillator start operand, set the run flag and take the
   kept position as in step 8.

Traffic therefore never resumes with the drift correction of the time the set
point was left.
