Marettimo-PTP user guide
========================

Marettimo-PTP sits between the MACs and the PCSs of up to eight 25GbE ports.
It timestamps every PTP event frame in both directions, can rewrite one-step
Sync frames on transmit, and pairs the messages of one reference port into
offset and mean path delay. From these it closes a frequency loop, which
steers the board's jitter-cleaner PLL through a fractional frequency word
(FFW), and a time loop, which steers its own time of day (TOD). Firmware
controls the block over APB4 and reads timestamps from per-port record FIFOs.

Port timing and register fields are defined in ``interface.rst`` and
``registers.csv``, and the internal arithmetic in ``spec.rst``.

Integration
-----------

Parameters and files
~~~~~~~~~~~~~~~~~~~~

The top module is ``mto_top``. Its parameters can be read back from
``PARAMS``.

=================  =======  ========  ==========================================
Parameter          Default  Range     Effect
=================  =======  ========  ==========================================
``NUM_PORTS``      4        1 to 8    Ethernet ports
``DDMTD_LOG2N``    14       10 to 16  N. Sets the helper clock offset and the
                                      epoch of 2^N core cycles
``TS_FIFO_DEPTH``  16       8 to 64   Entries of each record FIFO, a power of
                                      two
=================  =======  ========  ==========================================

==============================  ================================================
File                            Use
==============================  ================================================
``rtl/mto.f``                   The whole design, with ``+incdir+rtl`` and the
                                unit lists
``dv/models/models.f``          Simulation model of the ASAP7
                                ``fakeregfile_64x64`` macro
``syn/mto.sdc``                 Clocks, port budgets and crossing bounds
``sw/mto_regs.h``               C offsets, masks and reset values, with the
                                reset of ``DGL_WIN`` as a macro of N
==============================  ================================================

Memories up to 4,096 bits are built from flops, and larger ones from
``fakeregfile_64x64`` macros, so a build with large record FIFOs needs the
macro model in simulation and the macro in the PDK. The SDC reads
``ddmtd_log2n`` as a constant, so you must edit it by hand when N is not 14.
``sw/mto_regs.h`` is generated from ``registers.csv`` by ``make regs`` and
must not be edited.

Clocks
~~~~~~

=============  ===============================================================
Clock          Requirement
=============  ===============================================================
``clk``        390.625 MHz (T = 2.56 ns) from the jitter-cleaner PLL that
               takes the FFW. The TX MII of every port and the APB4 bus run
               on it.
``hclk``       ``clk`` x (1 - 2^-N), derived from the same oscillator as
               ``clk``, so it follows every FFW change. At N = 14 its period
               is 2560.156 ps.
``rx_clk[p]``  Recovered RX clock of port p, nominally 390.625 MHz. The RX MII
               of port p runs on it.
=============  ===============================================================

The DDMTD phase is measured against ``hclk``, so an ``hclk`` that is not
locked to ``clk`` at exactly this ratio gives wrong phases. Every crossing
between these clocks is made inside the block.

Resets
~~~~~~

Each clock domain has its own synchronous, active-high reset, which you must
synchronize to its clock before it reaches the block. Hold each reset for at
least three cycles of its clock. The resets can be released in any order,
and the testbench releases ``hrst``, then ``rx_rst``, then ``rst``.

=============  ===================================  ==========================
Reset          While it is asserted                 After it
=============  ===================================  ==========================
``rst``        TX MII outputs drive Idle,           Every register, counter,
               ``m_ffw_valid`` is low,              FIFO and loop is at its
               ``s_apb_pready`` is low and the      reset value. You must
               RX crossing FIFOs drop their         configure the block and
               words.                               acquire the time again.
``rx_rst[p]``  Port p drives Idle towards its MAC   The port resumes with no
               and writes nothing into its          firmware action. Records
               crossings. Timestamps of frames in   already in its RX FIFO
               flight are discarded without being   stay.
               counted.
