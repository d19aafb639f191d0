Pungwe-CBT interface
====================

Pungwe-CBT sits on the DFI of every channel, between the memory controller
and the PHY. Controller traffic passes through it with a constant delay of one
clock. During initialization and inside granted update windows it takes the
command path, drives training codes into the PHY and reads the PHY's sampled
levels back. You configure it and read its results over APB4.

This page gives everything that is seen at the ports and registers. The
algorithms behind the results (edge search, patterns, the command engine and
the training steps) are given in the unit specification.

Builds and parameters
---------------------

Both builds are one RTL with two top parameters.

============  ===========  ============  ===================
Build         ``NUM_CH``   ``NUM_RANK``  File list
============  ===========  ============  ===================
large         4            2             ``rtl/pgw_large.f``
small         2            1             ``rtl/pgw_small.f``
============  ===========  ============  ===================

In the tables below, ``C`` stands for ``NUM_CH`` and ``R`` for ``NUM_RANK``.
Every per-channel signal is a flat vector, and channel ``c`` occupies the
slice ``[c*W +: W]`` for a per-channel width ``W``.

Clock and reset
---------------

There is one clock, ``clk``, the DFI clock. It runs at 533 MHz at the high set
point, which is one quarter of CK at 4266 MT/s. APB runs on the same clock, so
there is no clock-domain crossing inside the block. The block chooses the set
point of this clock through the set-point clock port, as described in "Set
points and the clock".

There is one reset, ``rst_n``. It is asserted asynchronously and released
through a two-flop synchronizer, so the block leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. While the block is in reset:

* ``pready`` is low, so no APB transfer completes,
* ``irq``, ``mc_dfi_init_complete``, ``mc_dfi_phyupd_req`` and
  ``mc_dfi_ctrlupd_ack`` are low, and ``mc_dfi_rddata_valid`` is all zero,
* ``clk_sp_req`` is low, so the block asks for set point 0,
* ``phy_dfi_reset_n`` is low, every ``phy_dfi_cs``, ``phy_dfi_cke``,
  ``phy_dfi_wrdata_en`` and ``phy_dfi_rddata_en`` bit is low,
* every PHY code output holds its reset value (the ``DEFAULT_CODE`` reset
  value for delays, zero for the gate coarse field, and the VREF map start for
  the host VREF code), and ``phy_train_dq_oe`` and ``phy_train_dqs`` are low.

Because ``phy_dfi_reset_n`` is low, a reset of the block also resets the
LPDDR4 devices, which leaves them out of CBT mode with default mode registers.

Reset clears the ``TABLE_VALID`` bit. Until software sets it again, no channel
starts an initialization, and ``mc_dfi_init_complete`` stays low even when the
controller holds ``mc_dfi_init_start`` high through the reset. The table and
every configuration register can always be written while ``TABLE_VALID`` is
clear, because no channel can be training.

In the first clock after reset ends, the block accepts an APB transfer and
samples ``mc_dfi_init_start`` normally. It sends no command on any channel
until ``clk_sp_cur`` reads 0, so an accepted initialization waits for the
clock to reach set point 0.

Ports
-----

Clock, reset, APB and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  =====  ==========================================
Port           Dir    Width  Description
=============  =====  =====  ==========================================
``clk``        in     1      DFI clock
``rst_n``      in     1      asynchronous reset, active low
``paddr``      in     16     byte address, bits [1:0] are ignored
``psel``       in     1      APB select
``penable``    in     1      APB enable
``pwrite``     in     1      write when high
``pwdata``     in     32     write data
``pstrb``      in     4      byte strobes
``pprot``      in     3      protection, accepted and ignored
``prdata``     out    32     read data, valid while ``pready`` is high
``pready``     out    1      transfer complete
``pslverr``    out    1      transfer refused, valid while ``pready`` is high
``irq``        out    1      level interrupt, ``IRQ_STATUS & IRQ_MASK``
=============  =====  =====  ==========================================

Set-point clock
~~~~~~~~~~~~~~~

These two ports are the last in the port list of ``pgw_top``. They connect to
the SoC clock unit that generates ``clk``.

==============  =====  =====  ==================================================
Port            Dir    Width  Description
==============  =====  =====  ==================================================
``clk_sp_req``  out    1      set point that the block wants the clock to run at,
                              driven from a flop, 0 in reset
``clk_sp_cur``  in     1      set point that the clock runs at now, a level from
                              the clock unit, synchronous to ``clk``
==============  =====  =====  ==================================================

The block registers ``clk_sp_cur`` once and uses only the registered value, so
it sees a change one clock late. The clock unit starts a switch when
``clk_sp_req`` changes. It may stop ``clk`` during the switch and never
produces a short pulse. It changes ``clk_sp_cur`` to the new set point while
or right after the switch happens, and it holds ``clk_sp_cur`` steady
otherwise. A switch must end within ``T_SW_MAX`` running clocks of the change
of ``clk_sp_req``. ``clk_sp_req`` changes only as described in "Set points and
the clock", and never while any rank that is not held in reset has CKE high.

DFI, controller side
~~~~~~~~~~~~~~~~~~~~

The DFI runs at a 1:4 frequency ratio, so each DFI clock carries four phases
of the command bus and eight beats of data.

=========================  =====  =========  =====================================
Port                       Dir    Width      Layout per channel
=========================  =====  =========  =====================================
``mc_dfi_address``         in     C*24       phase ``p``: bits ``[p*6 +: 6]`` (CA)
``mc_dfi_cs``              in     C*4*R      phase ``p``, rank ``r``: bit ``p*R+r``
``mc_dfi_cke``             in     C*4*R      as ``mc_dfi_cs``
``mc_dfi_reset_n``         in     C          device reset, active low
``mc_dfi_wrdata``          in     C*128      beat ``b``, DQ ``d``: bit ``b*16+d``
``mc_dfi_wrdata_mask``     in     C*16       beat ``b``, byte ``y``: bit ``b*2+y``
``mc_dfi_wrdata_en``       in     C*4        one bit per phase
``mc_dfi_rddata_en``       in     C*4        one bit per phase
``mc_dfi_rddata``          out    C*128      as ``mc_dfi_wrdata``
``mc_dfi_rddata_dbi``      out    C*16       as ``mc_dfi_wrdata_mask``
``mc_dfi_rddata_valid``    out    C*4        one bit per phase
``mc_dfi_init_start``      in     C          initialization or frequency change
``mc_dfi_frequency``       in     C          set point (0 or 1), stable while
                                             ``mc_dfi_init_start`` is high
``mc_dfi_init_complete``   out    C          PHY side ready
``mc_dfi_phyupd_req``      out    C          PHY update request
``mc_dfi_phyupd_type``     out    C*2        always 2'b00, the DRAM-access type
``mc_dfi_phyupd_ack``      in     C          controller grants the window
``mc_dfi_ctrlupd_req``     in     C          controller offers a window
``mc_dfi_ctrlupd_ack``     out    C          block takes the offered window
=========================  =====  =========  =====================================

DFI, PHY side
~~~~~~~~~~~~~

These carry the same layouts as the controller side.

=========================  =====  =========
Port                       Dir    Width
=========================  =====  =========
``phy_dfi_address``        out    C*24
``phy_dfi_cs``             out    C*4*R
``phy_dfi_cke``            out    C*4*R
``phy_dfi_reset_n``        out    C
``phy_dfi_wrdata``         out    C*128
``phy_dfi_wrdata_mask``    out    C*16
``phy_dfi_wrdata_en``      out    C*4
``phy_dfi_rddata_en``      out    C*4
``phy_dfi_rddata``         in     C*128
``phy_dfi_rddata_dbi``     in     C*16
``phy_dfi_rddata_valid``   in     C*4
=========================  =====  =========

PHY delay and VREF codes
~~~~~~~~~~~~~~~~~~~~~~~~

Every delay code is 7 bits (0 to 127 taps). Each rank has its own set of codes,
and the PHY applies the set of the rank that a command or burst addresses. The
set of rank ``r`` of channel ``c`` has the index ``k = c*R + r``. Lanes 0 to 15
of the DQ groups are DQ0 to DQ15, lane 16 is DBI0 and lane 17 is DBI1. Every
code output is driven from a flop.

=====================  =====  ===========  ==============================================
Port                   Dir    Width        Layout
=====================  =====  ===========  ==============================================
``phy_ca_code``        out    C*R*6*7      set ``k``, CA bit ``i``: ``[(k*6+i)*7 +: 7]``
``phy_cs_code``        out    C*R*7        set ``k``: ``[k*7 +: 7]``
``phy_wdqs_code``      out    C*R*2*7      set ``k``, byte ``y``: ``[(k*2+y)*7 +: 7]``
``phy_gate_code``      out    C*R*2*7      as ``phy_wdqs_code``, fine taps
``phy_gate_coarse``    out    C*R*2*4      set ``k``, byte ``y``: ``[(k*2+y)*4 +: 4]``, whole CK
``phy_trk_code``       out    C*R*2*7      as ``phy_wdqs_code``, tracking sampler
``phy_rdq_code``       out    C*R*18*7     set ``k``, lane ``l``: ``[(k*18+l)*7 +: 7]``
``phy_wdq_code``       out    C*R*18*7     as ``phy_rdq_code``
``phy_hvref_code``     out    C*7          host read VREF code of channel ``c``
=====================  =====  ===========  ==============================================

PHY training sideband
~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ========  ==================================================
Port                   Dir    Width     Description
=====================  =====  ========  ==================================================
``phy_train_dq_oe``    out    C*16      per DQ lane: the PHY drives the lane statically
``phy_train_dq``       out    C*16      static level of each driven DQ lane
``phy_train_dqs``      out    C*2       per byte: while high, the PHY pulses DQS of
                                        the byte at least twice in that clock
``phy_dq_sample``      in     C*16      DQ levels sampled by the PHY every clock
``phy_gate_dqs``       in     C*2       per byte: DQS level at the read gate
``phy_trk_dqs``        in     C*R*2     per rank and byte: DQS level at the tracking
                                        sampler
