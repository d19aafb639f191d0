Pungwe-CBT units
================

Each channel has one ``pgw_chan``, which holds one instance of every
per-channel unit. ``pgw_top`` holds ``pgw_csr``, the eye engine ``pgw_eye``,
the stagger arbiter ``pgw_seq_arb`` and the channels. This page gives each unit's behaviour exactly
enough for a reference model to match it bit for bit. Signals and registers
named here are defined in the interface specification.

Engine ownership
----------------

Inside a channel, the sequencer ``pgw_seq`` grants the channel's engines to one
step unit at a time: itself (device initialization, restore and the reset
fallback), ``pgw_cbt``, ``pgw_wlvl``, ``pgw_dqt`` or ``pgw_trk`` (the oscillator baseline
and the re-acquire after a restore). Inside an update window ``pgw_trk`` holds the
engines from the clock in which ``pgw_dfi`` hands them over until it reports
that it holds them no longer, while the sequencer is idle. The engines are the command port of ``pgw_dfi``, the
probe port between ``pgw_edge`` and the owner, and the write and apply port of
``pgw_dly``. ``pgw_chan`` routes each engine port to the owner named by
``pgw_seq`` and holds every other unit's requests off. The owner changes only
while no command, probe or code write is in flight. In a warm start the
refresh arbiter of ``pgw_seq_ref`` sits between the owner and the command port
and sends REFab between probes.

Command engine (pgw_dfi)
------------------------

The owner sends commands on a valid/ready port. An owner may withdraw a
``WAIT`` that has not been accepted, and holds every other command until it is
accepted. While ``mc_dfi_init_start`` is high the engine accepts nothing, and
in the clock after a clock with it high an owner may withdraw any command. Each command has an operation, a rank, a mode-register address or MPC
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
MPC_RD_BURST   0      1     ``000000`` with CA5 = OP[6]
               1      0     OP[5:0]
MPC_WR         0      1     ``000000`` with CA5 = OP[6]
               1      0     OP[5:0]
REFAB          0      1     ``101000`` (all banks)
               1      0     ``000000``
CBT pulse      0      1     pattern
               1-3    0     pattern
=============  =====  ====  =============================================

CA bit ``i`` is bit ``i`` of the 6-bit value, so ``000110`` means CA1 and CA2
high. After a CBT pulse the engine keeps its pattern on CA in every phase, with
``CS`` low, until it issues a command other than ``WAIT``. The pattern is
therefore static over the pulse's ``T_CACD`` slot, and a CS delay that moves
the device's sample into a later clock of the slot samples the same pattern.
In the clocks before the pulse CA holds the previous pulse's pattern, which
the feedback lanes already hold when the device captured it. ``CKE_LO`` and
``CKE_HI`` set the addressed rank's CKE on all phases from
their issue clock on. ``RST_LO`` drives ``phy_dfi_reset_n`` low and every CKE
low, and ``RST_HI`` drives ``phy_dfi_reset_n`` high. ``WAIT`` issues nothing.
MRR and ``MPC_RD`` also drive ``phy_dfi_rddata_en`` to ``4'b1111`` in their
issue clock. ``MPC_RD`` is an MPC that returns a read burst (read DQ
calibration or read FIFO). Like MRR, it issues only once the controller's reads
have returned.

``MPC_RD_BURST`` and ``MPC_WR`` carry the bursts of DQ training.
``MPC_RD_BURST`` is an MPC that returns a whole BL16 burst to ``pgw_pat``. It
drives ``phy_dfi_rddata_en`` to ``4'b1111`` in its issue clock and in the
clock after it, and like MRR it issues only once the controller's reads have
returned. ``MPC_WR`` is an MPC that writes one BL16 burst into the write FIFO
of the addressed devices, with data that comes with the command. Both are
described under "Write and read bursts" below.

The MPC operand is taken from ``data[6:0]``. The engine decodes every
command on the PHY side, the controller's included, by the first-edge CA of
each phase whose ``CS`` is high. The block's own CBT pulses are left out,
because the device does not decode commands in CBT. ACT-1, RD-1, WR-1 and
MWR-1, MRW-1, MRR-1, MPC, PRE and REF start a command of their class. ACT-2,
CAS-2 and MRW-2 continue one. The block's own ``MPC_RD`` counts as a command
of class MRR, because its burst is as long as an MRR's. So does
``MPC_RD_BURST``. The block's own ``MPC_WR`` counts as an MPC, and in addition
the engine issues a read (MRR, ``MPC_RD`` or ``MPC_RD_BURST``) no earlier than
``T_WR_GAP`` clocks after the issue clock of its last ``MPC_WR``, which covers
the write data and the devices' write-to-read turnaround.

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

Both timers use the timing block of the set point that the clock runs at,
``clk_sp``, and so does the feedback time ``T_ADR`` of a CBT pulse. That set
point can differ from the one being trained. A command's issue clock is the
clock in which it appears at the ``phy_dfi_*`` outputs.

Every command returns exactly one response, in order. ``WAIT``, MRW, MPC,
REFAB, ``CKE_*`` and ``RST_*`` respond in their issue clock with zero data.
MRR and ``MPC_RD`` respond in the clock after their data returns, with
``[7:0]`` taken from DQ[7:0] of the first beat of the first valid phase. The
engine registers ``phy_dfi_rddata_valid`` and that byte before it completes
the response, because the valid arrives late in the clock. A CBT pulse
responds ``T_ADR`` clocks
after its issue clock, with ``phy_dq_sample`` of that clock as ``[15:0]``. The
engine accepts a command while fewer than eight responses are pending, so CBT
pulses can be issued every ``T_CACD`` clocks while their feedback is on the
way, and a window's reads can follow each other while their data is on the
way.

The PHY returns read data for every phase of ``phy_dfi_rddata_en`` exactly
``T_RDLAT`` clocks later, in the same phase.

Write and read bursts
~~~~~~~~~~~~~~~~~~~~~

The command port carries ``cmd_wrdata``, 288 bits, which only ``MPC_WR``
uses. It holds two words of ``pgw_pat``'s layout, word ``w`` at
``[144*w +: 144]`` with beat ``b`` of lane ``l`` at bit ``18*b + l`` of the
word. Word 0 holds beats 0 to 7 of the burst and word 1 beats 8 to 15. Lanes 0
to 15 are DQ0 to DQ15, lane 16 is DBI0 and lane 17 is DBI1.

The engine keeps the data of up to two ``MPC_WR`` commands that have been
accepted and whose data has not gone out. It accepts an ``MPC_WR`` only while
one of the two places is free and no ``MPC_WR`` was accepted in the clock
before, and it accepts a read only when the data of every ``MPC_WR`` has gone
out, so a read-FIFO burst never overtakes the write that fills its entry. Let
``t`` be the issue clock of an ``MPC_WR`` and ``W`` be
``T_WRLAT`` of ``clk_sp``, with 0 acting as 1. In clocks ``t + W`` and
``t + W + 1`` the engine drives ``phy_dfi_wrdata_en`` to ``4'b1111``, word 0
and then word 1 of the command's data on ``phy_dfi_wrdata`` (DQ ``d`` of beat
``b`` at bit ``16*b + d``), and its DBI lanes on ``phy_dfi_wrdata_mask`` (lane
``16 + y`` of beat ``b`` at bit ``2*b + y``). In every other clock outside MC,
``phy_dfi_wrdata_en``, ``phy_dfi_wrdata`` and ``phy_dfi_wrdata_mask`` are
zero. ``MPC_WR`` responds with zero data in the clock after its last data
clock, so a response means that its data has gone out.

The engine passes every read burst of ``MPC_RD_BURST`` to ``pgw_pat`` as two
words on ``dfi_rd_trial_valid`` and ``dfi_rd_trial_data``. Read returns come
back in issue order, and the engine gives each clock with a valid phase to
the oldest read that has not completed. An MRR or ``MPC_RD`` takes one such
clock, and an ``MPC_RD_BURST`` takes two, the first for beats 0 to 7 and the
second for beats 8 to 15. In the clock after each of the two, the engine
raises ``dfi_rd_trial_valid`` for one clock with the word that holds DQ ``d``
of beat ``b`` (bit ``16*b + d`` of ``phy_dfi_rddata``) at bit ``18*b + d`` and
DBI lane ``y`` of beat ``b`` (bit ``2*b + y`` of ``phy_dfi_rddata_dbi``) at
bit ``18*b + 16 + y``. ``MPC_RD_BURST`` responds with zero data in the clock
after its second clock returns. No other read raises ``dfi_rd_trial_valid``.

Clock switches
~~~~~~~~~~~~~~

The engine accepts nothing, ``WAIT`` included, while ``clk_sw_busy`` is high,
and for ``T_SW_CKEH`` clocks after it falls (0 acts as 1). The wait is the
value that the table holds in the last clock of the switch, so a table write
after the switch (as after reset, before ``TABLE_VALID`` is set) applies from
the next switch on. Every command after a switch,
whether a ``CKE_HI``, a CBT pulse or the ``WAIT`` in front of a VREF(CA)
strobe, therefore issues at least ``T_SW_CKEH`` clocks after the clock runs at
its new set point. Because ``clk_sw_busy`` is high after reset until the clock
runs at set point 0, no command leaves the block before that. The engine counts
only clocks that run, so a wait that spans a stopped clock lasts longer, never
shorter. A switch happens only while ``dfi_sw_safe`` is high, so no class gap
runs across it.

The engine reports ``dfi_sw_safe`` while a switch cannot cut a command short.
It is high in ownership ``RESET``. In ``INIT`` it is high when no response is
owed, every class gap has expired, and either ``phy_dfi_reset_n`` is low or
the CKE of every rank has been low for at least ``T_SW_CKEL`` clocks. It is
low in ``MC`` and ``UPD``.

While the sequencer raises ``seq_held``, the devices stay in reset until the
next cold start. The engine then drives ``phy_dfi_reset_n`` and every CKE low
in every ownership state, from the clock after ``seq_held`` rises, whatever
the controller or the block's own commands ask for. This keeps the controller
from releasing devices at a clock that they were not trained for.

Pattern generator and compare (pgw_pat)
---------------------------------------

A run is ``N`` trials (``TRIAL_CFG.TRIALS``). The unit generates and compares
words, and each word holds ``B`` beats (1 for CA, 8 for DQ) on ``L`` lanes (6
for CA, 18 for DQ), beat ``b`` of lane ``l`` at bit ``b*18 + l``. A trial is
one word, or two words in pair mode, which DQ training uses for its BL16
bursts. The first word of a pair holds beats 0 to 7 of the burst and the
second word beats 8 to 15.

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
words) has lane ``l`` high exactly when ``l`` equals ``j mod L``.

In fixed mode the mode field is not used, and every trial carries the read DQ
calibration pattern. With a pattern ``P`` (16 bits) and an inversion ``V`` (16
bits) sampled at the start, beat ``b`` of word ``w`` of the run carries bit
``b`` of byte ``w mod 2`` of ``P``, so the words of a pair carry the low byte
and then the high byte. Lane ``l`` below 16 carries that bit exclusive-or'ed
with bit ``l`` of ``V``, and lanes 16 and 17 carry it as it is. Beats at or
above ``B`` carry zero.

``N`` = 0 ends the run at once with zero counts. ``B`` = 0 acts as 1 and a
larger ``B`` than 8 as 8, and ``L`` = 0 acts as 1 and a larger ``L`` than 18 as
18. Lanes at or above ``L`` carry zero and never count.

