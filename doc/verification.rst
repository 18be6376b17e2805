Marettimo-PTP verification
===========================

Closed-loop testbench
---------------------

The closed-loop testbench (``dv/tb``, top module ``tb_top``) puts ``mto_top``
between a behavioural plant and a firmware model, closes both loops and
measures the results against the plant's own time. Nothing the design reports
is used as an expected value. Port 0 is the reference port, and any other port
receives and sends Idle.

Plant
~~~~~

=================  ==========================================================
Part               Behaviour
=================  ==========================================================
Oscillator         Drives ``clk`` and ``hclk`` = ``clk`` x (1 - 2^-N) from
                   one phase accumulator, so the two stay locked. Its
                   frequency is 390.625 MHz x (1 + offset + drift + wander +
                   FFW x 2^-48), with a drift of 2 ppm/s and a random walk
                   of 5 x 10^-11 per microsecond. It accepts the FFW after 1
                   to 6 cycles of ``m_ffw_ready`` latency and applies it
                   150 ns later.
Grandmaster        Runs on an ideal time base with its own 390.625 MHz
                   clock. It sends a Sync about every 5.3 us (two-step with
                   Follow_Up, or one-step), a non-PTP frame after one Sync
                   in three, and a Delay_Resp 1 us after each Delay_Req
                   arrives. Its timestamps are the exact master times of
                   the SFD instants at its MDI, with the sub-nanosecond part
                   in correctionField. Frames use EtherType 0x88F7 and
                   start on lane 0 or 4 at random.
Fiber              5 us from master to slave and 5.002 us back. The slave's
                   ``rx_clk`` is the master's clock delayed by the fiber and
                   the RX PHY, with 5 ps rms of white jitter on every edge.
PHYs               RX latency 41.375 ns and TX latency 28.625 ns, measured
                   for lane 0 as the specification defines them. Each lane
                   adds 0.32 ns.
Firmware           Programs the block over APB4, commits, drains both record
                   FIFOs of port 0 (a transfer takes three cycles), polls
                   ``SERVO_STS`` and steps the TOD. Its MAC sends a
                   Delay_Req about every 14.4 us on ``s_tx`` of port 0, with
                   a non-PTP frame after half of them.
=================  ==========================================================

The Delay_Req interval of the lock tests is longer than the 11 us round trip
through the fiber and the master, so at most one Delay_Req is outstanding. The
exchange holds four, and the Delay_Req rate test sends them more than twice as
often as the round trip.

The plant records, for every frame, the true instant of the timestamp point at
the slave's MDI in master time. For RX this is the master's emission instant
plus the fiber delay. For TX it is the real time of the ``clk`` edge that
launches the SOF word plus the TX PHY latency and the lane offset. The
master's t4 is that instant plus the slave-to-master fiber delay.

Test sequence
~~~~~~~~~~~~~

The master's time starts 3.5 ms before a whole second (999.9965 s) and the
slave's TOD starts from its reset value, so the first Sync pair is more than
two seconds away. The firmware then works as follows:

1. It checks ``ID`` and ``PARAMS``, programs the registers below with
   ``CTRL.servo_en`` only, and commits.
2. It waits for the exchange's report. A big offset (``SERVO_STS.ofs_big``)
   is stepped out with ``BIG_OFS_SEC`` and ``BIG_OFS_NS``. A reported offset
   larger than 100 ns is stepped out with ``OFFSET_HI`` and ``OFFSET_LO``.
   Every step is a commit with ``COMMIT.step``, and the firmware waits 20 us
   before it reads the offset again. With ``+PRESET=1`` it instead steps the
   TOD once from a ``SNAP`` capture and the master's time, as a time source
   outside PTP would.
3. It enables the time loop and the alignment, starts the periodic output on
   a due time about 300 us ahead, and commits.
4. It records the lock and aligned times from ``SERVO_STS``. From the
   aligned time it measures for ``MEAS_US``, or until 50 us after the second
   boundary when the run is long enough to reach it.
5. It stops the traffic, drains the FIFOs for 30 us and checks the counters.

Running
~~~~~~~

You run a test with ``make top-<test>``. Each line of
``dv/tests/ci_tests.txt`` and ``dv/tests/long_tests.txt`` gives the test name,
the build (``P1_N10_D16`` is one port, N = 10 and 16-entry FIFOs) and the
plusargs. The four lock tests below are in the CI list, and
``acq_p150_2step`` is in the long list.

==================  ========================================================
Test                Plant
==================  ========================================================
``lock_p20_2step``  Oscillator +20 ppm, two-step master
``lock_m20_1step``  Oscillator -20 ppm, one-step master
``lock_p20_1step``  Oscillator +20 ppm, one-step master
``lock_m20_2step``  Oscillator -20 ppm, two-step master
``acq_p150_2step``  Oscillator +150 ppm, two-step master, so the FLL acts
                    before the handover
==================  ========================================================

=====================  =======  ===============================================
Plusarg                Default  Meaning
=====================  =======  ===============================================
``+OFFSET_PPM``        20       Initial oscillator offset in ppm
``+TWO_STEP``          1        Two-step (1) or one-step (0) master
``+RUN_US``            4200     Simulated time limit in us
``+MEAS_US``           1500     Measurement window after alignment in us
``+SEED``              1        Seed of the plant's noise and traffic
``+PRESET``            0        Preset the TOD instead of stepping from offsets
``+JITTER_FS``         5000     rms jitter of the ``rx_clk`` edges in fs
``+SECOND_SHIFT_MS``   0        Whole ms by which the master's second boundary comes later than 3.5 ms after the start
=====================  =======  ===============================================

A cycle watchdog stops the run with ``$fatal`` after ``RUN_US`` + 1 ms of core
cycles. The testbench uses a femtosecond time precision, which ``tb.f`` sets
with ``--timescale 1fs/1fs``. It turns the assertions of the bound checkers on
after eight core cycles of reset, because a ``$past()`` at the first edge sees
the random power-up state.

Every 100 us the test prints the servo state, FFW, phase error, residue,
offset and mean path delay as the block reports them, next to the plant's
frequency error and TOD error. With ``+TRACE_EXCH=<n>`` it also prints the
first n records that reach the exchange, and with ``+TRACE_PORT=<n>`` the first
n changes of the DDMTD status of port 0.

Register values
~~~~~~~~~~~~~~~

The gains follow from the loop equations of the servo. One FFW LSB changes the
core frequency by 2^-48, so over one epoch of 2^N cycles it moves the phase
error by 2^(N-16) units of 2^-32 cycle. With e the phase error of epoch k, the
phase-locked loop is

.. code-block:: text

   e[k+1] = e[k] - 2^(N-16) x (FREQ_KP x e[k] + I_f[k])
   I_f[k+1] = I_f[k] + FREQ_KI x e[k]

which is a second-order loop with alpha = 2^(N-16) x ``FREQ_KP`` and beta =
2^(N-16) x ``FREQ_KI`` per epoch. The testbench uses alpha = 1/8 and beta =
1/128, which gives a damping of 0.71 and a natural frequency of 0.088 rad per
epoch. A model of this loop with 1 to 4 epochs of delay in the phase
measurement pulls in from 20 ppm within about 60 epochs, with a peak phase
error of 0.13 to 0.16 cycle, and stays stable up to 6 epochs of delay.

The time loop sees one offset per Sync, about every two epochs at N = 10. A
proportional gain of 1/4 slews a quarter of each offset. A trim of o x
2^(31-N) units of 2^-48 ns per cycle would remove an offset o (in 2^-16 ns)
within two epochs, and the integral gain is 1/64 of that. This gives a damping
of 1.

====================  ==================  ==================================
Register              Value               Reason
====================  ==================  ==================================
``FLL_GAIN``          mant 1, shift -7    ``fdet`` (2^-40) times 2^8 is the
                                          full correction, and half of it
                                          is applied. At ±20 ppm the FLL hands
                                          over at its first estimate
                                          because the window is 2^(37-N).
``FREQ_KP``           mant 1, shift N-13  alpha = 1/8
``FREQ_KI``           mant 1, shift N-9   beta = 1/128
``TIME_KP``           mant 1, shift 2     1/4 of each offset
``TIME_KI``           mant 1, shift N-25  1/64 of the full-rate correction
``ALIGN_GAIN``        mant 1, shift 3     1/8 of the residue per epoch
``ALIGN_MAX``         0x00800000          5 ps per epoch, so the phase
                                          loop lags the setpoint ramp by
                                          about 40 ps (5 ps / alpha), and
                                          0.5 cycle is removed in 256 epochs
``FFW_MAX``           0x0D1B7176          200 ppm
``FFW_DMAX``          0x80000000          7.6 ppm per epoch
``SLEW_MAX``          0x00100000          16 ns per epoch
``TRIM_MAX``          0x002A0000          about 1 ppm of the TOD rate
``LOCK_PH_THR``       0x01000000          10 ps, above the phase noise
``UNLOCK_PH_THR``     0x08000000          80 ps, twice the ramp lag
``LOCK_OFS_THR``      0x00010000          1 ns
``UNLOCK_OFS_THR``    0x00100000          16 ns
``ALIGN_THR``         0x01000000          10 ps
``UNALIGN_THR``       0x04000000          40 ps
``LOCK_CNT``          8
``DLY_FILT``          3
``DGL_WIN``           2^(N-6)             T/64 (40 ps) of phase, eight
                                          times the jitter rms
``RX_LAT[0]``         41.375 ns           The RX PHY model
``TX_LAT[0]``         28.625 ns           The TX PHY model
``ASYM[0]``           -1 ns               (5 us - 5.002 us) / 2
``PER_PERIOD``        4096 ns             1600 cycles, on the 2.56 ns grid
``PPS_WIDTH``         1000 cycles
====================  ==================  ==================================

Measurements
~~~~~~~~~~~~

Every figure is printed as the test runs, and the test fails if a target is
missed. Only frames and edges after the aligned status are scored.

========================  =================================================
Measurement               Target
========================  =================================================
Lock and aligned times    Reached before the end of the run, then never lost
Periodic output           Rising edge against the master's due time, mean
                          within ±100 ps and peak within ±400 ps
PPS                       One pulse at the second boundary, within ±400 ps
RX and TX timestamps      Against the true SFD instant in master time, 99.9%
                          within ±50 ps, none beyond ±200 ps, and no coarse
                          RX record
Record conservation       One record per event frame, none unknown or
                          duplicated, ``CNT`` seen = read + waiting +
                          dropped, no drops, no RX errors or orphans
Pass-through              ``m_tx`` equals ``s_tx`` 13 cycles earlier and
                          ``m_rx`` equals ``s_rx`` 2 cycles earlier
========================  =================================================

Two figures are printed for information only. The mean core frequency error
over the measurement window comes from the oscillator's edge times. The RX and
TX timestamp errors against the slave's own TOD (sampled every 64 cycles)
separate timestamping errors from time-loop errors.

Results
~~~~~~~

The figures below are from the ``P1_N10_D16`` build, of the four lock tests
in the CI run and of ``make top-acq_p150_2step``, which is not in CI. Each run
simulates 3.58 ms (1.40 million core cycles) in about one to three minutes,
and the build takes about two minutes on a quiet machine. Lock and aligned
times count from the commit that enables the servo. Timestamp and output
errors are mean and peak in ps.

==================  =====  =======  ===========  ===========  ===========  =====
Test                Lock   Aligned  Periodic     RX           TX           PPS
                    (us)   (us)     output       timestamps   timestamps
==================  =====  =======  ===========  ===========  ===========  =====
``lock_p20_2step``  234    289      -0.0, 4.4    0.0, 8.3     0.1, 6.3     -0.0
``lock_m20_1step``  184    520      0.1, 19.1    -0.1, -15.5  -0.1, -11.7  -0.2
``lock_p20_1step``  147    168      0.2, 6.2     -0.3, -24.7  -0.4, -17.7  -1.0
``lock_m20_2step``  181    520      0.2, 18.5    -0.1, -14.3  -0.1, -10.6  -1.0
``acq_p150_2step``  none   none
==================  =====  =======  ===========  ===========  ===========  =====

In ``acq_p150_2step`` the FLL hands over when ``|fdet|`` falls below 2^(37-N),
which is 122 ppm at N = 10, while the oscillator is still about 120 ppm off.
The phase-locked loop then slips cycles without end. The FFW swings between
-33 and -72 ppm and the phase error sweeps the whole cycle. A model of the
loop with 3 epochs of delay locks from 60 ppm with these gains and from
75 ppm with twice the bandwidth, but from no offset above 100 ppm.

At N = 14 an epoch is 42 us and at N = 16 it is 168 us, so acquisition and
alignment take longer than CI allows. These runs are in ``make long``, with
``+SECOND_SHIFT_MS`` putting a second boundary after the alignment. Alignment
moves at most ``ALIGN_MAX`` (5 ps) per epoch, so a residue near half a cycle
takes 256 epochs to remove, 43 ms at N = 16.

==============================  =====  =======  ============  ===========  ===========  =====
Test                            Lock   Aligned  Periodic      RX           TX           PPS
                                (ms)   (ms)     output        timestamps   timestamps
==============================  =====  =======  ============  ===========  ===========  =====
``lock_p20_2step_p4_n14_d16``   1.85   9.10     -2.6, -12.6   0.8, -7.4    1.1, 5.4     -9.6
``lock_m20_2step_p4_n14_d16``   2.56   5.75     -2.8, -15.2   1.3, 11.0    1.6, 9.8     -0.7
``lock_m20_1step_p1_n16_d8``    19.46  23.32    -2.4, -6.6    1.9, 5.7     2.3, 4.9     -3.8
``lock_m20_2step_p1_n16_d8``    9.06   15.77    -15.0, -32.2  11.1, 26.1   11.7, 27.8   -4.6
``lock_p20_2step_p1_n16_d8``    14.60  64.76    3.6, 9.4      -1.2, 7.3    -1.8, -4.7   9.4
``lock_p20_1step_p1_n16_d8``    14.93  64.76    3.7, 10.1     -1.3, 7.0    -1.9, -5.9   9.0
``lock_p20_2step_p8_n16_d64``   14.60  64.76    3.6, 9.4      -1.2, 7.3    -1.8, -4.7   9.4
``lock_m20_2step_p8_n16_d64``   9.06   15.77    -20.6, -32.2  14.8, 26.1   15.1, 27.8   -2.7
==============================  =====  =======  ============  ===========  ===========  =====

From +20 ppm at N = 16 the servo locked with a residue of about 1.2 ns, which
alignment removes at 5 ps per epoch, so these lines run 90 ms and end about
73 ms after the start. The eight-port runs report port 0, the reference
port. From +20 ppm the eight-port run gave the figures of the one-port run.
From -20 ppm it locked and aligned in the same epochs as the one-port run,
and its shorter window (``+SECOND_SHIFT_MS=20``) gives other means.

In the -20 ppm two-step runs at N = 16 the timestamps were 11 to 15 ps late
on average against the master's time, but within 10 ps of the slave's own
TOD. The error is the time loop's remaining offset during the window and not
the timestamping's. The status lines show the alignment ramp overshooting,
with the residue passing zero by up to 56 ps, because the time loop's
integrator has taken up the ramp rate when the ramp ends. It is within the
targets.

Reset and step tests
~~~~~~~~~~~~~~~~~~~~

These tests disturb a block that is locked and aligned, and check that it
comes back. Each one runs the firmware sequence above up to lock and
alignment, serves the FIFOs for 30 us, applies its disturbance in the middle
of traffic, waits for the block to recover and then measures for 120 us
before the traffic stops. The code is in ``dv/tb/tb_reset_tests.svh``, and
all five tests use the ``P1_N10_D16`` build with a two-step master at
+20 ppm.

=================  ==========================================================
Test               Disturbance
=================  ==========================================================
``reset_core``     ``rst`` for 32 core cycles, three RX cycles after the SOF
                   word of a Sync. The firmware then configures the block
                   again, steps the TOD from the reported offsets and
                   enables the time loop, as after power-up.
``reset_rx``       ``rx_rst[0]`` for 10 RX cycles in the middle of a frame
                   with at least 24 words to go, with a Sync sent right
                   behind that frame. 40 us later, ``rx_rst[0]`` for 6 RX
                   cycles three cycles after the SOF word of a Sync.
``reset_helper``   ``hrst`` for 12 us, about 4.7 beat periods at N = 10.
``rx_clock_stop``  ``rx_clk[0]`` held low for 4 us from the third RX edge
                   after the SOF word of a Sync, while the master keeps
                   sending.
``step_epoch``     Time loop and alignment off, then six steps of +1 us and
                   -1 us in turn. Each step applies at an epoch E chosen so
                   that the SOF word of a Sync arrives in core cycle E - 3,
                   E + 1, E + 16, E + 17, E + 18 or E + 19.
=================  ==========================================================

The first stepped TOD is that of cycle E + 19, so the step test puts Syncs on
both sides of it. To place a Sync, the test writes the master's next Sync
time so that the SOF word reaches the RX edge inside the chosen core cycle,
which it finds from the epoch pulse and the measured core period. The clock
stop uses ``rx_clk_run`` in ``tb_top``, which gates ``rx_clk[0]`` only while
``rx_clk0`` is low.

Checks
^^^^^^

While a reset is held the test checks the outputs that ``spec.rst`` names
for it:

=================  ==========================================================
Disturbance        Checked while it lasts
=================  ==========================================================
``rst``            ``s_apb_pready`` low in every cycle, and from the first
                   edge that takes the reset ``m_ffw_valid`` low and every
                   TX MII output Idle
``rx_rst[0]``      ``m_rx`` of port 0 Idle from the first edge that takes
                   the reset, no RX_SEEN increment of port 0 from 8 core
                   cycles after it, and the RX pass-through 2 cycles after
                   the release
``hrst``           No ``ph_sample`` from 1 us after the reset, and
                   ``ph_ok`` low within 8 us
RX clock stop      ``stopped`` 66 to 69 core cycles after the last RX edge
                   and ``PORT_STS`` showing it
=================  ==========================================================

When a reset ends, the firmware starts a read of ``ID`` with its setup phase
in the first core cycle after the release (the cycle in which ``rst`` is
released, for the core reset). It then reads ``GEN`` and ``COMMIT_STS``,
writes ``OFS_GATE`` and reads it back. After the core reset it also expects
``SERVO_STS``, ``GEN`` and ``COMMIT_STS`` to read zero.

Every RX record is compared with the slave's own TOD at the RX edge that
took its SOF word. The plant samples ``m_tod_*`` 40 ps before and after that
edge, and adds the lane offset and subtracts the ``RX_LAT`` that was active
for the record. A record with a valid phase must lie within 200 ps of that
value and a coarse record within 4 ns, which is one and a half cycles. When
a core edge falls between the two samples, either cycle is accepted. A
timestamp that has moved to another frame is at least 28 ns off, so it
fails this check whatever the state of the loops.

Once the servo is back in phase lock with ``locked``, ``aligned``,
``ref_ok`` and ``PORT_STS.phase_ok`` set, the records of later frames are
scored against master time with the targets of the lock tests. The step test
scores only the frames before its first step, because each step leaves the
TOD 1 us away from master time. Every disturbance except the core reset must
be recovered within 400 us without any command. The core reset allows
900 us, which includes the new configuration and TOD acquisition.

At the end, every Sync must have exactly one record except in these cases:

* a Sync whose SOF word arrives while ``rx_rst[0]`` is high or the clock is
  stopped, or whose frame is cut by either, has none;
* a Sync that ends within 200 ns before an RX reset or a clock stop may
  have lost its record;
* a Sync or Delay_Req within 3 us before or 1 us after a core reset may
  have lost its record, because the record FIFOs are cleared.