``hrst``       DDMTD tags stop. A port can lose     A lost phase is valid
               its valid phase. When its first      again after a new
               beat edge after the release comes    frequency estimate and
               before that of ``clk``, the phase    two good samples.
               is unchanged and can stay valid.     ``DGL_WIN`` is sent again
                                                    on its own.
=============  ===================================  ==========================

After ``rst`` the current TOD on ``m_tod_*`` is zero up to cycle 14 and then
counts from zero. The FFW output counts the PLL as being at zero and offers
nothing until the servo moves the word, so reset the PLL's word together with
``rst`` to avoid a jump at the first transfer.

MII
~~~

Every port has a 64-bit XGMII-coded MII in each direction with one word per
cycle and no valid or backpressure. Port p uses ``[64*p +: 64]`` of the data
buses and ``[8*p +: 8]`` of the control buses. The start character must be
on lane 0 or lane 4.

=========  =============================  ===================================
Path       Connection                     Latency
=========  =============================  ===================================
RX         PCS RX to ``s_rx_*``,          2 ``rx_clk[p]`` cycles
           ``m_rx_*`` to MAC RX
TX         MAC TX to ``s_tx_*``,          13 ``clk`` cycles
           ``m_tx_*`` to PCS TX
=========  =============================  ===================================

Drive Idle into unused ports. ``link_up[p]`` is asynchronous and comes from
the PCS. ``RX_LAT[p]`` and ``TX_LAT[p]`` are the PHY latencies for lane 0,
measured from the ``rx_clk`` edge that samples a word on ``s_rx_data`` and
from the ``clk`` edge that launches a word on ``m_tx_data``. The block adds
0.32 ns for each lane.

FFW to the PLL
~~~~~~~~~~~~~~

``m_ffw_data`` is a signed 40-bit word, and the PLL must set the core
frequency to nominal x (1 + FFW x 2^-48). A word is transferred in a cycle
where ``m_ffw_valid`` and ``m_ffw_ready`` are both high, and it holds while
``m_ffw_valid`` is high and ``m_ffw_ready`` is low. The servo computes one
word per epoch and offers it only when it differs from the last accepted
one. The PLL can take it with a few cycles of latency (the testbench plant
takes 1 to 6). If the word is still waiting at the next epoch,
``IRQ_STATUS.ffw_wait`` is set.

Outputs
~~~~~~~

==============  =============================================================
Output          Behaviour
==============  =============================================================
``m_tod_*``     TOD(c) during cycle c, the time of rising edge c. 48-bit
                seconds, 30-bit nanoseconds and a fraction in 2^-32 ns.
``pps``         High for ``PPS_WIDTH`` core cycles from the core edge
                nearest each whole second of the TOD.
``per_out``     High for ``PER_WIDTH`` core cycles from the core edge nearest
                each ``PER_START`` + k x ``PER_PERIOD``, while
                ``PER_CTRL.enable`` is set.
``irq``         Level high from a flop while an enabled status bit is set.
==============  =============================================================

Once the block is aligned, core edges fall on the TOD's 2.56 ns grid, so a
due time on that grid leaves with no rounding error.

APB4
~~~~

The completer has a 12-bit address and no wait states. ``s_apb_pslverr`` is
raised for an address outside the map, a write to a read-only register, and a
shadow write or commit request while a commit is pending. Such a transfer
changes nothing. Writes honour ``s_apb_pstrb``, and ``COMMIT`` and ``SNAP``
act only when byte lane 0 is written.

Programming
-----------

Shadow bank and commit
~~~~~~~~~~~~~~~~~~~~~~

Every configuration register (access SH) is written into a shadow bank and
takes effect only at a commit. You write the shadow registers, then write
``COMMIT`` = 0x1. The request is range checked at once. When a field is out
of range, ``COMMIT_STS.refused`` is set, ``COMMIT_STS.field`` holds the word
offset (offset / 4) of the lowest failing register, and nothing changes.
Otherwise ``COMMIT_STS.pending`` is set, and at the next epoch boundary the
whole shadow bank is copied into the active bank, ``GEN`` increments and
``COMMIT_STS.applied`` is set. While a commit is pending, shadow writes and
further commits are refused, so wait for ``applied`` before the next write.