Every generated word is pushed into an expected-data FIFO of sixteen words
(eight BL16 bursts) when the consumer takes it, and generation stalls while the FIFO is full. The
unit generates ``N`` words, or ``2N`` in pair mode. Each returned word is
compared with the oldest entry, and returned words that find the FIFO empty
are dropped. A lane passes a trial when every one of its ``B`` beats matches,
in both words in pair mode. The unit counts the passing trials of each lane,
and the composite count of trials in which every enabled lane passed. After
``N`` trials it returns the counts, and it returns counts at no other time (an empty run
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
hold the VREF(CA) and VREF(DQ) codes of the set point whose codes the unit
holds, which the result set stores.

Each rank also has a committed VREF(CA) and VREF(DQ) mirror for each FSP copy
of its devices, with a snapshot of its own. A mirror holds the value that the
devices keep in that copy. ``dly_vref_ca`` and ``dly_vref_dq`` show the
mirrors of the copy that ``dly_fsp`` names, which ``pgw_chan`` drives from
``seq_step_sp``. A step unit takes them at its start as the values to restore
at its cleanup. The mirrors follow these rules:

* ``defaults`` sets both copies of every rank to the ``BOOT`` fields of
  ``VREF_CA_MAP`` and ``VREF_DQ_MAP`` when ``phy_dfi_reset_n`` has been low
  since the last ``defaults`` (or since reset), which is the case after
  every device initialization, because the sequencer takes it there. Both
  copies then count as holding initial values. Any other ``defaults`` leaves
  the mirrors unchanged, because the devices keep their mode registers.
* A value is committed in the clock in which the command that sets it in the
  devices is issued. In that clock the owner raises ``dly_commit_ca`` or
  ``dly_commit_dq`` with the rank in ``dly_commit_rank`` and the code in
  ``dly_commit_code``, and the mirror of the copy that ``dly_fsp`` names takes
  the code at the end of the clock. The commands that commit are listed
  below.
* ``snapshot`` copies the mirrors into their snapshot. ``restore`` copies the
  snapshot of the copy that ``dly_fsp`` named when the request was taken back
  into that copy's mirrors, which is how a cleanup puts back the pre-step
  values of the copy that the step writes.

No other request changes a mirror. A write of a VREF slot and its apply set
only the slot, so a sweep row never reaches a mirror, and a restore stopped
before its VREF field writes leaves the mirrors at the values that the devices
still hold.

===============  ============================================================
Owner            Commands that commit
===============  ============================================================
``pgw_seq_res``  the VREF(CA) and VREF(DQ) field writes of a restore and of
                 the write of the stored VREF fields into an FSP copy
``pgw_cbt``      the strobe that sets the chosen VREF(CA) row over DQ in CBT
                 mode, the same strobe on a way back after the row was
                 chosen, and the ``F_VREF_CA`` write of the chosen row at the
                 exit
``pgw_dqt``      the ``F_VREF_DQ`` write of every VREF(DQ) probe but the
                 rows of the step 7 sweep: the middle row of step 6, the
                 chosen row of step 7 and the saved code that a cleanup
                 sends
===============  ============================================================

The commit ports are not part of the request port, so a commit can come in
the same clock as a request. The strobe commits in the clock in which
``phy_train_dqs`` rises, and the device keeps that value in its ``F_FSP_WR``
copy at the exit.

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
                          ``BOOT`` codes for the three VREF slots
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
time and answers each with one response. A request that is taken is registered
and changes the codes at the end of the next clock, or, for apply, apply with
step limit, restore and defaults, at the end of the first later clock in which
the window is open. The answer comes in the clock after the change. An owner
keeps the window open until its answer, so every request is answered two
clocks after it is taken. Reset loads the shadow, active and
snapshot copies alike: ``DEFAULT_CODE``'s reset value (64) for every delay,
zero for the coarse fields and zero for the three VREF slots and every
mirror. An apply right
after reset therefore changes no code, and the read port reads zero while the
unit is in reset.

Sequencer (pgw_seq)
-------------------

The sequencer starts when ``pgw_dfi`` reports an accepted initialization whose
``mc_dfi_init_start`` has fallen and ``pgw_trk`` no longer holds the engines.
It samples the configuration, records the set point and takes these steps.

The sequencer is built from seven units. Its step order ``pgw_seq_ctl`` runs
the start, the device initialization, the set-point change and the end of a
run. Its step runner ``pgw_seq_run`` steps through the enabled steps, hands
the engines to the step unit and takes them back, counts retries, runs the
cycle watchdog and keeps the step status. ``pgw_seq_stat`` keeps the status of
the run (done, failed, aborted, the error code, the failed step, the set point
and the run timer) and chooses the error code of each failure from the state
in which it happens. ``pgw_seq_init`` sends the short command programs,
``pgw_seq_res`` writes and restores the result sets, and ``pgw_seq_keep``
keeps the codes of a borrowed step and writes them back at the operating
switch. ``pgw_seq`` holds these six units. It merges the commands of the
command programs and the result store onto its command port, and the delay
register requests of the result store and the step order onto its delay
register port, with the code keeper's codes in a write of the step order.

1. Device initialization, on a cold start only. It starts with the defaults
   request to ``pgw_dly``, and its first command waits for the answer, because
   only the default codes are sure to decode at the set point 0 clock. The
   request also resets every other code and clears the trained-code flags. The
   program is ``RST_LO``, wait ``T_INIT1``, ``RST_HI``, wait ``T_INIT3``,
   ``CKE_HI`` on every rank, wait ``T_INIT5``. Then for each rank in turn,
   every valid entry of the set point's initial MRW list in index order, an
   MPC with the ZQ start operand, wait ``T_ZQCAL``, an MPC with the ZQ latch
   operand and wait ``T_ZQLAT``. Then a second defaults request, which loads
   the ``BOOT`` values into the mirrors after the device reset. A software
   abort or the expiry of ``WDOG[0]`` stops the initialization before its next
   command, and the run fails as in step 4. The abort and the watchdog count
   from the clock in which the initialization starts, the defaults request
   included.
2. If the set point is trained and ``RETRAIN`` was not set: restore. The CA
   and CS slots (0 to 6) of every rank are read from the results store into
   the shadow registers and applied first. Then for each rank, slots 7 to 53
   are read into the shadow registers and slots 54 to 62 into the rank's
   training record, the codes are applied, then VREF(CA) and VREF(DQ) are
   written to the rank's devices as field writes with the stored codes, which
   commit them to the mirrors. If
   ``STEP_EN[8]`` is set, ``pgw_trk``
   then re-acquires the set point as step 11 for rank 0 and then rank 1, under
   the watchdog ``WDOG[8]`` and with the same retries as a training step.
   When a re-acquire of rank ``r`` passes with bit ``r`` of ``trk_reacq_far``
   set and ``STEP_EN[3]`` set, the read gate of that rank is retrained inside
   the run. Read gate training (step 3) runs for rank ``r`` under ``WDOG[3]``
   with its own retries, and rank ``r`` is then re-acquired once more from the
   trained edge before the next rank. The gate of a rank is retrained at most
   once in a run. Then go to step 5. A re-acquire that still fails ends the
   run as failed with the failed step 8, and a read gate training that still
   fails ends it with the failed step 3. Either keeps the codes that its
   cleanup left. At the set point 1
   clock, a run with ``RETRAIN`` set also restores first when
   ``seq_ca_trained`` does not mark every rank trained for set point 1 (after
   a stopped restore, for example), and then trains as in step 3, so that no
   command goes out at that clock with codes that were not trained for it.
3. Training: the enabled and built steps 1 to 8 in order, each for rank 0 and
   then rank 1. ``pgw_cbt`` runs step 1, ``pgw_wlvl`` steps 2 and 3,
   ``pgw_dqt`` steps 4 to 7 and ``pgw_trk`` step 8. A step that
   fails (watchdog, no pass, bound, no eye) is cleaned up and tried again up
   to ``RETRY_CFG`` times. A step that still fails, or a software abort, ends
   the training as failed.
4. On success, the result set of every rank (slots 0 to 53 from
   ``pgw_dly``, slots 54 to 62 from the rank's command bus training record,
   and the valid mark in 63 last) is written to the results store, and the
   set point is marked trained. On failure, the set point's stored set is
   restored as in step 2 when it is trained, without the re-acquire, and the
   defaults request is used when it is not. When the device initialization
   has not completed, or when ``clk_sp`` is 1 and the set point is not
   trained, the sequencer instead takes the defaults request, drives the
   devices into reset with ``RST_LO`` and ends the run with the reset held
   code, keeping the failed step. It does the same when a restore at the set
   point 1 clock is stopped.
5. ``mc_dfi_init_complete`` rises and the status and interrupt are updated.

Trained flags are cleared by reset, so the first start of each set point after
reset trains it.

Starts and the set-point clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A start is a cold start when ``csr_cold_start`` is high at its acceptance
and ``STEP_EN[0]`` is set, and also, whatever ``STEP_EN[0]`` holds, when the
devices have not completed a device initialization since their last reset.
That holds from reset, and from the start of every device initialization and
every reset hold until a device initialization (the fallback's included)
completes.

Before it joins the coordinator, the sequencer refuses an initialization that
names an untrained set point above 0 outside a cold start. It completes the run
with the untrained code and sends no command other than the refresh that a
restart left owed (see "End of a run"). Every other request raises
``seq_join`` with the named set point until ``clk_go``, and ``CH_STATE.STEP``
shows 12 meanwhile. ``seq_join_cold`` is high with the join of a cold start,
and ``seq_join_borrow`` with a join whose run needs the borrowed CBT step.
A ``clk_fail`` pulse while it waits ends the run with the clock code, as
described under "End of a run".

On ``clk_go`` with ``clk_chg`` low, the run is the sequence above. On
``clk_go`` with ``clk_chg`` high, the run is a change to the named set point
``s``. A cold start that names set point 1 while ``clk_sp`` is 1 is a change
to set point 1 as well, because the device initialization needs the set point
0 clock.

A change to set point 1 runs these parts.

0. When ``clk_sp`` is 1 at ``clk_go`` (a cold start), the channel drives its
   devices into reset with ``RST_LO``, which also drives every CKE low, and
   raises ``seq_sw_zero`` until ``clk_sp`` is 0 and ``clk_sw_busy`` is low.
   This wait is the first part of the FSP copy step (step 13, below).
   ``seq_held`` is high from the end of that ``RST_LO`` until the device
   initialization of part 1 starts.
1. On a cold start, the device initialization at the set point 0 clock. When
   set point 1 is trained and FSP copy 1 holds boot values (see below), the
   FSP copy step then writes the stored VREF fields of set point 1 into FSP
   copy 1. When set point 0 is untrained, the training of set point 0 (steps
   1 to 8 and the result set) follows, with every step at set point 0.
2. On a cold start with CBT enabled and set point 1 untrained or the retrain
   mark set, the command bus training of set point 1 for rank 0 and then rank
   1. ``pgw_cbt`` runs it at a borrowed clock, and its result is final. A
   failed step (or an abort) ends this part, and the devices are then driven
   into reset with ``RST_LO``. When CBT is disabled, this part is left out
   and the codes at hand count as trained for set point 1 from the apply
   request of the operating switch. The sequencer stops the step watchdog while
   ``cbt_sw_wait`` is high and starts it again from its bound when it falls.
   ``pgw_chan`` raises that input also while the refresh unit holds the first
   CBT entry of a step to pull refresh in (``ref_entry_wait``).
   Each ``cbt_retry`` pulse counts as a retry and also restarts the watchdog.
3. The operating switch. With its devices out of reset, the channel first
   waits with CKE high and refresh open, raising ``seq_sw_wait``, until the
   coordinator raises ``clk_sw_drop``. It then raises ``seq_ref_pull`` until
   ``ref_pulled`` is high, and sends one MRW per rank with ``F_FSP_OP`` = 1
   and ``F_FSP_WR`` = 1, then ``CKE_LO`` on every rank. It raises ``seq_sw_op`` until ``clk_op_done`` is high and
   ``clk_sw_busy`` is low, and then sends ``CKE_HI`` on every rank with its
   devices out of reset.
4. The work at set point 1. When part 2 trained the command bus, the enabled
   steps 2 to 8 follow and the result set is written. Otherwise the stored set
   is restored, and on the retrain mark the training (steps 1 to 8) follows.
   When the devices are in reset, the run completes failed with the reset held
   code instead, keeping the failed step of part 2.

A change to set point 0 runs the operating switch of part 3 with set point 0,
at the set point 1 clock. The run at set point 0 then follows as a run without
a change, with the device initialization on a cold start.

When ``mc_dfi_init_start`` rises again during part 1 or 2, the running step
is aborted and cleaned up at the clock it runs at and is not retried. The
parts left of 1 and 2 are skipped, and the channel takes the defaults and
drives its devices into reset, as after a failed part 2. It meets the
operating switch with its devices in reset, and its run then starts over
without completing. A rise during the operating switch waits until the switch
has ended. The ``RST_LO`` of the hold waits, like every command, while
``mc_dfi_init_start`` is high.

Each step, restore and field write of a part uses the set point that the part
works on. Commands are timed by ``pgw_dfi`` at ``clk_sp``. A ``clk_fail``
pulse during the run makes the run end failed with the clock code.

When a cleanup timeout happens while ``clk_sp`` is 1 or during a change, the
fallback drives ``RST_LO``, clears the trained flags of both set points, does
not initialize the devices and ends the run with the reset held code. Before
the operating switch of a change it takes the defaults request after the
restore and before the ``RST_LO``, as every failure there does. In a
change, the channel still meets the operating switch with its devices in
reset.

The device initialization writes, for each rank, ``F_FSP_WR`` = 1 and the
list of set point 1, then ``F_FSP_WR`` = 0 and the list of set point 0, then
the ZQ commands. Each ``F_FSP_WR`` write is a field write with the base of the
set point that the clock runs at, which is set point 0.

Reset and every device initialization, the one of the reset fallback
included, mark FSP copy 1 as holding boot values. The FSP copy step clears
the mark, and so does the operating switch to set point 1. The copy step
comes before any switch into set point 1, so a command bus training of part 2
then replaces the VREF(CA) field that it trains. Copy 0 needs no such write,
because the commands of set point 0 decode at the boot values and a restore
of set point 0 writes its VREF fields at its own clock.

The sequencer keeps the ``cbt_final_codes`` of each rank's successful borrowed
step in its unit ``pgw_seq_keep``, which also holds the trained-code flags. In
the operating switch to set point 1, after the ``CKE_LO`` commands, it writes
them back to ``pgw_dly`` (a write of the CA group, the CS group and the
VREF(CA) slot per rank, then one apply). The mirror of FSP copy 1 already
holds the chosen VREF(CA), because the borrowed step committed it. With CBT
disabled and set point 1 untrained, it sends the apply alone. In the operating
switch to set point 0 it takes the defaults request at the same point.
``seq_held`` rises when the program of a reset hold ends, after ``pgw_dfi``
has taken its ``RST_LO``, and stays high until the next device initialization
starts, and ``pgw_dfi`` then keeps ``phy_dfi_reset_n`` and every CKE low in
every ownership state.

The training record of each rank and set point holds slots 54 to 62. Reset
clears it, a successful command bus training step replaces the record of the
step's set point, and a restore of a set point reloads that set point's
record. A later result set therefore carries the last record of its rank and
set point even when command bus training is disabled in the run that writes
it, and never the record of the other set point.

The sequencer writes the result sets and runs the restores through its result
store unit ``pgw_seq_res``, which takes one request at a time:
``store_go_write`` alone writes the result set of ``store_sp``,
``store_go_restore`` alone restores it (and pulses ``store_lead_done`` at the
answer to the apply of the CA and CS slots), and both in one clock write the
stored VREF fields of ``store_sp`` into that FSP copy of every rank. For each
rank, the last request reads slots 51 and 52 of the set and sends four MRW
commands: ``F_FSP_WR`` = ``store_sp`` with the set point 0 base, the VREF(CA)
and VREF(DQ) field writes with the base of ``store_sp``, and ``F_FSP_WR`` = 0
with the set point 0 base. The two VREF field writes commit their values to
the rank's mirrors of that copy. It then writes both values to the rank's
VREF slots in ``pgw_dly`` and applies them. ``store_busy`` stays high until
the last answer.

Every step, cleanup and restore runs under a cycle watchdog. The bound of step
``i`` is ``WDOG[i]``, counted from the step's start. When it expires, the
sequencer asks the step unit to abort, and the step unit runs its cleanup under
the bound ``WDOG[9]``. If the cleanup does not end in time, the sequencer kills
the step. It takes the engines back only once the step unit is no longer busy
and ``pgw_dfi`` owes no response, and it ignores every response meant for the
killed unit. Then it restores the snapshot and runs the device
initialization of step 1, whose program here begins with an extra ``RST_LO``
for ``T_INIT1`` and ``RST_HI``. It clears the trained flags of both set points
and ends the run as failed with the cleanup timeout code. A restart during
this initialization takes effect once it has ended, so the new run is warm.

The FSP copy step runs under ``WDOG[10]`` as described below.

A restore runs under the cleanup bound ``WDOG[9]``, counted from its start.
When the bound expires, or software aborts while ``CH_STATE.STEP`` shows 10,
the sequencer raises ``store_stop`` and the restore ends before its next
delay request or field write. This includes the clocks between the apply of a
rank and its two VREF field writes and between those writes. The sequencer
then takes the defaults request and the run ends as failed with step 10
(restore) as the failed step, and with the watchdog code, or the abort code
and ``ABORTED`` for an abort. An abort after the last field write, while the
sequencer still waits for the engines or for ``ref_idle`` ahead of the
re-acquire, stops the run in the same way. A restore that follows a failed
training keeps that training's error code and failed step instead, and an
abort still sets ``ABORTED``.

At the set point 1 clock the defaults do not decode. From the clock after
``store_stop`` rises the sequencer closes refresh, and it takes the defaults
request only once ``ref_busy`` is low, so that no command of the refresh unit
reaches the devices with the defaults. After the defaults request it drives
the devices into reset with ``RST_LO`` and ends
the run with the reset held code, keeping the failed step. The device reset
clears the refresh count, so such a run hands every rank back at zero. The
sequencer does not retry a restore, and the stored set and the trained flag
stay as they were, so the next start of the set point restores again (after
a cold start when the devices are held in reset). The devices keep any
VREF(CA) and VREF(DQ) field that the restore wrote before it ended, and the
mirrors in ``pgw_dly`` hold the same values, because only those field writes
committed.

At the set point 1 clock, refresh is open only while ``keep_sp1_all`` is high
and no defaults request is pending. A restore marks the codes of every rank
trained for its set point at the answer to the apply of the CA and CS slots,
so after a change to set point 1 refresh opens early in the restore. When a
run changes to set point 0 while ``keep_sp1_all`` is low and the devices are
out of reset, the sequencer drives them into reset with ``RST_LO`` at
``clk_go`` and meets the operating switch held, instead of sending the MRW of
the switch.

Step runner
~~~~~~~~~~~

``pgw_seq`` passes its state to the step runner as ``seq_state``, in the
encoding below, and follows the runner's ``run_state`` while it is in one of
the six step states. Outside them the runner only answers ``run_state`` =
``seq_state``.

=====  =================  ==============================================================
Value  State              Meaning
=====  =================  ==============================================================
0      ``ST_IDLE``        no run, and the state in reset
3      ``ST_DLY``         one request to ``pgw_dly``, the runner's exit after a kill
4      ``ST_BRANCH``      choice of the next part, the runner's exit after a borrowed step
5      ``ST_STEP_NEXT``   step state, the current step is looked up in ``run_en``
6      ``ST_STEP_OWN``    step state, the step starts once the engines are idle
7      ``ST_STEP_RUN``    step state, the step unit runs under the step's watchdog
8      ``ST_STEP_CLEAN``  step state, the step unit cleans up under ``WDOG[9]``
9      ``ST_STEP_RET``    step state, the engines come back and the attempt is judged
10     ``ST_KILL``        step state, a killed step waits until its unit is idle
12     ``ST_STORE``       result set write after the last step
14     ``ST_FAIL``        failed training, or a restart before the operating switch
15     ``ST_END``         end of the run
=====  =================  ==============================================================

The other values (1, 2, 11, 13 and 16 to 27) belong to ``pgw_seq`` alone. The
runner relies on these rules of its inputs, which ``pgw_seq`` must keep:

* In reset ``seq_state`` is ``ST_IDLE``.
* In the clock after a step state, ``seq_state`` is the ``run_state`` of that
  step state, or ``ST_FAIL`` when ``run_stop`` was high.
* The step states are entered from another state only at ``ST_STEP_NEXT`` or
  ``ST_STEP_OWN``, and only from a clock with ``run_clear`` and ``run_load``.
  The load names step 1 or 2 for ``ST_STEP_NEXT``, and step 1 (a borrowed
  step) or 11 (the re-acquire) for ``ST_STEP_OWN``.
* ``run_clear``, ``run_load``, ``wd_init``, ``wd_clean`` and ``wd_off`` are
  low in every step state.
* After a clock with ``run_load``, ``run_reacq`` is high exactly when the load
  named step 11. Otherwise ``run_reacq`` keeps its value, except that it falls
  after a clock in ``ST_IDLE``.
* ``WDOG`` does not change from one step state to the next, because the
  register file refuses the write while the channel is busy.

Under these rules the runner starts only steps 1 to 8 and 11, and ends every
step within ``WDOG[i] + WDOG[9]`` clocks of its start, its last ``cbt_retry``
or the last fall of ``cbt_sw_wait``, counted from the clock after that event.
After the abort, the cleanup ends within ``WDOG[9]`` clocks of the abort or of
the last fall of ``cbt_sw_wait``. A ``WDOG`` value of 0 takes one clock to
expire, so it acts as 1.
FSP copy step
~~~~~~~~~~~~~

The FSP copy step (step 13) is the wait for the set point 0 clock of part 0
and the write of set point 1's stored VREF fields into FSP copy 1. The write
comes first among the parts of a change to set point 1 that the sequencer
chooses before the operating switch, ahead of the training of set point 0 and
the borrowed step. It runs when the channel is not held in reset, set point 1
is trained and copy 1 is marked. A set point that is not trained has no
valid stored set, so its copy keeps the values of the initial MRW list,
which match its mirror in ``pgw_dly``.

For the write, the sequencer raises ``store_go_write`` and
``store_go_restore`` of ``pgw_seq_res`` in the same clock with set point 1,
which ``seq_step_sp`` also names until the store unit and the engines are
idle. The write does not change ``ch_ca_trained``. ``CH_STATE.STEP`` shows 13
during the wait and the write.

Each part starts the step watchdog from ``WDOG[10]`` in the first clock in
which ``seq_step`` shows 13 for it, so a part that shows 13 for ``n`` clocks
passes a bound of ``n`` or more. The wait shows 13 from its second clock, so
its watchdog starts one clock after the wait. When the watchdog expires or
software aborts, the step stops.

* In the wait, the sequencer marks the step stopped and still leaves the
  wait only when ``clk_sp`` is 0 and ``clk_sw_busy`` is low, because the
  channel must stay ready through the switch that it asked for. It then
  skips the device initialization. A stop in the clock in which the wait
  ends is ignored.
* In the write, it raises ``store_stop``, and ``pgw_seq_res`` ends before it
  reads the next stored slot. A rank whose first MRW has gone out gets all
  four, its mirror write and its apply, so ``F_FSP_WR`` is 0 when the store
  unit is idle. The watchdog is off while the store unit finishes.

The sequencer then fails the run with the watchdog or abort code, failed
step 13 and ``ABORTED`` for an abort. As after any failure before the
operating switch, it takes the defaults, holds the devices in reset, meets
the operating switch with them in reset and completes with the reset held
code. The mark of copy 1 stays set. A restart (``dfi_init_restart``) does
not stop the step. It takes effect at the points that the description of a
change gives.

Set-point switches
------------------

The coordinator ``pgw_seq_clk`` in ``pgw_top`` makes every clock switch, and
each channel meets it at barriers. A channel reaches a barrier when the unit
that owns its engines waits there and its command engine reports
``dfi_sw_safe``. The signals between the coordinator and each ``pgw_chan``
are these.

==================  =====  =====  ===============================================
Signal              Dir    Width  Meaning
==================  =====  =====  ===============================================
``clk_sp``          in     1      set point that the clock runs at, ``clk_sp_cur``
                                  after one register in ``pgw_top``
``clk_sw_busy``     in     1      a switch is in flight, ``clk_sp_req`` differs
                                  from ``clk_sp``
``chan_sw_ready``   out    1      the channel waits at a barrier and a switch is
                                  safe
``chan_sw_ask``     out    1      ``pgw_cbt`` waits at a borrowed-clock barrier
                                  for ``clk_sp`` to become ``chan_sw_sp``
``chan_sw_sp``      out    1      set point asked for by ``chan_sw_ask``
``chan_sw_op``      out    1      the sequencer waits for the operating switch
``chan_sw_wait``    out    1      the sequencer waits for the operating switch
                                  with CKE high
``clk_sw_drop``     in     1      every channel of the change has arrived, and a
                                  waiting channel may pull refresh in and drop CKE
``chan_own_state``  out    2      ownership state of ``pgw_dfi``
``chan_init_sp``    out    1      set point named by the accepted initialization
==================  =====  =====  ===============================================

Inside the channel, ``chan_sw_ready`` is ``dfi_sw_safe`` and'ed with the or of
``cbt_sw_ask`` and the sequencer's ``seq_sw_op``. A channel that waits for the
operating switch is ready and asks for nothing. ``chan_sw_ask`` and ``chan_sw_ready``
fall in the clock in which ``clk_sp`` equals ``chan_sw_sp``, so a barrier that
has just been passed never looks like a new request.

Inside the channel, ``chan_sw_ask`` is also high, with ``chan_sw_sp`` 0,
while the sequencer raises ``seq_sw_zero``, and that wait counts as ready.
``chan_join_cold`` is the sequencer's ``seq_join_cold``, and
``chan_join_borrow`` its ``seq_join_borrow``.

The coordinator switches the clock to a borrowed set point ``X`` when every
gathered channel is ready and at least one asks for ``X``, with ``X``
different from ``clk_sp``. It makes the operating switch when every gathered
channel is ready with ``chan_sw_op`` and none asks.

A channel that arrives for the operating switch first waits with CKE high and
raises ``chan_sw_wait`` (the sequencer's ``seq_sw_wait``), so that a warm run
keeps refreshing while the other channels of the change work. In the barrier
phase, once every gathered channel is ready or waits, the coordinator raises
``clk_sw_drop``. It keeps it high until the barrier passes or the phase
changes, because a released channel is neither ready nor waiting while it
pulls refresh in and drops CKE.

The sequencer of each channel meets the coordinator before its run starts and
at the operating switch through these further signals.

====================  =====  =====  ===============================================
Signal                Dir    Width  Meaning
====================  =====  =====  ===============================================
``chan_join``         out    1      the sequencer holds an accepted request and
                                    waits for ``clk_go``
``chan_join_sp``      out    1      set point that the request names
``chan_join_cold``    out    1      the request is a cold start
``chan_join_borrow``  out    1      the request names set point 1 and its run
                                    needs the borrowed CBT step
``clk_go``            in     1      one-clock pulse, the run may start
``clk_fail``          in     1      one-clock pulse, the change gave up or a switch
                                    exceeded ``T_SW_MAX``
``clk_chg``           in     1      a change is running, sampled with ``clk_go``
``clk_op_done``       in     1      the running change has made its operating
                                    switch
====================  =====  =====  ===============================================

Set-point coordinator (pgw_seq_clk)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coordinator registers ``clk_sp_cur`` into ``clk_sp`` and drives
``clk_sp_req`` from a flop that ``rst_n`` itself clears, so the request is low
from the start of a reset. ``clk_sw_busy`` is high while the
two differ, so after reset the engines of every channel hold their commands
until the clock runs at set point 0. The coordinator gives ``clk_go`` only
while ``clk_sw_busy`` is low.

With no change running, a channel that joins naming ``clk_sp`` gets
``clk_go`` at once with ``clk_chg`` low, unless another channel joins naming
the other set point, or a cold start naming set point 1 while ``clk_sp`` is
1, in the same clock. A join naming the other set point starts a change to it
and records the target. A cold join naming set point 1 while ``clk_sp`` is 1
starts a change to set point 1 through set point 0. In such a change only a
cold join counts as gathered, so a channel in ``MC`` or in a warm
initialization keeps the gather waiting until it gives up. Channel joins that name a set
point other than the target, and every join while a change runs, wait until
the change has ended.

The change runs through these phases, shown in ``CLK_STATE.PHASE``.

=====  ============  ===================================================================
Phase  Name          Work
=====  ============  ===================================================================
1      gather        wait until every channel joins naming the target or is in RESET
                     with no join, then pulse ``clk_go`` to every joined channel with
                     ``clk_chg`` high and record them as gathered
2      barrier       raise ``clk_sw_drop`` once every gathered channel is ready or
                     waits, wait until every gathered channel is ready, then request a
                     borrowed switch to the set point that a channel asks for, or the
                     operating switch to the target when every gathered channel
                     raises ``chan_sw_op`` and none asks
3      switch        wait for the registered ``clk_sp_cur`` to match ``clk_sp_req``
4      work          after the operating switch, ``clk_op_done`` is high until every
                     gathered channel has ended its run
=====  ============  ===================================================================

``pgw_dfi`` times ``T_SW_CKEL`` and ``T_SW_CKEH`` itself, as its clock
switches describe. When the clock already runs at the target at the operating
switch, which happens when every channel of the change stopped at the borrowed
clock with its devices in reset, the coordinator makes no switch and goes to
the work phase at once. A switch leads back to the barrier phase, or after
the operating switch to the work phase. When the work phase ends, the change
has ended and the phase returns to 0.

The gather timer starts with the change and expires after ``T_SKEW`` plus
``T_PHYUPD_RESP`` of the set point the clock runs at plus ``BLACKOUT_LIMIT``
clocks. On expiry the coordinator pulses ``clk_fail`` to every joined channel
of the target, sets ``CLK_STATE.ERR``, counts the change as abandoned and
returns to phase 0. Each of those channels ends its run without a command
other than the refresh that a restart left owed.

A sequencer raises ``chan_join_borrow`` while it joins for set point 1 with a
cold start that will run the borrowed CBT step. When every channel has joined
or rests in RESET, and the joins of the target include a warm one
(``chan_join_cold`` low) and one with ``chan_join_borrow`` high, the
coordinator gives the change up exactly as on expiry instead of pulsing
``clk_go``. A warm channel would otherwise wait with CKE low and without
refresh through every borrowed switch, and no refresh interval bounds that
wait.

The switch timer counts the clocks of the switch phase. When it passes
``T_SW_MAX``, the coordinator sets ``CLK_STATE.ERR`` and pulses ``clk_fail``
to every gathered channel, and the switch phase goes on until the clock
arrives. A gathered channel whose run ends before the work phase leaves the
change, and the coordinator no longer waits for it at a barrier.

While a change runs, the stagger arbiter keeps the grant that it holds and
gives no new one, so no channel opens a new update window.

For the bound checkers, ``pgw_top`` carries ``clk_sp`` and ``ch_ca_trained``
(``C*R*2`` bits, bit ``(c*R + r)*2 + s``). That bit is high while the CA and
CS codes in ``pgw_dly`` of rank ``r`` of channel ``c`` are the trained codes of
set point ``s``. It is set when a command bus training step of the rank at
``s`` succeeds at the clock of ``s``, when a restore of ``s`` has applied the
CA and CS slots of every rank, and by
the apply of the operating switch to set point 1 (for ``s`` = 1). It is cleared
when the codes take the defaults and when another set point is set. A failed
training restores the codes of the step start and leaves the bits as they
were.

Refresh in a warm start (pgw_seq_ref)
-------------------------------------

In a warm start the devices hold data, so the channel keeps refreshing them
while it trains or restores. ``pgw_seq_ref`` counts the refreshes that each
rank is owed and sends REFab between probes through an arbiter in front of the
command port of ``pgw_dfi``. A warm start is an initialization that runs no
device initialization. A cold start sends no refresh, because the devices hold
no data yet. The controller hands each rank over with its refresh current, and
the unit hands it back the same way.

Owed count
~~~~~~~~~~

The unit keeps one quarter timer per channel and one signed count per rank, in
quarters of a refresh interval. A quarter is ``Q = floor(T_REFI / 4)`` clocks
(0 acts as 1), with ``T_REFI`` of the set point that the clock runs at. In the
first clock in which ``mc_dfi_init_start`` is low after being high, the timer
and every count are zero, unless that fall ends a restart. A restart is a rise
that ``pgw_dfi`` reports as ``dfi_init_restart``, which it does in INIT before
the sequencer has finished the run. At a restart's fall the counts, the
weights and the ticks weighed as 4 are kept, and the timer is kept as well
when the count runs in that clock. Otherwise the timer starts again from zero
there. In each later clock the timer advances by one, and a clock in which it
reaches ``Q`` is a tick, after which it starts again from zero. Clocks for
which the DFI clock is stopped in a switch are not counted.

The count runs in every clock of a warm run (``seq_warm``). Across a restart it
also runs from ``dfi_init_restart`` on when the run that starts over is warm,
and from the restart's fall on when it is cold, up to the clock in which the
sequencer accepts the new run. From then on it runs only if the new run is
warm. A new cold run therefore keeps the count until its device reset clears
it.

At each tick while the count runs, the count of every rank grows by the weight
of the rank's refresh rate, and each REFab sent to the rank lowers it by 4. The rank
owes ``floor(count / 4)`` refreshes while the count is positive and is ahead
while it is negative. The count saturates at 255, never falls below
``-4*A``, where ``A`` is ``REF_PULLIN`` (entry 0xB3, 8 for LPDDR4), and is held
at zero while ``phy_dfi_reset_n`` is low, because a device reset leaves no
data to refresh. The weight follows the value ``f`` of the MR4 refresh-rate
field ``F_REF_RATE``.

==========  ================================  ======  ===========
``f[2:0]``  Device state                      Weight  Interval
==========  ================================  ======  ===========
0 to 3      nominal rate or slower            1       ``4*Q``
4           twice the nominal rate            2       ``2*Q``
5 to 7      four times the nominal rate       4       ``Q``
==========  ================================  ======  ===========

The block never stretches the interval beyond ``4*Q``, which every device
state allows. At the first tick of a warm run, before any REFab, the unit
reads ``F_REF_RATE`` of rank 0 and then rank 1 with one MRR each and keeps the
weights for the run. It reads them again at the first tick of a warm run after
a restart's fall, and keeps the old weights until the values return. The
pull-in of an operating switch reads them as well when the first tick has not
yet come, because after a change to set point 1 refresh opens before the
restore has applied the read codes. A run shorter than ``Q``, such as a plain
restore, therefore sends no command of the unit. From a hand-over until a
rank's value has returned, its weight is 4, so the first tick always makes one
refresh owed. In the clock after the value returns, the unit takes back the
surplus of every tick that it weighed as 4 before (up to 63 ticks), so the
count then follows the rank's weight from the hand-over. A device reset drops
the ticks before it from that surplus, because the count was cleared. The
value is taken from the response as ``f = (data >> lowest) & mask``, with the
field descriptor's lowest bit and width. Keep the temperature steady through a
run, because MR4 is read again only after the next hand-over or restart.

When REFab goes out
~~~~~~~~~~~~~~~~~~~

The arbiter takes the command port for one command of its own, the MRR of
MR4 or a REFab, in a clock in which all of these hold.

* The run is warm, the sequencer is outside the operating switch of a
  change, and the codes fit the clock (``seq_ref_open``).
* ``pgw_dfi`` owes no response, and either the owner presents no command and
  does not hold refresh off, or the owner presents a mode entry that the
  arbiter holds (see below). ``pgw_cbt`` holds refresh off for the whole
  step except while it has left CBT for refresh, ``pgw_wlvl`` while
  write-leveling mode is on, and ``pgw_dqt`` while ``dqt_probe_gap`` is low.
* No probe is in flight, that is, no probe request taken from ``pgw_edge``
  is waiting for its answer. A probe in flight is forgotten while
  ``seq_ref_open`` is low, because a killed step unit never answers it.
* ``clk_sw_busy`` is low, ``phy_dfi_reset_n`` is high and
  ``mc_dfi_init_start`` is low.
* A rank with its CKE high still has its MR4 value to read or needs a REFab.
  A rank needs one while it owes at least one refresh, and during a pull-in
  while one more REFab leaves it at most ``A`` ahead.

MR4 reads go first, rank 0 before rank 1. A REFab then goes to the rank with
the higher count, rank 0 on a tie. Both commands use wait index ``T_XP``, so a
REFab right after a ``CKE_HI`` keeps its exit time.
From the clock in which the arbiter takes the port until it lets it go, the
owner's commands and the probe requests of ``pgw_edge`` wait, and the response
to the arbiter's command does not reach the owner. An owner that takes a probe
request with a registered ready must hold refresh off from the clock after it
saw the request, so that a request it has seen is never hidden. The arbiter
lets the port go in the clock after that response, and the class gap
``T_RFCAB`` then holds the owner's next command. A REFab therefore always falls
between two probes.

Pull-in
~~~~~~~

A device in CBT or write-leveling mode or with CKE low cannot take REFab, so
the unit pulls refresh in before each of these. A pull-in runs until no rank
with CKE high needs a REFab under the pull-in rule above, so every such rank
ends between ``A - 1`` and ``A`` refreshes ahead.

* Mode entries. An owner's MRW whose address is that of ``F_CBT`` with the
  ``F_CBT`` bit set, or that of ``F_WRLEV`` with the ``F_WRLEV`` bit set, is a
  mode entry. In a warm run with refresh open, the arbiter holds a mode entry
  (``own_cmd_ready`` and the command to ``pgw_dfi`` stay low) while it has a
  command of its own in flight or a rank needs a REFab, and it takes the port
  for the pull-in although the owner holds refresh off, because the device is
  in normal mode until the entry goes out. This covers the first entry of a
  step and every way back into the mode. Once the owner's command has reached
  ``pgw_dfi``, it is never held back again.
* The operating switch. The sequencer raises ``seq_ref_pull`` once the
  coordinator lets it drop CKE, and waits for ``ref_pulled`` before it writes
  FSP-OP and drops CKE.

``ref_entry_wait`` is high while the arbiter holds the first mode entry of a
step, from a clock in which the sequencer owns the engines to the first entry
that goes out. ``pgw_chan`` holds the CBT step's bound there, as at a barrier.

Training modes
~~~~~~~~~~~~~~

A step that holds a device in a training mode leaves it for refresh. Let ``P``
be ``REF_POSTPONE`` (entry 0xB0, 8 for LPDDR4) and ``B`` the way back of the
owner, ``REF_BACK_WL`` (entry 0xB5) while ``pgw_wlvl`` owns the engines and
``REF_BACK_CBT`` (entry 0xB4) otherwise. ``B`` is the longest time, in
``T_REFI``, from a probe or row boundary at which the step does not leave,
through its next probe, the leave and one REFab to every rank. The unit raises
``ref_due`` while any rank owes a refresh and ``ref_urgent`` in a warm run
while any rank's count plus ``4*B*w`` reaches ``4*P``, with ``w`` the rank's
weight. A step returns the device to normal mode at its next probe or row
boundary once ``ref_urgent`` is high, lowers its hold until ``ref_due`` falls,
enters the mode again, which pulls refresh in, and goes on where it stopped.
``pgw_wlvl`` does this as described in its section. ``pgw_cbt`` leaves CBT in
the same way before a probe or a VREF(CA) load, and also while its eye job
waits, as described in its section. Give ``4*B`` less than ``P + A``, because
a step would otherwise leave again at its first boundary after every way back.

End of a run
~~~~~~~~~~~~

Before ``mc_dfi_init_complete`` rises, the sequencer waits until
``ref_idle`` is high, also in a refused run and after ``clk_fail``.
``ref_idle`` is high when the arbiter has let the port go, no rank with its
CKE high owes a refresh or still has its MR4 value to read, no such rank is
ahead, and no tick falls within ``T_RFCAB + 16`` clocks. The last condition
keeps a tick out of the class gap that still runs after the sequencer has
ended, and it is left out when ``Q`` is at most ``T_RFCAB + 32``. While the codes do not fit the clock, refresh is closed and
the sequencer pays nothing, but it still waits until no rank is ahead, because
that needs no command. A restore with re-acquire waits for ``ref_idle`` before
the re-acquire, so that the offset is measured on the devices as the
controller gets them. The controller thus gets the devices back at zero. A
run that starts over because ``mc_dfi_init_start`` rose again does not wait,
and its count goes on into the new run as described under "Owed count".

Guarantee
~~~~~~~~~

Count as above from the fall of ``mc_dfi_init_start`` that hands a warm start
over, on through every restart (from its fall when the run that starts over is
cold), with each rank's weight taken from its MR4 field at each tick. A rank
then owes at most ``P`` refreshes and is at most ``A`` ahead in every clock of
the run, and its count lies between -3 and 3 quarters when
``mc_dfi_init_complete`` rises. The first bound holds as long as the table's
``B`` covers the way backs, a leave of CBT takes fewer than ``Q`` clocks and a
restart's pulse is short, because no REFab goes out while
``mc_dfi_init_start`` is high. A warm run never waits through a borrowed CBT
step, because the coordinator gives up a change that would gather it with one.
The testbench checks these bounds on every warm start of the refresh and
restart tests.

Ports
~~~~~

=========================  =====  ===========  ==================================================
Port                       Dir    Width        Description
=========================  =====  ===========  ==================================================
``csr_table``              in     table        timing and mode-register table
``clk_sp``                 in     1            set point that the clock runs at
``clk_sw_busy``            in     1            a switch is in flight
``mc_dfi_init_start``      in     1            controller's initialization request
``dfi_init_restart``       in     1            ``pgw_dfi`` took a rise as a restart
``seq_init_accept``        in     1            the sequencer accepts a run
``seq_warm``               in     1            a warm run is in progress
``seq_ref_open``           in     1            the sequencer allows a command of the arbiter
``seq_own_eng``            in     1            the sequencer holds the engines itself
``seq_ref_pull``           in     1            the sequencer asks for a pull-in
``own_ref_hold``           in     1            the owner holds refresh off
``own_wlvl``               in     1            ``pgw_wlvl`` owns the engines
``own_cmd_valid``          in     1            owner's command, after the owner multiplexer
``own_cmd_op``             in     4            operation
``own_cmd_rank``           in     1            rank
``own_cmd_addr``           in     6            mode-register address
``own_cmd_data``           in     8            data or MPC operand
``own_cmd_ca``             in     6            CA pattern
``own_cmd_wait_idx``       in     5            wait index
``own_cmd_ready``          out    1            owner's command taken
``ref_cmd_valid``          out    1            command to ``pgw_dfi``
``ref_cmd_op``             out    4            operation
``ref_cmd_rank``           out    1            rank
``ref_cmd_addr``           out    6            mode-register address
``ref_cmd_data``           out    8            data or MPC operand
``ref_cmd_ca``             out    6            CA pattern
``ref_cmd_wait_idx``       out    5            wait index
``eng_cmd_ready``          in     1            ``pgw_dfi`` took the command
``eng_rsp_valid``          in     1            response of ``pgw_dfi``
``eng_rsp_data``           in     16           response data
``own_rsp_valid``          out    1            response passed on to the owner
``dfi_cmd_idle``           in     1            ``pgw_dfi`` owes no response
``edge_prb_req_valid``     in     1            probe request of ``pgw_edge``
``own_prb_req_ready``      in     1            owner takes the probe
``prb_rsp_valid``          in     1            owner answers the probe
``ref_prb_req_valid``      out    1            probe request passed on to the owner
``ref_prb_req_ready``      out    1            probe taken, to ``pgw_edge``
``phy_dfi_cke``            in     4*R          CKE of every phase and rank
``phy_dfi_reset_n``        in     1            device reset
``ref_due``                out    1            a rank owes at least one refresh
``ref_urgent``             out    1            a rank nears the postponement limit
``ref_idle``               out    1            every rank with CKE high at zero, port free
``ref_pulled``             out    1            the pull-in asked for has ended
``ref_entry_wait``         out    1            the first mode entry of a step is held
``ref_busy``               out    1            the arbiter holds the port
=========================  =====  ===========  ==================================================

``pgw_seq`` drives ``seq_warm`` from the start of a run that is not a cold
start until its end, and ``seq_ref_open`` while ``seq_warm`` is high and it is
outside the operating switch (from the start of its MRW program until it
raises CKE again), the FSP copy write, a kill and the reset fallback, and
while the codes fit the clock.
The codes fit at the set point 0 clock, and at the set point 1 clock while
``seq_ca_trained`` marks every rank trained for set point 1, no defaults
request of the sequencer is pending and no restore runs. ``ref_idle`` and
``ref_pulled`` are high while ``seq_warm`` is low or the devices are in reset.
``pgw_seq_ref`` forgets
a probe in flight while ``seq_own_eng`` is high, that is, while the sequencer
holds the engines itself, because a step unit that was aborted in the middle
of a probe need not answer it. ``pgw_chan``
drives ``own_ref_hold`` from ``cbt_ref_hold`` while ``pgw_cbt`` owns the
engines, from ``wlvl_ref_hold`` while ``pgw_wlvl`` does and from the inverse of
``dqt_probe_gap`` while ``pgw_dqt`` does. It drives the ``ref_hold`` input of
``pgw_dqt`` from ``ref_busy``, so that no new probe starts while a REFab is
on its way.

Command bus training (pgw_cbt)
------------------------------

The unit trains the CS delay, the six CA delays and VREF(CA) of one rank at
one set point per step. It centres CS first, deskews the six CA bits against each
other, sweeps VREF(CA) with the deskewed bits moving together, asks
``pgw_eye`` for the best point of that two-dimensional eye, and centres each CA
bit and then CS again at the chosen VREF(CA). The sequencer runs the step for rank 0 and
then for rank 1, so a channel's rank 1 asks for its eye job only after rank
0's job has ended.

The unit is built from five modules. ``pgw_cbt`` samples the configuration
and the table and connects the others. ``pgw_cbt_mode`` runs the step's state
sequence: the entry into CBT mode, the VREF(CA) loads over DQ, the exit, the
cleanup, the waits at the clock-switch barriers and the leaves for refresh.
``pgw_cbt_sweep`` runs the CS and CA searches and the VREF(CA) sweep, with
``pgw_cbt_probe`` sending the pulses of each probe, and ``pgw_cbt_issue``
turns each state into its commands, code requests and lane levels.

The unit samples ``TRIAL_CFG``, ``PAT_CFG``, ``CBT_CFG``, ``VREF_CA_MAP`` and
the table at the step start. Below, ``N``, ``T``, ``S``, ``k`` and ``B`` are
the fields of ``TRIAL_CFG``, a row ``v`` maps to the VREF(CA) code
``START + v*STEP`` (7 bits, wrapping) of ``VREF_CA_MAP``, and field writes use
the set point's base entries. ``VREF_CA_MAP.BOOT`` is the VREF(CA) that device
initialization writes, and it is independent of the rows: ``START`` and
``ROW_FIRST`` may place the first swept row below ``BOOT``, so that the rows
bracket the eye on both sides.

Phases
~~~~~~

The phases run in this order, and each one starts only when the one before
has ended without an error.

=====  ==================  ====================================================
Phase  Name                Work
=====  ==================  ====================================================
1      entry               snapshot, CBT mode, CKE low, entry VREF(CA) load
2      CS centering        one ``pgw_edge`` lane on the CS delay
3      deskew              six lockstep lanes on the CA delays
4      sweep               one composite lane per VREF(CA) row, rows written to
                           the row store
5      eye job             request, wait for the result
6      chosen VREF(CA)     VREF(CA) load of the chosen row
7      re-centering        six lockstep lanes on the CA delays
8      final codes         CA codes and the VREF(CA) slot written and applied
9      CS re-centering     one ``pgw_edge`` lane on the CS delay
10     exit                CKE high, CBT mode off, ``F_VREF_CA`` written
=====  ==================  ====================================================

Entry
~~~~~

1. Snapshot the codes. Keep the rank's current VREF(CA) mirror as the saved
   code. The saved code is also the entry VREF(CA), except at a borrowed
   clock.
2. Write ``F_CBT`` = 1. Drive the CBT mode lane high. After ``T_CACKEL``,
   ``CKE_LO`` for the rank, then wait ``T_CAENT``. At a borrowed clock the
   other rank's ``CKE_LO``, the first barrier and the defaults request come
   before the ``T_CAENT`` wait, as described below.
3. Load the entry VREF(CA) as described below, with the ``T_VREFCA_LONG``
   wait.

VREF(CA) load
~~~~~~~~~~~~~

A load drives a code on the VREF(CA) lanes (bit ``i`` on the lane of entry
``0x96+i``), waits ``T_DSTRAIN``, raises ``phy_train_dqs`` of the strobe byte
for one clock, waits ``T_DHTRAIN`` and then waits ``T_VREFCA_SHORT`` when the
new code differs from the last strobed code by at most one, or
``T_VREFCA_LONG`` otherwise. The entry load always uses ``T_VREFCA_LONG``.
The lanes keep the last loaded code until the step ends, and every wait is a
``WAIT`` command.

Probes
~~~~~~

Every search of the step runs on ``pgw_edge`` with ``N``, ``T``, ``S``, ``k``
and ``B`` from ``TRIAL_CFG``. For each probe the unit writes the codes of the
lanes named in the probe's mask, applies them, sends the probe's CBT pulses
each after ``T_CACD``, and returns one pass count per lane. A lane that has
ended is not in the mask, so its delay keeps the last code probed for it. The
feedback of CA bit ``i`` is DQ lane ``entry 0x90+i`` of the pulse's response,
and the feedback of a pulse whose CS the device misses is whatever the lanes
held before, which is the feedback of the last captured pulse (in the
testbench the lanes read zero before the first capture after entry).

CS centering
~~~~~~~~~~~~

The search uses lane 0 alone, seeded at ``CBT_CFG.SEED``, and a probe's code
of lane 0 is written as the CS delay. The CA delays keep their codes from the
step start. Before its first probe the unit sends one priming pulse at the
codes of the step start. It is not scored, and its feedback is the first
reference. Each probe then sends ``N`` scored pulses.

The reference always holds the feedback of the last CS pulse, which is what
the feedback lanes hold before the next one. The captured pattern is the
pattern of the last CS pulse whose feedback differed from the reference before
it, which is the last pulse that the device captured. A priming or unscored
pulse sets it to its own pattern whatever its feedback.

No CS pulse carries the value that the feedback lanes hold. Every CS pulse
(the priming pulse, the unscored pulse of a way back and every scored pulse)
has a base pattern, which is ``~CS_PATTERN`` for a priming or unscored pulse
and the complement of the captured pattern for a scored pulse. Before the
pulse the unit reads the lanes' value ``L`` from ``phy_dq_sample``, once the
feedback of the pulse before it has returned, and before a scored pulse ``L``
is the reference. The pulse carries its base pattern when that differs from
``L``, and otherwise the base pattern XOR a mask. A priming or unscored pulse
always uses the mask 0x15. The scored pulses that need a mask after it use
0x15, 0x2A, 0x15 and so on, and the sequence starts again at 0x15 after the
next priming or unscored pulse. Of two masked scored pulses in a row that the
device captures with the same CA bits inverted, at least one therefore changes
the lanes.

A pulse passes when its feedback differs from the reference in any bit.
After the feedback of a pulse has returned, the pulse's pattern becomes the
captured pattern if the pulse passed, and the feedback then becomes the
reference whether the pulse passed or not. A missed pulse leaves the lanes as
they were, so it reads as a fail whatever it carries. A captured pulse passes
also when the device captures some CA bits inverted, as it does with the CA
codes outside their eye, and when a CA bit at the edge of its eye flips from
one capture to the next. The lane's count is the number of passing pulses of
the probe.

A missed priming or unscored pulse leaves the lanes at a value that the unit
did not set, and a captured pulse can reproduce it when the device inverts
some CA bits, so that the capture reads as a miss. Until the feedback of a
scored pulse first differs from the reference after the last priming or
unscored pulse, every scored pulse's pattern therefore becomes the captured
pattern whether it passed or not.

While the device captures each CA bit the same way every time, either as sent
or inverted, these rules give the following.

* Of two pulses in a row that the device captures, at least one passes,
  whatever the lanes held.
* After the first pass, every captured pulse passes. When the device inverts
  every CA bit, every scored pulse after a captured one is masked, and it
  passes because no mask is all ones.
* Unless the device misses a pulse between two captured ones before the first
  pass, at most one captured pulse after each priming or unscored pulse reads
  as a fail. At a CS code where the device captures only some pulses, more
  can.

While the device captures every pulse with no CA bit inverted, the scored
pulses alternate between the priming pulse's pattern and its complement. That
pattern is ``~CS_PATTERN`` unless the lanes held it before the priming pulse.

The unit sends a CS pulse only after the feedback of the pulse before it has
returned, so CS pulses are at least ``T_ADR`` plus two clocks apart as well as
``T_CACD``.

When the lane ends with no pass, the step fails with the no pass code, and
when it ends with the bound flag, with the bound code. Otherwise the unit
writes and applies the lane's centre as the CS delay, which holds until the
CS re-centering.

Deskew
~~~~~~

The search uses lanes 0 to 5 for CA bits 0 to 5, each seeded at
``CBT_CFG.SEED``, at the entry VREF(CA). A probe writes the code of lane ``i``
as the delay of CA bit ``i``. Each probe runs ``pgw_pat`` for ``N`` trials
with ``B`` = 1, ``L`` = 6, lanes 0 to 5 enabled and the mode and seed of
``PAT_CFG``, starting the run anew, so every probe sends the same patterns.
Trial ``t`` of the probe, counted from 0, goes out as one CBT pulse with CA bit
``i`` equal to lane ``i`` of the trial, inverted when ``t`` is odd. Its
feedback, inverted again when ``t`` is odd, is compared lane by lane, so bit
``i`` passes when its feedback equals the value sent. Lane ``i``'s count is
the pattern unit's count of lane ``i``. The inversion makes a missed capture
fail even where the pattern repeats a value, as PRBS23 does with a small seed
(its first trials are all zero).

When any lane ends with no pass, the step fails with the no pass code, and
otherwise, when any lane ends with the bound flag, with the bound code.
Otherwise ``deskew_i`` is the centre of lane ``i``.

Sweep
~~~~~

At the start of the sweep the unit clears the channel's row store. It then
visits the rows ``ROW_FIRST``, ``ROW_FIRST + 1`` and so on up to ``ROW_LAST``.
A write of ``CBT_CFG`` with ``ROW_FIRST`` above ``ROW_LAST`` is refused, so the
range always holds at least one row. For each row it loads the row's code
as a VREF(CA) load and then searches lane 0 alone in column space. A column
``c`` stands for the common offset ``c - 64``. A probe at column ``c`` writes
CA bit ``i`` with

``code_i = deskew_i + c - 64``, held at 0 when it is below 0 and at 127 when
it is above 127.

Any probe of the row that holds a bit at a limit sets the row's clipped flag.
The probe sends ``N`` trials as in the deskew, and lane 0's count is the
pattern unit's composite count, the trials in which all six bits passed.

The first row is seeded at column 64. Every later row is seeded at the centre
of the last row that ended without no pass or the bound flag, or at column 64
when there is none. After the row's search, the unit writes the row store
entry at address ``v`` (the row number) with

============  ==================================================================
Bits          Value
============  ==================================================================
[6:0]         left edge of lane 0, as ``pgw_edge`` reports it
[13:7]        right edge of lane 0, as ``pgw_edge`` reports it
[14]          the row's clipped flag, or'ed with lane 0's clipped low and
              clipped high flags
[15]          empty: lane 0 ended with no pass or with the bound flag
============  ==================================================================

A row that ends with no pass or the bound flag does not fail the step. When
every row of the sweep is empty, the step fails with the no pass code and no
eye job is asked for.

Eye job
~~~~~~~

After the last row the unit pulses ``chan_eye_req`` with ``chan_eye_trials``
= ``N`` and waits, with CKE still low, for ``eye_done``. The step's watchdog
keeps running through the wait, including the time the job spends queued
behind other channels' jobs. An abort or a watchdog expiry during the wait
pulses ``chan_eye_cancel`` once before the cleanup, and so does a kill. When
``eye_res_no_eye`` is set, the step fails with the no eye code. Otherwise the
chosen row is ``R = eye_res_row`` and the chosen column ``C = eye_res_col``.

Chosen VREF(CA), re-centering and final codes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit loads the code of row ``R`` as a VREF(CA) load. It then searches
lanes 0 to 5 as in the deskew, with lane ``i`` seeded at ``deskew_i + C - 64``
held at 0 or 127. The failure rules of the deskew apply. Otherwise it writes
the centre of lane ``i`` as the delay of CA bit ``i``, writes the code of row
``R`` into the rank's VREF(CA) slot and applies both. The strobe of the load
of row ``R`` has already committed the code to the rank's mirror of the
step's FSP copy.

CS re-centering
~~~~~~~~~~~~~~~

With VREF(CA) at row ``R`` and every CA bit at its final code, the unit
searches lane 0 on the CS delay again, seeded at the centre of the CS
centering. It runs exactly as the CS centering does, with its own priming
pulse (at the CS centre and the final CA codes) and the same pattern and
scoring rules. Its failure rules are those of the CS centering. Otherwise
the unit writes and applies the lane's centre as the CS delay. This centre
is the CS code of the result, and its edges are the CS edges of the record.

Exit
~~~~

``CKE_HI``, drive the CBT mode lane low, and after ``T_XCBT`` write ``F_CBT``
= 0. After ``T_CAEXT`` write ``F_VREF_CA`` with the code of row ``R``, which
commits it again. Release every driven DQ lane, and report the step done.

Every write of ``F_CBT`` uses the base entry of the set point that the clock
runs at when the step starts, with the ``F_FSP_WR`` field set to the step's set
point. When ``F_FSP_WR`` and ``F_CBT`` name the same mode register, both fields
go out in the one MRW. Otherwise the unit writes ``F_FSP_WR`` as a field write
of its own in front of the entry write. ``F_VREF_CA`` then lands in the copy
of the step's set point. With the default table the writes of a step at set
point 0 carry ``MR13`` = ``0x09`` and ``0x08``, and those of set point 1
carry ``0xC9`` and ``0xC8`` at its own clock and ``0x49`` and ``0x48`` at the
borrowed clock.

Borrowed clock
~~~~~~~~~~~~~~

The step runs at a borrowed clock when its set point differs from ``clk_sp``
at the step start. This is the first training of a set point above 0 in a cold
start. The devices cannot decode commands at that set point's clock before its
CA codes are trained, so the unit enters and exits CBT at the clock of the step
start (set point 0, the home set point) and trains at the clock of the step's
set point (the target). Both ranks have CKE low across each switch. The unit
holds ``cbt_borrowed`` high from the step start to ``cbt_done``, and its
points are these.

1. Entry at the home clock: the snapshot, ``F_CBT`` = 1, the mode lane and
   ``CKE_LO`` for the rank as above, then ``CKE_LO`` for the other rank.
2. First barrier. ``cbt_sw_ask`` is high with ``cbt_sw_sp`` naming the target
   until ``clk_sp`` equals the target.
3. At the target's clock, the defaults request to ``pgw_dly``, the
   ``T_CAENT`` wait, the entry VREF(CA) load and phases 2 to 8. Every command
   waits ``T_SW_CKEH`` after the switch, as the command engine describes.
4. With CKE still low, the codes of the step start are restored from the
   snapshot and the saved VREF(CA) code is loaded, as in the cleanup below.
   The trained codes would miss the home clock's CA eye.
5. Second barrier. ``cbt_sw_ask`` is high with ``cbt_sw_sp`` naming the home
   set point until ``clk_sp`` equals it.
6. Exit at the home clock: ``CKE_HI`` for the rank, ``CKE_HI`` for the other
   rank, and the rest of the exit as above. The ``F_VREF_CA`` write carries
   the code of row ``R`` into the target's copy.

The codes of the step start were trained for the home clock and may miss the
target's CA eye, so the training at the target's clock starts from the codes
that an untrained set point has. The defaults request sets every code of the
channel to its default (see ``pgw_dly``), so the rank's CA and CS delays hold
``DEFAULT_CODE``. The entry VREF(CA) at the target's clock is
``VREF_CA_MAP.BOOT``, the value that the initial MRW list leaves in the
target's copy, and its load uses ``T_VREFCA_LONG``. The priming pulse, CS
centering and the deskew therefore run from ``DEFAULT_CODE`` and ``BOOT``,
exactly as in the first CBT step after a cold start at the home clock. The
saved code, the snapshot and the ``F_VREF_CA`` writes keep their meaning
above.

After a successful borrowed step the rank's codes in ``pgw_dly`` are those of
the step start. The unit presents the trained codes on ``cbt_final_codes``
from ``cbt_done`` until its next sweep starts, with CA bit ``i`` in
``[7i+6:7i]``, CS in ``[48:42]`` and the VREF(CA) code of row ``R`` in
``[55:49]``. The sequencer writes them back during the operating switch.

``cbt_sw_wait`` is high while the unit waits at either barrier, including the
clock in which the barrier passes.

Each rank sees one entry and one exit per step, whatever happens between
them. While fewer than ``RETRY_CFG`` retries have been used, a failed attempt
(no pass, bound, no eye) is cleaned up at the target's clock with CKE low, as
the cleanup below describes up to its VREF(CA) load, but with the defaults
request in place of the restore and ``BOOT`` in place of the saved code. The
unit then pulses ``cbt_retry`` and starts the next attempt at phase 2 without
leaving CBT, so every attempt at the target's clock starts from
``DEFAULT_CODE`` and ``BOOT``. Only the last cleanup of the step (after
success, after the last failed attempt, an abort or a watchdog expiry)
restores the snapshot and loads the saved code. A borrowed step's result is
therefore final, and the sequencer does not retry it. An abort or a watchdog
expiry ends the attempts. The unit asks for the home set point only once the
codes and VREF(CA) are back, so the cleanup order at a borrowed clock is
restore codes and VREF(CA), switch back, exit.

In a single-rank build the other rank's ``CKE`` commands are left out.

Failures and cleanup
~~~~~~~~~~~~~~~~~~~~

A failure (no pass, bound, no eye), an abort or a watchdog expiry ends the
running phase and runs the cleanup, and the step reports the failure's code,
the watchdog code or the aborted code. The sequencer then retries the step up
to ``RETRY_CFG`` times, and every attempt starts again from the entry. At a
borrowed clock the unit retries inside the step instead, as described above.

The cleanup first waits for every response in flight and cancels the eye job
if one is queued or running. If CKE of the rank is low, every code is
restored from the snapshot, a ``T_DHTRAIN`` wait and a ``T_CAENT`` wait
follow, and the saved VREF(CA) code is loaded as a VREF(CA) load with
``T_VREFCA_LONG``. At a borrowed clock the second barrier follows. It passes
at once when the clock never left the home set point. Then, if CBT was
entered, the exit above follows with the saved VREF(CA) code in place of the
chosen one. Last, every code is restored from the snapshot and the DQ lanes
are released. The exit commands are decodable because the CA bus is back at
its codes and VREF(CA) from before the step.

A kill from the sequencer ends the step without a cleanup and without
``cbt_done``. The unit cancels the search, the pattern run and any eye job and
starts nothing new. It withdraws a presented ``WAIT`` that has not been
accepted, holds any other command or ``pgw_dly`` request that it has already
presented until it is taken, and keeps its DQ lanes driven until every
response in flight has returned.

Leaving CBT for refresh
~~~~~~~~~~~~~~~~~~~~~~~

A device in CBT mode cannot take REFab, so in a warm start the unit leaves
CBT for refresh (see the refresh section) and comes back to the point where
it stopped. ``cbt_ref_hold`` is low only while CBT has been left, and high
at every other time while the unit owns the engines. The unit leaves CBT in
three places.

* Before it takes a probe request of any search of the step from
  ``pgw_edge``, when ``ref_urgent`` is high.
* Before it serves a VREF(CA) load that the sweep asks for (the next row or
  the chosen row), when ``ref_urgent`` is high.
* While its eye job waits, as soon as ``ref_due`` is high.

After a way back the unit takes one probe request before it can leave again,
also while ``ref_urgent`` is high, so every way back moves the search on by at
least one probe. A way back can take longer than a tREFI at four times the
nominal rate, so without this rule the unit could leave again before every
probe and never end.

A cold start never leaves CBT, because ``ref_due`` and ``ref_urgent`` stay
low in it, and a step at a borrowed clock never leaves CBT, because it runs
only in a cold start. The step's watchdog keeps running while CBT is left and
while the way back pulls refresh in. It is held only while the first entry of
the step waits for its pull-in, as the refresh section describes.

The leave follows the cleanup order, so that the exit commands decode.

1. Wait for every command and ``pgw_dly`` request in flight.
2. Restore every code from the snapshot, wait ``T_DHTRAIN`` and ``T_CAENT``,
   and load the saved VREF(CA) code with ``T_VREFCA_LONG``, with CKE still
   low. The restore also returns the VREF(CA) mirror of the step's copy to
   its snapshot, which is the saved code that the devices get back in step 3.
3. ``CKE_HI``, drive the CBT mode lane low, and after ``T_XCBT`` write
   ``F_CBT`` = 0. After ``T_CAEXT`` write ``F_VREF_CA`` with the saved code.
   Release every driven DQ lane and lower ``cbt_ref_hold``.

The unit then waits until ``ref_due`` is low and it has a probe request or a
VREF(CA) load to serve. A leave from the eye job's wait therefore lasts until
the job has ended and the sweep asks for the chosen row. When the sweep ends
while CBT is left (the job found no eye), the step fails with the no eye
code and the cleanup restores the codes from the snapshot, with no further
command to the device.

The way back raises ``cbt_ref_hold`` and works like this.

1. Enter CBT as at the step start. ``F_CBT`` = 1 is written, the mode lane
   goes high, and after ``T_CACKEL`` ``CKE_LO`` goes out, followed by the
   ``T_CAENT`` wait. The CA bus is at the codes of the step start and
   VREF(CA) at the saved code, so the entry write decodes.
2. Load the row's VREF(CA) with ``T_VREFCA_LONG``. The code is the one that
   the sweep asked for when the leave came before a VREF(CA) load, and
   otherwise the last code strobed before the leave (the entry VREF(CA) in
   the CS centering and the deskew, the row being searched in the sweep, and
   row ``R`` in the re-centerings). A load of row ``R`` commits it to the
   mirror again.
3. Write the CS code and every CA code that the step has written since its
   start, each with the value written last. Once the final codes have been
   written, write the code of row ``R`` into the rank's VREF(CA) mirror slot
   again, because the restore of the leave set the mirror back to its
   snapshot. Then apply them. The codes that the step has not written are
   still at their step-start values. Every CS and CA code of the rank and its
   VREF(CA) mirror are therefore back at the values they had before the
   leave, also for a lane whose search has already ended. The device holds
   row ``R`` again from the load of step 2, and the exit writes it into the
   device's copy.
4. Send one unscored CBT pulse at these codes with the pattern of a priming
   pulse, ``~CS_PATTERN`` unless the lanes hold it (see CS centering). It sets
   the feedback lanes again after the new entry, its feedback becomes the CS
   reference and its pattern the captured pattern.
5. Serve the probe request or end the VREF(CA) load, and go on.

Every search keeps its state across a leave: the edge search of each lane,
the deskewed codes, the row, the seed column and the CS centre. The leave
comes before the unit takes the next probe request, so no pulse of that
probe has gone out. The probe runs whole after the way back, from its first
pulse or trial, with its own code writes, and the counts of the probes
before the leave stand.

Results
~~~~~~~

On success the unit hands the sequencer the record of the rank, which the
sequencer writes into slots 54 to 62 of the result set (see the interface
specification). ``CH_EDGE`` shows lane 0 of the last edge search that ended:
CS for the CS centering and the CS re-centering, CA bit 0 for the deskew and
the re-centering, and the composite lane in columns for the sweep.

Clock budget
~~~~~~~~~~~~

With the default test table at set point 1 (``T_CACD`` = 11, ``T_ADR`` = 11,
``T_VREFCA_SHORT`` = 43) and the default configuration (``N`` = 8, ``S`` = 8,
``k`` = 3, 64 rows, ``STEP`` = 1), one probe takes about 105 clocks and a row
about 2,500 (the VREF(CA) load and about 23 probes). The rank's step then takes
about

=====================================  ============
Part                                   DFI clocks
=====================================  ============
entry and exit                         about 700
CS centering and deskew                about 5,500
sweep of 64 rows                       about 160,000
eye job alone                          about 20,000
re-centering and final codes           about 2,500
CS re-centering                        about 2,500
three other channels' jobs ahead       about 60,000
total with three jobs ahead            about 251,000
=====================================  ============

The limit is 400,000 DFI clocks per rank and set point with every channel's
eye jobs queued together.

At a borrowed clock the step also waits at its two barriers. Each switch adds
up to ``T_SW_MAX`` plus ``T_SW_CKEH`` (about 2,140 clocks with the default
test table), and each barrier adds the time until the slowest channel of the
change reaches it. The sequencer stops the step's watchdog during those waits.

Eye engine (pgw_eye)
--------------------

``pgw_top`` holds one ``pgw_eye``, shared by every channel. It keeps one row
store per channel and one map of 64 rows by 128 columns of 4-bit pass counts.
A channel writes the edges of each VREF row into its row store and asks for a
job. The job fills the map from the row store, smooths it with a separable 5x5
filter and picks the eye centre. The engine serves one job at a time.

Ports
~~~~~

Per-channel signals are flat vectors, and channel ``c`` occupies ``[c*W +: W]``.
The four result fields are shared by every channel and are valid in any clock
in which a bit of ``eye_done`` is high. They hold their values until the next
done pulse and read zero after reset.

========================  =====  =====  ===================================================
Port                      Dir    Width  Description
========================  =====  =====  ===================================================
``clk``                   in     1      DFI clock
``rst_n``                 in     1      asynchronous reset, active low
``chan_eye_row_we``       in     C      write one row-store entry
``chan_eye_row_addr``     in     C*6    row of the write
``chan_eye_row_data``     in     C*16   entry of the write
``chan_eye_row_clear``    in     C      mark all 64 rows of the channel empty
``chan_eye_req``          in     C      one-clock pulse that asks for a job
``chan_eye_trials``       in     C*4    fill value ``N``, sampled with the request
``chan_eye_cancel``       in     C      one-clock pulse that drops the channel's job
``eye_row_lock``          out    C      the channel's job is queued or running
``eye_done``              out    C      one-clock pulse at the end of a job
``eye_res_row``           out    6      chosen row
``eye_res_col``           out    7      chosen column
``eye_res_max``           out    4      largest value of the filtered map
``eye_res_no_eye``        out    1      the job found no eye
``csr_eye_row_coef``      in     40     row-pass taps, tap ``k`` at ``[8k +: 8]``
``csr_eye_col_coef``      in     40     column-pass taps, tap ``k`` at ``[8k +: 8]``
``csr_eye_value_margin``  in     4      ``VALUE_MARGIN``
``csr_eye_run_margin``    in     7      ``RUN_MARGIN``
``csr_eye_min``           in     4      ``MIN``
``csr_eye_map_req``       in     1      map debug read, held with its address up to
                                         the clock of ``eye_map_ack``
``csr_eye_map_addr``      in     10     map window index ``i``
``eye_map_ack``           out    1      one-clock pulse, ``eye_map_rdata`` valid
``eye_map_rdata``         out    32     bits ``[32*i[1:0] +: 32]`` of RAM word ``i[9:2]``
``csr_eye_rs_addr``       in     8      row-store debug address ``{channel[1:0], row}``
``eye_rs_rdata``          out    16     that entry, one clock after the address
========================  =====  =====  ===================================================

Row stores
~~~~~~~~~~

Each channel has 64 entries of 16 bits in flops. An entry describes one VREF
row. A column ``x`` stands for the common offset ``x - 64``.

=======  ============  ================================================
Bits     Field         Meaning
=======  ============  ================================================
[6:0]    ``LEFT``      first passing column
[13:7]   ``RIGHT``     last passing column
[14]     ``CLIPPED``   a bit was held at a code limit (stored, not used)
[15]     ``EMPTY``     the row has no passing column
=======  ============  ================================================

Reset sets every entry of every channel to 0x8000. A clear sets every entry of
the channel to 0x8000 in one clock. A write stores the 16 bits as given. When a
clear and a write of the same channel come in one clock, the clear applies
first and the written row keeps the new entry. While ``eye_row_lock[c]`` is
high, the engine ignores every write, clear and request of channel ``c``.

Jobs, queue and lock
~~~~~~~~~~~~~~~~~~~~

A request of channel ``c`` is accepted when ``eye_row_lock[c]`` and
``chan_eye_cancel[c]`` are low in its clock. The engine then samples
``chan_eye_trials[c]`` as the job's ``N`` and raises ``eye_row_lock[c]`` in
the next clock. Each channel has at most one job, queued or running.

When the engine is idle and jobs are queued, it picks the job of the first
queued channel after the channel it served last, in the order 0, 1, and so on,
wrapping after ``C - 1``. The picked channel becomes the channel served last,
even when its job is cancelled later. After reset the channel served last
counts as ``C - 1``, so channel 0 comes first. The fill of the picked job
begins in the clock after the pick.

The engine picks in these clocks, among the jobs accepted before the clock of
the pick and not cancelled in it.

* After reset, the engine clears the map RAM to zero in the first 256 clocks
  and picks in clock 256 at the earliest, counting from the first clock after
  reset.
* On an idle engine, a request accepted in clock ``t`` is picked in clock
  ``t + 1``.
* A job that ends with a done pulse in clock ``F`` lets the engine pick in
  clock ``F``. A request accepted in clock ``F`` waits for the next pick.
* A running job cancelled in clock ``F`` lets the engine pick in clock
  ``F + 1``.

At the end of a job, ``eye_done[c]`` is high for one clock with the result
fields, and ``eye_row_lock[c]`` is low in that same clock. A row write or a
request in that clock is therefore accepted.

A cancel of channel ``c`` while ``eye_row_lock[c]`` is high drops the queued
or running job of the channel. No done pulse follows, the lock is low from the
next clock, and the engine goes on with the next queued job. A cancel while the
lock is low is ignored, and so is a request in the same clock as a cancel.

Map layout
~~~~~~~~~~

The map sits in one single-port RAM of 256 words by 128 bits behind
``pgw_ram_sp``. The cell of row ``r`` (0 to 63) and column ``x`` (0 to 127) is
bits ``[4*(x mod 32) +: 4]`` of word ``r*4 + x/32``. So word ``w`` holds row
``w/4`` and the quarter ``w mod 4`` of its columns. After a job the map holds
the job's ``M2`` until the next job's fill begins. After a cancel it holds
whatever the job had written up to the cancel, which mixes the job's phases.

Job phases
~~~~~~~~~~

A job runs four phases in order. Let ``M0`` be the filled map, ``M1`` the map
after the row pass and ``M2`` the map after the column pass. A cell outside
the map (a column outside 0 to 127 or a row outside 0 to 63) counts as zero in
both passes.

1. Fill. For every row ``r`` with entry ``E`` in the channel's row store,
   ``M0(r, x) = N`` when ``E.EMPTY`` is 0 and ``E.LEFT <= x <= E.RIGHT``, and 0
   otherwise. A row with ``LEFT`` above ``RIGHT`` fills as zero. The fill
   writes one word per clock, words 0 to 255 in order.
2. Row pass. The engine loads the row taps ``R[0]`` to ``R[4]`` and computes
   ``M1(r, x) = F(sum over k of R[k] * M0(r, x + k - 2))`` for every cell.
3. Column pass. The engine loads the column taps ``K[0]`` to ``K[4]`` and
   computes ``M2(r, x) = F(sum over k of K[k] * M1(r + k - 2, x))`` for every
   cell. Every input of the column pass is a row-pass result, never a cell that
   the column pass has already overwritten. The engine also finds the maximum
   ``MAX`` of ``M2``.
4. Argmax. The engine picks the row and column from ``M2`` as described below.

Tap ``k`` applies to the neighbour at offset ``k - 2``. Tap 0 weighs column
``x - 2`` in the row pass and row ``r - 2`` in the column pass.

Filter arithmetic
~~~~~~~~~~~~~~~~~

A tap is a signed 8-bit two's-complement number with 6 fractional bits, so the
register value ``t`` weighs ``t / 64``. The default taps 4, 16, 24, 16 and 4
sum to 64, a gain of one. The engine forms each product of a tap and a cell
(0 to 15) exactly and adds the five products exactly, which gives a signed sum
``S`` between -9600 and 9525. ``F(S)`` then

1. adds 32 and shifts right arithmetically by 6, which is
   ``floor((S + 32) / 64)``,
2. clamps the result to 0 when it is negative and to 15 when it is above 15.

For example ``S`` = -33 gives 0, ``S`` = 95 gives 1, ``S`` = 96 gives 2, and
``S`` = 1000 gives 15.

Each pass reads its taps from ``pgw_csr`` when the pass starts, and the
argmax reads ``VALUE_MARGIN``, ``RUN_MARGIN`` and ``MIN`` when it starts.

Argmax
~~~~~~

All values below come from ``M2``.

1. The candidate threshold is ``H = MAX - VALUE_MARGIN`` when ``MAX`` is
   larger than ``VALUE_MARGIN``, and 1 otherwise. A cell is a candidate when
   its value is at least ``H``. A cell of value 0 is never a candidate.
2. For each row ``r``, a run is a set of consecutive candidate columns that
   cannot be extended on either side. The row's longest run has length
   ``L(r)`` (0 to 128) and starts at ``s(r)``. When several runs share the
   greatest length, the one with the lowest start counts. Its middle is
   ``m(r) = (s(r) + s(r) + L(r) - 1) >> 1``. A row without a candidate has
   ``L(r) = 0``.
3. The best run length is ``B``, the largest ``L(r)`` of all rows.
4. The tie threshold is ``G = B - RUN_MARGIN`` when ``B`` is larger than
   ``RUN_MARGIN``, and 1 otherwise. Row ``r`` is in the tie set when
   ``L(r) >= G`` and ``L(r)`` is not zero.
5. With ``first`` and ``last`` the lowest and highest rows of the tie set, the
   chosen row is ``Rc = (first + last) >> 1``. ``Rc`` need not be in the tie
   set.
6. The chosen column is ``m(Rc)``.

The job finds no eye when ``MAX`` is 0, when ``MAX`` is below ``MIN``, or
when ``L(Rc)`` is 0. With no eye, ``eye_res_no_eye`` is 1,
``eye_res_row`` and ``eye_res_col`` are 0, and ``eye_res_max`` is ``MAX``.
With an eye, ``eye_res_no_eye`` is 0, ``eye_res_row`` is ``Rc``,
``eye_res_col`` is ``m(Rc)`` and ``eye_res_max`` is ``MAX``.

The engine sees only the rows that the channel wrote. When the eye reaches past
the first or last written row, the tie set is cut there and ``Rc`` moves
inward by about half of the cut. Sweep enough rows on both sides of the
expected centre to keep the tie set whole.

Schedule and length
~~~~~~~~~~~~~~~~~~~

One pipelined multiply-accumulate datapath serves both passes and produces one
cell per clock. The row pass streams the map in word order. The column pass
works in four strips of 32 columns, one per quarter, and keeps a window of
five words (rows ``r - 2`` to ``r + 2`` of the quarter) in flops, so it reads
each word once. The argmax examines four cells per clock.

==============  ==========================================
Phase           Clocks (about)
==============  ==========================================
fill            256
row pass        8,200
column pass     8,250
argmax          2,120
==============  ==========================================

On an idle engine, the done pulse comes exactly 18,826 clocks after the clock
of the request. Each debug read of the map that takes the RAM during the fill
adds one clock. Debug reads in the other phases take RAM clocks that the engine
does not use and add nothing.

Debug reads
~~~~~~~~~~~

``pgw_csr`` reads the map and the row stores for the debug windows.

A map read is served in the first clock in which the engine does not use the
RAM. A request that is still high in the clock after ``eye_map_ack`` is a new
read. The fill gives way to a waiting read, and the two passes and the argmax
leave a free clock within a few clocks. During the clear after reset, the read
waits until the clear has ended. ``eye_map_ack`` comes two clocks after the
clock in which the read takes the RAM, with the word as it is in the RAM at
that time. A read while a job runs therefore sees a mix of the phases.

A row-store read returns in ``eye_rs_rdata`` the entry that the address named
in the previous clock, including a write of the clock before that. The row
stores can be read at any time, locked or not.

Configuration and status (pgw_csr)
----------------------------------

The unit is split into the APB decode (``pgw_csr_dec``), the table and
watchdog flops (``pgw_csr_table``), the interrupt and channel status words
(``pgw_csr_stat``), the update window and tracking registers
(``pgw_csr_trk``) and the results store (``pgw_csr_res``). ``pgw_csr`` itself
holds the access stages, the configuration registers and the read mux.

The table sits in flops and is broadcast to every channel. The results store is
a 1024 by 16-bit logical memory held in one 256 by 64-bit single-port RAM.
Word ``a`` is bits ``[16*a[1:0] +: 16]`` of RAM word ``a[9:2]``. A write reads
the RAM word, merges the slot and writes the word back. The store's port serves
one request at a time, round-robin over APB and the channels.

For the eye map window, ``pgw_csr`` raises ``csr_eye_map_req`` with the window
index and holds it until ``eye_map_ack``, then completes the transfer in the
next clock. For the row-store window it presents the index in the first access
cycle, takes ``eye_rs_rdata`` in the second and completes in the third.
``CH_EYE[c]`` takes the result fields in every clock in which ``eye_done[c]``
is high.

Write leveling and read gate training (pgw_wlvl)
------------------------------------------------

``pgw_wlvl`` runs training step 2 (write leveling) and step 3 (read gate
training) for one rank at one set point per step. The sequencer runs each step
for rank 0 and then for rank 1, after command bus training, so every command
that the unit sends goes out over a trained CA bus. Both steps search the two
bytes of the rank together, byte ``y`` on ``pgw_edge`` lane ``y``, and both use
the rising-edge search below.

The unit samples ``TRIAL_CFG`` and the table at the step start. Below, ``N``,
``S``, ``k`` and ``B`` are the fields of ``TRIAL_CFG``, ``M = floor((N+1)/2)``
is half of ``N`` samples rounded up, ``P`` is
``T_TAPS_PER_CK`` of the step's set point, ``H = floor(P/2)`` and
``Q = floor(P/4)``. ``D_WLMRD``, ``D_WLO`` and ``OFFSET`` are bits [7:0],
[7:0] and [6:0] of table entries 0xA6, 0xA7 and 0xAF. Field writes use the
base entries of the step's set point.

Ports
~~~~~

=========================  =====  ===========  ==================================================
Port                       Dir    Width        Description
=========================  =====  ===========  ==================================================
``csr_table``              in     table        timing and mode-register table
``csr_trials``             in     4            ``TRIAL_CFG.TRIALS`` (``N``)
``csr_coarse``             in     4            ``TRIAL_CFG.COARSE`` (``S``)
``csr_hyst``               in     3            ``TRIAL_CFG.HYST`` (``k``)
``csr_bound``              in     8            ``TRIAL_CFG.BOUND`` (``B``)
``seq_step_start``         in     1            step start pulse, as for ``pgw_cbt``
``seq_step_id``            in     4            2 write leveling, 3 read gate training
``seq_step_rank``          in     1            rank of the step
``seq_step_sp``            in     1            set point of the step
``seq_step_abort``         in     1            run the cleanup and end
``seq_step_kill``          in     1            end without cleanup and without ``wlvl_done``
``wlvl_done``              out    1            step end pulse
``wlvl_ok``                out    1            step passed, valid with ``wlvl_done``
``wlvl_err``               out    4            error code, valid with ``wlvl_done``
``wlvl_busy``              out    1            a step is running or draining
``wlvl_cmd_valid``         out    1            command port, as for ``pgw_cbt``
``cmd_ready``              in     1            command taken
``wlvl_cmd_op``            out    4            ``MRW`` or ``MPC_RD``
``wlvl_cmd_rank``          out    1            rank of the step
``wlvl_cmd_addr``          out    6            mode-register address
``wlvl_cmd_data``          out    8            data or MPC operand
``wlvl_cmd_ca``            out    6            CA pattern, always zero
``wlvl_cmd_wait_idx``      out    5            wait index, always 31
``rsp_valid``              in     1            command response
``wlvl_dly_req_valid``     out    1            ``pgw_dly`` request
``dly_req_ready``          in     1            request taken
``wlvl_dly_req_op``        out    3            operation
``wlvl_dly_req_rank``      out    1            rank of the step
``wlvl_dly_req_group``     out    4            code group
``wlvl_dly_req_mask``      out    18           lane mask, bytes in lanes 0 and 1
``wlvl_dly_req_codes``     out    18*7         codes
``dly_rsp_valid``          in     1            request answered
``wlvl_edge_start``        out    1            ``pgw_edge`` start
``wlvl_edge_abort``        out    1            ``pgw_edge`` abort
``wlvl_edge_lane_en``      out    18           lanes of the searched bytes, in 0 and 1
``wlvl_edge_seed``         out    18*7         seeds of lanes 0 and 1
``wlvl_edge_coarse``       out    4            ``S``
``wlvl_edge_hyst``         out    3            ``k``
``wlvl_edge_thresh``       out    4            ``M``
``wlvl_edge_bound``        out    8            ``B``
``edge_busy``              in     1            search running
``prb_req_valid``          in     1            probe request of ``pgw_edge``
``wlvl_prb_req_ready``     out    1            probe taken
``prb_req_mask``           in     18           lanes of the probe
``prb_req_codes``          in     18*7         codes of the probe
``wlvl_prb_rsp_valid``     out    1            probe answered
``wlvl_prb_rsp_count``     out    18*4         count per lane
``edge_done``              in     1            search ended
``edge_left``              in     18*7         left edge per lane
``edge_right``             in     18*7         right edge per lane
``edge_status``            in     18*4         status flags per lane
``wlvl_dqs``               out    2            ``phy_train_dqs`` while the unit owns the engines
``phy_dq_sample``          in     16           write-leveling feedback
``phy_gate_dqs``           in     2            gate sampler levels
``phy_trk_valid``          in     1            the sampler levels are valid
``ref_due``                in     1            a rank owes a refresh
``ref_urgent``             in     1            a rank nears the postponement limit
``wlvl_ref_hold``          out    1            write-leveling mode is on, no REFab
=========================  =====  ===========  ==================================================

``pgw_chan`` routes the command, ``pgw_dly`` and ``pgw_edge`` ports to
``pgw_wlvl`` while the sequencer names ``PGW_OWNER_WLVL`` (2) as the owner,
and drives ``phy_train_dqs`` from ``wlvl_dqs`` then. The unit follows the
``pgw_cbt`` handshake. It starts on ``seq_step_start`` with step 2 or 3, is
busy from the next clock and ends with one ``wlvl_done`` pulse.

The unit is built from three modules. ``pgw_wlvl`` holds the step sequence,
the sampled configuration and the ports. ``pgw_wlvl_probe`` runs one probe at
a time, with its code writes, trials and sample counts. ``pgw_wlvl_codes``
keeps the coarse scan, judges each search and forms the final codes of both
steps. The division does not show at the ports, and everything below
describes the unit as a whole.

Rising-edge search
~~~~~~~~~~~~~~~~~~

Both steps look for the lowest code at which a sampled level turns from low
to high. A probe's count for lane ``y`` is the number of its ``N`` samples of
byte ``y`` that read high, so the region that ``pgw_edge`` finds is a run of
high samples and its left edge is the rising edge. The search uses the lanes
of the bytes being searched (both at first), ``S``, ``k`` and ``B`` come from
``TRIAL_CFG`` and the threshold is ``M`` in place of ``TRIAL_CFG.THRESH``. A
probe therefore passes when at least half of its samples read high. The first
search seeds every lane at 0.

The threshold is placed at half rather than at a strict majority because the
search lands late under edge noise. Its linear phase ends at the first run of
``k`` passing probes, so a noisy fail just above the edge moves the result up,
and with an even ``N`` a strict majority moves the point at which a probe
passes above the edge as well. With half, the two effects partly cancel.

A lane ends in one of these ways.

* It ends with neither the no pass, the clipped low nor the bound flag. Its
  rising edge is ``e_y = left_y``. The clipped high flag is ignored.
* It ends with the bound flag. The step fails with the bound code.
* It ends with the clipped low flag, because its high run reaches code 0 and
  the rising edge lies below the range, or with the no pass flag, which is
  what a high run at code 0 narrower than ``k`` gives. Write leveling then
  searches such lanes once more, each seeded at ``right_y + 1 + U`` (held at
  127) after clipped low and at ``U`` after no pass, where
  ``U = (P - H) + floor(H/2)`` steps over the low run into the middle of the
  next high run. A lane that ends this second search with the clipped low or
  no pass flag fails the step with the no pass code. In read gate training
  the first search starts in the preamble, so either flag fails the step with
  the no pass code at once.

When lanes fail both ways in one search, the no pass code is reported.
The search finds the rising edge only when the runs it crosses are at least
``S`` and ``k`` wide. Keep ``S`` and ``k`` at or below ``H`` at both set
points.

Write leveling (step 2)
~~~~~~~~~~~~~~~~~~~~~~~

1. Snapshot the codes.
2. Write ``F_WRLEV`` = 1, then wait ``D_WLMRD`` clocks after its issue.
3. Search. A probe writes the code of lane ``y`` as the rank's write DQS code
   of byte ``y`` and applies it. It then sends ``N`` trials. A trial raises
   ``phy_train_dqs`` of the probed bytes for one clock ``t`` and takes bit
   ``L_y`` of ``phy_dq_sample`` in clock ``t + max(D_WLO, 1)`` as the sample
   of byte ``y``, where ``L_y`` is the feedback lane of entry 0x9F (byte 0)
   or 0xA0 (byte 1). The next trial starts in the clock after the sample.
4. Write ``e_y`` as the write DQS code of byte ``y`` and apply both codes.
5. Write ``F_WRLEV`` = 0 and report the step done.

The feedback is low while the delayed DQS rising edge meets CK low and high
while it meets CK high, so ``e_y`` is the lowest code at which DQS passes a
CK rising edge, not counting an edge closer to code 0 than the high run
needs. It lies in 1 to about ``P + k`` when ``P`` is at most 100.

Refresh in write leveling
~~~~~~~~~~~~~~~~~~~~~~~~~

In a warm start the devices need refresh during step 2 (see the refresh
section). ``wlvl_ref_hold`` is high from the clock in which the unit presents
a write of ``F_WRLEV`` = 1 until the write of ``F_WRLEV`` = 0 that follows it
has responded. Before the unit takes a probe request from ``pgw_edge`` while
the mode is on, it checks ``ref_urgent``. When it is high, the unit leaves
the mode and comes back.

1. Write ``F_WRLEV`` = 0. The hold falls when it has responded.
2. Wait until ``ref_due`` is low, while the arbiter sends the owed REFab.
3. Write ``F_WRLEV`` = 1, wait ``D_WLMRD`` clocks after its issue and take the
   probe.

The probe then runs as if nothing had happened, because the codes stay as
they were. Read gate training holds no mode and keeps the hold low.

Read gate training (step 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A gate position is the combined value ``c*P + f`` of a coarse field ``c`` and
a fine code ``f``. Each probe of the step sends ``N`` ``MPC_RD`` bursts to the
rank with the read DQ calibration operand (entry 0xAE) and wait index 31.
Every burst takes a place in the unit's read order, and each clock with
``phy_trk_valid`` high while a burst of the unit is in flight returns the
oldest one. Bit ``y`` of ``phy_gate_dqs`` in that clock is the sample of byte
``y``.

1. Snapshot the codes.
2. Coarse scan. For ``j`` = 0, 1, 2 and so on up to 63, probe the position
   with the coarse field ``j >> 2`` and the fine code ``(j mod 4) * Q`` on
   every byte that is still scanning. A probe writes the coarse fields and
   fine codes of those bytes and applies them. A byte stops scanning at the
   first ``j`` at which at least ``M`` of its samples read high, and
   ``j_y`` is that ``j``. The step fails with the no pass code when a byte
   stops at ``j`` = 0 (the gate is inside the burst at position 0) or is still
   scanning after ``j`` = 63.
3. Write the coarse field ``c_y = (j_y - 2) >> 2`` of each byte (0 when ``j_y``
   is 1) and apply it. The edge then lies more than about ``Q`` and at most
   about ``5Q`` taps above the coarse boundary ``c_y*P``, which keeps it
   inside the fine range with margin on both sides.
4. Search with the coarse fields held. A probe writes the code of lane ``y``
   as the gate fine code of byte ``y``, applies it and counts the high
   samples. The edge of byte ``y`` is ``E_y = c_y*P + e_y``.
5. Place the gate ``OFFSET`` taps before the edge and the tracking sampler at
   the edge, writing all three codes of both bytes and applying them.

The placement of byte ``y`` with ``G = E_y - OFFSET`` is

============================  ========================  ==========================
Case                          Gate coarse field         Gate fine code
============================  ========================  ==========================
``G < 0``                     0                         0
``0 <= G < 16*P``             ``floor(G / P)``          ``G mod P``
``G >= 16*P``                 15                        ``G - 15*P``
============================  ========================  ==========================

and the tracking sampler code is ``E_y - coarse*P``, held at 127. The gate
and the sampler therefore share the coarse field, and the gate sits exactly
``OFFSET`` taps before the sampler when ``G >= 0``. Keep ``OFFSET`` at or
below ``128 - P`` at both set points, so that the sampler code stays within
its range and tracking can carry the pair between coarse fields. Keep ``P``
at or below 96, so that the edge of step 4 stays below fine code 127.

The unit forms the fields from ``c_y`` and ``e_y - OFFSET`` with one addition
or subtraction of ``P`` per clock, so the placement takes at most 17 clocks.

Failures and cleanup
~~~~~~~~~~~~~~~~~~~~

A failed search, an abort or a watchdog expiry stops the search and runs the
cleanup, and the step reports the failure's code or the aborted code. The
sequencer then retries the step up to ``RETRY_CFG`` times, and every attempt
starts again from the snapshot.

The cleanup waits until every command response has returned, every burst of
the unit has returned its sample and ``pgw_edge`` and ``pgw_dly`` are idle.
If write-leveling mode is on (a write of ``F_WRLEV`` = 1 was taken by the
command engine and no write of ``F_WRLEV`` = 0 after it), it writes
``F_WRLEV`` = 0. Last, it restores every code from the snapshot and reports
the step done with ``wlvl_ok`` low.

A kill ends the step without a cleanup and without ``wlvl_done``. The unit
stops the search and starts nothing new. It holds any command or ``pgw_dly``
request that it has already presented until it is taken, and stays busy until
every response and burst in flight has returned.

Results
~~~~~~~

The unit writes only ``pgw_dly``. The sequencer writes the rank's write DQS,
gate fine, gate coarse and sampler codes into slots 7 to 14 with the rest of
the result set, and a restore loads them back. ``CH_EDGE`` is not changed by
these steps. The oscillator baseline (step 8) acquires the read DQS edge from
the sampler code that step 3 placed, so the gate keeps ``OFFSET`` as its
distance from the tracked edge.

Clock budget
~~~~~~~~~~~~

With the default configuration (``N`` = 8, ``S`` = 8, ``k`` = 3) a search
takes about 12 to 20 probes. A write leveling probe takes about
``8*(D_WLO + 1) + 6`` clocks, and a read gate probe about ``8*T_MRR +
T_RDLAT + 8`` clocks. A coarse scan probe is as long as a read gate probe,
and the scan takes ``j_y + 1`` probes of the slower byte.

DQ training (pgw_dqt)
---------------------

``pgw_dqt`` runs training steps 4 to 7 for one rank at one set point per
step. It deskews the 18 read DQ and DBI bits against each other with read DQ
calibration bursts (step 4), sweeps the host read VREF with the deskewed bits
moving together and centres every bit again at the chosen VREF (step 5),
deskews the 18 write DQ and DBI bits with write-FIFO and read-FIFO bursts
(step 6), and sweeps VREF(DQ) of the rank's devices with a re-centering after
it (step 7). The sequencer runs each step for rank 0 and then for rank 1,
after read gate training, so every burst is captured with a trained gate.

The unit decides what to probe. How one probe runs (the code writes, the VREF
change, the bursts and the pass counts) is the job of ``pgw_dqt_probe``, which
``pgw_chan`` instantiates beside it. The unit samples ``TRIAL_CFG``,
``RDQ_CFG``, ``RVREF_CFG``, ``WVREF_CFG``, ``HVREF_MAP``, ``VREF_DQ_MAP`` and
the table at the step start. Below, ``N``, ``T``, ``S``, ``k`` and ``B`` are
the fields of ``TRIAL_CFG``. Lane ``i`` of a group is DQ ``i`` for ``i`` below
16, DBI0 for 16 and DBI1 for 17, as in the results slots. A VREF row ``v``
maps to the code ``START + v*STEP`` of ``HVREF_MAP`` in the read steps and of
``VREF_DQ_MAP`` in the write steps, 7 bits wide and wrapping.

Ports
~~~~~

The probe port toward ``pgw_dqt_probe`` is listed in the next section.

=====================  ===  ======  ============================================================
Port                   Dir  Width   Description
=====================  ===  ======  ============================================================
``csr_table``          in   table   timing and mode-register table
``csr_trials``         in   4       ``TRIAL_CFG.TRIALS`` (``N``)
``csr_thresh``         in   4       ``TRIAL_CFG.THRESH`` (``T``)
``csr_coarse``         in   4       ``TRIAL_CFG.COARSE`` (``S``)
``csr_hyst``           in   3       ``TRIAL_CFG.HYST`` (``k``)
``csr_bound``          in   8       ``TRIAL_CFG.BOUND`` (``B``)
``csr_rdq_cfg``        in   32      ``RDQ_CFG``
``csr_rvref_cfg``      in   23      ``RVREF_CFG[22:0]``
``csr_wvref_cfg``      in   23      ``WVREF_CFG[22:0]``
``csr_hvref_map``      in   10      ``HVREF_MAP[9:0]``
``csr_vref_dq_map``    in   10      ``VREF_DQ_MAP[9:0]``
``seq_step_start``     in   1       step start pulse, as for ``pgw_wlvl``
``seq_step_id``        in   4       4, 5, 6 or 7
``seq_step_rank``      in   1       rank of the step
``seq_step_sp``        in   1       set point of the step
``seq_step_abort``     in   1       run the cleanup and end
``seq_step_kill``      in   1       end without cleanup and without ``dqt_done``
``dqt_done``           out  1       step end pulse
``dqt_ok``             out  1       step passed, valid with ``dqt_done``
``dqt_err``            out  4       error code, valid with ``dqt_done``
``dqt_busy``           out  1       a step is running or draining
``dqt_cmd_valid``      out  1       command port, as for ``pgw_wlvl``
``cmd_ready``          in   1       command taken
``dqt_cmd_op``         out  4       operation
``dqt_cmd_rank``       out  1       rank
``dqt_cmd_addr``       out  6       mode-register address
``dqt_cmd_data``       out  8       data or MPC operand
``dqt_cmd_ca``         out  6       CA pattern
``dqt_cmd_wait_idx``   out  5       wait index
``rsp_valid``          in   1       command response
``dqt_dly_req_valid``  out  1       ``pgw_dly`` request
``dly_req_ready``      in   1       request taken
``dqt_dly_req_op``     out  3       operation
``dqt_dly_req_rank``   out  1       rank
``dqt_dly_req_group``  out  4       code group
``dqt_dly_req_mask``   out  18      lane mask
``dqt_dly_req_codes``  out  18*7    codes
``dly_rsp_valid``      in   1       request answered
``dly_rdq_code``       in   R*18*7  active read DQ codes, rank ``r`` at ``[126r +: 126]``
``dly_wdq_code``       in   R*18*7  active write DQ codes, as above
``dly_vref_dq``        in   R*7     VREF(DQ) mirror of each rank
``dqt_edge_start``     out  1       ``pgw_edge`` start
``dqt_edge_abort``     out  1       ``pgw_edge`` abort
``dqt_edge_lane_en``   out  18      searched lanes
``dqt_edge_seed``      out  18*7    seeds
``dqt_edge_coarse``    out  4       ``S``
``dqt_edge_hyst``      out  3       ``k``
``dqt_edge_thresh``    out  4       ``T``
``dqt_edge_bound``     out  8       ``B``
``edge_busy``          in   1       search running
``prb_req_valid``      in   1       probe request of ``pgw_edge``
``dqt_prb_req_ready``  out  1       probe taken
``prb_req_mask``       in   18      lanes of the probe
``prb_req_codes``      in   18*7    codes of the probe
``dqt_prb_rsp_valid``  out  1       probe answered
``dqt_prb_rsp_count``  out  18*4    count per lane
``edge_done``          in   1       search ended
``edge_left``          in   18*7    left edge per lane
``edge_right``         in   18*7    right edge per lane
``edge_centre``        in   18*7    centre per lane
``edge_status``        in   18*4    status flags per lane
``dqt_eye_row_we``     out  1       row-store write
``dqt_eye_row_addr``   out  6       row of the write
``dqt_eye_row_data``   out  16      entry of the write
``dqt_eye_row_clear``  out  1       clear of the channel's row store
``dqt_eye_req``        out  1       eye job request
``dqt_eye_trials``     out  4       ``N``
``dqt_eye_cancel``     out  1       eye job cancel
``eye_row_lock``       in   1       the channel's job is queued or running
``eye_done``           in   1       job end pulse
``eye_res_row``        in   6       chosen row
``eye_res_col``        in   7       chosen column
``eye_res_no_eye``     in   1       the job found no eye
``ref_hold``           in   1       ask for no new probe and present no new command
``dqt_probe_gap``      out  1       no probe is asked for or running and no command is presented
=====================  ===  ======  ============================================================

``pgw_chan`` routes the command, ``pgw_dly`` and ``pgw_edge`` ports and the
eye engine port to ``pgw_dqt`` while the sequencer names ``PGW_OWNER_DQT`` (3)
as the owner. The unit starts on ``seq_step_start`` with step 4, 5, 6 or 7, is
busy from the next clock and ends with one ``dqt_done`` pulse.

Probe port
~~~~~~~~~~

The unit asks ``pgw_dqt_probe`` for one probe at a time on a valid/ready port
and gets one response per probe. It holds a request until ``dqp_ready`` is
high, and asks for the next probe only after the response and once
``dqp_busy`` is low.

=======================  ===  =====  ===================================================
Port                     Dir  Width  Description
=======================  ===  =====  ===================================================
``dqt_probe_valid``      out  1      a probe is asked for
``dqp_ready``            in   1      the probe is taken
``dqt_probe_kind``       out  2      0 read, 1 write, 2 host VREF, 3 VREF(DQ)
``dqt_probe_rank``       out  1      rank of the step
``dqt_probe_sp``         out  1      set point of the step
``dqt_probe_vcode``      out  7      VREF code of kinds 2 and 3
``dqt_probe_mask``       out  18     lanes of the probe (kinds 0 and 1)
``dqt_probe_codes``      out  18*7   code of lane ``i`` at ``[7i +: 7]`` (kinds 0 and 1)
``dqt_probe_stop``       out  1      one-clock pulse, end the probe at once
``dqt_probe_commit``     out  1      the VREF(DQ) code of kind 3 commits (not a step 7
                                     sweep row)
``dqp_busy``             in   1      the probe holds the command and ``pgw_dly`` ports
``dqp_rsp_valid``        in   1      one-clock pulse, the probe has ended
``dqp_rsp_count``        in   18*4   passing trials of lane ``i`` at ``[4i +: 4]``
``dqp_rsp_all``          in   4      trials in which every lane of the mask passed
``dqp_cmd_valid``        in   1      command of the probe, as ``dqt_cmd_valid``
``dqp_cmd_op``           in   4      operation
``dqp_cmd_rank``         in   1      rank
``dqp_cmd_addr``         in   6      mode-register address
``dqp_cmd_data``         in   8      data or MPC operand
``dqp_cmd_ca``           in   6      CA pattern
``dqp_cmd_wait_idx``     in   5      wait index
``dqt_probe_cmd_ready``  out  1      ``cmd_ready`` while ``dqp_busy`` is high
``dqt_probe_rsp_valid``  out  1      ``rsp_valid`` while ``dqp_busy`` is high
``dqp_dly_req_valid``    in   1      ``pgw_dly`` request of the probe
``dqp_dly_req_op``       in   3      operation
``dqp_dly_req_rank``     in   1      rank
``dqp_dly_req_group``    in   4      code group
``dqp_dly_req_mask``     in   18     lane mask
``dqp_dly_req_codes``    in   18*7   codes
``dqt_probe_dly_ready``  out  1      ``dly_req_ready`` while ``dqp_busy`` is high
``dqt_probe_dly_rsp``    out  1      ``dly_rsp_valid`` while ``dqp_busy`` is high
=======================  ===  =====  ===================================================

The kinds do this.

* Read (0). Write the codes of the masked lanes into the rank's read DQ group
  of ``pgw_dly`` and apply them, then send ``N`` MPC read DQ calibration
  bursts to the rank and count, for each masked lane, the bursts in which
  every beat of the lane matched the pattern. Lanes outside the mask count
  zero.
* Write (1). The same with the rank's write DQ group and trials of MPC
  write-FIFO and read-FIFO bursts.
* Host VREF (2). Write the code into the host VREF slot (slot 53 of rank 0)
  and apply it, then wait ``T_HVREF``. The counts are zero.
* VREF(DQ) (3). Write ``F_VREF_DQ`` with the code to the rank as a field write
  with the base of the step's set point, write the code into the rank's
  VREF(DQ) slot in ``pgw_dly`` and apply it, then wait ``T_VREFCA_LONG``
  after the MRW's issue clock. The counts are zero. The LPDDR4 settling time
  tVREF_LONG is the same for VREF(CA) and VREF(DQ), so the one entry serves
  both.

When the request came with ``dqt_probe_commit`` high, the probe raises
``dqp_commit_dq`` in the issue clock of the field write, with
``dqp_commit_rank`` and ``dqp_commit_code`` giving the rank and the code, and
``pgw_chan`` passes it to ``pgw_dly`` as a commit.

While ``dqp_busy`` is high, ``pgw_dqt`` passes the probe's commands and
``pgw_dly`` requests to its own ports unchanged and returns their ready and
response signals to the probe. The probe raises ``dqp_busy`` in the clock after
it takes a request and lowers it once every command and request of the probe
has been answered. ``dqp_rsp_valid`` comes in a clock in which ``dqp_busy`` is
still high. The unit presents no command or request of its own while
``dqp_busy`` is high or a request is waiting.

A stop ends the probe without a response. The probe starts nothing new,
withdraws a presented ``WAIT``, holds any other presented command or request
until it is taken, and lowers ``dqp_busy`` once every response in flight has
returned. A stop with no probe running is ignored.

The probe reads ``TRIAL_CFG``, ``PAT_CFG``, ``RDQ_CFG`` and the table
directly, which cannot change while a channel is busy. The ports between
``pgw_dqt_probe`` and the rest of the channel (``pgw_pat``, read data and write
data) are given with the probe's own description.

Refresh between probes
~~~~~~~~~~~~~~~~~~~~~~

While ``ref_hold`` is high the unit asks for no new probe, and it keeps every
other command back as well. ``dqt_probe_gap`` is high while no probe request is
waiting, ``dqp_busy`` is low and the unit presents no command, so a REFab can
then go out on the command port between two probes. The unit never waits for
``ref_hold`` to fall except before a probe or a command, so an eye job wait
goes on while refreshes go out.

Searches
~~~~~~~~

Every search runs on ``pgw_edge`` with ``N``, ``T``, ``S``, ``k`` and ``B``
from ``TRIAL_CFG``. ``pgw_edge`` passes each probe to the unit, which turns it
into one probe request of the step's kind (read in steps 4 and 5, write in
steps 6 and 7) in one of two modes.

* Bit mode. The request carries the mask and the codes of the ``pgw_edge``
  probe as they are. Lane ``i``'s count is ``dqp_rsp_count`` of lane ``i``.
* Column mode. ``pgw_edge`` searches lane 0 alone, and its code is a column
  ``c`` that stands for the common offset ``c - 64``. The request masks all 18
  lanes and carries for lane ``i``

  ``code_i = d_i + c - 64``, held at 0 when it is below 0 and at 127 when it
  is above 127,

  where ``d_i`` is the deskewed code of lane ``i``. Lane 0's count is
  ``dqp_rsp_all``, the trials in which all 18 bits passed, and any probe of
  the row that holds a bit at a limit sets the row's clipped flag.

A deskew or a re-centering searches lanes 0 to 17 in bit mode. When any lane
ends with no pass, the step fails with the no pass code, and otherwise, when
any lane ends with the bound flag, with the bound code.

Read DQ deskew (step 4)
~~~~~~~~~~~~~~~~~~~~~~~

1. Snapshot the codes.
2. Load the read DQ calibration registers of the rank: four field writes at
   the step's set point, ``F_RDQ_PAT0`` (MR32) with ``RDQ_CFG.PAT0``,
   ``F_RDQ_PAT1`` (MR40) with ``RDQ_CFG.PAT1``, ``F_RDQ_INV0`` (MR15) with
   ``RDQ_CFG.INV0`` and ``F_RDQ_INV1`` (MR20) with ``RDQ_CFG.INV1``, in that
   order.
3. Send the code of the middle row ``(ROW_FIRST + ROW_LAST) >> 1`` of
   ``RVREF_CFG`` as a host VREF probe. The deskew then runs near the middle of
   the eye rather than at ``START``, which is the lowest row of the sweep.
4. Search lanes 0 to 17 in bit mode with read probes, every lane seeded at
   ``RVREF_CFG.SEED``.
5. Write the centre of lane ``i`` as the rank's read DQ code of lane ``i``,
   apply the codes and report the step done. The host VREF code stays at the
   middle row's code.

Host read VREF sweep (step 5)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host VREF is one code per channel, so only the step for rank 0 sweeps.
The step for rank 1 centres the rank's bits at the VREF and offset that rank
0 chose.

1. Snapshot the codes. Take ``d_i`` as the rank's active read DQ code of lane
   ``i`` at the step start, which is the centre that step 4 left.
2. Load the read DQ calibration registers of the rank as in step 4.
3. For rank 0, sweep, ask for the eye job and load the chosen row as below,
   with the row code sent as a host VREF probe. Keep the chosen column ``C``.
   For rank 1, take ``C`` kept from the last successful step 5 of rank 0, or
   64 when there is none since reset.
4. Re-centre. Search lanes 0 to 17 in bit mode with read probes, lane ``i``
   seeded at ``d_i + C - 64`` held at 0 or 127.
5. Write the centres as the rank's read DQ codes, apply them and report the
   step done. The host VREF code stays at the chosen row's code.

Write DQ deskew (step 6)
~~~~~~~~~~~~~~~~~~~~~~~~

1. Snapshot the codes.
2. Send the code of the middle row ``(ROW_FIRST + ROW_LAST) >> 1`` of
   ``WVREF_CFG`` as a VREF(DQ) probe.
3. Search lanes 0 to 17 in bit mode with write probes, every lane seeded at
   ``WVREF_CFG.SEED``.
4. Write the centres as the rank's write DQ codes, apply them and report the
   step done. VREF(DQ) and its mirror stay at the middle row's code, which
   the probe's field write committed.

DRAM VREF(DQ) sweep (step 7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Snapshot the codes. Take ``d_i`` as the rank's active write DQ code of
   lane ``i`` at the step start.
2. Sweep, ask for the eye job and load the chosen row as below, with each row
   code sent as a VREF(DQ) probe.
3. Re-centre with write probes, lane ``i`` seeded at ``d_i + C - 64`` held at
   0 or 127.
4. Write the centres as the rank's write DQ codes and the chosen row's code
   into the rank's VREF(DQ) slot, apply both and report the step done. The
   field write of the chosen row committed it to the mirror.

Sweep and eye job
~~~~~~~~~~~~~~~~~

The unit clears the channel's row store and visits the rows ``ROW_FIRST``,
``ROW_FIRST + 1`` and so on up to ``ROW_LAST`` of ``RVREF_CFG`` (step 5) or
``WVREF_CFG`` (step 7). A write of either register with ``ROW_FIRST`` above
``ROW_LAST`` is refused. For each row it sends the row's code as a VREF probe
and then searches lane 0 alone in column mode. The first row is seeded at
column 64. Every later row is seeded at the centre of the last row that ended
without no pass or the bound flag, or at column 64 when there is none.

After the row's search the unit writes the row store entry at the row number
in the format of ``pgw_cbt``: the left edge in ``[6:0]``, the right edge in
``[13:7]``, in ``[14]`` the row's clipped flag or'ed with lane 0's clipped low
and clipped high flags, and in ``[15]`` the empty flag, set when lane 0 ended
with no pass or the bound flag. A row that ends empty does not fail the step.
When every row is empty, the step fails with the no pass code and no eye job
is asked for.

After the last row the unit pulses ``dqt_eye_req`` with ``N`` and waits for
``eye_done``. The step's watchdog keeps running through the wait, including
the time the job spends queued behind other channels' jobs. When
``eye_res_no_eye`` is set, the step fails with the no eye code. Otherwise the
chosen row is ``R = eye_res_row`` and the chosen column ``C =
eye_res_col``, and the unit sends the code of row ``R`` as a VREF probe of
the step's kind before it re-centres.

Failures and cleanup
~~~~~~~~~~~~~~~~~~~~

A failure (no pass, bound, no eye), an abort or a watchdog expiry ends the
running search and runs the cleanup, and the step reports the failure's code
or the aborted code. The sequencer then retries the step up to
``RETRY_CFG`` times, and every attempt starts again from the snapshot.

The cleanup stops the probe and the search, cancels the eye job if one is
queued or running, and waits until ``dqp_busy`` is low, ``pgw_edge`` is idle
and every command and ``pgw_dly`` response has returned. In steps 6 and 7,
when a VREF(DQ) probe was taken, it then sends a VREF(DQ) probe with the saved
code, which is the rank's VREF(DQ) mirror at the step start.
Last, it restores every code from the snapshot, which also returns the host
VREF code of steps 4 and 5, and reports the step done with ``dqt_ok`` low. The
read DQ calibration registers keep the values that the step wrote, because they
change nothing outside read DQ calibration.

A kill ends the step without a cleanup and without ``dqt_done``. The unit
stops the probe and the search, cancels the eye job and starts nothing new. It
holds any command or ``pgw_dly`` request that it has already presented until it
is taken, and stays busy until ``dqp_busy`` is low and every response in
flight has returned.

Results
~~~~~~~

The unit writes only ``pgw_dly``. The sequencer writes the read DQ codes
(slots 15 to 32), the write DQ codes (slots 33 to 50), the VREF(DQ) code
(slot 52) and the host VREF code (slot 53) with the rest of the result set,
and a restore applies the codes and writes ``F_VREF_DQ`` back to the devices.
``CH_EDGE`` and the command bus training record are not changed by these
steps. ``CH_EYE`` shows every eye job, the ones of steps 5 and 7 included.

Clock budget
~~~~~~~~~~~~

With the default configuration (``N`` = 8, ``S`` = 8, ``k`` = 3, 64 rows) a
search takes about 12 to 20 probes, and a deskew or a re-centering about 25
probes of its slowest lane. In the large build at set point 0 with the default
test table, a read probe took about 50 clocks and a write probe about 90,
with the gaps between probes. The steps of one rank then took about

===============================  ===================================
Step                             DFI clocks
===============================  ===================================
read DQ deskew                   1,300
host read VREF sweep, rank 0     88,000, the eye job included
write DQ deskew                  2,500
VREF(DQ) sweep                   119,000, the eye job included
===============================  ===================================

The full training of both set points, every step on every channel, took
1,460,770 DFI clocks in the large build (``dqt_budget``, seed 531) against the
limit of 2,000,000.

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
``trk_reacq_far``          out    R            per rank, the last re-acquire found the read DQS
                                               edge too far (step 11 item 4)
``seq_gate_en``            in     1            ``STEP_EN[3]`` as the running initialization
                                               sampled it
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
training changes the codes. The one exception is the read gate training of a
rank whose bit of ``trk_reacq_far`` is set, started at the set point of that
re-acquire, because the re-acquire that follows it takes the new edge as the
kept position. Step 8 sets the flag when it passes on the last rank.

A rank's kept position at a set point is valid from the first time it is
taken after reset (at the end of a step 8 or 11 of the rank that passes, or
of a full window) until the next reset. Training does not clear it, so a
later baseline can start from it.

For each set point and rank the unit also notes whether read gate training
(step 3) of the rank has started at that set point since the last
``mc_dfi_init_start``.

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
the responses in flight and then drops ``trk_eng``. It sends no
``trk_upd_done`` for an abandoned window, which ends when ``pgw_dfi`` accepts
the initialization, and it does not take a window that ``dfi_upd_go`` hands
over in a clock with ``mc_dfi_init_start`` high. An abandoned window does not
change the kept positions. The sticky status bits ``RETRAIN``, ``SAT`` and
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
``h = max(T_MPC, 2)``, ``k = max(T_MPC, 4)`` and ``n = R*(2 + N) + 1``
reads. Then

* full: ``W = (n - 1)*g + max(T_RDLAT + 11, g + (R - 1)*h + k) + 6``,
* remainder: ``W = 12``,

each held at 255. ``W`` bounds the clocks from ``dfi_upd_go`` to the release
when no class gap is pending at ``dfi_upd_go``. It includes 2 clocks before
the first command and 2 clocks for the release. A full program therefore ends
within ``W - 4`` clocks of the acceptance of its first command, and a
remainder program within ``W - 4`` clocks of ``dfi_upd_go``. ``pgw_dfi`` adds
the pending class-gap wait at the acknowledge and compares the sum with
``BLACKOUT_LIMIT``. The bound assumes that the command engine accepts a read
while fewer than eight responses are pending, that ``T_RDLAT + 3`` is at most
``8*g``, and that the controller's reads have returned when the first command
can issue, because the engine holds the unit's first MRR until they have.

The last MPC is counted with ``k`` rather than ``h``, because the apply
waits for its response, and the program then ends 6 clocks after that MPC.
The write offset of a rank leaves the offset pipeline 6 clocks after its
count, and at least ``R*N + 1`` reads follow the rank's last count read, so
the offset never ends the program later than the term ``T_RDLAT + 11``
allows.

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
2. If read gate training of rank ``r`` at ``s`` has not started since the
   last ``mc_dfi_init_start`` and the rank's kept position at ``s`` is
   valid, write that position into the gate, coarse and sampler shadows and
   apply it, as the re-acquire does. The search then starts from the edge
   where tracking last left it, not from the codes that a device
   initialization set.
3. MPC with the oscillator start operand, ``WAIT`` with index 30
   (``T_OSC_RUN``), then MRR of ``F_OSC_LSB`` and ``F_OSC_MSB``. The count is
   the rank's baseline.
4. Acquire the rank's edge. The gate keeps its distance from the sampler,
   which is its trained offset.
5. ``MARK`` request for the rank, so the active write DQ codes become the
   trained codes.
6. MPC with the oscillator start operand, and set the rank's run flag.
7. Take the rank's active codes as its kept position. On the last rank, mark
   ``s`` tracked.

After a reset no kept position is valid, so a baseline that runs without
read gate training before it starts from the codes that the device
initialization set (``DEFAULT_CODE``) and finds the edge only within
``TRK_CTRL.BOUND`` probes of them.

An acquisition that ends at the bound fails the step with error 6 (bound), and
the sequencer retries it as any failed step.

Re-acquire (step 11)
~~~~~~~~~~~~~~~~~~~~

The sequencer runs step 11 for each rank after the restore of a trained set
point (sequencer step 2) while ``STEP_EN[8]`` is set. If ``s`` is not tracked,
the step passes in the next clock and sends nothing. Otherwise, for rank ``r``:

1. Snapshot the codes.
2. Write the rank's kept position into the gate, coarse and sampler shadows
   and apply it. When read gate training of rank ``r`` at ``s`` has started
   since the last ``mc_dfi_init_start``, skip this, so that the search starts
   from the trained edge.
3. Run the oscillator as in step 8 item 3, and compute the offset from that
   count and the kept baseline.
4. Acquire the rank's edge. If the acquisition ends at the bound, or a byte
   moved more than ``TRK_CTRL.DIST`` taps, set bit ``r`` of
   ``trk_reacq_far``. The sequencer then retrains the rank's read gate. When
   it will not, because ``seq_gate_en`` is low or the gate of rank ``r`` at
   ``s`` was already trained since the last ``mc_dfi_init_start``, also set
   ``CH_TRK.RETRAIN`` with its interrupt. The step still passes.
5. ``MARK`` request for the rank (the restore has loaded the trained codes),
   a ``TRACK`` request with the offset, all 18 write DQ lanes and no move, and
   a plain apply, so the full offset takes effect at once. The re-acquire that
   follows a gate retrain sends no ``MARK``, because the first re-acquire of
   the rank has marked the trained codes and moved the active ones by its
   offset.
6. MPC with the oscillator start operand, set the run flag and take the
   kept position as in step 8.

Traffic therefore never resumes with the drift correction of the time the set
point was left.

Bit ``r`` of ``trk_reacq_far`` is cleared when a re-acquire of rank ``r``
starts and while ``mc_dfi_init_start`` is high. It is therefore valid from
the ``trk_done`` of the rank's re-acquire until the next one or the next
initialization start, so that the sequencer can retrain the rank's read gate
after the restore. With the gate retrained, the second re-acquire leaves
``CH_TRK.RETRAIN`` clear unless it finds the edge too far again.