The counters of port 0 must satisfy seen = read + waiting + dropped in both
directions, with READ equal to the records read since the last core reset
and nothing dropped. RX_ORPHAN must stay zero, since a reset discards its
items and results without counting them. A clock stop cuts exactly one
frame, which must be counted once as BAD_FCS or ABORT. After the core reset
one orphan is allowed, for a frame whose SOF item falls in the flush and
whose result does not.

In the step test, every offset on ``ofs_valid`` is compared with the TOD
error that the plant measured at the SOF edge of the latest Sync, and must be
within 100 ps of it. The first offset after each step must differ from the
last one before it by the step, within 100 ps. ``step_valid`` must come in
cycle E + 2 of the epoch that applies the step.

Outcome
^^^^^^^

The wall times were measured with two simulations running side by side on a
shared machine with a load average of 4 to 11.

=================  =========  =====  ==========================================
Test               Simulated  Wall   Result
                   (us)       (s)
=================  =========  =====  ==========================================
``reset_core``     898        69     Pass. Locked and aligned 412 us after
                                     the release.
``reset_rx``       601        46     Pass. No orphan is counted and every
                                     record is correct.
``reset_helper``   682        56     Pass. Phase valid again 12.9 us after
                                     the release, locked and aligned after
                                     170 us.
``rx_clock_stop``  891        72     Pass. Lock and alignment return
                                     262 us after the restart.
``step_epoch``     887        68     Pass. Every Sync arrived in the cycle it
                                     was aimed at, and all 64 offsets match
                                     the plant.
=================  =========  =====  ==========================================

In ``rx_clock_stop`` the stop is reported after 67 core cycles and the cut
frame is counted once as ABORT. After the restart no record is flagged
valid while its phase is wrong (0 of 135 records off the slave TOD at their
SOF edge), and the frequency detector does not use the beat period measured
across the stop.

Plant loopback
~~~~~~~~~~~~~~

``dv/tb/tb_plant.sv`` checks the plant against itself without the design. It
checks the oscillator's frequency free-running and under two FFW values, the
``hclk`` to ``clk`` edge ratio, the ``rx_clk`` edges against the master's
edges plus the fiber and PHY delays (mean and rms jitter), the master's t1 and
t4 against an independent monitor, and the Delay_Req truth against the launch
edges. You build it with the plant files only:

.. code-block:: text

   verilator --binary --timing --timescale 1fs/1fs --top-module tb_plant \
     dv/tb/mto_tb_pkg.sv dv/tb/mto_tb_osc.sv dv/tb/mto_tb_master.sv \
     dv/tb/tb_plant.sv

Line-rate and merge tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tb/tb_burst_tests.svh`` drive every port of a multi-port
build from the testbench. A test name that starts with ``linerate`` or
``merge`` selects them. They start like the lock tests, except that the
firmware also programs ``RX_LAT`` and ``TX_LAT`` of every port with the PHY
model's values. The firmware acquires the time and waits for the aligned
status before it sends anything, unless ``+LOCKED=0`` is given, in which case
it presets the TOD and judges only the identity and number of the records.
Ports 1 and up receive the master's recovered clock unless a test gives them
their own.

Traffic
^^^^^^^

Each port and direction gets a continuous XGMII lane stream. A frame follows
at least 9 idle octets after the previous terminate and starts on the next
lane 0 or 4, so back-to-back 64-octet frames arrive every 84 octets (10.5
cycles), which is the 25GbE line rate. Both start lanes occur because the
frame lengths vary. Before every event frame the generator adds other frames,
each with a probability of 30 % (``+OTHER_PCT``), so about 0.43 other frames
come with each event frame.

==============  ==============================================================
Frame           Content
==============  ==============================================================
Event           Sync or Delay_Req, in both directions. Each gives one record.
General         Follow_Up or Delay_Resp on UDP port 320 or EtherType 0x88F7.
                It gives no record and counts ``RX_GENERAL`` on receive.
Other           EtherType 0x88B5, or UDP to port 5000, with 46 to 125 octets
                of payload. It gives no record.
==============  ==============================================================

Every frame is plain Ethernet (40 %), IPv4 (30 %) or IPv6 (30 %), with zero,
one or two VLAN tags (0x88A8 outside 0x8100). IPv4 headers have IHL 5 in one
case out of three and 6 to 15 (NOP options) otherwise, with a correct header
checksum. PTP messages carry a random domainNumber other than ``DOMAIN``, so
the exchange ignores them, and a unique sequenceId from 0x8000 upwards, so
each record names its frame. An event frame over plain Ethernet without tags
is 64 octets long.

The line-rate tests stop the master and the firmware's MAC, wait 20 us, and
then drive port 0 as well. The merge test leaves port 0 to the master.

The true timestamp point of an RX frame is the nominal time (without jitter)
of the ``rx_clk`` edge that samples its SOF word, minus the RX PHY latency,
plus 0.32 ns per lane. The edge times come from the master's clock or from a
port's own clock. A monitor on the ``m_tx`` bus of every port takes the
``clk`` edge that launches each SOF word and adds the TX PHY latency and the
lane, as the master does on port 0.

Record drain and burst length
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The firmware of these tests reads at the full APB rate. Each transfer takes
two cycles, and the next setup phase follows the access phase at once, except
that every round starts one cycle late. It visits the 2P record FIFOs in
turn, reads word 0 and, when the present bit is set, words 1 to 3, so it takes
at most one record from each FIFO per round. Without the idle cycle this is
the drain of the interface description (Record drain and lossless bursts),
whose table gives the longest bursts that are lossless at every phase of the
round. The idle cycle makes a full round 8F + 1 cycles, which lowers those
lengths at P = 1 to 19, 39, 81 and 165 and leaves the others as they are.

``linerate_lossless`` sends B = D + floor(D x r / (1 - r)) - 1 event frames
per FIFO with r = 10 / (16P), but never fewer than D, and reads during the
burst. This is 17 frames at P = 4 and D = 16. ``+BURST`` sets B directly.

``linerate_overflow`` sends 2D + 5 event frames per FIFO and reads nothing
until the burst has ended. Every FIFO then holds exactly its first D records,
and each of the other D + 5 records is dropped and counted.

Merge test
^^^^^^^^^^

The merge test puts the reference port's RX edges on the core clock edges.
At time zero it sets the master's clock phase so that, once the TOD is
aligned, the RX edges of port 0 fall on core edges (``+EDGE_FS`` moves them
by the given lag). During the measurement the master sends a Sync every 256
cycles, and ports 2 and up, which share the master's clock, receive an event
frame about every 70 words. Before it the Syncs keep the lock tests' interval,
because the firmware drains nothing while it waits up to an epoch for a
commit. Port 1 runs on its own clock, 25 ppm fast (``+PORT_PPM``), so its phase
passes through the whole cycle every 102 us.

After alignment the reference clock is held for 100 us (``+HOLD_US``). It then
moves by +40 ps, -40 ps and back to zero (``+SWEEP_PS``) at 0.4 ps per us
(``+SWEEP_RATE``, in fs per us), which the alignment follows at about 1 ps
per epoch. The firmware drains every FIFO and polls ``SERVO_STS`` during the
sweep.

``merge_preset_n14`` runs the merge test at N = 14 within CI time. At N = 14
the frequency detector sets ``in_range`` only after a window of 2^(N+4)
cycles (671 us), and the alignment, at 5 ps per 42 us epoch, would take
milliseconds from an arbitrary phase, so the test starts the loops where they
settle. With ``+GRID_PRESET=1`` the plant moves the master's time by less
than a cycle at the first core edge, so that the core edges fall on the
master's 2.56 ns grid while the oscillator runs at its nominal frequency
(``+OFFSET_PPM=0``). The firmware then steps the TOD once from a ``SNAP``
whose access-phase edge it knows, which leaves the TOD within 15 fs of master
time. It takes the SNAP only once ``PSTEP`` reads zero, because the latency
commit leaves a pending step of 5.375 ns that a step does not cancel. The FLL hands over at its first estimate with the phase where it is,
and ``LOCK_CNT`` = 2 (``+LOCK_CNT``) shortens the wait for the status bits.
The measurement is that of the other merge tests, over 300 us.

Checks
^^^^^^

=============================  ==============================================
Check                          Target
=============================  ==============================================
Records                        Each event frame gives exactly one record (in
                               the overflow test, exactly the first D of each
                               FIFO). No record is unknown, duplicated, or
                               has a wrong messageType, domainNumber or
                               present bit. No frame other than an event
                               frame gives a record.
Timestamps (when aligned)      Against the true timestamp point, 99.9 %
                               within ±50 ps and none beyond ±200 ps, no
                               coarse RX record
Counters                       For every port and direction seen = read +
                               waiting + dropped, and the changes of seen,
                               dropped and read over the burst equal the
                               frames sent, the expected drops and the
                               records read. Error and orphan counters stay
                               unchanged, and ``RX_GENERAL`` rises by the
                               general messages sent.
Overflow status                ``IRQ_FIFO_STATUS`` overflow bits set for
                               exactly the FIFOs that dropped
Pass-through                   ``m_rx`` equals ``s_rx`` 2 cycles earlier and
                               ``m_tx`` equals ``s_tx`` 13 cycles earlier on
                               every port, and every frame leaves ``m_tx``
                               on its own start lane
Drain                          Every FIFO empty within 200 us of the end of
                               the burst
Merge coverage                 At least 100 RX edges on the reference clock
                               within 10 ps of a core edge, and port 1 SOF
                               edges in every tenth of the core cycle
Loop status (merge)            No loss of lock or alignment during the sweep
=============================  ==============================================

Tests
^^^^^

The CI list holds the tests at P = 4, N = 10 and D = 16 and
``merge_preset_n14``. The list ``dv/tests/long_tests.txt`` has the same format
and holds ``merge_edge_n14`` and the lock and line-rate tests at both ends of each parameter range.
The ``apbgap`` tests and the merge tests read with an idle cycle after every
transfer, as the firmware of the lock tests does.

=============================  ===========  ===================================
Test                           Build        Plant and firmware
=============================  ===========  ===================================
``linerate_lossless``          P4_N10_D16   Burst read during it, aligned
``linerate_overflow``          P4_N10_D16   Burst of 2D + 5 read after it, TOD
                                            preset
``linerate_lossless_apbgap``   P4_N10_D16   As ``linerate_lossless``, three
                                            cycles per transfer
``linerate_overflow_apbgap``   P4_N10_D16   As ``linerate_overflow``, three
                                            cycles per transfer
``merge_edge_n10``             P4_N10_D16   Reference on the core edge, 500 us
                                            with the sweep
``merge_edge_n14``             P4_N14_D16   Same at N = 14, ±10 ps at 0.05 ps
                                            per us
``merge_preset_n14``           P4_N14_D16   Same at N = 14 with the loops
                                            preset, 300 us
=============================  ===========  ===================================

===================  ========  ================================================
Plusarg              Default   Meaning
===================  ========  ================================================
``+LOCKED``          1         Wait for alignment and score the timestamps
``+BURST``           derived   Event frames per FIFO
``+OVERFLOW``        0         Read the FIFOs only after the burst
``+OTHER_PCT``       30        Chance of another frame before each event frame
``+MIN_GAP``         9         Minimum idle octets between frames
``+APB_GAP``         0         Leave an idle cycle after every APB transfer
``+EDGE_FS``         0         Lag of the reference RX edges behind the core
                               edges once aligned, in fs
``+PORT_PPM``        25        Frequency offset of port 1's own clock
``+HOLD_US``         100       Time on the edge before the sweep
``+SWEEP_PS``        40        Sweep amplitude
``+SWEEP_RATE``      400       Sweep rate in fs per us
``+MEAS_US``         500       Length of the merge measurement
``+GRID_PRESET``     0         Put the core edges on the master's time grid at
                               the start and preset the TOD from a ``SNAP``
``+LOCK_CNT``        8         ``LOCK_CNT`` the firmware programs
===================  ========  ================================================

Results
^^^^^^^

The figures of the CI tests below come from the ``.ci/run`` of this
release. Timestamp errors are mean, minimum and maximum in ps.

===============================  =========  ====================================
Test                             Simulated  Result
===============================  =========  ====================================
``linerate_lossless``            213 us     Passes. 136 records, none lost or
                                            duplicated, peak level 13 of 16.
                                            RX -9.4, -10.0, -8.7. TX -10.3,
                                            -11.0, -9.7.
``linerate_overflow``            61 us      Passes. Every FIFO saw 37, dropped
                                            21 and kept its first 16.
``linerate_lossless_apbgap``     215 us     Passes. 136 records, peak level 15
                                            of 16, the same errors.
``linerate_overflow_apbgap``     62 us      Passes. Every FIFO saw 37, dropped
                                            21 and kept its first 16.
``merge_edge_n10``               765 us     Passes. Reference clock: 4449
                                            records, 0.1, -15.5, 10.1 (5.3
                                            rms), 1298 edges within 10 ps of a
                                            core edge. Port 1: 1864 records,
                                            0.4, -14.0, 8.3 (5.1 rms). No loss
                                            of lock or alignment.
===============================  =========  ====================================

The ``make long`` runs below ran alongside other work, so the table gives no
wall times. Timestamp errors are mean, minimum and maximum in ps.

=================================  =========  ===============================
Test                               Simulated  Result
=================================  =========  ===============================
``lock_p20_2step_p1_n10_d8``       3583 us    Passes. Aligned after 288.6 us.
                                              RX 0.0, -6.4, 8.3. TX 0.1,
                                              -4.6, 6.3.
``lock_p20_2step_p8_n10_d64``      3583 us    Passes, with the same figures
                                              on port 0.
``linerate_p1_n10_d8``             326 us     Passes. 20 records per FIFO,
                                              peak level 2 of 8. RX 12.8,
                                              12.5, 13.0. TX 10.5, 10.4, 10.7.
``linerate_p1_n10_d8_apbgap``      326 us     Passes. Peak level 7 of 8, the
                                              same records and errors.
``linerate_p8_n10_d64``            233 us     Passes. 68 records per FIFO,
                                              peak level 59 of 64.
``linerate_p8_n10_d64_apbgap``     244 us     Passes. Peak level 62 of 64.
``linerate_overflow_p1_n10_d8``    58 us      Passes. Every FIFO saw 21,
                                              dropped 13 and kept its first 8.
``linerate_overflow_p8_n16_d64``   408 us     Passes. Every FIFO saw 133,
                                              dropped 69 and kept its first
                                              64.
``linerate_m20_p8_n16_d64``        23378 us   Passes. Aligned after 23.15 ms
                                              from -20 ppm, 68 records per
                                              FIFO, peak level 59 of 64. RX
                                              2.1, TX 2.8 over 544 records
                                              each.
=================================  =========  ===============================

``linerate_p8_n10_d64`` was run again on commit ``fa5ec1d``, whose register
file model draws new random read data after every edge without a read and
after a read of the address being written. It passes with 68 records per
FIFO and a peak level of 59 of 64, so the record FIFOs at depth 64 do not
depend on the macro holding its read data.

The firmware model serves the FIFOs while it waits for a commit. Without
that, the first run of ``linerate_p1_n16_d8`` dropped 57 RX and 6 TX records
during the acquisition at N = 16, where one epoch holds about 32 Syncs, and
its overflow check failed after a burst that was itself lossless.

Interrupt test
~~~~~~~~~~~~~~

The test ``irq_sources`` (``dv/tb/tb_irq_tests.svh``) checks every interrupt
source that the closed loop can raise, at the ``irq`` pin and in the status
registers. It uses the ``P1_N10_D16`` build with a two-step master at 20 ppm,
and you run it with ``make top-irq_sources``.

Each source goes through the same steps. Its status bit must be set while
its enable is clear, and ``irq`` must then be low. Setting the enable must
raise ``irq``. A write of 0 to the status bit must leave it set, and a write
of 1 must clear it, after which ``irq`` falls. A level source whose condition
still holds must be set again after the write of 1, with ``irq`` still high.
Only one enable bit is set at a time, and ``irq`` is sampled three cycles
after each write.

==========================  =================================================
Source                      How the test raises it
==========================  =================================================
``ref_range``               Right after reset, when ``PORT_STS.in_range``
                            is low until the first DDMTD window ends. It is
                            checked as a level there and cleared after lock.
``commit_refused``          A commit with ``LOCK_CNT`` = 0, which must also
                            show ``COMMIT_STS.field`` = 0x27
``commit_applied``          The commit that starts the frequency loop
``lock``, ``align``         The normal lock sequence
``rx_nonempty``,            The firmware empties both FIFOs of port 0 and
``tx_nonempty``             stops draining them. Both are checked as levels
                            with a record waiting.
``rx_overflow``,            The FIFOs stay undrained until ``RX_DROP`` and
``tx_overflow``             ``TX_DROP`` of port 0 count. The test drains
                            both FIFOs before the write of 1.
``holdover``, ``unlock``,   ``link_up`` of port 0 is forced low in the middle
``unalign``                 of an epoch, with only ``holdover`` enabled
``holdover_exit``           ``link_up`` is released five epochs later, again
                            in the middle of an epoch
==========================  =================================================

Three more checks watch ``irq`` rise from a source that is already enabled.
With only ``rx_nonempty`` enabled and the RX FIFO empty, ``irq`` must rise
when the next record arrives. After the holdover exit, ``irq`` must rise when
the servo locks again with ``lock`` enabled, and when it aligns again with
``align`` enabled. Both must happen within 600 us.

For a change of ``link_up`` in core cycle c, ``irq`` must rise in cycle
E + 66, where E is the first epoch cycle after c. The state changes in cycle
E + 64, the status bit is set from E + 65 and ``irq`` follows one cycle later.
The test counts cycles from the release of ``rst`` and allows one cycle
either way, because the reset edge it sees may differ by one from the
design's cycle 0. After the entry, ``SERVO_STS`` must read state 3 with
``locked``, ``aligned`` and ``ref_ok`` clear, and ``holdover``, ``unlock``
and ``unalign`` must all be set. After the exit it must read state 1 (FLL).

The exchange sources (``stale_fup`` to ``ofs_outlier``) and ``ffw_wait`` are
taken through the steps only if the loop has raised them by the time
``ref_range`` is cleared, and the test prints the ones it skips.
``switchover`` is never set and is not checked here.

==================  =========  =====  ========================================
Test                Simulated  Wall   Result
                    (us)       (s)
==================  =========  =====  ========================================
``irq_sources``     612        80     Passes, 132 checks. ``irq`` rose in the
                                      expected cycle at both link changes.
                                      The servo locked again 24 us and
                                      aligned again 42 us after the exit.
                                      Of the optional sources only
                                      ``stale_dresp`` was raised.
==================  =========  =====  ========================================

Reconfiguration units
---------------------

The pending step, the Delay_Req table, the candidate channel, the switchover
and the generation change without a restart are checked in the unit
testbenches below against the testbench's own model of the specification or
the reference model. The figures are the last runs of each target.

=====================  ========================================================
Target                 What it checks
=====================  ========================================================
``unit-tod``           ``pstep_rem``, ``tod_la_pstep`` and ``hist_pstep``
                       exactly against a model of the pending-step rules,
                       draining at Cp, the loop share limited by the pending
                       share, a step keeping the pending step, saturated
                       exports, seconds rollovers during a drain, the
                       per-epoch slew bound, and ``PPS_WIDTH`` and
                       ``PER_WIDTH`` changed while their pulse is high
                       (longer, shorter and in the only high cycle).
                       719,980 checks.
``unit-regs``          The pending-step amount of every kind of commit
                       against a 128-bit model of the rule, the qualification
                       of a switchover (each missing condition, a candidate
                       whose offset aged out, another master, no valid
                       phase on the new port, a candidate on the
                       reference port), ``commit_handover``, the new
                       registers and counters, ``DGL_WIN``'s reset at
                       N = 10, 14 and 16, and transfers with ``rst`` in
                       their setup or access phase.