Every commit changes the generation. Records that straddle the commit are
counted as FILTERED, and a Sync or Delay_Req held across it is released by
its Follow_Up or Delay_Resp without a pair, so the exchange loses at most one
Sync pair and one delay pair. The delay filter, the outlier gates and the
offset prediction keep their state, and the delay filter is shifted by the
change in mean path delay that new latencies cause. A change of
``REF_PORT``, ``DOMAIN``, ``MASTER_*`` or ``OWN_ID_*``, and a commit with a
step, restart the exchange instead. The delay filter is then seeded again from
the next delay sample, both gates take their next sample as a seed, and no
offset is formed until a Sync and a complete Delay_Req and Delay_Resp exchange
have been seen.

First lock
~~~~~~~~~~

The sequence below is the one the closed-loop testbench runs. Your PTP stack
sends Delay_Req messages through the MAC of the reference port with
sourcePortIdentity ``{OWN_ID_HI, OWN_ID_LO, REF_PORT + 1}``. The exchange
keeps the last four Delay_Reqs, so a Delay_Resp can come late or out of
order. A fifth Delay_Req sent before any of them is answered evicts the
oldest (``XCNT`` DREQ_EVICT), and one left unanswered for ``EXCH_TIMEOUT``
epochs is dropped (DREQ_EXPIRE).

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - Step
     - Action
     - Registers
   * - 1
     - Release the resets and check the block.
     - Read ``ID`` (0x4D545031) and ``PARAMS``.
   * - 2
     - Write the identities and the domain.
     - ``REF_PORT``, ``DOMAIN``, ``MASTER_ID_HI``, ``MASTER_ID_LO``,
       ``MASTER_PORT``, ``OWN_ID_HI``, ``OWN_ID_LO``
   * - 3
     - Write the latencies of every port in use, in 2^-16 ns.
       ``ASYM`` is half of the master-to-slave delay minus the
       slave-to-master delay, as a signed value.
     - ``RX_LAT[p]``, ``TX_LAT[p]``, ``ASYM[p]``
   * - 4
     - Check the deglitch window. It resets to 2^(N-6) for the built N
       (see the table below), which is the window the closed-loop
       testbench uses, so you write it only to change it.
     - ``DGL_WIN``
   * - 5
     - Write the gains, limits and thresholds from the tables below.
     - ``FLL_GAIN`` to ``UNALIGN_THR``, ``DLY_FILT``
   * - 6
     - Write the pulse widths and the period of the periodic output. Leave
       it disabled for now.
     - ``PPS_WIDTH``, ``PER_PERIOD``, ``PER_WIDTH``
   * - 7
     - Enable the servo alone and commit. Wait for ``applied``.
     - ``CTRL`` = 0x1, ``COMMIT`` = 0x1, poll ``COMMIT_STS``
   * - 8
     - Start the Delay_Req messages and drain the record FIFOs from now on.
     - See Record FIFOs
   * - 9
     - Wait for the first offset. A new offset increments
       ``XCNT[7]`` (OFFSETS). An offset beyond two seconds sets
       ``SERVO_STS.ofs_big`` instead.
     - ``XCNT[7]``, ``SERVO_STS``, ``OFFSET_HI``, ``OFFSET_LO``,
       ``BIG_OFS_SEC``, ``BIG_OFS_NS``
   * - 10
     - Step the TOD by minus the offset (see Commanded step), wait for the
       next offset, and repeat until it is small. The testbench steps
       while the offset exceeds 100 ns and waits 20 us after each step.
     - ``STEP_*``, ``COMMIT`` = 0x3
   * - 11
     - Program a first due time on the 2.56 ns grid ahead of the TOD, enable
       the periodic output, the time loop and the alignment, and commit.
       Change ``PER_START`` and ``PER_PERIOD`` only while the periodic
       output is disabled.
     - ``PER_START_SEC_HI``, ``PER_START_SEC_LO``, ``PER_START_NS``,
       ``PER_CTRL`` = 0x1, ``CTRL`` = 0x7, ``COMMIT`` = 0x1
   * - 12
     - Wait for lock and alignment.
     - ``SERVO_STS.locked`` (bit 4) and ``SERVO_STS.aligned`` (bit 5), or
       the ``lock`` and ``align`` interrupts
   * - 13
     - Check the reference from time to time.
     - ``SERVO_STS.ref_ok``, ``PORT_STS[p]``, ``FDET[p]``, ``XCNT``