``phy_trk_valid``      in     C         the tracking sampler levels are valid
=====================  =====  ========  ==================================================

Write leveling uses ``phy_train_dqs`` and ``phy_dq_sample``. While a rank's
``F_WRLEV`` field is set, its devices are in write leveling. Each clock in
which bit ``y`` of ``phy_train_dqs`` is high sends DQS pulses of byte ``y``,
delayed by the ``phy_wdqs_code`` of each rank and byte, to the devices of
every rank. A device in write leveling samples CK with each rising DQS edge
and drives the sampled level on the byte's write-leveling feedback lane
(entry 0x9F for byte 0, 0xA0 for byte 1). The level is high when the delayed
rising edge meets CK high, so as the code rises the feedback turns from low
to high where the edge passes a CK rising edge. The level of the pulses of
clock ``t`` appears on ``phy_dq_sample`` in clock ``t + T_WLO`` (entry 0xA7,
0 acts as 1) and stays until the level of a later pulse replaces it. The
block sends its first pulse at least ``T_WLMRD`` (entry 0xA6) clocks after the
MRW that sets ``F_WRLEV``, takes each level in exactly clock ``t + T_WLO`` and
sends the next pulse of the byte no earlier than the clock after that.
Devices outside write leveling leave the feedback lanes alone.

Each rank and byte also has a read gate sampler at the combined position
``phy_gate_coarse * T_TAPS_PER_CK + phy_gate_code`` of its rank and byte, on
the same tap scale as the tracking sampler. ``phy_gate_dqs`` is valid in the
same clocks as ``phy_trk_valid``, and bit ``y`` holds the level that the
sampler of byte ``y`` took during the first read burst that returns in that
clock, with the codes of the rank that the burst addressed. Let ``E`` be the
position of the burst's first rising DQS edge after its read preamble, which
is the edge that the tracking sampler refers to, ``P`` be
``T_TAPS_PER_CK`` and ``H = floor(P/2)``. The level at position ``p`` is
high when ``E <= p < E + 8*P`` and ``(p - E) mod P < H``, and low otherwise,
because the gate sees the low preamble before ``E``, the toggling DQS of the
16-beat burst from ``E`` and the idle bus after it.