``unit-exch``          The Delay_Req table with answers out of order, late,
                       duplicated and lost, eviction and expiry, the pending
                       steps removed from t2 and t3, both channels on their
                       own ports, generation changes between a Sync and its
                       Follow_Up and between a Delay_Req and its Delay_Resp,
                       the delay filter shift of a latency commit, and both
                       valid flags ageing out after ``EXCH_TIMEOUT`` epochs
                       without an offset, with the offset in and just after
                       the epoch cycle, and returning with the next offset.
                       A candidate on the reference port pairs a second
                       master there while the reference channel keeps its
                       own. A core reset of three or four cycles behind a
                       one-step Sync, left with every configuration input
                       at its reset value, must show no count, offset or
                       delay, and the exchanges after it must match the
                       model.
``unit-exchm``         Random record streams with the same faults, random
                       commits with latency and identity changes, compared
                       every cycle with the reference model (335 checks, 24
                       seeds of 100,000 cycles).
``unit-servo``         The switchover rebase, the restart of acquisition on
                       an unqualified port change from PLL and from
                       holdover, and a handover whose commit clears
                       ``servo_en``, compared bit-exactly with the model. A
                       switchover from port 0 to port 1 with ``ph_ok`` of
                       port 0 first high and then low must give the
                       switchover update and the six after it exactly the
                       phase error of the rebased setpoint, sp + ph[1] -
                       ph[0] or ph[1] + ``e_p``, with the lock kept.
``unit-txts``,         Random malformed MII streams (runts, frames without a
``unit-rxts``          terminate, back-to-back SOFs, error characters), with
                       every record checked against its own frame's TOD and
                       pending step and the counters balanced.
=====================  ========================================================

The rebase case with ``ph_ok`` of the old port low found a fault. The
switchover update took the error (sp - ph[r_old]) mod 2^32 of the untrusted
phase, with sp from before the rebase, instead of ``e_p``, and dropped the
lock. The servo now forms ``e_p`` as the error of that update, and the case
passes.

The case that clears ``servo_en`` with the handover found a fault. The servo
took the update for a switchover without looking at ``servo_en`` and judged
port 1, so ``sts_ref_ok`` read 1 for that epoch where the model gives 0. The
switchover decision in ``mto_servo_ref`` now requires ``servo_en``, and the
case passes.

Exchange fault tests
~~~~~~~~~~~~~~~~~~~~

These tests give the exchange the faults that a real upstream produces and
check, at the top level, that each one is counted and raises its interrupt,
that none moves the TOD or the FFW beyond its per-epoch limit, and that the
loops hold or, for a fault longer than the exchange timeout, go through
holdover and come back. The code is in ``dv/tb/tb_fault_tests.svh``, and the
faults are made by the master model in ``dv/tb/mto_tb_master.sv``. The tests
use the ``P1_N10_D16`` build.

Each test runs the firmware sequence of the lock tests up to lock and
alignment and then commits the settings below, which tighten the limits so
that a fault that reached the loops would show. After two epochs and 40 us the
firmware takes a first reading of the counters, and the master applies one
fault at a time, each followed by 14 us of traffic and a reading.

==================  ==============  ==========================================
Register            Value           Reason
==================  ==============  ==========================================
``DLY_GATE``,       0x00140000      20 ns, far above the picoseconds of a
``OFS_GATE``                        normal sample and far below every fault
``RESEED_CNT``      4
``EXCH_TIMEOUT``    16              16 epochs, 41.9 us, about eight Syncs
``SLEW_MAX``        0x00002000      125 ps per epoch
``FFW_DMAX``        0x04000000      0.24 ppm per epoch, about the largest
                                    change the locked loop makes
==================  ==============  ==========================================

=================================  ==========================================
Fault                              What the master does
=================================  ==========================================
Lost Sync                          Leaves a Sync off the wire and sends its
                                   Follow_Up
Lost Follow_Up                     Sends a Sync without its Follow_Up
Follow_Up of an older Sync         Sends the previous Follow_Up again just
                                   ahead of the right one
Duplicated Follow_Up               Sends the Follow_Up twice
Duplicated Sync                    Sends the Sync again 40 words (102 ns)
                                   after the first copy, ahead of the
                                   Follow_Up
Sync delayed in the fiber          Delays a Sync and everything behind it by
                                   3 us, with the master's timestamp
                                   unchanged, at a Sync with no Delay_Resp
                                   due within 5 us
Duplicated Delay_Resp              Sends the answer twice, 200 ns apart
Delay_Resp for another requester   Sends, 300 ns ahead of the answer, a
                                   Delay_Resp with the same sequenceId for
                                   another clockIdentity
Second master                      For 40 us a master with another
                                   clockIdentity and a time 1 ms ahead sends
                                   a two-step Sync every 3.9 to 4.6 us
                                   (sequenceIds from 0x8000) and answers each
                                   Delay_Req 500 ns before the master
PLL not ready                      ``m_ffw_ready`` is forced low for six
                                   epochs
Syncs lost beyond the timeout      Every Sync sent in 120 us is lost, and
                                   their Follow_Ups arrive
=================================  ==========================================

Expected counts
^^^^^^^^^^^^^^^

The master logs every PTP message at the slave's MDI with the true instant of
its timestamp point, and the Delay_Reqs as they leave. The testbench applies
the rules of the exchange section of ``spec.rst`` to this log in time order
(the class ``exch_expect``): the domain, identity and requester filters, the
pairing with GAP and the stale counts, the four-entry Delay_Req table with its
eviction and its ageing at the logged epoch pulses, the delay filter, both
gates with re-seeding, and the generation change of the settings commit. It
takes t2, t3 and t4 from the plant, so the gate decisions do not depend on the
design's timestamps. A fault moves a sample by 50 ns or more and a normal
sample by picoseconds, so no decision lies near a gate. The reference model
in ``dv/model`` runs on the records inside ``mto_top``, which the top-level
tests do not see, so it is not used here.

The firmware reads ``XCNT[0]`` to ``XCNT[9]`` and ``IRQ_STATUS`` only where
no message reached the port in the 2 us before and the 0.5 us after the
reading and no epoch pulse fell inside it, and otherwise reads again, so each
count belongs to a message that the expectation has already taken. At each
reading:

* every counter must have risen by exactly the expected amount;
* ``stale_fup`` to ``ofs_outlier`` in ``IRQ_STATUS`` must be set exactly for
  the counters that rose, and ``ffw_wait`` exactly when an epoch pulsed with
  ``m_ffw_valid`` high and ``m_ffw_ready`` low, as the plant saw it;
* the raised bits, enabled, must drive ``irq`` high, and a write of 1 must
  clear them and take ``irq`` low.

FILTERED and a lost Follow_Up have no interrupt, and a lost Follow_Up is
counted nowhere (the held Sync is discarded by the next one), so only its
missing offset shows.

Limits and loops
^^^^^^^^^^^^^^^^

From the first reading to the end of the traffic, the plant checks these on
the ports of ``mto_top``:

=====================  ======================================================
Check                  Rule
=====================  ======================================================
TOD advance            Over every window of 2^N cycles (sampled every 16
                       cycles), ``m_tod_*`` advances by 2^N x T within
                       ``SLEW_MAX`` + 2^N x ``TRIM_MAX`` + ``ALIGN_MAX`` x T
FFW steps              Each transfer differs from the previous one by at most
                       k x ``FFW_DMAX``, where k - 1 is the number of whole
                       epochs from the start of the previous offer to this
                       transfer, and ``m_ffw_data`` holds while it waits
TOD error              Within 100 ps of master time
Loop status            In ``exch_faults_2step``, state 2 with ``locked`` and
                       ``aligned`` throughout
Records and counters   Every Sync copy at the MDI gives one RX record, every
                       Delay_Req one TX record, all scored after alignment
                       (99.9 % within 50 ps, none beyond 200 ps, at least 20
                       RX and 10 TX). ``RX_SEEN``, ``RX_GENERAL`` and
                       ``TX_SEEN`` equal the Syncs, general messages and
                       Delay_Reqs at the MDI, nothing is dropped and no error
                       counter moves
=====================  ======================================================

In ``exch_timeout_2step`` the firmware enables only ``holdover`` and takes
the time of each rise of ``irq``. The first holdover must come between
``EXCH_TIMEOUT`` and ``EXCH_TIMEOUT`` + 1 epochs (plus 1 us) after the
Follow_Up of the last offset before the loss. Each later one must come at
least ``EXCH_TIMEOUT`` + 1 epochs after the previous one, because the servo
leaves holdover for FLL at the next epoch and hands over to phase lock before
it counts again, and none may come later than one epoch after the offsets
resume. Every holdover must leave for FLL, ``holdover_exit`` must be raised,
and the servo must end locked and aligned in phase lock.

No figures of these tests are recorded here yet. They run in CI as pass or
fail checks.

Reconfiguration tests
~~~~~~~~~~~~~~~~~~~~~

These tests change the configuration of a block that is locked and aligned,
as firmware does in service, and check that time and frequency stay
continuous. The code is in ``dv/tb/tb_reconfig_tests.svh``, and the test
names start with ``reconfig_``. Each test runs the firmware sequence of the
lock tests up to the time loop, with a two-step master at +20 ppm, and waits
for lock and alignment before its first change. Some tests start with one
register deliberately wrong, so that the change they commit brings the slave
onto the master's time and the end result can be scored against the plant.

Monitor
^^^^^^^

From the commit that enables the time loop to the end of the run, a monitor
reads ``m_tod_*`` and ``m_ffw_data`` in every core cycle. Its bounds follow
from the TOD rules of the specification. Each leading value advances by the
nominal period T, the rate trim, the slew shares of the loop and of a
pending step, and an alignment move when one is due. The trim is at most
min(``TRIM_MAX``, 0x7FFFFFFF) x 2^-40 ns per cycle. The two shares together
are at most C = ``SLEW_MAX`` x 2^(32-N) x 2^-48 ns per cycle, so at most
``SLEW_MAX`` in any 2^N cycles. An alignment move is at most ``ALIGN_MAX`` x
T x 2^-32 and comes once per epoch. No step is commanded after the time loop
starts, so anything beyond these terms is a step.

==============================  =============================================
Check                           Bound
==============================  =============================================
TOD advance in one cycle        T within C + trim limit + one alignment move
                                + 2^-31 ns for the truncation of the bus. A
                                step of more than 21 ps in one cycle fails
                                with the testbench's limits.
TOD advance over the last 2^N   2^N x T within ``SLEW_MAX`` + 2^N x trim
cycles, in every cycle          limit + one alignment move + 2^-30 ns
TOD error against the plant     Over 2^N cycles it moves by at most the
                                bound above plus the difference between the
                                plant's elapsed time and 2^N x T, which the
                                plant takes from its edge times (1 fs of
                                rounding allowed).
TOD error after a change        Within 100 ps of the plant over the whole
                                measurement after the last commit. The
                                settle time is the time from that commit to
                                the last cycle outside 100 ps.
TOD bus fields                  Nanoseconds below 10^9, seconds changing by
                                at most one between cycles
FFW in the middle of each       Within the ``FFW_DMAX`` of the update of the
epoch                           one of the epoch before
FFW while a transfer waits      ``m_ffw_data`` holds
FFW offers                      ``m_ffw_valid`` rises only in cycle E + 65.
                                The first rise gives the testbench the epoch
                                grid.
==============================  =============================================

For three epochs after a commit that changes a limit, the looser of the old
and the new value is the bound.

Firmware and loop checks
^^^^^^^^^^^^^^^^^^^^^^^^

Once the time loop is on, a single firmware process owns the bus. In cycle
E - 40 of every epoch it reads ``XCNT[7]`` (OFFSETS) and ``OFFSET``, with
``CXCNT[7]`` and ``CAND_OFS`` when port 1 is in use. From cycle E + 100 it
reads ``SERVO_STS``, ``GEN``, ``IRQ_STATUS``, ``PHASE_ERR``, ``FFW``,
``TRIM``, ``XCNT[7]``, ``OFFSET``, ``PSTEP`` and ``CAND_STS``, then the FIFO
levels and the records. The tests hand their own accesses to this process,
which runs them between the epoch reads. Every access goes through one call
of the bus task, because each expanded copy of that task adds delayed
assignments that the simulator commits at every clock edge. The bus task and
the FIFO service worker take one caller at a time. An access started while
another is in flight stops the simulation with a fatal error that names the
handshake.

From the reads of two epochs in a row the process checks the following.

* The FFW of two phase-locked updates in a row (state 2, ``locked`` set):
  ffw(k) = ffw(k-1) + gain(``FREQ_KP``, e(k)) - gain(``FREQ_KP``, e(k-1)) +
  gain(``FREQ_KI``, e(k)), with e from ``PHASE_ERR``, the gains of the bank
  in force at epoch k and ``gain()`` from the reference model. This is the
  frequency loop with the bumpless transfer of the specification, and it
  must hold to the LSB, at a commit epoch as at any other.
* The trim: unchanged over an epoch without an offset, and trim(k-1) -
  gain(``TIME_KI``, o) over one whose last offset is o. An epoch is skipped
  when an offset arrived within 40 cycles before or 100 cycles after either
  boundary, because the reads cannot tell on which side it fell.
* ``PSTEP``: its magnitude never grows, its sign never changes, and it moves
  by at most 2^N x Cp per epoch (16 cycles of read jitter allowed) and never
  by more than ``SLEW_MAX``.
* Offsets: every OFFSETS increment records the offset. Around a commit, the
  first offset after it must be within 1 ns of the last one before it, and
  every offset over the next 60 us within 1 ns (``LOCK_OFS_THR``).
* Lock: ``locked`` set in every epoch of a watched period.

A pending step moves the TOD against the clock grid while it drains, so the
residue sweeps and the aligned status drops until the alignment term has
brought the grid back at ``ALIGN_MAX`` per epoch. Steps that are a multiple
of 2.56 ns (64 ns and 102.4 ns below) end on the grid again. The tests
therefore watch the lock throughout, watch the alignment only for gain
changes and refused commits, and wait for alignment again before they score
the timestamps and the periodic output against the master with the targets
of the lock tests.

Second master link
^^^^^^^^^^^^^^^^^^

The switchover test gives port 1 a master of its own, traceable to the same
grandmaster.

=========  ==================================================================
Part       Behaviour
=========  ==================================================================
Clock      The own-clock generator of the line-rate tests with
           ``+PORT_PPM=0``, so ``rx_clk[1]`` runs at the grandmaster's
           frequency, with 5 ps rms jitter, at a phase of its own
Fiber      3.3 us from master to slave and 3.303 us back (``ASYM[1]`` =
           -1.5 ns)
PHYs       RX 38.25 ns, TX 31.125 ns
Master     clockIdentity 00:11:22:FF:FE:77:88:99, portNumber 3, the same
           domain. Its timestamps are exact grandmaster times of the SFD at
           its MDI. It sends a Sync about every 5.3 us, two-step or
           one-step as the master of port 0, and a Delay_Resp 1 us after
           each Delay_Req.
Firmware   Its MAC sends a Delay_Req on ``s_tx`` of port 1 about every
           14.4 us with sourcePortIdentity {``OWN_ID``, 2}, and it drains
           both FIFOs of port 1
=========  ==================================================================

Tests
^^^^^

=========================  ==================================================
Test                       Stimulus and expected result
=========================  ==================================================
``reconfig_gain``          ``FREQ_KP`` 1/8 to 3/16 (mantissa 3),
                           ``FREQ_KI`` 1/128 to 1/256, ``TIME_KP`` 1/4 to
                           1/8 and ``TIME_KI`` halved, in one commit, then
                           back. The FFW of each commit epoch follows the
                           model, and lock and alignment hold throughout.
``reconfig_asym``          ``ASYM[0]`` starts 64 ns above the fiber's
                           asymmetry, so the slave locks 64 ns ahead. The
                           right value is committed. ``PSTEP`` reads -64 ns
                           less what has drained and reaches zero within 11
                           epochs, the offsets stay continuous, the lock
                           holds, and the slave ends on the master's time.
``reconfig_rx_lat``        ``RX_LAT[0]`` starts 20 ns short (slave 10 ns
                           behind) and is re-trimmed to the PHY's value, a
                           pending step of +10 ns, scored as above.
``reconfig_tx_lat``        The plant's TX PHY gets 5.12 ns slower just
                           after a Delay_Req has left. The time loop takes
                           the slave 2.56 ns ahead (within 300 ps), and then
                           ``TX_LAT[0]`` is committed with the PHY's new
                           value, a pending step of -2.56 ns, scored as
                           above. The lock may drop while the loop takes up
                           the uncommitted change, so it is watched only
                           from the commit on.
``reconfig_switchover``    ``P4_N10_D16``. ``ASYM[0]`` starts 64 ns off.
                           The candidate channel is enabled on port 1 with
                           the second master's identity, and once
                           ``CAND_STS`` counts 8 offsets, ``REF_PORT`` = 1,
                           ``MASTER_ID`` and ``MASTER_PORT`` are committed
                           together, with port 0 as the next candidate.
                           ``IRQ_STATUS.switchover`` is set at the commit
                           epoch with the lock kept, ``PSTEP`` starts at
                           -(``CAND_OFS`` - ``OFFSET``) read in cycle E -
                           40, the offsets stay continuous, and port 0
                           then shows -64 ns as the candidate.
``reconfig_refused``       Three commits with ``COMMIT`` = 0x3 over a staged
                           ``FREQ_KP`` change, an ``RX_LAT[0]`` change and
                           a 1 us step: ``REF_PORT`` = ``NUM_PORTS``,
                           ``SLEW_MAX`` = 0, and both. Each is refused with
                           ``COMMIT_STS.field`` 0x11, 0x20 and 0x11 and
                           ``commit_refused`` alone, and for six epochs
                           ``GEN`` holds, ``PSTEP`` stays zero, the FFW
                           follows the old gains and the TOD does not step.
                           The shadow keeps the written value.
``reconfig_commit_loss``   ``link_up`` of port 0 is forced low 200 cycles
                           before epoch E, and a commit of ``FFW_DMAX`` = 1
                           has its access phase in cycle E - 1. Then, with
                           the Syncs paused for 30 us, ``EXCH_TIMEOUT`` = 3
                           is committed at an epoch that follows three
                           epochs without an offset.
``reconfig_rollover``      Master time starts 0.6 ms before a second.
                           ``RX_LAT[0]`` starts 204.8 ns long (slave
                           102.4 ns ahead), and the right value is committed
                           about 10 us before the slave's second boundary,
                           so the pending step drains across it over 13
                           epochs. One PPS must come, at the master's
                           second less the slave's TOD error at that time.
``reconfig_ffw_limit``     ``ASYM[0]`` starts 0.25 ns above the fiber's
                           asymmetry. Once locked, ``FFW_DMAX`` = 0x03000000
                           is committed alone and, 10 epochs later, the
                           right ``ASYM[0]``. The TOD then sits about 0.1
                           cycle off the grid, and the alignment ramps the
                           setpoint at ``ALIGN_MAX``, so the FFW must move
                           by 1.9 ppm at a limited rate. The FFW limit
                           checks below apply, and the slave ends on the
                           master's time.
=========================  ==================================================

For the commit that meets a reference loss the specification gives this
order. The commit is applied in the epoch cycle, and the update of that epoch
judges the reference and updates the loops with the new bank. So the servo
must read state 3 from cycle E + 64 of the commit epoch, and its holdover
move must already obey the new ``FFW_DMAX`` of 1 LSB. Likewise the
``EXCH_TIMEOUT`` of the commit judges that same epoch, so the reference is
lost at once because the offset gap counted before the commit already
reaches 3, and the servo leaves holdover at the next epoch because the port
is still usable.

FFW rate limit
^^^^^^^^^^^^^^