``DGL_WIN`` resets to these values in helper cycles:

=====  ====  ====  ====  ====  ====  ====  ====
N      10    11    12    13    14    15    16
=====  ====  ====  ====  ====  ====  ====  ====
Reset  16    32    64    128   256   512   1024
=====  ====  ====  ====  ====  ====  ====  ====

Instead of steps 9 and 10 you can set the TOD from a time source outside
PTP. Write ``SNAP`` = 0x1, read ``SNAP_SEC_HI`` to ``SNAP_FRAC``, and step
by the difference between the source's time at the capture and the captured
TOD.

The servo starts in FLL, which pulls the core frequency in from ``FDET`` of
the reference port, and hands over to phase lock once the frequency error is
below 2^(37-N) in units of 2^-40 and the port has a valid phase. ``locked``
needs ``LOCK_CNT`` consecutive epochs with the phase error below
``LOCK_PH_THR``, and also the offset below ``LOCK_OFS_THR`` once the time
loop is on. ``aligned`` needs ``locked`` and ``LOCK_CNT`` epochs with the
residue of the TOD against the clock grid below ``ALIGN_THR``.

Set ``UNLOCK_PH_THR`` to at least twice ``ALIGN_MAX``/alpha. Alignment moves
the setpoint by up to ``ALIGN_MAX`` per epoch, and the phase loop lags such a
ramp by about ``ALIGN_MAX``/alpha while it starts, so a lower threshold can
clear ``locked`` when alignment begins. With the values below the lag is
40 ps against an unlock threshold of 80 ps.

Gains
^^^^^

A gain register holds a 16-bit mantissa in bits 15:0 and a signed 7-bit
shift in bits 22:16, and its value is mant x 2^-shift. The testbench derives
every gain from N as follows. The loop equations behind them are in
``verification.rst``.

==============  ====  =======  ===========  ======================================
Register        mant  shift    At N = 10    Effect
==============  ====  =======  ===========  ======================================
``FLL_GAIN``    1     -7       0x00790001   Half the measured frequency error
                                            per update
``FREQ_KP``     1     N - 13   0x007D0001   alpha = 1/8 per epoch
``FREQ_KI``     1     N - 9    0x00010001   beta = 1/128 per epoch
``TIME_KP``     1     2        0x00020001   A quarter of each offset is slewed
``TIME_KI``     1     N - 25   0x00710001   1/64 of the full-rate correction
``ALIGN_GAIN``  1     3        0x00030001   1/8 of the residue per epoch
==============  ====  =======  ===========  ======================================

Limits, thresholds and outputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These are the values of the closed-loop testbench. Registers not listed keep
their reset values, so the outlier gates and the exchange timeout are off.