Each rank and byte has a tracking sampler. It sits at the combined position
``phy_gate_coarse * T_TAPS_PER_CK + phy_trk_code`` of its rank and byte, on the
same tap scale as the read gate, so the gate and the sampler share the coarse
field. It reads high when that position is at or past the rising DQS edge of
the read burst, and low before it. ``phy_trk_valid`` is high in exactly the
clocks in which ``phy_dfi_rddata_valid`` has a bit set. In such a clock, bit
``2*r + y`` of ``phy_trk_dqs`` holds the level that the sampler of rank ``r``
and byte ``y`` took during the first read burst that returns in that clock, if
that burst addressed rank ``r``, and zero otherwise. The PHY samples every read
burst (MRR, MPC read bursts and the controller's reads). The block uses only
the samples of its own MPC read calibration bursts.

The block uses the devices' DQS oscillator as follows. An MPC with the
oscillator start operand starts a run on the addressed rank, and the count of
the run reads back with MRR as ``F_OSC_MSB`` (high byte) and ``F_OSC_LSB``
(low byte). The block reads a count no earlier than ``T_OSC_RUN`` clocks after
the start of its run and never sends the oscillator stop. It does not write
``F_OSC_RUNTIME``, so the initial MRW list must set the run time, and
``T_OSC_RUN`` must cover it. The block uses a count only through its
difference from the rank's baseline count, which ``TRK_GAIN`` converts into the
write DQ offset in taps. Set ``TRK_GAIN`` to the write DQ delay change in taps
per count, which is negative because the count falls as the DQS tree slows.

DQ training bursts
~~~~~~~~~~~~~~~~~~

DQ training sends whole BL16 bursts. Beats 0 to 7 of a burst travel in one DFI
clock and beats 8 to 15 in the next, with DQ ``d`` of beat ``b`` of the clock
at bit ``16*b + d`` of the data bus and DBI lane ``y`` (DBI0 or DBI1, the
devices' DMI pins) of beat ``b`` at bit ``2*b + y`` of the mask or DBI bus.

A write-FIFO burst is an MPC with the write-FIFO operand (entry 0xAD) to one
rank. Let ``t`` be its issue clock and ``W`` be ``T_WRLAT`` of the set point
that the clock runs at, with 0 acting as 1. The block drives
``phy_dfi_wrdata_en`` to ``4'b1111`` in clocks ``t + W`` and ``t + W + 1``,
with beats 0 to 7 on ``phy_dfi_wrdata`` and ``phy_dfi_wrdata_mask`` in the
first and beats 8 to 15 in the second. Those two clocks are the burst's data,
and every other clock outside MC has ``phy_dfi_wrdata_en`` low. The PHY
delays each write DQ and DBI lane by ``phy_wdq_code`` of the addressed rank,
and the devices store DQ and DMI of the burst in the next entry of their write
FIFO. The block writes at most four bursts in a row and reads all of them
back, in the order written, before it writes again, so a device FIFO of four
entries or more never overflows.

A read-FIFO burst (operand entry 0xAC) or a read DQ calibration burst
(operand entry 0xAE) drives ``phy_dfi_rddata_en`` to ``4'b1111`` in its issue
clock and in the clock after it. Beats 0 to 7 return in the first clock with
valid phases and beats 8 to 15 in the second, DQ on ``phy_dfi_rddata`` and the
DBI lanes on ``phy_dfi_rddata_dbi``, captured with ``phy_rdq_code`` of the
addressed rank and the host VREF code. A read-FIFO burst returns the oldest
entry of the devices' write FIFO.

A read DQ calibration burst carries the pattern of the mode registers MR32,
MR40, MR15 and MR20 (fields ``F_RDQ_PAT0``, ``F_RDQ_PAT1``, ``F_RDQ_INV0`` and
``F_RDQ_INV1``). Beat ``b`` of 0 to 7 carries bit ``b`` of MR32 and beat
``8 + b`` carries bit ``b`` of MR40. DQ ``d`` of 0 to 7 carries that bit
inverted when bit ``d`` of MR15 is set, and DQ ``8 + d`` carries it inverted
when bit ``d`` of MR20 is set. DBI0 and DBI1 carry the bit without inversion.

DFI ownership
-------------

Each channel is always in one of four ownership states.

========  ============================================================================
State     Meaning
========  ============================================================================
RESET     after reset until the first initialization starts. The block owns the
          channel, ``phy_dfi_reset_n`` is low and the command bus is idle
INIT      from the acceptance of ``mc_dfi_init_start`` to ``mc_dfi_init_complete``.
          The block owns the channel
MC        the controller owns the channel and its traffic passes through
UPD       inside a granted update window. The block owns the channel
========  ============================================================================

Every controller-to-PHY signal passes through exactly one register stage in
every state. In MC the register takes the controller's value, so every
``phy_dfi_*`` output equals the matching ``mc_dfi_*`` input of the previous
clock. In the other states the register takes the block's command engine, and
the controller's inputs are ignored. Read data, DBI and valid from the PHY pass
through one register stage to the controller side in MC, so
``mc_dfi_rddata_valid`` equals ``phy_dfi_rddata_valid`` of the previous clock.

A read return belongs to whoever issued the read. The block counts the
controller's read-enable phases that have not yet returned a valid phase. Until
that count is zero, returns go to the controller, even after the channel has
left MC, and the block issues no read of its own. Returns of the block's own
reads are never passed to the controller, so ``mc_dfi_rddata_valid`` stays low
for them.

Outside MC the block drives the command bus with ``phy_dfi_cke`` high on every
rank, except where a step holds it low (CBT) or the devices are in reset.
``phy_dfi_reset_n`` follows ``mc_dfi_reset_n`` in MC and is driven by the block
otherwise.

Initialization and frequency change
-----------------------------------

Every initialization follows the DFI frequency-change handshake, whether or
not the set point changes. The controller never changes the clock itself. The
block asks the clock unit for the set point that the initialization names.

1. The controller leaves every rank of the channel idle with all banks
   precharged and raises ``mc_dfi_init_start`` with ``mc_dfi_frequency`` valid
   and stable. It may do so in any state.
2. The block accepts the request in a clock in which ``mc_dfi_init_start``
   and ``TABLE_VALID`` are both high. On acceptance it drops
   ``mc_dfi_init_complete`` (if high) and enters INIT. If a command of its own
   is in progress (an update window), it finishes that command first and
   accepts afterwards, even if ``mc_dfi_init_start`` has fallen by then.
3. While ``mc_dfi_init_start`` stays high, the block sends no command on the
   channel from the clock after the rise on. A command that the block issues
   in the clock of the rise, before it can see the rise, still goes out with
   the read and write data enables that belong to it.
4. The controller lowers ``mc_dfi_init_start``. The request then reaches the
   channel's sequencer, and the channel counts as gathered for a set-point
   change. A change through set point 0 gathers only cold starts (see
   "Initializations without a change").
5. When the initialization names the set point that the clock runs at and no
   change is running, the channel works on its own. Otherwise it takes part
   in a set-point change as described in "Set points and the clock".
6. The block initializes the devices (cold start only), then trains the set
   point or restores it from the results store, and raises
   ``mc_dfi_init_complete``. The channel enters MC in the same clock. The
   block raises it only once every class gap and wait that started at its own
   last command has expired and its reads have returned, so any controller
   command is legal in the first clock of MC. In a change it raises it only
   after the operating switch, at the clock of the named set point.

The first initialization after reset is a cold start. Software can ask for
another cold start with ``CTRL.COLD_START``. A cold start runs the device
initialization (reset, CKE, the initial mode registers of both set points and
ZQ calibration) before training, always at the set point 0 clock and with the
default codes (``DEFAULT_CODE`` for every delay), which it takes when the
initialization starts, because only those are sure to decode there. A set point
that has a complete result set in the store (slot 63 holds the valid mark) is
restored instead of trained, unless ``CTRL.RETRAIN`` is set. A channel whose
training fails still raises ``mc_dfi_init_complete``, with its stored set
restored (or its default codes when the set point has no stored set), a
failure status and the interrupt, so the controller is never left waiting.

At the set point 1 clock the default codes do not decode, so a run there never
hands them over. Wherever a run at that clock that fails or is stopped would
take the defaults, it drives the devices into reset instead and completes with
the reset held code. This covers a failed run with no stored set of set point
1, and a restore of set point 1 that is stopped by its bound ``WDOG[9]`` or by a
software abort, whether it is the restore of a start without a change, of the
work after a change, or of a failed training. The stored set and the trained
flag stay valid, so you recover the channel as after any reset hold: a cold
start that names set point 0, then a start that names set point 1.

In a warm start (any initialization that is not a cold start) the block
refreshes the devices itself, with REFab at ``T_REFI`` scaled by the refresh
rate that it reads from MR4 at the start, as the unit specification describes.
You hand each rank over at every fall of ``mc_dfi_init_start`` that does not
end a restart, with its refresh current (no refresh postponed or pulled in),
because the block counts from zero there. Before the block puts a rank
into CBT or write-leveling mode, and before it drops CKE for the operating
switch of a change, it pulls refresh in until the rank is ``REF_PULLIN`` REFab
ahead. It hands every rank back the same way. It raises
``mc_dfi_init_complete`` only when no rank owes a refresh and no rank is still
ahead, so after a pull-in it waits until the credit has run out, which takes
at most ``REF_PULLIN`` refresh intervals. You take over the refresh schedule
from that clock. A device reset clears the count, because the devices then
hold no data, and from the reset to ``mc_dfi_init_complete`` the postponement
limit does not apply (a device initialization sends no REFab). The rank is
still handed back at zero. The block does not count the time for which the
clock is stopped in a switch.

If ``mc_dfi_init_start`` rises again while the channel is in INIT, the running
step is aborted and cleaned up at the clock it runs at, and the sequence above
starts over at step 2. A channel that takes part in a change stays in it
until the operating switch, so that it keeps meeting every barrier. Its
commands wait while ``mc_dfi_init_start`` is high, its run starts over after
the operating switch, and the new initialization waits until the change has
ended, unless the block refuses it, which it does after the operating switch.
Before the operating switch of a change to set point 1, the abort
leaves the channel with its devices in reset, as any abort there does. A
restart before the device initialization has completed makes the new run a
cold start again. A restart does not stop the device initialization of the
reset fallback, which runs to its end, so the new run is warm. A rise in or
after the clock in which the sequencer finishes the run is no restart. The
block then completes the run, raises ``mc_dfi_init_complete`` for one clock
and accepts the new initialization.

A restart hands nothing over, because you cannot refresh while the block
holds the channel. The block counts on through it, so whatever a rank owes or
is ahead at the restart's fall is still owed or ahead afterwards. When the run
that starts over is a cold start and the new run is warm, the block counts
from the restart's fall, also while the old run still cleans up. A run after a
restart that the block refuses, or that ends with an abandoned change,
therefore still sends the REFab owed, or waits out the credit, before it
completes. The block sends no REFab while ``mc_dfi_init_start`` is high, so
keep a restart's pulse short.

Set points and the clock
------------------------

One clock runs the block, the DFI and every channel, so the set point of the
clock is shared by all channels and a change of set point involves every
channel. Set point 0 is the boot set point. As a condition on the system, it
must be slow enough that the devices decode commands sent with the
``DEFAULT_CODE`` CA and CS codes and the default VREF(CA). The block then
follows one rule. It sends a command at a set point's clock only when the
rank's CA and CS codes are trained for that set point, or when the clock runs
at set point 0. Every switch of the clock happens with CKE low on every rank
that is not held in reset.

The devices keep two copies of their mode registers. FSP-WR (``F_FSP_WR``)
selects the copy that an MRW writes, and FSP-OP (``F_FSP_OP``) the copy that
the device operates with. ``F_CBT``, ``F_FSP_WR`` and ``F_FSP_OP`` share one
mode register in the default table (MR13). A write of these fields uses the
base entry of the set point that the clock runs at, and the fields that one
operation sets go out together in one MRW. The base entries of set point
``s`` must therefore hold FSP-OP = ``s``, FSP-WR = ``s`` and CBT off.

* Before the initial MRW list of set point ``s``, the device initialization
  writes ``F_FSP_WR`` = ``s``. It writes the list of set point 1 first and
  that of set point 0 last, so the devices end with FSP-WR = 0 and FSP-OP = 0.
  The lists must leave FSP-OP at 0, and an entry that writes MR13 must keep
  FSP-WR at the list's own set point.
* The operating switch to ``s`` writes ``F_FSP_OP`` = ``s`` and ``F_FSP_WR`` =
  ``s`` in one MRW (MR13 = 0xC8 at the set point 0 clock and 0x08 at the set
  point 1 clock with the default table).
* Command bus training writes ``F_CBT`` with ``F_FSP_WR`` set to the set point
  being trained, as the unit specification describes.

Set-point changes
~~~~~~~~~~~~~~~~~

A change to set point ``s`` starts when an initialization names a set point
other than the one the clock runs at. The block runs one change at a time, for
one target. An initialization that names another set point waits until the
change has ended, and so does an initialization that is accepted on a channel
after the change has gathered. A change runs in these phases, with a barrier
before every switch. At a barrier the block waits until every channel of the
change has stopped sending commands with CKE low, waits ``T_SW_CKEL``, changes
``clk_sp_req``, waits until ``clk_sp_cur`` matches, and waits ``T_SW_CKEH``
before any channel sends its next command. A channel that waits for the
operating switch keeps CKE high and refreshes a warm start's devices until
every channel of the change has arrived at the barrier. Only then does it pull
refresh in, write FSP-OP and drop CKE.

1. Gather. From the start of the change, no channel opens a new update window
   (a window that is already open runs to its release). The block waits until
   every channel is gathered for ``s`` or is in RESET. If that takes longer
   than ``T_SKEW`` plus ``T_PHYUPD_RESP`` plus ``BLACKOUT_LIMIT`` clocks from
   the start of the change, the change is abandoned. Every gathered channel
   then completes at the old set point with the clock error code and the
   failed interrupt. It sends no command other than the refresh that a
   restart left owed. A change to set point 1 is also abandoned in this way,
   once every channel is gathered or in RESET, when it gathers a warm start
   together with a channel that needs the borrowed command bus training of
   phase 3. The warm channel could not refresh its
   devices through that phase, which lasts far longer than the refresh
   interval. Each channel consumed its ``CTRL.COLD_START`` and
   ``CTRL.RETRAIN`` marks when it accepted the initialization, so the
   abandoned change leaves no mark behind. To train set point 1 at the
   borrowed clock, you mark a cold start again (with ``RETRAIN`` if set point
   1 is already trained) and start every channel that is not in RESET with a
   cold start that names set point 1.
2. Device initialization. Each channel with a cold start initializes its
   devices at the set point 0 clock, when the change is to set point 1. When
   set point 0 is not yet trained, it then trains set point 0 completely and
   stores the result set, so a cold start that names set point 1 trains both.
   When set point 1 has a valid stored set, the FSP copy step (step 13, see
   below) writes its stored VREF(CA) and VREF(DQ) into FSP 1 of every device
   before the first switch into set point 1.
3. Command bus training at a borrowed clock. This phase runs only in a change
   to set point 1, for the channels with a cold start whose set point 1 is
   untrained or whose ``RETRAIN`` mark is set, with CBT enabled. For each rank
   in turn, such a channel enters CBT at the set point 0 clock with FSP-WR = 1
   and CKE low. Barrier, switch to set point 1, and the channel trains the
   rank's CA bus in CBT mode (the whole step with its sweep, eye job, retries
   and re-centering). At the set point 1 clock the training starts from
   ``DEFAULT_CODE`` for the CA and CS delays and from ``VREF_CA_MAP.BOOT``
   for VREF(CA), the value that the initial MRW list leaves in FSP 1, and
   every retry starts from them again. A channel whose training fails or is
   aborted restores the CA and CS codes and VREF(CA) of its entry with CKE
   still low. A channel whose training succeeds keeps the trained CA and CS
   codes aside and also puts the codes of its entry back with CKE low,
   because only those decode at the set point 0 clock. Barrier, switch back
   to set point 0, raise CKE and exit CBT. The other channels of the change
   wait with CKE low on every rank, so each rank costs two switches that every channel shares. When you
   disable CBT in ``STEP_EN``, you state that the CA and CS codes at hand
   (``DEFAULT_CODE``, or set point 0's trained codes) decode at set point 1,
   and the block takes them as the trained codes of set point 1 at the
   operating switch.
4. Operating switch. Each channel whose CA bus is trained for ``s``, or that
   changes to set point 0, writes FSP-OP = ``s`` and FSP-WR = ``s`` to every
   rank at the clock it runs at, which decodes its commands, and drives CKE
   low. A channel that could not train ``s`` drives its devices into reset and
   keeps them there. Barrier, switch to ``s``, and each channel raises CKE on
   its ranks that are not in reset. With CKE low and before the barrier, a
   channel that trained set point 1 in phase 3 writes the kept CA and CS
   codes back, and a channel that changes to set point 0 takes the defaults
   (``DEFAULT_CODE`` for every delay), so its first commands at the new clock
   carry codes that decode there. A channel that changes to set point 0 while
   its CA and CS codes are not all trained for set point 1 drives its devices
   into reset instead of
   writing FSP-OP, because its commands would not decode. A warm start then
   completes with the reset held code and ``FAIL_STEP`` = 12.
5. Work at ``s``. Each channel restores ``s`` (and retrains it when
   ``RETRAIN`` is set), or runs its remaining training steps, or, in a cold
   start to set point 0, initializes its devices and trains. It then raises
   ``mc_dfi_init_complete`` on its own. No channel raises it before the
   operating switch. A channel whose devices were left in reset completes with
   the reset held code. To recover it, you run a cold start that names set
   point 0 and then, if you want set point 1, a start that names set point 1.
   That start must be a cold start while set point 1 is untrained.

Any failure or abort before the operating switch of a change to set point 1
leaves the channel unable to reach set point 1. This covers the device
initialization, the FSP copy step, the training of set point 0 and the
borrowed CBT step. The channel takes the defaults (``DEFAULT_CODE`` for every delay), drives its
devices into reset, stays in the change and meets the operating switch with
its devices in reset. It then completes with the reset held code, the failed
step as ``FAIL_STEP`` and ``ABORTED`` set for a software abort. The other
channels of the change go on.

While a channel's devices are held in reset, ``phy_dfi_reset_n`` and every
``phy_dfi_cke`` bit of the channel stay low in every ownership state, MC
included, whatever the controller drives. Every other signal passes as
described under DFI ownership. The hold starts with the ``RST_LO`` of the hold
and ends when the next device initialization (a cold start) starts. A refused
initialization and an abandoned change start no hold.

The change ends when every channel of the change has completed. The block
counts every switch time from the change of ``clk_sp_req`` to the first clock
in which the registered ``clk_sp_cur`` matches. A switch that takes longer
than ``T_SW_MAX`` clocks that run sets the clock error in ``CLK_STATE``. The
change goes on once the clock arrives, and every channel of the change
completes failed with the clock error code.

Every channel reaches each barrier within its own step watchdog. The watchdog
of a step stops while its channel waits at a barrier and starts again from its
bound when the barrier releases, so a failed or aborted channel that waits at
a barrier is bounded by the other channels' watchdogs.

FSP copy step
~~~~~~~~~~~~~

A device reset clears the mode registers of both FSP copies, so after every
device initialization FSP 1 holds the values of the initial MRW list. Before
the first switch into set point 1 after a device initialization, each
channel whose set point 1 has a valid stored set writes the stored VREF(CA)
and VREF(DQ) fields of set point 1 into FSP 1 of every rank at the set point
0 clock. For each rank it sends MRW ``F_FSP_WR`` = 1, the VREF(CA) and
VREF(DQ) field writes with the stored codes, and ``F_FSP_WR`` = 0. This
happens in a cold start that names set point 1 and in the first change to
set point 1 after a cold start that named set point 0. A channel whose set
point 1 has no valid stored set (the first cold start after reset, or any
start after the trained flags were cleared) writes nothing, and its FSP 1
keeps the values of the initial MRW list until its command bus training of
set point 1 sets VREF(CA).

The write, and in a cold start at the set point 1 clock the wait for the set
point 0 clock before the device initialization, form the FSP copy step.
``CH_STATE.STEP`` shows 13 while either part runs. Each part runs under the
bound ``WDOG[10]``, counted from the start of the part, and a software abort
stops either part.

* A stopped wait ends when the clock reaches set point 0, because the
  channel must stay at the barrier through the switch that it asked for. The
  channel then skips the device initialization.
* A stopped write sends no command of a further rank. A rank whose MRW
  commands have started gets all four, so FSP-WR names copy 0 when the step
  ends. The rest of that rank's write is the step's cleanup and must fit in
  ``WDOG[9]``, which the block does not time.

A channel whose FSP copy step is stopped counts as a channel that could not
train the target. It skips the rest of the training before the operating
switch, takes the defaults, drives its devices into reset and meets the
operating switch with its devices in reset. It then completes failed with
these fields.

==============================  ====================  ===========  ===========
Cause                           ``ERR``               FAIL_STEP    ABORTED
==============================  ====================  ===========  ===========
``WDOG[10]`` expired            9, reset held         13           0
software abort                  9, reset held         13           1
==============================  ====================  ===========  ===========

A rise of ``mc_dfi_init_start`` during the step does not stop it. It takes
effect when the step has ended, as described above for the rest of the
change.

Initializations without a change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An initialization that names the set point the clock runs at needs no switch
and runs on its own channel, while no change is running. Examples are a warm
retrain, a restore after an abort and a cold start at set point 0. Its CBT
enters and exits at that clock with the codes that carried traffic, and its
cleanup restores those codes before the exit.

The block refuses one kind of initialization at once: one that names an
untrained set point above 0 and is not a cold start. It completes at the
clock's set point with ``CH_STATE.ERR`` = 8 (untrained) and the failed
interrupt, and sends no command other than the refresh that a restart left
owed. A cold start that names set point 1 while the clock runs at set point 1
is not refused. It runs as a change through set point 0 (see "Set-point
changes"). Such a change gathers only cold starts. A channel in MC or with a
warm start keeps the gather waiting until the change gives up, and the warm
start runs after it.

A refused initialization and a gathered channel of an abandoned change report
``FAIL_STEP`` = 12 and leave every step status at not run (or disabled).
``CH_STATE.SP`` always shows the set point that the initialization named. A
channel whose devices are left in reset because a step failed reports the
reset held code with that step as ``FAIL_STEP``, and ``ABORTED`` when the
failure was a software abort. This happens when a software abort or the
watchdog ``WDOG[0]`` stops the device initialization, and at the set point 1
clock as described under "Initialization and frequency change". The channel
then takes the defaults, drives its devices into reset and completes. A channel
that only waited at a switch
that exceeded ``T_SW_MAX`` reports ``FAIL_STEP`` = 12.

The first training of a set point above 0 therefore happens only in a cold
start. To train set point 1 again later, run a cold start that names set point
0 first, and then a cold start that names set point 1 with ``CTRL.RETRAIN``
set.

The device-reset fallback after a cleanup timeout initializes the devices only
when the clock runs at set point 0 and no change is running. Otherwise it
leaves the devices in reset and the channel completes with the reset held
code.

Update windows
--------------

Drift tracking (``pgw_trk``) asks for an update window when its period
expires, or at once when a code has not yet reached its target. This section
gives how a channel gets a window and how it ends one. The program that runs
inside the window is given in the unit specification.

Getting the grant
~~~~~~~~~~~~~~~~~

A channel asks the stagger arbiter for the grant while it is in MC, has an
update due, runs no back-off and sees ``mc_dfi_init_start`` and
``mc_dfi_phyupd_ack`` low. It keeps asking while its phyupd request is up,
while it checks a ctrlupd request and while it is in UPD. It does not ask in
the clock after a release, so a waiting channel gets the grant before the same
channel takes a second window.

The arbiter grants one channel at a time. It picks the first asking channel at
or after a rotating pointer, which is channel 0 after reset, and moves the
pointer past each new winner. The winner keeps the grant for as long as it
asks. No two channels are therefore ever in UPD in the same clock, and another
channel waits at most ``T_PHYUPD_RESP`` clocks plus one window for each
channel ahead of it.

In the first clock in which a channel holds the grant, it takes one of two
paths.

* If ``mc_dfi_ctrlupd_req`` is high, the block checks the fit (below). When the
  program fits and ``mc_dfi_ctrlupd_req`` has stayed high, the block raises
  ``mc_dfi_ctrlupd_ack`` three clocks after that first clock. If the request
  is still high in the clock in which the acknowledge rises, the channel
  enters UPD in the next clock. If it has fallen, the acknowledge falls again
  in the next clock and no window is taken. When the program does not fit,
  the block leaves the request unacknowledged, which the DFI allows, counts
  the refusal in ``CH_UPD.NO_FIT`` and starts the back-off.
* Otherwise the block raises ``mc_dfi_phyupd_req`` with ``mc_dfi_phyupd_type``
  2'b00 (the DRAM-access type) in the next clock.

A ctrlupd request is never acknowledged while the channel has no update due,
while it does not hold the grant or while its own phyupd request is up.

The phyupd request
~~~~~~~~~~~~~~~~~~

The controller must precharge all banks before it acknowledges. An
acknowledge that the block samples in any clock in which
``mc_dfi_phyupd_req`` is high grants the window, and the channel is in UPD
from the next clock. The request stays high until the release.

If ``T_PHYUPD_RESP`` clocks with the request high pass without an acknowledge,
the request falls in the next clock. This withdrawal sets the channel's
protocol error interrupt, counts in ``CH_UPD.TIMEOUTS``, gives the grant up
and starts the back-off. ``T_PHYUPD_RESP`` = 0 acts as 1.

A rising edge of ``mc_dfi_phyupd_ack`` in a clock in which the request is low
is a late acknowledge. The block ignores it, sets the protocol error interrupt
and counts it in ``CH_UPD.LATE_ACKS``. An acknowledge that rises in the clock
of the withdrawal is late in this sense.

The fit check
~~~~~~~~~~~~~

With its request ``pgw_trk`` reports ``W``, the worst-case length of its next
program: the clocks from the clock in which it gets the engines to the last
clock of the window, when no class gap of the controller holds its first
command. Let ``E`` be the first clock of the window (the first clock in UPD).
For every command that has appeared on the PHY side up to and including clock
``E``, take its clock plus the class gap of its class (see the command engine
in the unit specification) minus ``E``. For every clock up to and including
``E`` in which a read enable of the controller appeared on the PHY side, take
that clock plus ``T_RDLAT + 2`` minus ``E``, because the block's first read
issues only once the controller's reads have returned. ``G`` is the largest
of these values, or 0 when none is positive. The program fits when

   ``max(G, 3) + W <= BLACKOUT_LIMIT``

A phyupd window is checked in clock ``E+2``. When the program fits,
``pgw_trk`` gets the engines in clock ``E+3``. When it does not fit, the block
issues no command and releases in clock ``E+3``, so the window lasts four
clocks. It then counts the window in ``CH_UPD.NO_FIT`` and starts the
back-off.

A ctrlupd request is checked before it is acknowledged, and ``pgw_trk`` gets
the engines in clock ``E``, the clock after the acknowledge rises. The
controller must send no command from the clock in which it raises
``mc_dfi_ctrlupd_req`` until the window ends or it lowers the request, so
``G`` covers its last command.

The release
~~~~~~~~~~~

After ``pgw_trk`` reports its program done, the block releases in the first
later clock ``c`` in which every response of its own commands has returned and
a command on the PHY side in clock ``c+2`` would keep every class gap of the
block's commands. The block takes the data of its own reads from a register,
so a read has returned one clock after ``phy_dfi_rddata_valid`` shows it. A
window in which the block issued no command releases in
the first clock after the program's end. The channel is in UPD from ``E`` to
``c``. In clock ``c+1`` the phyupd request or the ctrlupd acknowledge falls and
the channel is in MC, so the controller's first command reaches the PHY in
clock ``c+2`` and every controller command is legal there.

The block holds ``mc_dfi_ctrlupd_ack`` high from the clock before ``E`` to
``c`` whatever ``mc_dfi_ctrlupd_req`` does after ``E``. The controller keeps
``mc_dfi_ctrlupd_req`` high until the acknowledge falls.

Back-off
~~~~~~~~

A back-off lasts ``UPD_CFG.BACKOFF`` clocks. It starts in the clock in which
a withdrawn phyupd request falls, in the clock after the release of a window
that did not fit, or in the clock after the check that refused a ctrlupd
request (the third clock after the channel's first granted clock). While it
runs, the channel does not ask for the grant. An accepted initialization ends
it.

Blackout meter
~~~~~~~~~~~~~~

The meter counts the clocks in which the channel is in UPD, from ``E`` to
``c``. For a phyupd window these are the clocks from the one after the
acknowledge to the last one with ``mc_dfi_phyupd_req`` high, and for a ctrlupd
window the clocks with ``mc_dfi_ctrlupd_ack`` high except the first. The meter keeps the
longest window of each channel in ``CH_BLACKOUT`` (255 for any longer window)
and the number of windows, and sets the over flag when a window lasts more
than ``BLACKOUT_LIMIT`` clocks. A window released after a failed fit is
counted as well.

Stops
~~~~~

When ``mc_dfi_init_start`` rises, tracking stops at once. A pending phyupd
request and a running ctrlupd check are dropped when the initialization is
accepted, without a protocol error. Inside a window the engine takes no new
command while ``mc_dfi_init_start`` is high. The commands in flight finish, and
the channel enters INIT as soon as no response is owed, which ends the window.
A software abort does not end a window, because a window is not a training
step.

The gather phase of a set-point change, which also stops tracking, is not in
the current release.

Registers
---------

Every register is 32 bits wide. Reserved bits read as zero and must be written
as zero.

Access and wait states
~~~~~~~~~~~~~~~~~~~~~~

A write completes in the first access cycle (no wait state). A read of a
register takes exactly one wait state, so ``pready`` rises in the second access
cycle. A read of the results window takes at least two wait states, because it
shares the results store's port with the channels. A read of the row-store
window takes exactly two wait states. A read of the eye map window takes at
least three wait states, because it waits for a clock in which the eye engine
leaves its RAM free (see the eye windows below). During the 256 clocks in
which the block clears the results store after reset, a read of the results
window waits until the clear ends.

A transfer is refused with ``pslverr`` high in its last cycle in these cases,
and a refused write changes nothing:

* the address is not in the map below,
* a write to a read-only register or to the results window,
* a write with ``pstrb`` other than ``4'b1111``,
* a write to ``CTRL``, ``STEP_EN`` to ``STEP_LIMIT``, ``EYE_ROW_LO`` to
  ``EYE_CFG``, ``RDQ_CFG`` to ``WVREF_CFG``, ``TRK_CTRL`` to ``TRK_GAIN``,
  ``TRK_MR4``, the watchdog
  registers or the table window while any channel is busy
  (``CH_STATE.BUSY``),
* a write of zero to the ``TRIALS`` field of ``TRIAL_CFG``, or of a threshold
  larger than the trial count,
* a write to ``CBT_CFG``, ``RVREF_CFG`` or ``WVREF_CFG`` whose ``ROW_FIRST``
  is larger than its ``ROW_LAST``,
* a write to the eye map window or the row-store window,
* an access to the per-channel block, the results window or the row-store
  window of a channel that the build does not have.

``ABORT``, ``IRQ_STATUS``, ``IRQ_MASK`` and ``UPD_CFG`` can be written at any
time, and every register can be read at any time.

Register map
~~~~~~~~~~~~

==========  ==================  ======  ==============  =============================================
Offset      Name                Access  Reset           Fields
==========  ==================  ======  ==============  =============================================
0x0000      ``ID``              RO      0x50470001      identification
0x0004      ``BUILD``           RO      build           [3:0] ``NUM_CH``, [7:4] ``NUM_RANK``,
                                                        [15:8] table entries (192)
0x0008      ``CTRL``            RW      0               [0] ``TABLE_VALID``, [1] ``COLD_START``,
                                                        [2] ``RETRAIN``
0x000C      ``ABORT``           WO      0               [C-1:0] write 1 to abort a channel's step
0x0010      ``IRQ_STATUS``      W1C     0               [C-1:0] done, [8+C-1:8] failed,
                                                        [16+C-1:16] retrain request,
                                                        [24+C-1:24] protocol error
0x0014      ``IRQ_MASK``        RW      0               same bits, 1 enables the interrupt
0x0018      ``STEP_EN``         RW      0x1FF           [8:0] one enable per training step
0x001C      ``TRIAL_CFG``       RW      0x00403888      [3:0] ``TRIALS`` (N), [7:4] ``THRESH`` (T),
                                                        [11:8] ``COARSE`` (S), [14:12] ``HYST`` (k),
                                                        [23:16] ``BOUND`` (B)
0x0020      ``PAT_CFG``         RW      0x00005A02      [1:0] ``MODE``, [30:8] ``SEED``
0x0024      ``RETRY_CFG``       RW      2               [3:0] retries after a failed attempt
0x0028      ``CBT_CFG``         RW      0x2A403F00      [5:0] ``ROW_FIRST``, [13:8] ``ROW_LAST``
                                                        (VREF(CA) rows swept),
                                                        [22:16] ``SEED`` (seed of CS
                                                        centering and deskew),
                                                        [29:24] ``CS_PATTERN`` (CA pattern
                                                        of CS centering, sent in turn with
                                                        its complement)
0x002C      ``VREF_CA_MAP``     RW      0x004D0100      [6:0] ``START`` code, [9:8] ``STEP``,
                                                        [22:16] ``BOOT`` code
0x0030      ``VREF_DQ_MAP``     RW      0x004D0100      as ``VREF_CA_MAP``
0x0034      ``HVREF_MAP``       RW      0x004D0100      as ``VREF_CA_MAP``
0x0038      ``DEFAULT_CODE``    RW      0x40            [6:0] default for every delay code
0x003C      ``BLACKOUT_LIMIT``  RW      0x40            [7:0] longest allowed window in clocks
0x0040      ``STEP_LIMIT``      RW      1               [3:0] largest code change per window
                                                        apply, must not be 0
0x0044      ``EYE_ROW_LO``      RW      0x10181004      row-pass taps 0 to 3, tap ``k`` at
                                                        [8k+7:8k]
0x0048      ``EYE_ROW_HI``      RW      0x00000004      [7:0] row-pass tap 4
0x004C      ``EYE_COL_LO``      RW      0x10181004      column-pass taps 0 to 3, as
                                                        ``EYE_ROW_LO``
0x0050      ``EYE_COL_HI``      RW      0x00000004      [7:0] column-pass tap 4
0x0054      ``EYE_CFG``         RW      0x00040401      [3:0] ``VALUE_MARGIN``,
                                                        [14:8] ``RUN_MARGIN``,
                                                        [19:16] ``MIN``
0x0058      ``CLK_STATE``       RO      0               set-point clock status, see below
0x005C      ``CLK_COUNT``       RO      0               [15:0] switches made, [31:16] changes
                                                        abandoned, each saturating
0x0060      ``RDQ_CFG``         RW      0x55553C5A      [7:0] ``PAT0`` (MR32), [15:8] ``PAT1``
                                                        (MR40), [23:16] ``INV0`` (MR15),
                                                        [31:24] ``INV1`` (MR20), read DQ
                                                        calibration pattern and inversion
0x0064      ``RVREF_CFG``       RW      0x00403F00      [5:0] ``ROW_FIRST``, [13:8] ``ROW_LAST``
                                                        (host VREF rows swept), [22:16]
                                                        ``SEED`` (seed of the read deskew)
0x0068      ``WVREF_CFG``       RW      0x00403F00      [5:0] ``ROW_FIRST``, [13:8] ``ROW_LAST``
                                                        (VREF(DQ) rows swept), [22:16]
                                                        ``SEED`` (seed of the write deskew)
0x0070      ``UPD_CFG``         RW      0x00000100      [15:0] ``BACKOFF``, clocks before a channel
                                                        asks for the grant again
0x0074      ``TRK_CTRL``        RW      0x00082021      [0] ``EN``, [5:4] ``BURSTS`` (N),
                                                        [15:8] ``BOUND`` (acquisition probes),
                                                        [23:16] ``DIST`` (re-acquire taps)
0x0078      ``TRK_PERIOD``      RW      0x10A80640      [15:0] tracking period at set point 0,
                                                        [31:16] at set point 1, DFI clocks
0x007C      ``TRK_GAIN``        RW      0x0000FFC0      [15:0] signed gain, 8 fraction bits
0x00C0      ``TRK_MR4``         RW      0x00000501      [7:0] ``LOW``, [15:8] ``HIGH`` MR4 threshold
0x0080+4i   ``WDOG[i]``         RW      0x00100000      [23:0] watchdog bound of step ``i``
                                                        (0 to 8), ``i`` = 9 for cleanup,
                                                        ``i`` = 10 for the FSP copy step
0x0100+32c  ``CH_STATE[c]``     RO      0x000000F0      see below
0x0104+32c  ``CH_STEP_STATUS``  RO      0               [2s+1:2s] status of step ``s``
0x0108+32c  ``CH_BLACKOUT[c]``  RO      0               [7:0] longest window, [8] over limit,
                                                        [31:16] window count (saturating)
0x010C+32c  ``CH_TIME[c]``      RO      0               running DFI clocks from the fall of
                                                        ``mc_dfi_init_start`` to the end of the
                                                        run, up to one class gap before
                                                        ``mc_dfi_init_complete``
0x0110+32c  ``CH_EDGE[c]``      RO      0               lane 0 of the last finished CBT edge
                                                        search (CS centering and
                                                        re-centering: CS, deskew and
                                                        re-centering: CA0, sweep: the composite
                                                        lane of the last row, in columns):
                                                        [6:0] left, [14:8] right,
                                                        [22:16] centre, [27:24] status flags
0x0114+32c  ``CH_EYE[c]``       RO      0               last eye job: [5:0] ``ROW``, [14:8] ``COL``,
                                                        [19:16] ``MAX``, [24] ``NO_EYE``,
                                                        [31] ``VALID``
0x0118+32c  ``CH_TRK[c]``       RO      0               tracking status, see below
0x011C+32c  ``CH_UPD[c]``       RO      0               [7:0] ``TIMEOUTS``, [15:8] ``LATE_ACKS``,
                                                        [23:16] ``NO_FIT``, [31:24] ``CTRLUPD``,
                                                        each saturating at 255
0x1000+4i   ``TABLE[i]``        RW      0               [23:0] table entry ``i``, ``i`` < 192
0x2000+4a   ``RESULTS[a]``      RO      0               [15:0] results store word ``a``
0x3000+4i   ``EYE_MAP[i]``      RO      0               bits [32*i[1:0]+31:32*i[1:0]] of eye map
                                                        RAM word ``i[9:2]``, ``i`` < 1024
0x4000+4j   ``EYE_ROWS[j]``     RO      0x00008000      [15:0] row-store entry of channel
                                                        ``j[7:6]``, row ``j[5:0]``
==========  ==================  ======  ==============  =============================================

Writing 1 to ``CTRL.COLD_START`` or ``CTRL.RETRAIN`` marks the request for
every channel, and each channel consumes its mark when it accepts its next
initialization. The bit reads as one while any channel still holds the mark.
Writing 0 to either bit withdraws nothing. ``TABLE_VALID`` stays set until reset or until
software clears it. Every bit of ``STEP_EN`` is writable, and every built
step is enabled after reset, so a start after reset runs the full sequence.
To train fewer steps, clear their bits before the first start. Bit 0 clear
skips the device initialization of a start that ``CTRL.COLD_START`` marked.
The first start after a reset or a reset hold always runs it, and so does the
next start after a device initialization that did not complete. In a build
that leaves out a step, its bit reads as zero. Read DQ training (steps 4 and 5) needs a trained
read gate, and write DQ training (steps 6 and 7) needs trained read DQ codes,
because the read-FIFO bursts are captured with them. A step that is disabled
leaves the codes that the rank had before it.

``UPD_CFG.BACKOFF`` is read when a back-off starts and can be written at any
time. ``CH_UPD`` counts, per channel, the phyupd requests withdrawn after
``T_PHYUPD_RESP`` (``TIMEOUTS``), the late acknowledges (``LATE_ACKS``), the
windows released and the ctrlupd requests refused because the program did not
fit (``NO_FIT``), and the ctrlupd windows taken (``CTRLUPD``). Reset clears the
counts.

The pattern modes are 0 for PRBS7, 1 for PRBS15, 2 for PRBS23 and 3 for the
walking one. A VREF row ``v`` maps to the code ``START + v*STEP``, which must
stay within 7 bits. ``STEP`` = 0 holds every row at ``START``.

``BOOT`` is the VREF value that holds after every device initialization and
is independent of the sweep. Write it with the VREF(CA) and VREF(DQ) values
that the initial MRW list writes (or the device default when the list writes
none), and with the host read VREF code that the PHY should use before
training. The reset value 0x4D is the LPDDR4 default of MR12 and MR14. Place
``START``, ``STEP`` and the swept rows so that they bracket the expected eye
on both sides. The first swept row may lie below ``BOOT``.

The block keeps a committed VREF(CA) and VREF(DQ) value per rank and FSP copy.
Every device initialization sets both copies to ``BOOT``. Only a committed
value changes them afterwards: the initial MRW list, a restore and the row
that a sweep chooses. A sweep row never does. When a step fails or is
aborted, its cleanup drives the VREF values that the step's FSP copy held
when the step started, and the host read VREF code that the PHY had then.

``CH_STATE`` fields:

=========  ===============  ===========================================================
Bits       Name             Meaning
=========  ===============  ===========================================================
[1:0]      ``OWN``          ownership state: 0 RESET, 1 INIT, 2 MC, 3 UPD
[7:4]      ``STEP``         running step, 9 cleanup, 10 restore, 11 re-acquire,
                            12 waiting for the clock (gather or barrier),
                            13 FSP copy step, 15 when idle
[8]        ``BUSY``         training, restoring or initializing
[9]        ``DONE``         the last initialization completed
[10]       ``FAILED``       the last initialization failed a step
[11]       ``ABORTED``      the last initialization was aborted by software
[15:12]    ``RETRIES``      retries used in the last initialization
[19:16]    ``ERR``          error code of the last failure
[23:20]    ``FAIL_STEP``    step of the last failure
[25:24]    ``TRAINED``      one bit per set point: a complete result set is stored
[26]       ``SP``           set point of the last accepted initialization
=========  ===============  ===========================================================

``CLK_STATE`` fields:

=========  ===============  ===========================================================
Bits       Name             Meaning
=========  ===============  ===========================================================
[0]        ``CUR``          registered ``clk_sp_cur``
[1]        ``REQ``          ``clk_sp_req``
[2]        ``CHANGE``       a set-point change is running
[3]        ``TARGET``       target set point of the running or last change
[6:4]      ``PHASE``        0 idle, 1 gather, 2 barrier, 3 switch, 4 work at the
                            target
[8]        ``ERR``          a change gave up or a switch exceeded ``T_SW_MAX``,
                            cleared when the next change starts
[19:16]    ``GATHERED``     one bit per channel of the running or last change
=========  ===============  ===========================================================

``CH_TRK`` fields:

=========  ===============  ===========================================================
Bits       Name             Meaning
=========  ===============  ===========================================================
[7:0]      ``MR4``          ``F_TEMP`` value of the last full window
[8]        ``TRACKED``      tracking is active (``EN`` is set, the channel is in MC
                            or UPD, its set point is tracked and every rank's
                            oscillator run was started after the last
                            initialization started)
[9]        ``RETRAIN``      an MR4 value crossed a threshold, or a re-acquire ended at
                            its bound or moved more than ``DIST`` while no read gate
                            retrain follows it (``STEP_EN[3]`` clear, or the gate
                            already retrained in this initialization)
[10]       ``SAT``          a write DQ target or a gate and sampler move saturated
[11]       ``BOUND``        an edge acquisition ended at its bound
[12]       ``REM``          a remainder window is due
[23:16]    ``FULL_WINS``    full windows run, saturating at 255
[31:24]    ``REM_WINS``     remainder windows run, saturating at 255
=========  ===============  ===========================================================

``RETRAIN``, ``SAT`` and ``BOUND`` stay set until the channel's next
initialization is accepted. The window counts clear only at reset.

Step numbers and status values:

====  ==================================  ====  ============================
Step  Name                                Code  Step status
====  ==================================  ====  ============================
0     device initialization               0     not run
1     command bus training                1     passed
2     write leveling                      2     failed
3     read gate training                  3     disabled or not built
4     read DQ deskew
5     host read VREF sweep
6     write DQ deskew
7     DRAM DQ VREF sweep
8     oscillator baseline
9     cleanup of a step
10    restore of a trained set point
13    FSP copy step
====  ==================================  ====  ============================

Error codes in ``CH_STATE.ERR``:

====  ====================  ===================================================
Code  Name                  Cause
====  ====================  ===================================================
0     none
1     watchdog              a step exceeded its ``WDOG`` bound
2     no pass               every searched lane found no passing code
3     no eye                the eye job found no eye (2-D sweeps)
4     aborted               software abort
5     cleanup timeout       cleanup exceeded ``WDOG[9]``, the devices were reset
6     bound                 every searched lane hit the probe bound
7     clock                 a set-point change gave up gathering, or a switch
                            took longer than ``T_SW_MAX``
8     untrained             an initialization outside a cold start named an
                            untrained set point above 0
9     reset held            the devices were left in reset, because the channel
                            could not train the target of a change, because its
                            device initialization was stopped, because its codes
                            did not decode at the set point 1 clock, or because
                            a cleanup timed out while the fallback was not
                            allowed
====  ====================  ===================================================

Update handshake errors (a withdrawn phyupd request or a late acknowledge) do
not change ``ERR``. They set the channel's protocol error interrupt and count in
``CH_UPD``.

The interrupt bit ``done`` of a channel is set when its run ends
successfully, and ``failed`` when it ends failed or aborted. Both are set, and
``CH_STATE`` is updated, up to one class gap before ``mc_dfi_init_complete``
rises, because the block waits for its last command's gaps first.

Eye engine registers and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The eye engine is specified in the unit specification. These registers set its
filter and its argmax.

==================  ==============================================================
Field               Meaning
==================  ==============================================================
row-pass taps       five signed 8-bit taps with 6 fractional bits, tap ``k`` weighs
                    the cell ``k - 2`` columns away
column-pass taps    as the row-pass taps, tap ``k`` weighs the cell ``k - 2`` rows
                    away
``VALUE_MARGIN``    a cell is a candidate when it is at least the map maximum minus
                    this margin (and not zero)
``RUN_MARGIN``      a row is in the tie set when its longest candidate run is at
                    least the best run minus this margin (and not zero)
``MIN``             a map maximum below this value means no eye
==================  ==============================================================

The defaults are the taps 4, 16, 24, 16 and 4 in both passes (a gain of one),
a value margin of 1, a run margin of 4 and a minimum of 4. A job reads each
pass's taps when that pass starts and the margins and the minimum when its
argmax starts. Writes are refused while a channel is busy, so they never
change during a job.

``CH_EYE[c]`` takes the result fields of every done pulse of channel ``c``
and sets ``VALID``. A cancelled job leaves it unchanged. ``NO_EYE`` set means
that ``ROW`` and ``COL`` are zero and carry no result.

The map window reads the eye map RAM. Index ``i`` returns bits
``[32*(i mod 4) +: 32]`` of RAM word ``i/4``, so the cell of row ``r`` and
column ``x`` is bits ``[4*(x mod 8) +: 4]`` of index ``16*r + x/8``. The read
waits for a clock in which the engine leaves the RAM free. It takes three wait
states when the RAM is free at once and a few more while a pass or the argmax
runs. While a job fills the map, the fill pauses for the read. During the 256
clocks in which the engine clears the map after reset, the read waits until the
clear ends, after which every cell reads 0. A read while a job runs returns the
word as it is in the RAM at that moment, which mixes the job's phases. Read the
map after the job's done pulse to see the filtered map of that job, which stays
in the RAM until the next job starts.

The row-store window reads the row stores at any time, locked or not. Index
``j`` returns the entry of channel ``j/64`` and row ``j mod 64`` in bits
[15:0], as it was in the first access cycle, with exactly two wait states.
Every entry reads 0x8000 after reset and after a clear of its channel.

Timing and mode-register table
------------------------------

The table holds every timing value, mode-register address, opcode field, lane
and MPC operand that the block uses. None of them is built into the RTL. The
LPDDR4 command encodings on CA are part of the protocol and are fixed in the
RTL. Software loads the table over APB while ``TABLE_VALID`` is clear (or while
no channel is busy), then sets ``TABLE_VALID``. Each entry is 24 bits.

===========  =========================  ==================================================
Index        Entries                    Format
===========  =========================  ==================================================
0x00-0x1F    timing, set point 0        DFI clocks at that set point
0x20-0x3F    timing, set point 1        DFI clocks at that set point
0x40-0x4F    field descriptors          [5:0] MR address, [10:8] lowest bit,
                                        [14:12] width minus one
0x50-0x5F    field bases, set point 0   [7:0] full MR value that a field write starts from
0x60-0x6F    field bases, set point 1   as above
0x70-0x7F    initial MRW list, sp 0     [7:0] value, [13:8] MR address, [16] valid
0x80-0x8F    initial MRW list, sp 1     as above
0x90-0x95    CA feedback lanes          DQ lane that returns CA bit 0 to 5 in CBT
0x96-0x9C    VREF(CA) lanes             DQ lane that carries VREF(CA) bit 0 to 6 in CBT
0x9D         CBT mode lane              DQ lane held high while in CBT
0x9E         VREF(CA) strobe            [0] byte whose DQS latches VREF(CA)
0x9F-0xA0    write-leveling feedback    DQ lane of byte 0 and byte 1
0xA1         ``T_SW_MAX``               longest switch time, DFI clocks
0xA2         ``T_SKEW``                 init skew limit, DFI clocks
0xA3         ``T_SW_CKEL``              CKE low to the switch request, DFI clocks
0xA5         ``T_SW_CKEH``              switch done to CKE high, DFI clocks
0xA4         MR4 temperature field      ``F_TEMP``, field descriptor format as 0x40-0x4F,
                                        read by tracking and compared with ``TRK_MR4``
0xA6         ``T_WLMRD``                [7:0] clocks from the MRW that sets ``F_WRLEV``
                                        to the first DQS pulse
0xA7         ``T_WLO``                  [7:0] clocks from a DQS pulse to its level on
                                        ``phy_dq_sample``
0xAF         ``GATE_OFFSET``            [6:0] taps by which the read gate is placed
                                        before the DQS edge (not a time)
0xA8-0xAE    MPC operands               [6:0] operand of ZQ start, ZQ latch, oscillator
                                        start, oscillator stop, read FIFO, write FIFO,
                                        read DQ calibration
0xB0         ``REF_POSTPONE``           [3:0] most REFab that a rank may be owed in a
                                        warm start (``P``, 8 for LPDDR4)
0xB1         ``WR_FIFO_BURSTS``         [2:0] write-FIFO bursts per round of a write
                                        probe, 0 acts as 1 and above 4 as 4
0xB2         ``T_HVREF``                [7:0] clocks from a change of the host VREF
                                        code to the next burst
0xB3         ``REF_PULLIN``             [3:0] most REFab that a rank may be ahead in a
                                        warm start (8 for LPDDR4)
0xB4         ``REF_BACK_CBT``           [3:0] way back of a leave of CBT for refresh,
                                        in ``T_REFI``
0xB5         ``REF_BACK_WL``            [3:0] way back of a leave of write leveling
                                        for refresh, in ``T_REFI``
===========  =========================  ==================================================

All other indices below 192 are reserved, read back what was written and are
not used. Entries 0xA6, 0xA7 and 0xB2 are used at both set points, so give
them in DFI clocks of the faster set point. The default test table holds 8 in
``T_HVREF``. A write of ``F_VREF_DQ`` waits ``T_VREFCA_LONG``, which covers
tVREF_LONG of both VREF(CA) and VREF(DQ).

The entries 0xA1 to 0xA5 are block-wide. The block counts them in clocks at
whatever set point the clock runs at, so give each one for the faster clock.
``T_SW_MAX`` bounds the switch from the change of ``clk_sp_req`` to the
registered ``clk_sp_cur`` matching, counting only clocks that run.
``T_SKEW`` is the longest time that the controller takes to start every
channel of a change, from the first fall of ``mc_dfi_init_start`` that names
the new set point to the last. ``T_SW_CKEH`` covers the devices' frequency
change and their CKE exit times (tFC and tXP at the faster clock).

The timing entries that the block applies at any moment are those of the set
point that the clock runs at, which differs from the set point being trained
while the clock is borrowed.

Timing entries (offset within a set point's block, in DFI clocks of that set
point). The block waits at least this long. Where an entry is a gap "to the
block's next command", the block also applies it to the controller's last
command before a window.

======  ==================  ========================================================
Offset  Name                Minimum time
======  ==================  ========================================================
0       ``T_INIT1``         ``RESET_n`` low
1       ``T_INIT3``         ``RESET_n`` high to CKE high
2       ``T_INIT5``         CKE high to the first MRW
3       ``T_ZQCAL``         ZQ start to ZQ latch
4       ``T_ZQLAT``         ZQ latch to the next command
5       ``T_MRW``           MRW to the next MRW
6       ``T_MRD``           MRW to any other command
7       ``T_MRR``           MRR to the next command
8       ``T_RDLAT``         a phase of ``phy_dfi_rddata_en`` to the same phase of ``phy_dfi_rddata_valid``
9       ``T_CACKEL``        CBT-entry MRW to CKE low
10      ``T_CAENT``         CKE low to the first VREF(CA) strobe or CS pulse
11      ``T_DSTRAIN``       VREF(CA) value on DQ to the strobe
12      ``T_DHTRAIN``       strobe to a change of the VREF(CA) value
13      ``T_VREFCA_LONG``   strobe to the next CS pulse or to CKE high
14      ``T_VREFCA_SHORT``  as above, for a change of one VREF step
15      ``T_CACD``          CS pulse to the next CS pulse in CBT
16      ``T_ADR``           CS pulse to valid feedback on DQ
17      ``T_XCBT``          CKE high to the CBT-exit MRW
18      ``T_CAEXT``         CBT-exit MRW to the next command
19      ``T_CKE``           minimum CKE high or low time
20      ``T_XP``            CKE high to the next command outside CBT
21      ``T_RFCAB``         REFab to the next command
22      ``T_REFI``          refresh interval
23      ``T_RD_GAP``        controller READ to the block's next command
24      ``T_WR_GAP``        controller WRITE to the block's next command
25      ``T_ACT_GAP``       controller ACT to the block's next command
26      ``T_PRE_GAP``       controller PRE to the block's next command
27      ``T_MPC``           MPC to the next command, except an MPC that returns a
                            read burst (read DQ calibration or read FIFO), which
                            ``T_MRR`` times like an MRR
28      ``T_PHYUPD_RESP``   longest wait for ``mc_dfi_phyupd_ack``
29      ``T_TAPS_PER_CK``   delay taps in one CK period (not a time), for the
                            gate's coarse carry in tracking
30      ``T_OSC_RUN``       DQS oscillator start to the first read of its count
31      ``T_WRLAT``         issue clock of an MPC write-FIFO command to its first
                            ``phy_dfi_wrdata_en`` clock, exactly
======  ==================  ========================================================

``T_WRLAT`` is an exact time, not a minimum, and 0 acts as 1. It is not a wait
index, because a wait index of 31 means no wait. The block's next read after
a write-FIFO command waits ``T_WR_GAP`` from that command's issue clock, and
every other command waits ``T_MPC`` as after any MPC. Give ``T_WR_GAP`` at
least ``T_WRLAT + 2`` plus the devices' write-to-read turnaround.

Field descriptors (offset within 0x40):

======  ==================  =========================================
Offset  Field               Use
======  ==================  =========================================
0       ``F_CBT``           CBT mode enable
1       ``F_FSP_WR``        frequency set point written
2       ``F_FSP_OP``        frequency set point operated
3       ``F_VRCG``          VREF current generator
4       ``F_WRLEV``         write leveling enable
5       ``F_VREF_CA``       VREF(CA) setting and range
6       ``F_VREF_DQ``       VREF(DQ) setting and range
7       ``F_OSC_LSB``       DQS oscillator count, low byte
8       ``F_OSC_MSB``       DQS oscillator count, high byte
9       ``F_REF_RATE``      refresh rate
10-13   ``F_RDQ_*``         read DQ calibration patterns and inversion
14      ``F_OSC_RUNTIME``   DQS oscillator run time
======  ==================  =========================================

To write a field at set point ``s``, the block sends MRW to the field's MR
address with the data ``(BASE_s & ~mask) | ((value << lowest) & mask)``, where
``mask`` covers the field's bits and ``BASE_s`` is the field's base entry.

File format
~~~~~~~~~~~

The testbench and the device model read the table from a text file. Each
non-empty line holds an index and a value in hexadecimal, separated by white
space, optionally followed by ``#`` and a comment. Lines that start with ``#``
are comments. Entries that the file omits are zero. The default test table is
``dv/tests/cases/table_default.txt``.

The default test table carries JEDEC-derived LPDDR4X values at 4266 MT/s for
set point 1 and at 1600 MT/s for set point 0 for every time that the training
loops repeat. It shortens the power-up waits ``T_INIT1``, ``T_INIT3`` and
``T_INIT5`` to a few hundred clocks so that simulations stay short. With
production values (200 us, 2 ms and 2 us) a cold start takes about 1.17
million more DFI clocks at 533 MHz. Production values come from the JEDEC
LPDDR4 specification.

Results store
-------------

The results store holds one set of 64 slots of 16 bits for every channel, rank
and set point. You read it through the ``RESULTS`` window, where word ``a`` is
``{channel[1:0], rank, set point, slot[5:0]}``. In the small build the rank bit
must be zero.

=======  ================================  ===========================================
Slot     Contents                          Format
=======  ================================  ===========================================
0-5      CA bit 0 to 5 delay               [6:0] code
6        CS delay                          [6:0] code
7-8      write DQS, byte 0 and 1           [6:0] code
9-10     read gate fine, byte 0 and 1      [6:0] code
11-12    read gate coarse, byte 0 and 1    [3:0] whole CK
13-14    tracking sampler, byte 0 and 1    [6:0] code
15-32    read DQ lanes 0 to 17             [6:0] code
33-50    write DQ lanes 0 to 17            [6:0] code
51       VREF(CA)                          [6:0] MR12 code
52       VREF(DQ)                          [6:0] MR14 code
53       host read VREF                    [6:0] code
54       CBT chosen point                  [5:0] row, [14:8] column
55       CBT eye status                    [3:0] eye maximum, [4] no eye,
                                           [14:8] rows that were not empty
56-61    CA bit 0 to 5 re-centering edges  [6:0] left, [7] clipped low,
                                           [14:8] right, [15] clipped high
62       CS re-centering edges             as slots 56 to 61
63       valid mark                        0xA5C3 when the set is complete
=======  ================================  ===========================================

A channel writes its result set when its training completes, rank 0 first,
and writes the valid mark of each rank last. On a failed run it writes
nothing, so an earlier complete set stays valid.

Once a channel has started to write its result set, the write runs to the
last rank's valid mark, and the set point is then marked trained. A software
abort, a watchdog expiry or a rise of ``mc_dfi_init_start`` during the write
takes effect only after that. The abort is ignored, as an abort with no
running step is, and no watchdog runs during the write. A new
initialization is handled as if it had come in the clock after the set point
was marked trained. A stored set is therefore never a mix of two trainings. Setting ``CTRL.RETRAIN`` erases nothing. It only makes the next
start train instead of restore.

The edge search status flags are bit 0 no pass, bit 1 clipped low, bit 2
clipped high and bit 3 probe bound reached.

Slots 7 to 14 hold the codes that write leveling and read gate training
placed, or the codes that the rank had before when these steps are disabled.
Slots 15 to 50, 52 and 53 hold the codes that the DQ steps (4 to 7) placed,
with the same rule. The host VREF code is one per channel. It is slot 53 of
rank 0, and slot 53 of rank 1 is not used.
Slots 54 to 62 record the rank's last command bus training at the set point
of the set. The block keeps this record per rank and set point. Reset clears
it, a successful command bus training step at a set point replaces that set
point's record, and a restore of a set point reloads it from the store. A run
with command bus training disabled therefore writes the record that its own
set point already had, and leaves the other set point's record unchanged. The row and
column are the eye job's choice, the eye maximum is its filtered value there,
and the row count covers the rows of the sweep whose row store entry was not
empty. A stored set always has the no eye bit clear, because a run with no
eye fails and writes nothing. Slots 0 to 6 and 51 hold the trained CA, CS and
VREF(CA) codes themselves.

Where requests meet
-------------------

=============================================  ==============================================
Requests on one resource                       Outcome
=============================================  ==============================================
APB read of ``RESULTS``, channel writes and    One port, served round-robin over APB and the
restore reads of the results store             channels, one request per clock. APB waits,
                                               and the order among channels is free
Two channels ask for the eye engine            Round-robin from the channel after the one
                                               served last, one job at a time. Each channel
                                               has at most one job queued or running
A channel writes, clears or asks for a job     Ignored while the channel's job is queued or
                                               running (``eye_row_lock``)
A channel writes its row store and asks for    The write lands first and the job sees it
a job in one clock
A channel cancels its eye job and the job      A cancel while the lock is high wins, so no
ends in one clock                              done pulse follows
APB read of ``EYE_MAP`` while an eye job       The engine's own RAM accesses go first, the
runs                                           fill pauses for the read, and the read sees
                                               the RAM as it is at that moment
APB read of ``EYE_MAP`` in the map clear       The read waits until the clear ends
after reset
Two or more channels ask for the stagger       The first of them at or after the rotating
grant in one clock                             pointer wins (the lowest number after reset),
                                               and the pointer moves past it. The others
                                               keep asking
``mc_dfi_ctrlupd_req`` while the channel's     Not acknowledged. The channel keeps its own
own phyupd request is pending                  request until the acknowledge or the timeout
``mc_dfi_ctrlupd_req`` and the grant in the    The ctrlupd request is checked for the fit
same clock, no phyupd request pending          and no phyupd request is raised
``mc_dfi_ctrlupd_req`` with no update due      Not acknowledged
``mc_dfi_ctrlupd_req`` falling in the clock    No window is taken. The acknowledge falls in
in which the acknowledge rises                 the next clock, and a controller command of
                                               that clock passes to the PHY
``mc_dfi_phyupd_ack`` in the clock in which    The acknowledge grants the window
the request has been high for
``T_PHYUPD_RESP`` clocks
``mc_dfi_phyupd_ack`` rising in the clock of   Ignored as a late acknowledge, with the
the withdrawal or later                        protocol error interrupt and a count in
                                               ``CH_UPD.LATE_ACKS``
``mc_dfi_init_start`` while a phyupd request   The initialization is accepted and the
is pending                                     request falls, with no protocol error
``mc_dfi_init_start`` during an update         Tracking stops at once. The window's commands
window                                         in flight finish, the window ends, then INIT
                                               starts
``mc_dfi_init_start`` naming a set point       The initialization waits until the change
other than a running change's target           has ended, then starts
An initialization naming the target, accepted  It waits until the change has ended, then
after the change has gathered                  runs without a switch
A channel's update window falls due during a   No window opens until the change has ended
change
Software abort during an update window         Ignored. The window runs to its release
``mc_dfi_init_start`` during a step            The step is aborted with cleanup, then the
                                               sequence restarts
Software abort in the same clock as the        The step's completion wins and the abort is
step's completion                              ignored. An abort while ``CH_STATE.STEP``
                                               shows 12 or 15 (no step runs) is ignored
Software abort during a restore                The restore stops before its next command or
(``CH_STATE.STEP`` = 10)                       delay request, as at the expiry of
                                               ``WDOG[9]``, and the run completes failed with
                                               ``ABORTED`` set
Software abort or ``WDOG[0]`` expiry during    The initialization stops, the devices are
the device initialization                      driven into reset, and the run completes
                                               with the reset held code. An abort counts
                                               from the clock in which the initialization
                                               starts, one clock before ``CH_STATE.STEP``
                                               shows 0
Software abort or ``mc_dfi_init_start``        The write runs to the last valid mark first.
while a channel writes its result set          The abort is ignored, and the initialization
                                               is handled after the set point is marked
                                               trained
Software abort while the channel's eye job     The channel cancels the job and no done pulse
is queued or running                           follows. The engine goes on with the next
                                               queued job
APB write to the table or configuration        Refused with ``pslverr``
while a channel is busy
APB write of ``TABLE_VALID`` and a channel     A channel is busy only once ``TABLE_VALID``
accepting ``mc_dfi_init_start`` in one clock   is set, so the write completes first
Two channels finish in one clock               Both ``IRQ_STATUS`` bits are set
Software clears an ``IRQ_STATUS`` bit in the   The bit stays set
clock the block sets it
=============================================  ==============================================

Invariants
----------

The testbench checks these at all times.

* No command on the PHY side violates the table, the controller's commands
  included.
* Delay and VREF codes at the PHY change only while the channel is in INIT or
  UPD.
* Exactly one engine owner exists per channel, and at most one channel holds
  an update window.
* Every step ends within its watchdog bound plus the cleanup bound.
* Every abort or reset path leaves the devices out of CBT with VREF(CA) at
  the committed value of the step's FSP copy from before the step, or at the
  device default after a reset.
* A result set read back from the store holds the values of exactly one
  training run of its rank and set point.
* A command goes out at a set point's clock only while the rank's CA and CS
  codes are trained for that set point, or while the clock runs at set point
  0.
* Every rank that is not held in reset has CKE low while ``clk_sp_req``
  differs from the registered ``clk_sp_cur``, and ``clk_sp_req`` changes only
  at a barrier that every channel of the change has reached.
* Every abort path of write leveling leaves ``F_WRLEV`` cleared, and the
  block sends no command other than MRW while a rank is in write leveling.
* Every abort path of the VREF sweeps leaves the host VREF code and the
  devices' VREF(DQ) at the value saved before the step, and every read and
  write DQ code at its value from before the step.