The other tests keep ``FFW_DMAX`` at 7.6 ppm per epoch, so the limit is
never reached while they are locked. ``reconfig_ffw_limit`` makes it bind.
A setpoint ramp of ``ALIGN_MAX`` per epoch needs an FFW of ``ALIGN_MAX`` x
2^(16-N) LSB, which is 2^29 LSB (1.91 ppm) at N = 10. Without a limit the
loop starts that move with a step of ``FREQ_KP`` x ``ALIGN_MAX`` = 2^26 LSB
(0.24 ppm), and its steps grow to about 0.3 ppm. The test commits three
quarters of the first step, 0x03000000 (0.179 ppm). A model of the limited
loop, with the integrator hold of the specification and 1 to 3 epochs of
delay in the phase measurement, holds the step at the limit for 9 to 12
epochs at the start of the ramp, and its phase error peaks at 35 to 44 ps.
That is below ``UNLOCK_PH_THR`` (80 ps), so the lock must hold. Ten times the
value is above every step of the ramp, and then no epoch is held.

Once a limit has held ``I_f``, the FFW formula of the firmware checks no
longer applies. This test therefore runs ``servo_model`` from the reference
model in its place. The model is seeded at a locked epoch whose FFW moved by
less than ``FFW_DMAX`` and lies inside ``FFW_MAX``, because there ``I_f`` is
the FFW less gain(``FREQ_KP``, e). At each later epoch it is stepped with the
reported e, given as a phase input of sp - e, and with the gains and limits
in force at that epoch.

================  ==========================================================
Check             Pass criterion
================  ==========================================================
FFW               Equal to the model's, to the LSB, in every epoch from the
                  seed to the end of the run, the held epochs included
FFW step          The change of the FFW read back between two epochs is at
                  most the ``FFW_DMAX`` in force, in every epoch from the
                  seed on
Limit reached     The model's ``hit_ffw_dmax`` is set in at least 5 of the
                  30 epochs from the epoch that applies the ``ASYM[0]``
                  change
Model followed    Every epoch from the seed on is read and phase-locked. The
                  first that is not stops the model and fails the test.
Lock              ``locked`` in every epoch from the seed on, and
                  ``IRQ_STATUS.unlock`` clear at the end
================  ==========================================================

Results
^^^^^^^