====================  ============  =========================================
Register              Value         Meaning
====================  ============  =========================================
``FFW_MAX``           0x0D1B7176    200 ppm
``FFW_DMAX``          0x80000000    7.6 ppm per epoch
``SLEW_MAX``          0x00100000    16 ns of slew per 2^N cycles
``ALIGN_MAX``         0x00800000    5 ps of alignment per epoch
``TRIM_MAX``          0x002A0000    About 1 ppm of TOD rate
``LOCK_PH_THR``       0x01000000    10 ps
``UNLOCK_PH_THR``     0x08000000    80 ps
``LOCK_OFS_THR``      0x00010000    1 ns
``UNLOCK_OFS_THR``    0x00100000    16 ns
``LOCK_CNT``          8             Epochs
``ALIGN_THR``         0x01000000    10 ps
``UNALIGN_THR``       0x04000000    40 ps
``DLY_FILT``          3             Delay filter weight of 1/8
``PPS_WIDTH``         1000          Core cycles
``PER_PERIOD``        4096          ns, 1600 core cycles
``PER_WIDTH``         64            Core cycles (reset value)
====================  ============  =========================================

``DLY_GATE`` and ``OFS_GATE`` reject delay and offset samples that differ
from the filtered delay or the last offset by more than the gate (in
2^-16 ns). ``RESEED_CNT`` consecutive rejections seed the gate again.
``EXCH_TIMEOUT`` sets the number of epochs without an offset after which the
reference counts as lost. The lock tests leave all four at their reset
values. The exchange fault and reference loss tests enable all four, and the
Delay_Req rate test and ``reconfig_commit_loss`` set ``EXCH_TIMEOUT`` alone
(see ``verification.rst``).

Record FIFOs
~~~~~~~~~~~~

Every port has an RX and a TX record FIFO. Each event frame with good status
gives one record, and general messages give none. The servo takes its records
directly from the timestamp paths, so the host FIFOs can be drained at any
pace without affecting the loops. A record is read as four words, and the
read of word 3 pops it.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - Step
     - Action
     - Registers
   * - 1
     - Read the level.
     - ``RXLVL[p]`` (0xC10 + 0x40 x p) or ``TXLVL[p]`` (0xC30 + 0x40 x p)
   * - 2
     - For each record, read words 0 to 3. Word 0 bit 3 is set when a
       record is present, and an empty FIFO reads zero.
     - ``RXREC[p][w]`` (0xC00 + 0x40 x p + 4 x w) or ``TXREC[p][w]``
       (0xC20 + 0x40 x p + 4 x w)
   * - 3
     - Form the timestamp. Seconds are word 1 bits 15:0 above word 2,
       nanoseconds are word 3 bits 29:0, and word 1 bits 31:16 are the
       fraction in 2^-16 ns.
     -
   * - 4
     - Check the counters now and then. For every port and direction, seen
       = read + waiting + dropped.
     - ``CNT[p][k]``, ``XCNT[k]``

Word 0 also carries the sequenceId, domainNumber and messageType, so you can
match a record to its frame. The coarse bit of an RX record is set when the
port had no valid DDMTD phase. The other RX records are accurate only while
the core and RX frequencies are steady, as in phase lock. After a step of
either frequency, such as an FFW step of the FLL, they can be off by up to
half a cycle, and by a cycle more when the merge takes the wrong counter
copy, for about four beat periods, until the tracker clears the phase and the
coarse bit shows it, and they are within 200 ps from about eight beat
periods after the step (``spec.rst``, DDMTD and phase, gives the bounds). A record that arrives at a full FIFO is dropped and
counted in ``RX_DROP`` or ``TX_DROP``. To keep room in the TX FIFOs, you can
stop edited one-step Syncs from giving records with
``TX_CTRL.one_step_norec``, because their timestamp is already in the frame.
One-step editing itself is enabled per port with ``TX_CTRL.one_step_en``.

Interrupts
~~~~~~~~~~

The interrupt registers are outside the shadow bank, so writes take effect
at once, even while a commit is pending. Reset clears every status and
enable bit.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - Step
     - Action
     - Registers
   * - 1
     - Clear stale status, then enable the sources you want.
     - Write 0xFFFFFFFF to ``IRQ_STATUS`` and ``IRQ_FIFO_STATUS``, then
       write ``IRQ_ENABLE`` and ``IRQ_FIFO_ENABLE``
   * - 2
     - On ``irq``, read both status registers.
     - ``IRQ_STATUS`` (0x028), ``IRQ_FIFO_STATUS`` (0x034)
   * - 3
     - Serve each source. For a non-empty FIFO, drain it first.
     - As for the source
   * - 4
     - Write 1 to each bit you have served. Bits written 0 are unchanged.
     - ``IRQ_STATUS``, ``IRQ_FIFO_STATUS``

``ref_range``, ``rx_nonempty`` and ``tx_nonempty`` are levels. A write of 1
does not clear such a bit while its condition holds, so empty the FIFO or
wait for the reference before you clear it. Every other source is an event
and is never lost, because a set and a clear in the same cycle leave the bit
set. A status bit is set one cycle after its source and ``irq`` follows one
cycle later. ``IRQ_RAW`` and ``IRQ_FIFO_RAW`` show the set conditions of the
current cycle.

Commanded step
~~~~~~~~~~~~~~

A step adds a signed amount to the TOD at an epoch. Split the amount into
signed seconds and a non-negative remainder below one second, so that a step
of -1 ns is -1 s plus 999,999,999 ns.

.. list-table::
   :header-rows: 1
   :widths: 5 45 50

   * - Step
     - Action
     - Registers
   * - 1
     - Write the seconds as a signed 48-bit value.
     - ``STEP_SEC_HI`` (bits 47:32), ``STEP_SEC_LO`` (bits 31:0)
   * - 2
     - Write the remainder.
     - ``STEP_NS`` (0 to 999999999), ``STEP_FRAC`` (2^-16 ns)
   * - 3
     - Request the commit with the step.
     - ``COMMIT`` = 0x3
   * - 4
     - Wait for ``applied``.
     - ``COMMIT_STS``

The step is applied at the epoch that applies the commit, and it cancels any loop
slew still remaining (a pending step stays). A commit without ``COMMIT.step`` leaves the TOD alone
even though the ``STEP_*`` registers keep their values. After a step, PPS
waits for the next whole second, and the periodic output skips the due times
it has passed without firing. A ``SNAP`` capture in the cycle of the step
returns the TOD before the step. The steps in the tests were made with the
time loop and the alignment off (``CTRL`` = 0x1), as in the first-lock
sequence, and you should do the same.

Reconfiguration
~~~~~~~~~~~~~~~

You can change limits and thresholds while the block is locked. Write the
shadow registers and commit. The new values are used by the loop update of
the epoch that applies the commit.

You can change gains while locked. At the first phase-locked update after a
commit that changed ``FREQ_KP``, the difference of the old and new
proportional terms is moved into the frequency integrator, so the FFW holds
and moves only by the integral term of the new error. A ``FREQ_KI`` change
needs no transfer. A ``TIME_KP`` or ``TIME_KI`` change keeps the trim and its
integrator and applies from the next offset.

You can re-trim ``RX_LAT``, ``TX_LAT`` and ``ASYM`` of the reference port
while locked. The commit turns the offset change they cause into a pending
step, which the TOD drains at up to half of ``SLEW_MAX`` per epoch while the
time loop keeps working. Every timestamp carries the part still to come, so
the offsets and the lock hold through the change. ``PSTEP_HI`` and
``PSTEP_LO`` show what is left. A step keeps the pending step, because
``OFFSET`` already excludes it.