Every test passes. The figures below come from the ``make top-<test>`` runs
on a shared machine, so the wall times are an upper end. The TOD move is the
largest change of the TOD error against the plant over 2^N cycles, and its
bound is 16.01 ns at the settings of these tests (``SLEW_MAX`` of 16 ns, the
trim and alignment terms and the clock's drift). The FFW column gives the
largest change between the mid-epoch offers from lock onwards, against an
``FFW_DMAX`` of 2^31 LSB (7.63 ppm). The settle time runs from the last
commit to the last cycle with the TOD more than 100 ps from the plant, and
the error is the TOD error at the end of the measurement.

========================  =========  =====  ========  ======  ======  =====
Test                      Simulated  Wall   TOD move  FFW     Settle  Error
                          (us)       (s)    (ns)      (ppm)   (us)    (ps)
========================  =========  =====  ========  ======  ======  =====
``reconfig_gain``         569        12     0.034     0.156   0       0.7
``reconfig_asym``         501        14     8.009     0.434   23.2    0.4
``reconfig_rx_lat``       646        22     8.002     0.346   5.5     -4.3
``reconfig_tx_lat``       957        30     2.559     0.574   3.0     -0.7
``reconfig_switchover``   525        42     8.007     0.347   23.1    -0.3
``reconfig_refused``      496        10     0.034     0.170   0       0.6
``reconfig_commit_loss``  514        11     0.034     0.333   0       4.6
``reconfig_rollover``     583        15     8.012     0.424   35.8    -2.7
``reconfig_ffw_limit``    664        76     0.251     0.242   2.3     -5.3
========================  =========  =====  ========  ======  ======  =====

A pending step drains at Cp, half of the slew limit, so the steps of 64 ns
and 102.4 ns take 8 ns per epoch and are gone in 8 and 13 epochs. At the
commit that meets the link loss the FFW moved by exactly 1 LSB per epoch in
holdover, the new ``FFW_DMAX``. In ``reconfig_rollover`` the PPS came 58.87 ns before the
master's second while the slave's TOD was 58.78 ns ahead, so the pulse
followed the drained TOD across the boundary.

In ``reconfig_ffw_limit`` the 0.242 ppm step came before the tight limit, and
from its commit on no step exceeded 0.179 ppm. The model held the FFW at the
limit in 11 epochs in a row from the second epoch after the ``ASYM[0]``
commit, as the loop model predicts, while the phase error rose to 44.9 ps.
The FFW moved by 2.36 ppm in all, and on its way back it was held in 11 more
epochs. None was held in the 10 epochs between the two commits. Every one of
the 196 phase-locked FFWs equalled the model, and the lock held throughout.

Two copies of the testbench show that these checks can fail. With ten times
the committed ``FFW_DMAX`` (0x1E000000) the run fails the limit-reached check
alone, with no epoch held and steps of up to 0.365 ppm. With the step bound
one LSB below the committed value it fails the step check alone, in the 22
held epochs.

Reference loss tests
~~~~~~~~~~~~~~~~~~~~

These tests take the servo from lock and alignment into holdover by each loss
cause of the specification and bring it back. You find the code in
``dv/tb/tb_loss_tests.svh``. The tests use the ``P1_N10_D16`` build and run
in about 10 s each. The same file holds a lock test at a slower Sync rate and
an alignment step test, described after the loss tests.

Each loss test brings the block up as the exchange fault tests do, with the
same committed settings (``EXCH_TIMEOUT`` 16, ``SLEW_MAX`` 125 ps and
``FFW_DMAX`` 0.24 ppm per epoch). The firmware then enables only the
``holdover`` interrupt and scores 60 us of records. The plant applies the
cause in the middle of an epoch, so the rule gives exactly one entry epoch.

=====================  =================================  ==========  ========================================
Test                   Cause in the plant                 Length      Entry epoch by the rule
=====================  =================================  ==========  ========================================
``loss_link``          ``link_up[0]`` low                 30 us       First epoch at or after the change
``loss_rx_clock``      ``rx_clk[0]`` gated low            30 us       First epoch at or after ``stopped``
                                                                      rises, which must be 64 to 70 cycles
                                                                      after the last RX edge
``loss_rx_range``      Recovered clock pulled to          30 us       First epoch at or after ``in_range``
                       +1500 ppm, outside the range                   falls, which must be within four beats
                       of -732 to +976 ppm at N = 10                  (1744 cycles) of the frequency change
``loss_phase``         ``hrst`` held                      12 epochs   Eighth epoch after the epoch of the
                                                                      last phase sample
``loss_exch_timeout``  Every Sync lost                    22 epochs   Sixteenth epoch after the epoch of the
                                                                      last offset
=====================  =================================  ==========  ========================================

The master model keeps its timestamps true while it pulls the recovered clock
(``pull_fs`` in ``mto_tb_master.sv``), so records before and after the pull
are scored against the same plant. The link status comes from the
``link_up`` vector in ``tb_top.sv``.

The testbench records every epoch pulse, ``ph_ok`` in the epoch cycle, the
FFW on ``m_ffw_data`` at E + 256 and the TOD at E + 60 and E + 96. It keeps
its own ``ffw_avg`` with the rule of the Holdover section, from the last
unlocked epoch before the loss, using the lock status of the ``SERVO_STS``
polls. When the polls leave the lock onset open by an epoch, every onset they
allow is tried and the closest is kept.

=======================  =====================================================
Check                    Pass criterion
=======================  =====================================================
Entry                    ``irq`` rises within 8 cycles of E + 64 of the epoch
                         the rule gives
FFW while held           Each held epoch equals the previous FFW moved towards
                         the testbench average by at most ``FFW_DMAX``, within
                         16 LSB (2^-44)
Trim while held          Every ``TRIM`` reading in holdover is the same
TOD while held           From E + 96 to E + 1084 of each held epoch,
                         ``m_tod_*`` advances by nominal plus the frozen trim
                         within ``SLEW_MAX``
Exit                     The FFW does not move at the exit epoch, and
                         ``holdover_exit`` is set
Whole test               The TOD and FFW watches of the fault tests see no
                         window beyond their limits
Recovery                 Locked and aligned in phase lock within 500 us of the
                         end of the cause
Records                  60 us before the cause and 150 us after re-alignment,
                         99.9 % within 50 ps and none beyond 200 ps, at least
                         20 RX and 10 TX, none coarse
=======================  =====================================================

Slower Sync rate
^^^^^^^^^^^^^^^^

``lock_slow_sync`` runs the firmware sequence of the lock tests with
``+SYNC_CYCLES=16384``, one Sync every 42 us, eight times the default period.
The targets are those of the lock tests over 800 us after alignment. The run
holds about 19 Syncs after alignment, so at least 15 RX and 50 TX records are
required.

Alignment step
^^^^^^^^^^^^^^

``align_step`` locks and aligns as the lock tests do and then moves the
master's time 300 ns forward, leaving its clock alone. The TOD must slew by
300 ns, and because 300 ns is 117.1875 cycles the alignment must also move the
core clock phase by 0.1875 cycle (480 ps). Exchanges that straddle the jump or
the slew pull the filtered mean path delay by up to half the jump, and it
decays by 1/8 per Delay_Req, so the TOD keeps moving well after the slew.

=======================  =====================================================
Check                    Bound
=======================  =====================================================
Lock lost                After the jump
Re-lock                  19 epochs of slew (300 ns at 16 ns per epoch), 38
                         Delay_Req intervals for the filtered delay to fall
                         from 150 ns below ``LOCK_OFS_THR``, 20 Sync
                         intervals at ``TIME_KP`` 0.25 and ``LOCK_CNT`` + 2
                         epochs, 744 us in all
Re-align                 After re-lock, (\|r\| + \|e\|) / 5 ps + 11 +
                         ``LOCK_CNT`` + 2 epochs, with r the residue of
                         ``m_tod_*`` against the 2.56 ns grid and e the TOD
                         error, both measured by the plant at re-lock. 5 ps
                         is ``ALIGN_MAX`` x T, and 11 epochs cover the
                         ``ALIGN_GAIN`` tail from 40 ps to 10 ps
After re-alignment       ``aligned`` set in every poll for 150 us, the plant's
                         residue within ``UNALIGN_THR`` (40 ps), and no
                         overshoot past zero beyond 40 ps
Records                  As for the loss tests, at least 20 RX and 8 TX
=======================  =====================================================

The residue passes zero by up to 11 ps after re-alignment (seeds 2 and 3),
because the phase loop lags the setpoint ramp of 5 ps per epoch. The
specification keeps ``aligned`` up to ``UNALIGN_THR``, so that is the limit
the test applies.

Results
^^^^^^^

Figures of seed 1. The epoch count is inclusive, counted from the first epoch
at or after the cause. FFW error is the last held FFW against the testbench
average. Times are after the end of the cause.

=====================  =====  ========  =====  =====  ======  ======  =======
Test                   Epoch  FFW       Exit   Lock   Align   RX rms  TX rms
                       count  error     (us)   (us)   (us)    (ps)    (ps)
=====================  =====  ========  =====  =====  ======  ======  =======
``loss_link``          1      0 LSB     4.3    28.3   45.6    4.5     2.7
``loss_rx_clock``      1      0 LSB     56.4   80.3   97.6    5.3     4.0
``loss_rx_range``      1      0 LSB     15.1   36.9   56.4    4.5     3.1
``loss_phase``         9      0 LSB     17.3   80.3   97.6    4.1     2.7
``loss_exch_timeout``  16     0 LSB     2.2    10.8   28.2    4.6     3.4
=====================  =====  ========  =====  =====  ======  ======  =======

In every loss test the TOD advance in holdover matched nominal plus the
frozen trim to within 0.01 ps per epoch, and no scored record was beyond
50 ps. ``lock_slow_sync`` locked 116 us and aligned 357 us after the servo
enable, with a periodic output mean of 0.3 ps and peak of 4.6 ps over 154
edges. ``align_step`` lost lock 6.5 us after the jump, locked again after
351 us (bound 744 us) and aligned after 549 us, 197 us after re-lock (bound
237 us). The residue then passed zero by 4.3 ps and peaked at 10.6 ps.

Delay_Req rate test
~~~~~~~~~~~~~~~~~~~

``dreq_rate_2step`` is a lock test in which the firmware's MAC sends a
Delay_Req every 1600 to 1855 cycles (4.1 to 4.7 us, ``+DREQ_CYCLES``), more
than twice as often as the 11 us round trip. The master answers 30 % of them 4 to 16 us
late (``+RESP_LATE_PCT``) and 8 % never (``+RESP_LOST_PCT``), so the answers
come out of order and up to five Delay_Reqs are outstanding. The firmware
programs ``EXCH_TIMEOUT`` = 16 with its first commit and otherwise runs the
lock test sequence with a two-step master at +20 ppm.

The MAC holds a Delay_Req back by 128 cycles while a Delay_Resp reaches the
port less than 1 us before or 1.5 us after it, or while an epoch pulse is
within 300 ns of it, because the plant does not fix the order of such a pair
at the exchange. A late answer comes at most 27 us after its Delay_Req, well
inside the 41.9 us of the timeout, so no answer meets the expiry of its
entry.

The test judges lock, alignment, the periodic output, the timestamps and the
records as the lock tests do, over 300 us from the aligned status
(``+MEAS_US``). From 20 us after alignment the firmware compares the ten
exchange counters with the expectation of the fault tests every 100 us, and
once more after the Delay_Reqs have stopped and every entry has expired while
the Syncs go on, with the interrupt bits judged as in
the fault tests. The run must evict and expire at least one entry.

The last Delay_Req before the stop goes unanswered, so that at least one
entry expires rather than being evicted. In its run on this release the MAC sent 135
Delay_Reqs, 4.63 us apart on average, of which 38 were answered late and 7
never. The exchange evicted 11 entries and expired 1, and its counters
matched the expectation at every reading. The block locked 233 us and
aligned 283 us after the servo enable and held both to the end of the
traffic. RX and TX timestamps peaked at 11.5 and 9.4 ps.

Planned tests
-------------

These cases have their rule in the specification but no test yet.

=====================================  =========================================
Case                                   Planned test
=====================================  =========================================
Gray counter copy delays               Timing of both copies against the
                                       sampler paths at both corners after
                                       clock tree synthesis and hold repair.
Ports in the no-beat band              A port at d = -2^-N at N = 16, whose
                                       records must be flagged coarse and
                                       never be wrong without the flag.
=====================================  =========================================

Coverage
--------

``make coverage`` measures which parts of the RTL the tests reach. It runs
outside CI, because the instrumented builds are slow. You run it with at
most three jobs, for example ``taskset -c 2-7 make -j3 coverage``, and the
Verilator builds share the same job slots.

The target builds every unit testbench (``dv/unit/tb_*.sv``) and every build
named in ``dv/tests/ci_tests.txt`` with coverage into ``build/cov``, runs
each unit testbench and each CI top-level test with
``+verilator+coverage+file``, and gives one data file per run. A unit listed
in ``dv/tests/unit_subsets.txt`` runs with the plusargs of its CI subset, as
in ``make test``, so ``tb_ddmtd`` runs with ``+short``. A run that fails
loses its data file unless the test is listed in ``dv/tests/known_fail.txt``.
``scripts/cov_summary.py`` then merges the files with
``verilator_coverage --write``, writes annotated sources to
``build/cov/annotate`` and prints one row per unit. It fails when a data file
is missing, when a line of the merged file cannot be read or names a kind of
point it does not know, or when an exclusion matches no point of a file that
has data. The exclusions of a file without data are listed as not checked.
The points of the checkers' ``cover`` statements are counted on a line of
their own and left out of the table.

You can build and run one testbench with ``make build/cov/unit-<name>.dat``
and one CI test with ``make build/cov/top-<test>.dat``. To summarize a set of
data files, for example after a partial run, call the script yourself:

.. code-block:: sh

   python3 scripts/cov_summary.py build/cov build/cov/unit-rxts.dat build/cov/unit-tod.dat

==================  ===========================================================
Kind                Points
==================  ===========================================================
line, branch        ``--coverage-line`` points of the hand-written RTL
                    (``rtl/*.v``, ``rtl/*.vh`` and ``rtl/common``), without
                    the generated register map. The summary shows line and
                    branch (``v_line`` and ``v_branch``) points separately.
toggle              ``--coverage-toggle`` points of the RTL, in the unit
                    testbench builds only
bins                Covergroup bins of the bound coverage modules
                    (``dv/checkers/*_cov.sv``), grouped by the covergroup
                    name ``cg_<group>_<name>``
==================  ===========================================================

The counts of every instance of a module are added up per source point, as
in the annotated sources, so a point is hit when any instance reaches it. The
elaboration-time constant functions of ``mto_crc_step`` are one example of
why exclusions are needed (see below). The testbench itself is not instrumented.
``dv/coverage.vlt`` turns coverage off for every file under ``dv``, which
leaves the covergroups and the ``cover`` statements of the checkers in place
and keeps the generated C++ of the top-level build within reach. The
top-level builds leave out toggle coverage for the same reason. The unit
testbenches drive every unit's ports on their own, so the toggle figures
come from them.

Covergroups
~~~~~~~~~~~

Each coverage module is bound to the module that sees the event, the way the
checkers are, and samples in the cycle of the event. Every covergroup takes
its values as arguments of ``sample()``, because a covergroup that reads
module variables directly sees the variables of one instance only in
Verilator 5.052. Bins of every instance of a covergroup add up to one bin in
the data file.

=====================  ====================  =================================
Covergroup             Bound to, sampled at  Bins
=====================  ====================  =================================
``cg_parser_status``   ``mto_ptp_parser``,   Every status code, crossed with
                       ``m_eof``             RX and TX
``cg_parser_msg``      ``m_eof`` with OK     messageType (Sync, Delay_Req,
                                             Follow_Up, Delay_Resp, other)
                                             by encapsulation (Ethernet,
                                             IPv4, IPv6), VLAN tags 0 to 2 by
                                             encapsulation, encapsulation by
                                             direction
``cg_parser_sync``     ``m_eof`` of an OK    One-step and two-step, crossed
                       Sync                  with RX and TX
``cg_parser_lane``     ``m_sof``             Start lane 0 and 4, crossed with
                                             RX and TX
``cg_servo_arc``       ``mto_servo``, every  FREE to FLL, handover, holdover,
                       state change          holdover exit, restart from PLL
                                             and from HOLD, and FLL, PLL and
                                             HOLD back to FREE
``cg_servo_commit``    the servo update of   State at the update (FREE, FLL,
                       an epoch with an      PLL, HOLD), reference loss
                       applied commit        (holdover entry), switchover,
                                             restart
``cg_regs_commit``     ``mto_regs``, commit  Accepted, refused, applied,
                       request and           applied with ``commit_handover``
                       ``commit_applied``
``cg_regs_refused``    refused request       The failing register of each
                                             ranged field, ``RX_LAT`` and
                                             ``TX_LAT`` of any port
``cg_regs_irq``        ``mto_regs_irq``,     Each of the 16 ``IRQ_STATUS``
                       each set source       sources and the four
                                             ``IRQ_FIFO_STATUS`` kinds of any
                                             port
``cg_fifo_rec``        ``mto_rec_fifo``      Push into empty, pop of empty,
                                             full, overflow, pop when full,
                                             reset with entries (flush)
``cg_exch_dreq``       ``mto_exch_dreq``     Delay_Resp answering the only
                                             entry, the oldest of several, a
                                             newer one (out of order),
                                             Delay_Req overwrite, eviction,
                                             expiry
``cg_ddmtd_arrival``   ``mto_ddmtd_merge``,  Phase quarter at arrival: first
                       item arrival          and last (falling copy), second
                                             and third (rising copy), coarse
``cg_ddmtd_fall``      merge cycle of a      Merged at ``cnt_fall``, at
                       falling-copy item     ``cnt_fall`` + 1, or clamped,
                                             crossed with the arrival quarter
``cg_stamp_pstep``     ``mto_rxts`` and      Record kinds stamped with a
                       ``mto_txts``, record  pending step not zero: RX Sync,
                       to the exchange       Follow_Up, Delay_Resp, TX Sync
                                             and Delay_Req
=====================  ====================  =================================

Exclusions
~~~~~~~~~~

``dv/tests/cov_exclude.txt`` lists the line and branch points that no test
of this build can reach, one line each with the file, the line number and
the reason. The line numbers are those of the present RTL. Three of them
(``mto_servo.v`` and ``mto_servo_ref.v``) were one or two lines lower in
the measured commit ``7ce29ac``. The summary leaves them out of the figures and counts them.

=============================  ==================================================
Point                          Reason
=============================  ==================================================
``mto_crc_step.v`` lines 15,   The bodies of ``crc_serial``, ``crc_masks`` and
22, 23, 30, 37, 39, 46, 53     ``data_masks``. They are constant functions that
and 55                         form the XOR masks of the localparams at
                               elaboration and never run in simulation.
``mto_exch_chan.v`` line 91,   The clamp of the FILTERED backlog at 3. RX and TX
branch taken                   records of one port are at least 9 cycles apart,
                               so at most one increment is ever held and the
                               clamp is defensive.
``mto_ddmtd_fdet.v`` line 61,  The RX count of a window held at its maximum of
branch taken                   2^(N+6) - 1. The window lasts 2^(N+4) core
                               cycles, so the RX clock would have to run four
                               times faster than ``clk``.
``mto_servo.v`` line 343       The default arm of the multiplier result case.
                               The multiplier is started only in the eight
                               multiply steps, and the sequence ends at step 63,
                               long before the next epoch restarts it.
``mto_servo_mul.v`` line 125,  A gain shift below -32. ``mto_regs`` refuses a
branch taken                   commit with a gain shift outside -32 to 63, so no
                               such gain reaches the multiplier.
``mto_servo_ref.v`` line 188   ``ph_gap`` held at 15. The update that counts 8
                               enters holdover and the next update clears the
                               count, so ``ph_gap`` never passes 8.
``mto_servo_ref.v`` line 195   ``ofs_gap`` held at 65,535. This takes 65,535 PLL
                               epochs without an offset with ``EXCH_TIMEOUT`` at
                               0, which is 0.17 s at N = 10 and longer than any
                               run.
``mto_ddmtd_deglitch.v`` line  The run length held at 0xFFFF. The run counts
40, branch taken               only up to ``DGL_WIN``, whose register range ends
                               at 4095.
``mto_ddmtd_phase.v`` line     The age of an accepted edge held at its maximum
105, branch taken              when it is staged. The age passes 65,531 half
                               cycles only when the glitch zone of the edge
                               lasts over 32,000 helper cycles, which with 5 ps
                               rms of RX jitter needs a beat period of several
                               million helper cycles next to the no-beat band,
                               longer than any run.
``mto_tod_slew.v`` line 77,    Cp raised to 1. ``SLEW_MAX`` x 2^(15-N) is below
branch taken                   1 only at N = 16 with ``SLEW_MAX`` = 1, and the
                               measured builds have N = 10 or 14.
=============================  ==================================================

Results
~~~~~~~

The first whole ``make coverage`` ran with two and then three jobs
(``nice -n 5 taskset -c 0-4 make -j3 coverage``) on shared cores and merged
46 data files: the 35 CI tests and the 11 unit testbenches, with
``tb_ddmtd`` as its ``+short`` subset and ``tb_exchm`` as its CI subset.
Every run passed with 0 failed checks. The RTL is that of commit ``7ce29ac``
throughout. The instrumented top-level builds come from that commit, and the
unit testbenches from commit ``2acf8b0``, which adds the cases below. The run
was stopped once and resumed, and the ``tb_ddmtd`` data was made with
``make build/cov/unit-ddmtd.dat`` between the two parts.

======  ================  ================  =======================  ================
Group   Line              Branch            Toggle                   Bins
======  ================  ================  =======================  ================
common  86/86 (100.0%)    144/144 (100.0%)  11,408/13,468 (84.7%)
ddmtd   74/74 (100.0%)    188/188 (100.0%)  15,821/16,560 (95.5%)    16/16 (100.0%)
exch    69/69 (100.0%)    152/152 (100.0%)  30,078/30,864 (97.5%)    6/6 (100.0%)
fifo                                                                 6/6 (100.0%)
parser                                                               79/79 (100.0%)
regs    72/72 (100.0%)    162/162 (100.0%)  26,775/27,916 (95.9%)    46/46 (100.0%)
rxts    27/27 (100.0%)    44/44 (100.0%)    4,623/4,730 (97.7%)
servo   113/113 (100.0%)  108/108 (100.0%)  16,533/16,836 (98.2%)    16/16 (100.0%)
stamp                                                                5/5 (100.0%)
tod     47/47 (100.0%)    76/76 (100.0%)    14,141/15,448 (91.5%)
txts    25/25 (100.0%)    74/74 (100.0%)    7,423/7,758 (95.7%)
all     513/513 (100.0%)  948/948 (100.0%)  126,802/133,580 (94.9%)  174/174 (100.0%)
======  ================  ================  =======================  ================

The summary left out 329 line and branch points at the 18 excluded lines,
and 21 cover statement points that are not covergroup bins. Toggle points
come from the unit testbenches only. Toggle coverage has no goal, and the
bits that do not toggle have not been judged one by one. Most of them are
upper bits of wide counters, seconds fields and saturated sums that a run of
milliseconds cannot reach.

What was not measured
~~~~~~~~~~~~~~~~~~~~~

The full ``tb_ddmtd`` and ``tb_exchm`` runs and the other runs of
``make long`` have no coverage data. The RTL changes after commit
``7ce29ac`` (the reference status of a disabling switchover in
``mto_servo_ref``, the named widths of ``mto_rxts``) were not measured. The
first adds one condition to the switchover select, which the directed case
of ``tb_servo`` reaches with both values, and the second was proved
equivalent.

``mto_top.v`` holds only instances and has no line or branch point, so it has
no row.

Open holes
~~~~~~~~~~

None. Every line and branch of the hand-written RTL is reached by a test or
listed among the exclusions above with its reason, and every covergroup bin
is hit. ``mto_tod_slew.v`` line 264 (the pending step export saturated low)
was a hole of the earlier measurement on commit ``1bd3b7d``, because the
earlier ``tb_tod`` steps of -2^63 and -2^62 started from a large positive
pending step and never saturated.

Cases added for holes
~~~~~~~~~~~~~~~~~~~~~

The first whole run added four cases at the end of the ``tb_ddmtd`` subset
and of its full run, and two steps to ``tb_tod``.

The clamped merge of a first-quarter item (``cg_ddmtd_fall``) needs the
tracked phase to drop across zero between the push of an item and its merge
cycle, which a steady phase never does. Lane 1 of the N = 10 block runs at
d = 0 without jitter at phase +0.015, so its samples repeat every 1024 core
cycles. A step of its RX phase to -0.085 leaves a residual of -0.1, and a
quarter of it takes the tracked phase to about -0.01 at the next sample
without setting it outright. A first step finds the cycle of that sample
after a reference sample. After the tracker has settled again, a second step
is made at the same point of the beat with one item whose ``cnt_fall`` lies
17 cycles before the predicted sample, pushed while the phase is still in the
first quarter. The testbench checks that the phase drops in the predicted
cycle and that the item leaves in cycle m + 22, not coarse, with exactly
``merge_timestamp(TOD(m), 0)`` of the reference model. Lane 1 reaches d = 0
by a step from -300 ppm, which the ``fdet`` check of the tracker answers by
clearing ``ph_ok`` within three beats, so the testbench waits six beats
before it waits for ``ph_ok``.

Lane 0 moves to -3000 ppm, beyond the count range of the detector, and every
count value it gives from two windows after the move must be 0x8000_0000.
The window cut by the move can keep the old side until the verdict after
it. This also reaches the tracker seed
from that value. Lane 2 is stopped so that ``stopped`` rises about 40 cycles
after a window ends, inside the 128 cycles that hold its verdict, and stays
stopped for 70,000 cycles, longer than the 14-bit counts of helper cycles
since the last edge and of the detector's beat age can hold. The
window cut by the stop must give no count value, and the lane must regain its
phase at d = 0 after the restart. The last case sets ``DGL_WIN`` of the N = 10
block to 1 with every N = 10 lane free of jitter, and lanes 1 and 2 must keep
``ph_ok`` with a phase error below 33.5 ps. A window of 1 with the usual 5 ps
of jitter is shorter than the glitch zone, and there the helper-side checker
``a_no_overwrite`` reports a phase word overwritten before the crossing took
it.

``tb_tod`` steps the TOD back by 1 ns near its end. The nanosecond field of
that step is 999,999,999, so with the increment of the cycle the sum passes
one second and is carried into the seconds before the TOD is added. A third
pending step of -2^63, after the two that leave the pending step near
-2^62, saturates it low while negative shares are still in flight, so the
exported lead value saturates low as well. Both are checked against the
model of the testbench in every cycle.

``tb_rxts`` sends 600 PTP messages that are too short for their
messageType, after its other cases and over Ethernet, IPv4 and IPv6 in turn,
with Sync, Delay_Req, Follow_Up and Delay_Resp. Every second message is cut
inside its body with messageLength left as the type needs. Over Ethernet the
padding to 64 octets would complete such a message, so there messageLength is
set to the octets kept. The other messages are whole, with a messageLength
of 0 to one octet below what the type needs. The status of each frame comes
from ``parse_frame`` of the reference model, which must find all 600
MALFORMED, and the testbench expects ``RX_MALFORMED`` to count each one and no
record, host record or other counter to move. The run reports
``short PTP: frames 600, MALFORMED by the model 600, RX_MALFORMED counted
600`` and hits the MALFORMED bin of RX in ``cg_parser_status``.

The reference model had no messageLength check and gave Pdelay_Req,
Pdelay_Resp and Pdelay_Resp_Follow_Up the 34 octets of a bare header. It now
follows the table of the specification in both, and ``tb_exchm`` checks that
a Sync with a messageLength of 43 inside a padded Ethernet frame is MALFORMED.

Two earlier cases were added for holes that the first runs showed.
``tb_parser`` sends frames longer than 1 KiB in each encapsulation, each
followed by a short frame, which reaches the saturation of the parser's octet
position. ``tb_rxts`` sends 150 frames over Ethernet, IPv4 and IPv6 UDP, with
every second Sync one-step, and checks the encapsulation and ``twoStepFlag``
of every record as well as the counters. It hits the RX bins of IPv4, IPv6
and one-step Syncs, which the top-level master, sending Ethernet frames only,
never reaches.

Frequency steps
~~~~~~~~~~~~~~~

``tb_ddmtd_step`` (``make unit-ddmtd_step``) steps the core or RX frequency
while a port has a valid phase and checks every merged timestamp against the
RX edge of its SOF, taken from the testbench's own clock model. It holds six
``mto_ddmtd`` blocks, two each at N = 10, 14 and 16, each with its own
``clk``, ``hclk`` and RX clocks, so a core step moves the ``clk`` and
``hclk`` of one block together, as the PLL does at an FFW step. Each step is
timed from a rising beat edge that the testbench finds by sampling the RX
clock on ``hclk``.

==================  ===========================================================
Case                Stimulus and expected result
==================  ===========================================================
Whole-cycle alias   A step of the core or RX clock, or two or three steps
                    within one beat, that leaves the old rate within 4 % of
                    one cycle per new beat off, 200 to 1,500 cycles after a
                    beat edge. At N = 16 this is -0.977 to -8.106 ppm by a
                    7.129 ppm core step. ``ph_ok`` must drop within two beat
                    periods and return within five, and every record without
                    the coarse bit must lie within 200 ps from two beat
                    periods after the step.
Large step          A step whose residual passes 1/8 cycle. The same checks.
Small step          A step of 0.75 x 2^-(N+5). ``ph_ok`` must hold, and the
                    records stay within 320 ps for 16 beat periods and within
                    200 ps after.
Steady port         5 ps rms RX jitter at several d across the range.
                    ``ph_ok`` must never drop, and 99.9 % of the records must
                    lie within 50 ps and every one within 200 ps.
==================  ===========================================================

The two- and five-beat bounds are counted from the step and allow
``DGL_WIN`` + 200 cycles more, because the check acts on ``fdet`` values
that follow a beat edge by about a deglitch window. The testbench has 9
alias cases, 2 large steps, 2 small steps and 11 steady ports. Its CI subset
(``+short``) runs 6 alias cases, both large steps, one small step and 6
steady ports. On the tracker without the ``fdet`` check every alias case
fails: ``ph_ok`` stays set and 80 to 85 % of the records from two beats on are
beyond 200 ps, up to 1.9 ns.

Mutation testing
----------------

Mutation testing measures whether the unit testbenches notice real faults in
the RTL. A mutant is a deliberate one-line fault. It is applied to a copy of
the tree under ``build/mutants`` and never to ``rtl/``. The table
``dv/mutants/mutants.csv`` holds 49 live mutants, 24 on control lines and 25
on data lines. A row whose line has left the RTL is marked ``gone`` and stays
in the table. The table is committed before any mutant is run, and the runs
fill in only its ``result`` column.

Drawing mutants
~~~~~~~~~~~~~~~

``python3 scripts/mutants.py draw`` lists every line of the committed RTL
(``rtl/*.v`` and ``rtl/common/*.v`` without ``mto_top.v``) that one of the
operators below can change. Comments, blank lines, declarations without an
assignment, parameter values and ``for`` headers are skipped. A line is a
control line when it is an ``if`` or ``case`` condition, when it assigns a
valid, ready, enable, state, reset or similar flag, or when its right-hand
side is purely logical. Every other line is a data line.

The list is shuffled once by ``shuf`` with a random source made from the seed
(1588), and lines are taken in that order until each class has 15 rows. Each
row gets an operator from the fixed list of its class, applied where it
first fits on the line. Operators other than ``slice`` leave bit selects and
replication counts alone.

==========  ==============================================  ===============
Operator    Change                                          Class
==========  ==============================================  ===============
``eq``      ``==`` becomes ``!=``                           control
``ne``      ``!=`` becomes ``==``                           control
``lt``      ``<`` becomes ``<=``                            control
``le``      ``<=`` becomes ``<``                            control
``gt``      ``>`` becomes ``>=``                            control
``ge``      ``>=`` becomes ``>``                            control
``and``     ``&&`` becomes ``||``                           control
``or``      ``||`` becomes ``&&``                           control
``not``     The first ``!`` or ``~`` is dropped             control, data
``bit``     ``1'b0`` and ``1'b1`` are swapped               control, data
``mux``     The two arms of a ``?:`` are swapped            control, data
``add``     ``+`` becomes ``-``                             data
``sub``     ``-`` becomes ``+``                             data
``const``   The first constant is increased by one          data
``slice``   The first numeric bit select moves by one bit   data
==========  ==============================================  ===============

A row leaves the table only when its copy does not build or its line is gone
from the file. A later draw adds rows in the same shuffled order until each
class has 15 rows again, and it never changes existing rows.

A draw can also add a set number of rows whatever the live count, with
``--add`` for the number of rows and ``--add-control`` for the control rows
among them (half by default). Each ``--quota FILE=N`` makes the draw first
take N lines of that file in the shuffled order, and it then fills the rest
of both classes from every file in the same order. A file's quota rows count towards their class.
The draw stops with an error when a quota or a class cannot be filled. The
fourth draw was made with

.. code-block:: console

   $ python3 scripts/mutants.py draw --seed 1588d --add 20 --add-control 10 \
       --quota rtl/mto_txts.v=4 --quota rtl/mto_txts_edit.v=4 \
       --quota rtl/mto_rxts.v=4

because the TX timestamping path had no rows and the RX path had one live row.

====================  ========================================================
Column                Content
====================  ========================================================
``id``                Row name, ``M01`` upwards
``unit``              Unit that owns the file (``common`` for ``rtl/common``)
``file``, ``line``    RTL file and line number at the draw
``class``             ``control`` or ``data``
``operator``          Operator from the table above
``old``, ``new``      The whole line before and after the change
``test``              Unit test target that must catch the mutant
``plusargs``          Plusargs added to the test's ``RUNFLAGS``
``disposition``       Proof or waiver of a survivor, empty otherwise
``result``            Result of the last run
====================  ========================================================

Running mutants
~~~~~~~~~~~~~~~

You run every row that has a result with ``make mutants``, or chosen rows
with ``python3 scripts/mutants.py run M03 M17``. The rows of a new draw have
an empty ``result`` until they are first run, and ``make mutants`` leaves
them out and lists them, so a new row joins CI in the change that records
its result. ``make mutants MUTANT_ARGS=--pending`` runs them too. The run
works as follows:

1. It copies ``rtl/``, ``dv/``, ``scripts/`` and ``Makefile`` into
   ``build/mutants/base``. Every mutant copy is made from this snapshot, so
   edits made to the tree during a run do not reach it.
2. It runs each test named by the rows on the snapshot. The rows of a unit
   run only once its test passes unmutated, and otherwise they are reported
   as waiting.
3. For each row it copies the snapshot to ``build/mutants/<id>``, replaces
   the line and checks with ``diff -r`` that the copy differs from the
   snapshot in that line alone. A line that has moved is found by its old
   text, nearest to the recorded line number.
4. It builds the row's unit in the copy, runs ``make <test>`` there with
   the row's plusargs and records the result in the table.

As many rows run at a time as the machine has cores (``--jobs`` changes
this). The run prints a line for every test and row with the wall and CPU
time of its build and its run, and it exits non-zero while any survivor has
neither a proof nor a waiver. When ccache is installed, a copy compiles only
the generated files that its changed line reaches, and it takes every other
object from the cache that the snapshot's build filled.

============  ===============================================================
Result        Meaning
============  ===============================================================
``killed``    The test failed on the mutant through a check, an assertion or
              the cycle watchdog, after it passed unmutated
``survived``  The test passed on the mutant
``no-build``  The copy did not build, which is not a kill
``timeout``   The run ran past four times its unmutated run time (at
              least 900 s), which is not a kill. The build has no limit
``gone``      The old text is no longer in the file
============  ===============================================================

The DDMTD rows run ``unit-ddmtd`` with ``+short``, the subset that CI also
runs (see `Continuous integration`_).

Survivors
~~~~~~~~~

A survivor gets a new check in its unit testbench or an equivalence proof.
At most two rows can be waived, each with its reason in the ``disposition``
column. A proof is an eqy configuration ``dv/mutants/<id>.eqy`` with a
disposition that starts with ``equivalent``. The run starts eqy in the
mutant copy whenever such a row survives, with the snapshot as gold and the
copy as gate, and the row counts as open if the proof fails.

A mutant that only changes what a register holds at reset cannot be proved
with matched registers, because the registers differ right after reset. Its
proof leaves the affected registers unmatched, sets their init values on
each side to that side's reset values, and uses PDR (``abc pdr``) on the
partitions that the SAT strategy cannot prove. The init values stand for a
design that is reset before use, and ``rst`` stays a free input afterwards.
Each of these proofs was checked against a non-equivalent variant of the
mutant, which eqy rejects.

The survivors were handled as follows. The lines of M01, M03, M08 and M30
left the RTL with the reconfiguration work, so those rows are marked
``gone``, and a second draw (seed ``1588b``) added M31 to M34, all killed.
The statement of M03 later returned to ``mto_rxts.v`` with other spacing, so
the row follows it to line 665 and is killed again, by the ``RX_GENERAL``
count check of ``tb_rxts``.
The lines of M16, M19 and M22 left ``mto_exch_gate.v`` when its two outlier
gates became instances of ``mto_exch_outlier``, so a third draw (seed
``1588c``) added M35 to M37. M37 survived the short ``tb_ddmtd`` subset at
first and is killed by its helper reset case, which checks that the phase
returns only after a fresh ``fdet``. Of the 30 rows live after that draw,
25 are killed, 4 proved equivalent and 1 waived. M12 and M18 survived once a generation change stopped restarting
the exchange, and are killed by the ``tb_exch`` case that cuts a completing
Sync short with a restart at every stage of the offset pipeline. Their lines
left the exchange later, when the two channels came to share one difference
pipeline and the pairing stage moved one cycle earlier, so both rows are
marked ``gone``. The other exchange rows follow their lines to the new line
numbers, and M35 and M53 also to the new indentation of their unchanged
statements.

The fourth draw (seed ``1588d``) added M38 to M57. It took four rows each
from ``mto_txts.v``, ``mto_txts_edit.v`` and ``mto_rxts.v``, which had one
live row between them, and eight rows from the other units. Ten of the
twenty rows are on control lines. The second table below gives the result
of each row. A row without a result has not been run yet and is not counted
in the totals.

M27 stays waived. Its register is read only through the phase error, the
rebase and the rebased setpoint, which only a PLL update or a commit in PLL
uses, and PLL is entered only through the handover, which loads the
register. An eqy proof must leave the whole loop datapath unmatched, because
every product of the update sequence passes through the one shared
multiplier and from there into every loop register. With the servo
flattened and its reset state as init values, PDR did not finish the first
of the 1,146 partitions in 10 CPU minutes. A SymbiYosys miter of two servos
(``NUM_PORTS`` = 1, ``DDMTD_LOG2N`` = 10) that asserted equal outputs, state
and loop registers, and equal setpoints in PLL and HOLD, was stopped without
a result after 15 minutes of ``abc pdr``.

M40 changes only the reset value of the lane 4 flag of the outgoing CRC,
which the CRC reads only together with the first-word flag. It is proved
equivalent with SAT on the flattened editor, and the same configuration
rejects a variant in which the first-word flag also resets high.

M43 changes only the reset value of the open flag at stage EDIT. In the
first cycle after reset that stage holds the Idle word of the reset and no
commit is pending, so the flag closes at once without a CRC word or an edit.
``tb_txts`` now resets the path 9, 10 and 11 cycles after the start of a
long one-step Sync, for one cycle and for three, so that the body of the cut
frame fills stage EDIT while its start is still in the delay line. Another
one-step Sync follows in the first cycle after each reset, and all six must
be edited with the FCS and the records as the specification gives them. M43
survives these cases too (``python3 scripts/mutants.py run M43``). On commit
f7d1a82 ``make unit-txts`` ends with ``tb_txts: 165401 passed, 0 failed``
after 129,749 cycles, 502 more than before, and it now writes 2,553 edited
frames for ``make pcap-check``, which was not run again. An eqy trial with
the top 72 bits of the delay line and the flag unmatched, with their reset
values as init values, left the CRC flags, the FCS lane line and the edit
and fix selects of that cycle to PDR, which was not completed.

Since the editor's bound checker gained ``a_edit_state`` with the editor
proof, ``tb_txts`` kills M43 in the first cycle after reset, because that
assertion ties the open flag to the checker's record of the frame at stage
EDIT. Run on the RTL and testbench of commit 7ce29ac, the row fails
through ``a_edit_state`` at 24,320 ps. No output changes, though. The miter
``txts_edit_m43`` (see `Formal proofs`_) proves that the mutant's outputs
equal the editor's in every cycle. In the cycle after reset the mutant's
flag only changes the FCS lane it computes, because the Idle word ends the
frame at once, no commit is valid and no CRC word is fed. That lane enters
the FCS lane line, which is not reset, and it is read only by a fix or by
the last word of the outgoing CRC, neither of which can come from that
cycle.

M50 and M51 are killed by the saturation cases of ``tb_servo``, which run
once with every 64-bit sum of the loops driven above its range and once
below it. Each case sets ``FFW_MAX`` and ``TRIM_MAX`` to 1, so the FFW and
the trim clamp at 256 LSB and a sum that saturates to the wrong end lands on
the opposite clamp. It takes two frequency-locked updates with an ``fdet``
of 2^30, a handover, and then a phase error of 2^30 and an offset of -2^40
with the largest gain (mantissa 65535, shift -32). The low case reverses
every sign. Last it drops ``FREQ_KP`` to zero, so that the proportional term
moves into I_f. The reference model notes the side on which each sum left
its range, and the test fails unless the FLL sum, the transfer into I_f,
i_try, ffw_raw, t_try and ``slew_add`` saturated at both ends. Note that M50
is not a reset value. It changes the lower end of ``slew_add`` to
0x8000000000000001, which the low case reaches with gain(``TIME_KP``, o) =
2^40. The two cases add 14 epochs to the 3,584 of the bench. On commit
f7d1a82 ``make unit-servo`` ends with ``tb_servo: 223 passed, 0 failed`` in
9.1 s of CPU time, against 7.5 s before, both measured beside other jobs on
a shared machine, and ``python3 scripts/mutants.py run M50 M51`` kills M50
through the ``slew_add`` compare of the low case and M51 through the FFW
check after the frequency-locked updates of the high case.

=====  ==============================  =======================================
Row    Line                            Disposition
=====  ==============================  =======================================
M01    ``mto_servo.v`` 184             Gone (the line left the servo)
M02    ``mto_exch_diff.v`` 76          Killed by the ``tb_exch`` case with
                                       nanoseconds fields above 2^31
M03    ``mto_rxts.v`` 665              Killed by the ``RX_GENERAL`` count
                                       check of ``tb_rxts``
M04    ``mto_exch_diff.v`` 165         Killed by the ``tb_exch`` case that
                                       leaves a three-cycle reset with every
                                       field at its reset value
M06    ``mto_ddmtd_tracker.v`` 221     Equivalent, proved with PDR
M12    ``mto_exch_diff.v`` 54          Gone (the line left the difference
                                       pipeline)
M15    ``mto_tod_pulse.v`` 54          Equivalent, proved with PDR
M17    ``mto_ddmtd_tracker.v`` 117     Equivalent, proved with SAT
M18    ``mto_exch_chan.v`` 89          Gone (the line left the channel)
M19    ``mto_exch_gate.v`` 253         Gone (the line left the gate)
M27    ``mto_servo.v`` 618             Waived, see the table
M29    ``mto_ram_1r1w.v`` 65           Equivalent, proved with SAT for the
                                       123-bit, 64-entry record FIFO
M37    ``mto_ddmtd_tracker.v`` 209     Killed by the ``tb_ddmtd`` helper
                                       reset case of the short subset
=====  ==============================  =======================================

=====  ==============================  =======  ====================================
Row    Line                            Class    Result
=====  ==============================  =======  ====================================
M38    ``mto_txts.v`` 82               control  Killed by the ``a_slot_count``
                                                assertion of the bound TX checker
M39    ``mto_rxts.v`` 643              control  Killed by the ``RX_MALFORMED`` count
                                                of the dense traffic case
M40    ``mto_txts_edit.v`` 308         data     Survived, proved equivalent with SAT
M41    ``mto_txts.v`` 232              control  Killed by a check of ``tb_txts``
M42    ``mto_txts_edit.v`` 211         data     Killed by a check of ``tb_txts``
M43    ``mto_txts_edit.v`` 223         data     Killed by the ``a_edit_state`` assertion
M44    ``mto_txts_edit.v`` 218         data     Killed by a check of ``tb_txts``
M45    ``mto_txts.v`` 97               data     Killed by the ``a_slot_count`` assertion
M46    ``mto_rxts.v`` 515              data     Killed by a check of ``tb_rxts``
M47    ``mto_rxts.v`` 561              control  Killed by a check of ``tb_rxts``
M48    ``mto_txts.v`` 84               control  Killed by the ``a_slot_count`` assertion
M49    ``mto_rxts.v`` 377              data     Killed by a check of ``tb_rxts``
M50    ``mto_servo.v`` 515             data     Killed by the ``slew_add`` compare of the low saturation case
M51    ``mto_servo_add.v`` 36          data     Killed by the FFW check of the high saturation case
M52    ``mto_regs_decode.v`` 296       control  Killed by a PSLVERR check of ``tb_regs``
M53    ``mto_exch_diff.v`` 115         data     Killed by the reference channel of ``tb_exch``
M54    ``mto_ptp_parser.v`` 311        control  Killed by the ``m_one_step`` check of ``tb_parser``
M55    ``mto_ddmtd_fdet.v`` 141        control  Killed by the N = 10 held-lane check of ``tb_ddmtd``
M56    ``mto_regs_decode.v`` 253       control  Killed by the ``a_rx_pop_not_empty`` assertion
M57    ``mto_regs.v`` 351              control  Killed by the ``a_step_with_commit`` assertion
=====  ==============================  =======  ====================================

Of the 49 live rows, 43 are killed, 5 proved equivalent and 1 waived.

M04 makes stage 3 of the shared difference pipeline valid during reset.
That stage leaves reset holding what the arbiter offered three cycles before
the end of the reset. After a reset of four or more cycles this is the idle
output of a reset cycle, tagged for the candidate, and the candidate channel
always restarts in the first cycle after reset (it is either disabled or
newly enabled), so the entry is dropped. A reset of exactly three cycles, the
minimum that the interface allows, that begins while the reference channel
offers a pair keeps that pair with its reference tag. The false entry then
reaches the reference gate unless the reference channel restarts in that
cycle, which it did in every earlier ``tb_exch`` case. The case "core reset
with every field at its reset value" resets the core for three and for four
cycles at six points behind a one-step Sync and leaves reset with every
configuration input at its register reset value. A delay pair after the
reset must leave ``sts_mpd`` at zero, because no Sync has arrived since the
reset. On the mutant the dropped Sync supplies its ``ms`` of 1,484 ns, and
``sts_mpd`` shows 1,117 ns in the three-cycle reset two cycles after the
Sync, so the row is killed.

M09 and M35 moved two lines down when ``mto_exch_gate.v`` came to include the
shared definitions, and both are still killed.
M27 was run again on the present servo and still survives.

Continuous integration
----------------------

``.ci/run`` is the check that every change must pass before it lands. It
installs tshark and ccache with apt when they are missing, checks that
``make regs`` leaves the generated register files unchanged, and then runs
the steps below in order. Each step prints its wall and CPU time (user plus
system) when it ends, and so does every test target, build and mutant inside
it (``scripts/timed.sh``). The crossing check and the proofs run side by
side, because each is a single process, and the run fails once both have
ended if either failed. Otherwise the run fails at the first failing step,
except that the mutants still run after a failed ``make test``, so that one
run reports both.

==============  =====================  ==========================
Step            Command                Jobs at a time
==============  =====================  ==========================
Lint            ``make lint``          1
Structure       ``make elab``          1
Crossings       ``make cdc``           1, beside the proofs
Proofs          ``make formal-ci``     1, beside the crossings
Tests           ``make test``          One per core
Mutants         ``make mutants``       One per core
Capture check   ``make pcap-check``    1
==============  =====================  ==========================

``make cdc`` checks the default build alone, because the other shipped
builds have the same crossings per port (see `Builds checked`_), and
``make long`` runs ``make cdc-all`` on all three.

The tests and the mutants run one after the other, so that on two cores
neither takes a core from the other. ``make test`` starts the top-level
builds of the CI list first, in the same pool as the test targets. Each
top-level test waits on the lock of its build, so every configuration is
built once, and the other cores run unit tests in the meantime. A unit
testbench is built into ``build/unit_<name>/sim`` once, and a later run with
other plusargs, or ``make pcap-check``, reuses that build. Every build that
``make test`` or ``make mutants`` starts compiles with one job
(``BUILD_JOBS=1``), because the pool already fills the cores.

The top-level builds and the ``tb_ddmtd``, ``tb_tod``, ``tb_fifo`` and
``tb_servo_smoke`` benches are compiled at ``-O1``. The benches named in
``UNIT_O0`` in the Makefile are compiled at ``-O0``, because compiling
Verilator's C++ for them (33 MB for ``tb_servo``) at ``-O1`` costs far more
CPU time than ``-O0`` adds to their runs. The table gives the CPU time of
each build and run (``make unit-<name>``, ``tb_exchm`` in full, ``tb_ddmtd``
with ``+short``) at ``-O1`` on commit e7f2e65 and at ``-O0`` on commit
75b5cdc, pinned to cores 0 and 1 while the machine was shared with other
jobs. ``tb_exchm`` was
built at ``-O0`` on both. ``tb_ddmtd``, ``tb_tod`` and the top-level builds
were not measured at ``-O0``, because the first runs for over a minute and
the second builds in half a minute at ``-O1``, and the top-level tests run
for minutes each.

=================  ==============  ==============  =========
Bench              Build, run      Build, run      Saved
                   at -O1 (s)      at -O0 (s)      (s)
=================  ==============  ==============  =========
``tb_servo``       661.1, 8.8      181.2, 54.8     434
``tb_txts``        377.1, 1.4      172.9, 10.5     195
``tb_regs``        365.1, 2.2      190.2, 30.9     146
``tb_exch``        311.8, 2.5      146.7, 22.1     146
``tb_parser``      161.9, 0.5      63.6, 2.6       96
``tb_rxts``        107.5, 0.5      51.3, 3.1       54
``tb_exchm``       116.8, 435.3    99.9, 438.1     (-O0 in both)
``tb_ddmtd``       94.4, 70.5                      (stays at -O1)
``tb_tod``         30.2, 2.6                       (stays at -O1)
=================  ==============  ==============  =========

Every compile goes through ccache when it is installed. ``.ci/run`` keeps
the cache in ``build/ccache``, so each CI run starts cold and takes nothing
from an earlier one. The mutant snapshot then finds every object of the unit
builds of ``make test``, and a mutant copy compiles only the one or two
generated files that its changed line reaches.

Unit subsets
~~~~~~~~~~~~

``dv/tests/unit_subsets.txt`` lists the unit testbenches that CI runs as a
subset, with the plusargs that ``make test`` adds. These are the benches
whose run, not their build, takes minutes. ``make long`` runs the same units
in full, along with the top-level runs of ``dv/tests/long_tests.txt``. A
subset keeps every kind of check of its full run. The servo, register and
TX timestamping benches run in under a minute at ``-O0``, so they are not
split.

The ``tb_ddmtd`` subset (``+short``) ends after the coverage cases that
follow the helper reset, near cycle 645,000 (1.65 ms simulated and 72 checks
on commit f2f582f, against 37.6 ms and 115 checks in full on commit 179a1fd,
before those cases). It holds the N = 10 phases with held, swept and
out-of-range offsets, the N = 14 range and detector results, the stopped and
restarted RX clock, the long stop, the helper reset, the coverage cases and
the closing checks on seconds carries, false stops, Gray codes and merged
timestamps. The full run adds
the N = 14 phase error and timestamps, every N = 16 result and the N = 16
detector sweep.

The ``tb_ddmtd_step`` subset (``+short``) leaves out the cases marked full
in the testbench and gives 60 checks against 86 in full, with 61 s of CPU
time for its run against 208 s (`Frequency steps`_).

The ``tb_exchm`` subset (``+short``) runs every directed case and the first
4 of the 24 random streams of 100,000 cycles, with 295 checks against 335 in
full and 68 s of CPU time against 438 s. Each stream evicts, expires,
overwrites, answers late and feeds the candidate channel, and the four give
486 evictions, 696 expiries, 168 late answers, 96 overwrites and 169
commits with a restart, so the closing checks on the random totals keep
their meaning.

=====================  ================  =========================================
Left CI                Now run by        Result of the full run
=====================  ================  =========================================
``unit-ddmtd`` in      ``make long``     ``tb_ddmtd: 126 passed, 0 failed`` over
full                                     37.6 ms simulated, on commit 3e4ae15
                                         (11.3 min of CPU time)
``unit-ddmtd_step``     ``make long``     ``tb_ddmtd_step: 86 passed, 0 failed``
in full                                  over 7.2 ms simulated, on commit 3e4ae15
                                         (3.5 min of CPU time)
``unit-exchm`` in      ``make long``     ``tb_exchm: 335 passed, 0 failed`` over
full                                     24 random streams, on commit 11fe854
                                         (6.8 min of CPU time)
Crossing check of      ``make cdc-all``  Passed, 0 crossings of kind ``other``, on
``P1_N10_D8`` and      in ``make long``  commit e7f2e65 (1.2 and 10.6 min of CPU
``P8_N16_D64``                           time)
=====================  ================  =========================================

Run times
~~~~~~~~~

The figures below come from two runs, each in a fresh clone with an empty
``HOME``. The two-core run (``taskset -c 0,1``) ran commit ed85f52 while a
layout, other builds and, for its last 30 minutes, the six-core run used the
other cores. The six-core run (``taskset -c 2-7``) ran commit 6bb0298, which
adds the shared exchange difference pipeline, the editor checker, the killed
rows M04, M50 and M51 and the new test cases. Eight cores can only be faster
than six.

=============  ============  ===========  ===========
Step           CPU time,     Wall,        Wall,
               2-core run    2 cores      6 cores
=============  ============  ===========  ===========
Lint           30 s          30 s         33 s
Structure      21 s          19 s         16 s
Crossings      3.9 min       3.4 min      2.8 min
Proofs         9.0 min       9.3 min      8.8 min
Tests          97.8 min      50.1 min     18.4 min
Mutants        69.0 min      35.0 min     12.7 min
Capture check  12 s          12 s         22 s
Whole run                    96 min       41 min
=============  ============  ===========  ===========

The crossing check runs beside the proofs, so the proofs bound that part of
the run. The three top-level builds take about 38 min of CPU time, most of it
in the C++ compiler, because Verilator converts the ``P1_N10_D16`` build in
19 s of CPU time. The mutant rows of the register block cost the most. Each
spent about 104 s of CPU time on its build, of which Verilator's logic
deduplication took most, while the compiler cache left only 3 of 24 files to
compile.

``tb_regs`` is now built without the deduplication, which merged nothing
there, so its C++ is unchanged, and the proof tasks run in parallel. The
steps these changes touch were timed on their own before and after them, on
a machine shared with other jobs.

=====================================  ===================  ===================
Step                                   Before, CPU (wall)   After, CPU (wall)
=====================================  ===================  ===================
``make formal-ci`` (2 jobs after)      385 s (643 s)        431 s (512 s)
``tb_regs`` build, cold cache          145 s (184 s)        78 s (162 s)
Mutant row M05, build and run          120 s                31 s
Mutant row M21, build and run          119 s                33 s
=====================================  ===================  ===================

Reference model
---------------

The reference model is the SystemVerilog package ``mto_model_pkg`` in
``dv/model``. It is written from ``spec.rst`` alone and gives, for identical
inputs, the same bits as the design. You compile it by adding
``-f dv/model/model.f`` to your file list and use it with ``import
mto_model_pkg::*;``. Expected values in the unit testbenches come from this
package or from hand-computed cases, never from the design.

=====================  =====================================================
Part                   Contents
=====================  =====================================================
Fixed-point helpers    ``rsh``, ``gain``, ``sat`` and ``clamp`` as defined
                       in the specification, computed on 128 bits.
                       ``mk_gain`` packs a gain register and ``gain_real``
                       returns its value.
Timestamps             ``ts_t`` (94 bits) and ``tod_t`` (48-bit fraction).
                       ``ts_add``, ``ts_sub`` and ``ts_diff`` carry and
                       borrow across the second. ``lane_offset``,
                       ``rx_timestamp``, ``tx_timestamp``,
                       ``merge_timestamp`` and ``tod_residue`` follow the
                       conventions of the specification. ``ts_to_real``,
                       ``ts_diff_real`` and ``real_to_ts`` convert to and from
                       seconds.
Frames                 ``parse_frame`` takes a frame from the destination
                       address to the FCS, its start lane and its error flags
                       and returns the ``MTO_PR`` bundle, the status,
                       ``fcs_ok`` and ``hdr_off``. ``ptp_message``,
                       ``eth_frame``, ``ipv4_frame``, ``ipv6_frame`` and
                       ``frame_to_mii`` build stimulus.
Exchange               ``exch_model``, stepped once per ``clk`` cycle.
Servo                  ``servo_model``, stepped once per epoch, and
                       ``ffw_port_model``, stepped once per cycle.
Floating point         ``loop_float``, the frequency and time loops without
                       quantization, limits or saturation.
=====================  =====================================================

Exchange model
~~~~~~~~~~~~~~

Call ``tick`` once per cycle with the active configuration, the ``reseed``
input and the records of that cycle. Afterwards ``out`` holds the outputs the
design must show in the next cycle. Every result is scheduled at the latency
of the specification's timing table, so a generation or reference change
drops exactly the results that are due after it. ``mpd_f`` takes its new value
14 cycles after the completing record and ``sts_mpd`` follows ``mpd_f`` one
cycle later in every cycle, so a change that drops the filter update also
leaves ``sts_mpd`` unchanged, and one that comes after the update does not
hide it.

Servo model
~~~~~~~~~~~

Call ``step`` once per epoch with the reference port's inputs of the epoch
cycle, the newest ``fdet`` and offset of the epoch window, whether the
reference port pulsed ``ph_sample`` in the window, and the active bank of the
cycle after the epoch (``exch_timeout`` included). The returned outputs belong
to cycle E + 64. ``ffw_port_model.tick`` takes the ``m_ffw_ready`` and ``ffw``
of a cycle and gives ``m_ffw_valid`` and ``m_ffw_data`` of the next one. Flags
such as ``hit_ffw_dmax``, ``held_i_f`` and ``held_i_t`` tell you which limits
the last update reached, so a test can prove that it exercised them.
``did_hold_enter`` and ``did_hold_exit`` mark the holdover transitions, and
``lost_ref``, ``lost_ph`` and ``lost_ofs`` give the loss causes judged by the
last update. The holdover targets are kept in ``ffw_avg`` and ``trim_avg``,
and the gap counts in ``ph_gap`` and ``ofs_gap``. ``e_p`` and ``kp_p`` hold the
error and ``FREQ_KP`` behind the present proportional term, and ``moved_i_f``
is set when the last update moved a ``FREQ_KP`` change into ``I_f``.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the following
reading.

=======================================  ====================================
Text                                     Reading in the model
=======================================  ====================================
"Every update other than a               A hold (no ``ref_ok``, no
phase-locked update clears ``locked``"   ``ph_ok`` in PLL, no new ``fdet``
                                         in FLL) counts as an update, so it
                                         clears ``locked``, ``aligned`` and
                                         both counts.
Status outputs outside a phase-locked    ``sts_phase_err`` keeps the e of
update                                   the last phase-locked update, even
                                         across a change to FREE.
``gain()`` with a negative shift         The product is shifted exactly and
                                         then saturated to 64 bits, with no
                                         wrap at 96 bits.
Shorter than its messageType needs       The bytes between the PTP header
                                         and the FCS are counted. Message
                                         types other than Sync, Delay_Req,
                                         Follow_Up and Delay_Resp need the
                                         34-byte header only.
IPv4 and IPv6 headers                    The version nibble and the length
                                         fields are not checked. IPv6 must
                                         carry UDP directly (no extension
                                         headers).
FFW output "counting a transfer in the   When a transfer happens in cycle c,
present cycle"                           the value offered in cycle c + 1 is
                                         compared with the data of that
                                         transfer.
=======================================  ====================================

Unit testbenches
~~~~~~~~~~~~~~~~

Both testbenches compare every output in every cycle with the model and
print each mismatch with the value seen and the value expected. A test fails
when any of its cycles differs, and the testbench then ends with ``$fatal``. Run them with ``make unit-servo`` and ``make
unit-exchm``. ``tb_exchm`` also accepts ``+seed=N`` to run one random stream
alone and ``+trace`` to print the model's delay decisions.

==========  ===============================================================
Testbench   Stimulus
==========  ===============================================================
tb_servo    ``mto_servo`` with four ports and N = 10. A phase plant
            integrates the accepted FFW against a reference frequency, so
            the loop closes through the design. Directed tests cover the
            free state, FLL acquisition from +20 and -20 ppm with ``ph_ok``
            held low for five epochs, handover, a phase step and a
            frequency ramp, lock hysteresis, ``m_ffw_ready`` held low for
            six epochs, loss of link, ``stopped``, ``in_range`` and
            ``ph_ok``, alignment with a residue plant, the time loop with
            an offset plant and a trim clamp, the FFW range and rate limits
            and disabling the servo. One holdover test per loss cause
            (link, ``stopped``, ``in_range``, missing ``ph_sample`` and
            the exchange timeout) checks the cycle of entry against the
            specification's rule, the FFW steps against a tight
            ``FFW_DMAX`` committed with the loss, the frozen trim, the exit
            to FLL with its ``exch_reseed`` pulse and the lock that
            follows. The gain change tests hold the phase input at a
            constant error while locked and change ``FREQ_KP``. With
            ``FREQ_KI`` at zero the FFW at the commit epoch must equal the
            FFW before it within 1 LSB, and with ``FREQ_KI`` set the FFW
            step across the commit must equal k_f within 1 LSB. A
            ``FREQ_KP`` commit in FLL and in holdover must move nothing
            into ``I_f`` up to the following lock, and a ``TIME_KP`` and
            ``TIME_KI`` commit in an epoch without a new offset must leave
            ``trim`` and ``I_t`` unchanged. Three random runs of 300 epochs
            change every input at
            any cycle, including the epoch cycle and the cycles next to it,
            and commit random banks with gain shifts from -32 to 63 and
            ``EXCH_TIMEOUT`` from 0 to 6. Two saturation cases after
            them drive every 64-bit sum of the loops past each end of its
            range (see `Survivors`_). The last case locks on port 2, takes
            ``in_range`` of port 2 low and then commits one bank that
            clears ``servo_en`` and moves ``REF_PORT`` to port 1 with
            ``commit_handover``. That update is no switchover, so it must
            report ``sts_ref_ok`` low from port 2, and the update after it
            high from port 1. Every status output of both updates is
            compared with the model.
tb_exchm    ``mto_exch`` with four ports and the reference on port 1.
            Directed tests check hand-computed offsets and delays, two-step
            Syncs across a second boundary, offsets beyond two seconds in
            both directions, gap, stale and filtered counts (with the
            backlog), both gates with re-seeding, a generation change with
            work in flight and the re-seed pulse at n + 11 and n + 12.
            Twenty-four random streams of 100,000 cycles mix one-step and
            two-step Syncs, Delay_Req and Delay_Resp, stale, gapped and
            filtered messages, outliers, offsets beyond two seconds,
            seconds boundaries, junk on every port, re-seed pulses and
            changes of generation, reference port, gates and filter.
==========  ===============================================================

Comparison with the floating-point loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After lock, ``tb_servo`` sets ``FREQ_KP`` to 33 x 2^-1 and ``FREQ_KI`` to
3 x 2^-2, so both products are rounded, copies ``sp``, ``I_f`` and the FFW
into ``loop_float`` and then applies a phase step of 1/32 cycle, and in a
second test a frequency step of 2 ppm. For 100 epochs the floating-point loop
is driven with the same phase samples as the design, so e is the same integer
in both. Each ``gain()`` with a positive shift rounds half up, which moves the
result by at most 1/2 LSB. The proportional term therefore differs by at most
1/2 and the integrator by at most k/2 after k updates, and the FFW of update k
must lie within (k + 1)/2 LSB (2^-48) of the floating-point value. The test
also fails if the range or rate limit was reached, because the floating-point
loop has none.

Results
~~~~~~~

==========  ==============================  ================================
Testbench   Last line                       Notes
==========  ==============================  ================================
tb_servo    ``tb_servo: 203 passed, 0       Worst float difference 13.25
            failed`` (``.ci/run``)          LSB after the step and 10 LSB
                                            after the ramp, against bounds
                                            that reach 50.5 LSB. Every loss
                                            cause enters holdover in the
                                            expected cycle, and the random
                                            runs enter holdover 31 times
                                            and leave it 14 times. The FFW
                                            holds exactly at a ``FREQ_KP``
                                            commit
tb_exchm    ``tb_exchm: 335 passed, 0       Every directed and random test
            failed`` (``.ci/run``)          matches the model, with about
                                            40,000 offsets and 6,000 delay
                                            samples over 2.4 million random
                                            cycles, and the hand-computed
                                            carry case with its expected
                                            value 11,000,000,000 as a
                                            64-bit constant.
==========  ==============================  ================================

Formal proofs
-------------

SymbiYosys proves the invariants of the block on its units at small sizes.
Each property group has a harness in ``dv/formal`` that instantiates one unit
with its own parameters, drives every input from the solver and states the
property with immediate assertions and explicit history registers, because
Yosys takes no implication or sequence operator. The harness reads internal
signals by hierarchical name and never changes the RTL. Every proof starts
from reset and is run in mode ``prove``, so an undecided result or a time-out
fails. You run every proof with ``make formal`` and the proofs that CI runs
with ``make formal-ci``. Each harness also has cover statements that show the
interesting states are reachable, and each proof has at least one planted
fault in ``dv/formal/mutants.txt`` that is applied to a copy of the RTL under
``build/formal/mutants`` and must make the proof fail. ``dv/formal/run.sh``
runs the prove task, the cover task and the planted faults of each proof as
separate tasks, ``FORMAL_JOBS`` at a time (every core by default), and prints
the line of each task as it ends. For a planted fault the line names the
first assertion that fails in the base-case trace, or in the induction step
when the base case has none. It stops a task after ``FORMAL_TIMEOUT``
seconds (1800 by default) and writes ``build/formal/summary.txt`` in the
order of the proofs.

Properties
~~~~~~~~~~

=================  ==========================  ==========================================
Proof              Unit and size               Property
=================  ==========================  ==========================================
``rec_fifo``       ``mto_rec_fifo``, 4-bit     Records seen equal records read plus
                   records, depth 8            dropped plus held. No pop from an empty
                                               FIFO and no write to a full one. A record
                                               picked at random leaves unchanged and in
                                               its turn.
``sync_word``      ``mto_sync_word``, 2 bits,  Every word taken is delivered once, in
                   unrelated clocks            order and unchanged.
``async_fifo``     ``mto_async_fifo``, 1 bit,  Every word leaves once, in order and
                   depth 4, unrelated clocks   unchanged, the occupancy never exceeds the
                                               depth, and each Gray pointer changes by at
                                               most one bit per clock edge.
``regs``           ``mto_regs``,               The active bank always equals the shadow
                   ``NUM_PORTS`` = 1           bank of the last applied commit. It changes
                                               only at an apply, and then to the shadow
                                               bank of that commit in every field, which
                                               stays frozen while the commit is pending.
                                               A refused commit changes neither bank, the
                                               pending flag nor the generation. The APB
                                               slave completes every access phase and
                                               raises PSLVERR only with PREADY.
``tod``            ``mto_tod``,                Each cycle the leading TOD advances by the
                   ``DDMTD_LOG2N`` = 10        nominal period, plus the last trim, plus
                                               the slew share, plus an alignment move
                                               only four cycles after its command, plus a
                                               step only when commanded. Nanoseconds stay
                                               below 10^9 in the leading TOD, in every
                                               stage of the delay line and at the
                                               current TOD output.
``tod_delay``      ``mto_tod``,                The current TOD is the leading TOD delayed
                   ``DDMTD_LOG2N`` = 10        by ``MTO_TX_LA`` cycles.
``tod_slew``       ``mto_tod``,                The slew share stays within the slew limit
                   ``DDMTD_LOG2N`` = 10        (``SLEW_MAX`` x 2^(32 - N) in 2^-48 ns) of
                                               one of the last two cycles.
``txts_edit``      ``mto_txts_edit``           Every control lane leaves exactly 13
                                               cycles after it entered. A data octet
                                               leaves unchanged unless it is one of the
                                               four octets in front of a terminate
                                               character, or it is a data octet of the
                                               correctionField (header octets 8 to 15),
                                               the originTimestamp (34 to 43) or, with a
                                               header offset above 22, the UDP checksum
                                               (-2 and -1) of a frame that the parser
                                               strobed and whose SOF found
                                               ``cfg_one_step_en`` set.
``rxts_rec``       ``mto_rxts``,               RX results due a record equal records
                   ``TS_FIFO_DEPTH`` = 8,      read plus dropped plus held, plus results
                   core side                   waiting for a timestamp, in flight,
                                               orphaned or cut by a flush. No pop from
                                               an empty record FIFO and no write to a
                                               full one.
``rxts_sof``       ``mto_rxts``, RX side       Every taken SOF gives one SFD item write
                                               in the next cycle and, once its frame
                                               has ended, one result write, both with
                                               the frame number of the SOF. Each write
                                               is accepted, refused in a flush or
                                               refused outside one. A frame that was not
                                               taken sends a status exactly when it is
                                               BAD_FCS, ABORT, RUNT or MALFORMED, or OK
                                               and too close to the last taken SOF.
``txts_rec``       ``mto_txts``,               TX frames due a record equal records read
                   ``TS_FIFO_DEPTH`` = 8       plus dropped plus held plus in flight, and
                                               equal TX_SEEN plus in flight. No pop from
                                               an empty record FIFO and no write to a
                                               full one.
``txts_edit_m43``  Two ``mto_txts_edit``, one  The copy whose open flag at stage EDIT
                   with the M43 line           resets high gives the same ``m_data``,
                                               ``m_ctrl`` and ``m_commit`` as the editor
                                               in every cycle. The script makes that
                                               copy with a renamed module and stops
                                               unless it differs in exactly that line.
=================  ==========================  ==========================================

The environment is constrained as follows, and nothing else is assumed:

- every harness holds reset in its first cycle;
- ``regs`` follows the APB protocol, with the request held from the setup
  phase through the access phase;
- the TOD proofs take step amounts below 10^9 ns and a ``SLEW_MAX`` of at
  least 1, which are the values the range checks let through (with
  ``SLEW_MAX`` = 0 the pending step still drains at its floor of one LSB and
  exceeds the limit);
- ``txts_edit`` takes the parser's output contract: ``m_sof`` comes two
  cycles after a start character on lane 0 (``m_sof_lane`` 0) or lane 4
  (``m_sof_lane`` 4) that is followed by data octets up to the SOF word, never
  in the first two cycles after reset, and ``m_one_step`` comes once per frame,
  four cycles after a word of an open frame that holds header octet 15 and does
  not end it, with an offset of 14, 18 or 22, or of 42 to 90 and 2 past a
  multiple of 4;
- ``txts_rec`` and ``rxts_sof`` take the parser's contract for frames:
  ``m_eof`` only while a frame is open, and at most three frames open at a
  time;
- ``txts_edit_m43`` powers up both copies in the same state and leaves
  every input free after the first reset;
- ``sync_word`` and ``async_fifo`` hold both resets until each clock has had
  three edges and then release them for good, so a reset in traffic is left
  to the unit test (``make unit-fifo``), and a flop samples the value of its
  input at the clock edge, so metastability is not modelled.

The TOD proofs leave free the wide arithmetic that their property does not
depend on (Yosys ``cutpoint`` in the prove task), and a free value only adds
behaviour, so a property that holds with it also holds for the unit. In
``tod`` the slew share and the scaled alignment move take any value in every
cycle. The bound on the share is proved on the whole unit by ``tod_slew``,
and the alignment product is checked only by ``make unit-tod``, because an
independent multiply made the solver run for hours. In ``tod_delay`` the
leading TOD registers are free, so the delay line is proved for any TOD it
carries. The cover tasks run on the whole unit.

The ``tod`` harness builds each packet of the increment pipeline from the
inputs and asserts that the unit's packet registers (``p1_delta_reg`` to
``p6_sec_up_reg``) hold the same values. It also asserts that every stage of
the delay line holds nanoseconds below 10^9. These assertions are proved like
the others, never assumed, and they let the induction step close after a few
cycles. The expected TOD adds the packet, already split into seconds,
nanoseconds below 10^9 and a fraction with its carry, to the previous TOD.
This is the same sum as adding the whole increment, but the solver matches it
to the unit's carries far faster.

The ``txts_rec`` harness keeps its own list of the open frames, in order,
from ``m_sof`` and ``m_eof``. A frame takes a slot at its SOF when fewer than
two of the frames that stay open after that cycle's ``m_eof`` hold one. An
``m_commit`` of the editor marks the newest open frame as edited, unless it
ends in that cycle, and such a frame is quiet if ``cfg_one_step_norec`` was
set at its SOF. A frame is due a record when it ends with status OK and an
event message, holds a slot and is not quiet. The records read and dropped
are the TX_READ and TX_DROP pulses of ``cnt_inc``, the records held are the
FIFO level, and a record is in flight in the cycle after its frame's
``m_eof``. The parser's frame outputs (``m_sof``, ``m_sof_lane``,
``m_eof``, ``m_status``, ``m_event``, ``m_msg``, ``m_one_step`` and its
offset) are free in both tasks (Yosys ``cutpoint``), so the proof covers
every frame sequence within the contract and does not include the parser.
The editor is the real unit, so its commits come from its own logic. For
the induction step the harness also asserts that the unit's frame numbers,
held bits, slot count, slot ring, quiet bits and norec flag match its list,
that the editor takes a candidate only for a frame that holds a slot, and
that the FIFO's head, stage and RAM agree with its level.

The ``txts_edit_m43`` harness drives the editor and its M43 copy with the
same inputs and asserts that every register of the two is equal, with two
exceptions. The open flags may differ in the cycle after a reset, and an
entry of the FCS lane line may differ while no fix and no CRC tail will
read it. These assertions make the induction close, and the output
assertions follow from them.

The ``rxts_sof`` harness covers the RX side of ``mto_rxts``, from the
parser's frame outputs to the write ports of the SFD, result and status
crossings. It keeps its own list of the open frames, in order, with whether
each was taken, whether it kept the spacing and its frame number. An SOF is
taken when neither the SFD nor the result crossing is in flush and the last
taken SOF is at least 9 cycles back, and the harness numbers the taken SOFs
from ``rx_rst`` on its own. It counts the taken SOFs and, for both the SFD
items and the results, the writes accepted, refused in a flush and refused
outside one, and proves that the taken SOFs equal the item writes plus the
one item due in the next cycle, and equal the result writes plus the one due
in the next cycle plus the taken frames still open. Every item and result
must carry the frame number of its SOF, so the pairing key is proved to
leave the RX side intact. The parser's frame outputs and the write side of
the two crossings (``s_ready`` and ``s_flush``) are free in both tasks (Yosys
``cutpoint``), so a write may be refused in any cycle, and the crossings and
the core side drop out of the proof. For the induction step the harness also
asserts that the unit's open count, taken and spacing bits, frame counter and
spacing counter match its own. The proof stops at the crossings. That a
write is refused only in a flush is not proved here, because it depends on
the FIFO depth and on how fast the core side reads, and ``a_sfd_no_overflow``
and ``a_res_no_overflow`` check it in simulation. The crossing itself is
proved by ``async_fifo`` with both resets released for good, so a flush in
traffic is left to ``make unit-fifo``.

The RX records form in the core domain, where a frame result from the
result crossing is paired with a merged timestamp from the queue. The
``rxts_rec`` harness proves conservation from the core side of the crossings
to the record FIFO. A result is due a record when it leaves the result
crossing outside a flush with status OK and an event message. It is then
held for pairing, or in flight in the cycle after it was paired, or it was
orphaned (``res_orphan``, one of the RX_ORPHAN causes) or cut by a flush of
the crossing while it was held, which the specification counts nowhere.
The core-side outputs of the three crossings (valid, data and flush of the
item, result and status FIFOs) are free in both tasks, and the merged
timestamps and ``fifo_pop`` are inputs, so the proof holds for any order of
items, timestamps, results and flushes. The parser and the crossings are
therefore not part of either RX proof, and the two proofs meet only through
``async_fifo``, which proves in-order delivery without a reset in traffic.
That a result leaving the crossing is paired with the merged timestamp of
its own frame is not proved, and ``make unit-rxts`` checks it record by
record. The orphaned and cut results are counted from internal signals,
because RX_ORPHAN also counts lost items and queue entries.

The ``txts_edit`` harness follows every word on the delay line with its own
record of the frame it belongs to: a frame number counted from ``m_sof``, the
octet position from the destination address, the lanes up to the first
control character, the ``cfg_one_step_en`` value at SOF and, once the parser
strobes the frame, its header offset. A strobe is given to every word that
carries the frame number of the word four cycles behind the editor input. The
allowed octets come from this record alone, so the proof does not depend on
the editor's own edit lanes. The values written into the fields are not
checked here, which ``make unit-txts`` and ``make pcap-check`` do.

The induction step needs the editor's single set of edit values tied to the
frames on the line. The harness keeps the frame number and offset of the last
candidate taken and of the last commit, and asserts that the front and edit
stage registers match the record of their words, that a candidate and a valid
commit belong to a strobed and enabled frame with the same offset, that the
committed frame is the one at the edit stage or the next one, that none of its
control characters comes before octet max(64, header offset + 48), and that
after a newer candidate replaced the edit values, no word of the committed
frame still in stages 1 to 8 falls on a field of the new offset. The prove task
leaves both CRC values and the edit value free (Yosys ``cutpoint``), because
any value in the FCS and field octets is allowed.

Depths and engines
~~~~~~~~~~~~~~~~~~

The proofs by k-induction use ``smtbmc`` with yices. Their depth is the number
of cycles over which the harness and the unit's pipelines become functions of
the inputs, so that an unreachable start state of the induction step is
flushed out. ``rec_fifo`` needs 12 cycles for the FIFO state and the picked
record, ``regs`` 3 cycles for the registered APB decode, and ``txts_edit`` 16
cycles for the 13-cycle delay line and the frame record that follows it.
``txts_edit`` runs on bitwuzla, because yices needed minutes per step for its
base case. The induction step of ``txts_rec`` closes at depth 3 and fails at depth 2,
and those of ``rxts_rec`` and ``rxts_sof`` close at 2 and fail at 1. Their
base cases go deeper, to 16, 10 and 14 steps, so that they reach an edited
frame whose record is suppressed (12 steps), a paired RX record (7 steps)
and the end of a second taken frame, which comes at least 9 cycles after the
first, and every planted fault of the three proofs fails there with a trace.
``txts_edit_m43`` also runs on bitwuzla, at depth 3. Its induction
step must contain a reset cycle and the cycle after it, where the two open
flags differ, so that the reset values of the other registers are known
there. The third step lets the base case reach the registers loaded in that
cycle. With yices the base case did not finish its second step in 10
minutes. The TOD proofs are deeper than their
induction steps need, so that the base case reaches their main property. An
assertion in a clocked block of a harness is checked one step after the cycle
it samples. The base case of ``tod`` is therefore 10 steps deep to reach the
first two checks of ``a_advance`` (7 cycles after reset), that of
``tod_delay`` 17 steps for the first check of ``a_current`` (14 cycles after
reset) and that of ``tod_slew`` 6 steps for the first check of ``a_share`` (3
cycles after reset). Their induction steps close after 5, 15 and 3 steps. The
proofs across unrelated clocks use ``abc pdr`` with ``multiclock on``, which
needs no depth because it finds its own inductive invariant. Covers are
bounded model checks at the depth given in each ``.sby`` file.

Results
~~~~~~~

The table gives the last run of each proof on this machine while it was
shared with other jobs, so wall times are long against CPU times. The three
TOD rows come from ``dv/formal/run.sh`` on commit 1bf27cc. The ``txts_edit``
row comes from ``dv/formal/run.sh build txts_edit`` on commit d883575, with
its prove and cover tasks and both planted faults. The ``txts_edit_m43`` row
comes from ``dv/formal/run.sh build txts_edit_m43`` and the ``txts_rec`` and
``rxts_rec`` rows from ``make formal-ci``, both on commit c3dcc68, and the
``rxts_sof`` row from ``make formal-ci`` on commit bb3eeec. The prove
and cover figures are wall and CPU seconds.
``make formal-ci`` runs the proofs marked CI, each under three minutes of CPU,
and ``make formal`` runs all of them.

=================  ========  =====  ============  ==============  ===========  ========================  ===
Proof              Engine    Depth  Prove         Prove (s)       Cover (s)    Planted fault, caught by  CI
=================  ========  =====  ============  ==============  ===========  ========================  ===
``rec_fifo``       yices     12     PASS          3.0 / 1.3       2.7 / 0.9    ``rec_drop_early``        yes
                                                                               (``a_conserve``),
                                                                               ``rec_bypass_late``
                                                                               (``a_track_stage``)
``sync_word``      abc pdr   none   PASS          14.7 / 6.9      56.8 / 29.3  ``word_twice``            yes
                                                                               (``a_give_data``)
``regs``           yices     3      PASS          278.8 / 154.2   10.7 / 4.8   ``regs_apply_at_commit``  yes
                                                                               (``a_active_holds``),
                                                                               ``regs_write_pending``
                                                                               (``a_shadow_frozen``),
                                                                               both in the induction
``async_fifo``     abc pdr   none   PASS          553.8 / 365.7   40.5 / 25.9  ``fifo_binary_pointer``   no
                                                                               (``a_wgray_step``)
``txts_edit``      bitwuzla  16     PASS          763.2 / 168.9   833.1 /      ``edit_header_octet``     no
                                                                  365.4        (``a_edit_allowed``), in
                                                                               the induction,
                                                                               ``edit_leak``
                                                                               (``a_octet``)
``tod``            yices     10     PASS          138.3 / 34.8    25.3 / 7.7   ``tod_lost_carry``        yes
                                                                               (``a_lead_ns``),
                                                                               ``tod_lost_second``
                                                                               (``a_advance``)
``tod_delay``      yices     17     PASS          28.9 / 7.6      24.3 / 7.4   ``tod_short_delay``       yes
                                                                               (``a_current``)
``tod_slew``       yices     6      PASS          36.0 / 9.0      7.1 / 2.1    ``tod_slew_no_room``      yes
                                                                               (``a_share``)
``txts_edit_m43``  bitwuzla  3      PASS          17.7 / 12.1     209.4 /      ``m43_commit_at_reset``   no
                                                                  147.6        (``a_tail``)
``txts_rec``       yices     16     PASS          20.9 / 20.5     8.9 / 8.1    ``tx_grant_no_release``   yes
                                                                               (``a_held``),
                                                                               ``tx_quiet_wrong_slot``
                                                                               (``a_conserve``)
``rxts_rec``       yices     10     PASS          3.4 / 3.4       3.5 / 3.4    ``rx_result_overwrite``   yes
                                                                               (``a_conserve``),
                                                                               ``rx_push_general``
                                                                               (``a_conserve``)
``rxts_sof``       yices     14     PASS          19.6 / 15.3     3.3 / 3.2    ``rx_stale_open_frame``   yes
                                                                               (``a_result_frame``),
                                                                               ``rx_take_in_flush``
                                                                               (``a_gap``)
=================  ========  =====  ============  ==============  ===========  ========================  ===

Every planted fault of the TOD proofs is caught by the base case with a
trace. ``tod_lost_carry`` drops the fraction carry from the nanoseconds that
stay within the second, which first shows as a leading TOD at 10^9 ns.
``tod_lost_second`` drops the seconds carry of a nanoseconds wrap, which only
``a_advance`` sees.

``m43_commit_at_reset`` makes the commit flag of both copies reset high, so
that the M43 copy patches the Idle word in the cycle after reset.
``tx_grant_no_release`` stops counting a slot released by an ``m_eof`` in
the SOF cycle as free, and ``tx_quiet_wrong_slot`` reads the suppression
flag of the write slot. ``rx_result_overwrite`` lets the pairing stage take
a new result while it holds one, and ``rx_push_general`` pushes general
messages into the record FIFO. ``rx_stale_open_frame`` also counts the taken
bits of frames that have already ended when it numbers a result, and
``rx_take_in_flush`` takes an SOF while the result crossing is in flush.
Each fails in the base case with a trace.

The SystemVerilog checkers bound in simulation hold the same properties as
concurrent assertions, so every unit test and top-level test checks them too:
``a_conserve`` and ``a_read_order`` in ``mto_rec_fifo_chk``, ``a_given_word``
and ``a_valid_is_pulse`` in ``mto_sync_word_chk``, ``a_wgray_step``,
``a_rgray_step``, ``a_no_push_full``, ``a_no_pop_empty`` and
``a_occupancy`` in ``mto_async_fifo_chk``, ``a_active_snapshot``,
``a_shadow_frozen``, ``a_refused_unchanged``, ``a_active_at_epoch``,
``a_ready_follows_reset`` and ``a_error_in_access`` in ``mto_regs_chk``,
``a_advance``, ``a_trim``, ``a_ns_range``, ``a_lead_ns_range``,
``a_current_delayed``, ``a_align_line``, ``a_packet1`` to ``a_packet6`` and
``a_line_ns`` in ``mto_tod_chk``, ``a_share_cap`` in ``mto_tod_slew_chk``, and
``a_ctrl_latency``, ``a_data_latency``, ``a_data_fields``,
``a_edit_fields``, ``a_front_state``, ``a_front_idx``, ``a_edit_state``,
``a_cand``, ``a_job``, ``a_commit``, ``a_line_offset``, ``a_job_frame``,
``a_commit_frame``, ``a_commit_long`` and ``a_stale`` in
``mto_txts_edit_chk``, ``a_conserve`` and ``a_offered`` of ``txts_rec`` in
``mto_txts_chk``, and ``a_conserve``, ``a_offered`` and ``a_in_flight`` of
``rxts_rec`` and ``a_items``, ``a_results``, ``a_item_frame`` and
``a_result_frame`` of ``rxts_sof`` in ``mto_rxts_chk``. These checkers keep
the same counters and open frame lists as the harnesses. The parser
contracts that the proofs assume are asserted there too, in
``mto_txts_edit_chk`` for ``txts_edit`` (``a_sof_start`` and
``a_strobe_frame``) and in ``mto_txts_chk`` and ``mto_rxts_chk`` for
``txts_rec`` and ``rxts_sof`` (``a_open_bound``, ``a_pend_range`` and
``a_eof_open``), so every test that runs a path checks the assumption
against the real parser. The word
count of the word synchronizer and the word order of the asynchronous FIFO are
not checked in simulation, because a reset in traffic may legally deliver or
drop a word in flight.

Clock domain crossings
----------------------

``make cdc`` checks every crossing between ``clk``, ``hclk`` and each
``rx_clk`` in the flattened default build (``P4_N14_D16``), and
``make cdc-all`` does the same for each build of ``make lint``. The check
is written in the Yosys command language (``syn/cdc.ys``,
``syn/cdc_source.ys`` and ``syn/cdc_sink.ys``), and ``syn/cdc.sh`` only builds
the script for the clocks of the build, runs Yosys and summarizes the lists.
Flops and bitwise logic are split into single bits and each wire connection
gets its own buffer, so a cone follows single bits. The forward cone of every
flop and reset input of one clock is followed through logic to the flops and
memory write ports of every other clock. A crossing must end in the first
stage (``sync_reg[0]``) of an ``mto_sync_bit`` or in the capture register of
an ``mto_sync_word``, or be the data read from an ``mto_async_fifo`` memory. A
reset input counts as a source of its own clock. The only cells that may take
a clock as data are the DDMTD sampler flops.

=================  ==========================================================
Kind               End of the crossing
=================  ==========================================================
``gray_pointer``   First stage of a FIFO Gray pointer synchronizer
``gray_copy``      First stage of a ``gray_rise`` or ``gray_fall`` synchronizer
``gray_counter``   First stage of an RX cycle counter synchronizer
``bit_sync``       First stage of any other ``mto_sync_bit``, such as a
                   handshake level or ``link_up``
``word_sync``      Capture register of an ``mto_sync_word``
``fifo_data``      Flop of the read side fed by an ``mto_async_fifo`` memory
``ddmtd_sampler``  Sampler flop with a clock on its D pin
``other``          Any other end, which fails the check
=================  ==========================================================

Word-level arithmetic and comparisons stay whole, so a crossing into one bit
of such a cell is listed for every bit it drives. The check cannot see
whether the bounded delays that the SDC sets on the Gray and sampler paths
hold, which is a timing question, nor whether a Gray-coded source changes one
bit at a time, which the formal proofs and the checkers cover.

Builds checked
~~~~~~~~~~~~~~

Every crossing lies in the slice of one port (its ``mto_rxts``, its
``mto_txts``, its ``g_port`` slice of ``mto_ddmtd`` and its bit of the DDMTD
sampler) or is one of the few between ``clk`` and ``hclk`` that all ports
share. The FIFO depths and the cycle counter width are fixed, so a port has
the same crossings in every build, and ``DDMTD_LOG2N`` changes only the
width of the word that each port's ``mto_sync_word`` carries into ``clk``.
The parameters change the design as follows, and none of these changes
moves a crossing end:

- ``NUM_PORTS`` sets the number of port slices and RX clocks. Outside the
  slices it changes only the port select of ``mto_servo_ref`` and the unused
  port fields of ``mto_regs`` and ``mto_regs_decode``, all in ``clk``.
- ``DDMTD_LOG2N`` changes widths in the deglitchers (``hclk``), in the phase
  trackers and the merge (``clk``), and the pending step shift of
  ``mto_tod_slew`` above N = 15 (``clk``).
- ``TS_FIFO_DEPTH`` sets the depth of the record FIFOs, which lie in ``clk``
  and are held in flops up to 4,096 bits and in ``fakeregfile_64x64`` macros
  above that (D = 64).

With the port index left out, the three builds give the same 67 crossing
ends, and their counts below differ only by the number of ports. CI checks
the default build alone. Because it has four RX clocks, a crossing from one
port into another would also show in it. The one-port and eight-port builds
add no crossing end, and ``make cdc-all`` checks them in ``make long``.

Results
~~~~~~~

The counts are registers (a synchronizer first stage counts once per bit),
summed over every ``rx_clk`` of the build. They come from ``syn/cdc.sh`` on
each build of ``make cdc-all`` on commit e7f2e65, pinned to cores 0 and 1
while the machine was shared with other jobs. No crossing of kind ``other``
was found and no clock is used as data outside the samplers, so the check
passes on each build.

================================  =============  ==============  ==============
Kind                              ``P1_N10_D8``  ``P4_N14_D16``  ``P8_N16_D64``
================================  =============  ==============  ==============
``gray_pointer`` into ``clk``     11             44              88
``gray_pointer`` into ``rx_clk``  11             44              88
``gray_copy`` into ``rx_clk``     12             48              96
``gray_counter`` into ``clk``     4              16              32
``bit_sync`` into ``clk``         8              29              57
``bit_sync`` into ``hclk``        2              5               9
``bit_sync`` into ``rx_clk``      6              24              48
``word_sync`` into ``clk``        1              4               8
``word_sync`` into ``hclk``       1              1               1
``fifo_data`` into ``clk``        10             40              80
``ddmtd_sampler``                 1              1               1
``other``                         0              0               0
CPU time                          1.2 min        4.1 min         10.6 min
================================  =============  ==============  ==============

To show that the check can fail, a copy of the RTL under
``build/cdc_plant`` had the empty flag of ``mto_async_fifo`` compare the read
pointer with the write pointer itself (``wgray_reg``) instead of its
synchronized copy. ``syn/cdc.sh`` on the one-port build of that copy failed
and listed 15 registers of kind ``other`` in ``clk`` (the read pointers, the
record and the status registers of ``mto_rxts`` fed by the empty flag).

Netlist simulation
------------------

``make gate`` runs the netlist of one build in two simulators. It reads the
netlist of ``make synth`` for the build named by ``GATE_CONFIG``
(``P1_N10_D16`` by default, one port, N = 10 and 16-entry FIFOs), so you
synthesize that build first::

   make synth SYNTH_CONFIG=P1_N10_D16
   make gate

The netlist is ``build/synth_P1_N10_D16/results/asap7/mto/base/1_2_yosys.v``.
It is simulated with the ASAP7 cell models of
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (the ``*RVT*.v`` files and
``empty.v``) and the register file model of ``dv/models``. The cells have no
delays, so timing is left to STA. The target is not part of CI.

Reset from X
~~~~~~~~~~~~

Icarus is four-state, and the sequential cell models start at X.
``dv/tb/tb_gate.sv`` runs ``clk``, ``hclk`` and every ``rx_clk`` (20 ppm
slow, offset per port), drives Idle on every MII input, ``link_up`` and
``m_ffw_ready`` high and the APB4 inputs idle. It holds ``rst``, ``hrst`` and
each ``rx_rst`` for three cycles of its own clock, the minimum of the
interface, and releases them. It then reads ``ID`` and an unaligned address
and runs 4,096 more core cycles (``+RUN_CYCLES``). A control output that is X
or Z at a falling edge of its clock from its start point fails the test.

==================================================  ==============  =====================================
Output                                              Clock           Checked from
==================================================  ==============  =====================================
``m_tx_ctrl``, ``s_apb_pready``, ``m_ffw_valid``    ``clk``         First edge with ``rst`` high, because
                                                                    the interface defines them in reset
``s_apb_pslverr``, ``pps``, ``per_out``, ``irq``    ``clk``         First edge after ``rst`` is released
``m_rx_ctrl`` of port p                             ``rx_clk[p]``   First edge with ``rx_rst[p]`` high
==================================================  ==============  =====================================

The test also requires the control outputs to be unknown before the first
clock edge, so that a model starting at 0 cannot pass, ``ID`` to read
0x4D545031 and the unaligned read to give ``s_apb_pslverr``. Data outputs
(``m_*_data``, ``s_apb_prdata``, ``m_ffw_data``, ``m_tod_*``) are not
checked. Icarus runs without ``-gspecify``, and its ``sorry: ifnone``
messages on the sequential models can be ignored.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The closed-loop testbench uses classes, queues and concurrent assertions,
which Icarus cannot compile, so the CI test ``GATE_TEST``
(``reconfig_gain`` by default, with the plusargs of its CI line) runs in
Verilator. Verilator is two-state, and ``+verilator+rand+reset+2`` starts
every flop at a random value, as in the RTL runs. The target renames the
netlist's top to ``mto_top_netlist``, and ``dv/tb/mto_top_netlist.sv`` takes
the place of ``mto_top``. It gives the testbench the internal nets that it
reads (``epoch``, ``rx_rec`` and the others) from the ports of the units,
which synthesis keeps as hierarchy. ``reconfig_gain`` locks from +20 ppm,
changes the loop gains twice while locked, and checks every phase-locked FFW
against the reference model and the timestamps and periodic output against
the plant.

The bound checkers and coverage modules of ``dv/checkers`` are left out.
They bind to RTL module names, and in the netlist each unit is one flat
module named after its instance path, so none of their assertions or covers
run on the netlist.