To move to another reference port, qualify it first on the candidate
channel:

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Step
     - Action
     - Registers
   * - 1
     - Set the candidate port, enable it and give the new master's identity.
       Send Delay_Reqs on the candidate port too. Commit.
     - ``CAND_CTRL``, ``CAND_MASTER_*``
   * - 2
     - Wait until the candidate has offsets (``CAND_STS.valid``, and a
       count that suits your filter), and check ``CAND_OFS`` and
       ``CAND_MPD``.
     - ``CAND_STS``, ``CAND_OFS_*``, ``CAND_MPD``
   * - 3
     - Write ``REF_PORT`` and ``MASTER_*`` of the new master (equal to
       ``CAND_MASTER_*``) and commit.
     - ``REF_PORT``, ``MASTER_*``, ``COMMIT``
   * - 4
     - Wait for ``IRQ_STATUS.switchover``. The offset difference between
       the two references drains as a pending step.
     - ``IRQ_STATUS``, ``PSTEP_*``

The handover keeps the phase error and the FFW, and the lock and aligned
status stay. If the switchover is not qualified when the commit applies (no
candidate offset or no reference offset since the channel last restarted or
in the last ``EXCH_TIMEOUT`` epochs, another master, or no valid phase on the
new port), the servo restarts acquisition on the new port from FLL with the
FFW held, and the time loop then removes the new offset at the slew limit.
When the candidate's offsets stop for ``EXCH_TIMEOUT`` epochs,
``CAND_STS.valid`` and the count clear. The next offset sets the flag again,
and the count starts over from it. With ``EXCH_TIMEOUT`` at zero the age is not checked, so switch soon
after a fresh candidate offset. Offset differences above about 2.1 s
saturate the pending step, so step the TOD instead.

Holdover and recovery
~~~~~~~~~~~~~~~~~~~~~

Once the servo is in phase lock (``SERVO_STS.state`` = 2), it declares the
reference lost at an epoch in any of these cases:

* ``link_up`` is low, the RX clock has stopped, or the port's frequency is
  outside the DDMTD range (``SERVO_STS.ref_ok`` low)
* 8 epochs have passed without a phase sample
* the time loop is on, ``EXCH_TIMEOUT`` is not zero, and that many epochs have
  passed without an offset

The servo then enters holdover (state 3), clears ``locked`` and ``aligned``,
and sets ``IRQ_STATUS.holdover``. In holdover the FFW moves towards its
average of the locked epochs by at most ``FFW_DMAX`` per epoch, the TOD rate
trim is held at its average, and the time loop and the alignment stop. A
loss while the servo is still in FLL only holds the loops.

When the reference is usable again and the port has a valid phase, the servo
leaves holdover with ``IRQ_STATUS.holdover_exit``, re-seeds the exchange
gates and returns to FLL. It then hands over to phase lock and locks again
as in the first lock, with no firmware action. After an exchange timeout the
port is usually still usable, so the servo leaves holdover at the next epoch
and enters it again after another ``EXCH_TIMEOUT`` epochs if the offsets do
not resume.

Holdover entry and exit were run for every cause in ``make unit-servo`` and
at the top level in the ``top-loss_*`` tests (see ``verification.rst``).

Committing ``CTRL.servo_en`` = 0 clears the loops and sets the FFW to zero at
once, without the ``FFW_DMAX`` limit.

Not available in this release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - State
   * - Switchover checks
     - An offset difference beyond the pending step's range saturates.

What was run
------------

The tests, their targets and their results are in ``verification.rst``, and
synthesis and timing are in ``implementation.rst``. You can run them with
these targets.

====================  ========================================================
Target                What it runs
====================  ========================================================
``make lint``         Verilator and slang on three builds, then the Verible
                      format and 100-column check of the RTL
``make test``         Every unit testbench and the tests of
                      ``dv/tests/ci_tests.txt``
``make unit-<name>``  One unit testbench, log in ``build/unit_<name>/run.log``
``make top-<test>``   One closed-loop test, log in ``build/top-<test>.log``
``make long``         The tests of ``dv/tests/long_tests.txt``, outside CI
``make elab``         Yosys structural check of the whole design
``make pcap-check``   tshark decode of the one-step frames of ``unit-txts``
``make mutants``      The mutants of ``dv/mutants/mutants.csv``
``make synth``        ASAP7 synthesis and timing, outside CI
====================  ========================================================
