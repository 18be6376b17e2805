Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. Each fault below was shown with a failing case, and the plan was changed
before the RTL was written. The last column names the test or run that covers
the fault, or says what is still open. Test names are the ``make`` targets
(``unit-*`` for unit testbenches, ``top-*`` for closed-loop tests).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The reference was declared lost on any epoch without a phase sample.
       With the oscillator 20 ppm fast the beat is longer than an epoch, so
       empty epochs are normal and the servo fell into holdover during
       pull-in.
     - critical
     - The loop reads the tracker's phase every epoch. Loss needs a link
       loss, a stopped clock, an out-of-range frequency, two missing beat
       periods after phase lock, or an exchange timeout.
     - Acquisition from +20 and -20 ppm in the four ``top-lock_*`` tests.
       One directed loss test per cause, with the epochs from detection to
       holdover checked against the model, in ``unit-servo``. At the top
       level ``top-loss_link``, ``top-loss_rx_clock``, ``top-loss_rx_range``,
       ``top-loss_phase`` and ``top-loss_exch_timeout`` check the holdover
       epoch against the rule, the held FFW, the frozen trim and a clean
       return to lock and alignment.
   * - R2
     - The DDMTD phase is unambiguous only for -2^-N/3 < d < 2^-N. At N = 16
       with the oscillator 20 ppm slow the phase wrapped the wrong way and
       the loop drove away from lock.
     - critical
     - Frequency acquisition runs until the reference is within 2^-N/8. The
       detector resolves better than 2^-N/16 from the beat period and seeds
       the tracker's rate.
     - ``unit-ddmtd`` (detector across the range and just outside it),
       closed-loop acquisition at N = 10 in CI and at N = 14 and 16 in
       ``make long``: at N = 16 from -20 ppm (one-step and two-step) and
       from +20 ppm (two-step) every target is met. The +20 ppm one-step
       run has locked but has not been run to its alignment.
   * - R3
     - The outlier gates were never rebased. After reset every real delay was
       rejected, and a 20 ns latency change shifted every sample past the
       gate, so holdover could never be left.
     - critical
     - Filter and prediction are seeded after reset, step, holdover and
       switchover, shifted by a computed latency or asymmetry change, and
       re-seeded after a programmed number of rejections.
     - ``unit-exch`` and ``unit-exchm`` (seeding and re-seeding, and the
       delay filter shift of a latency commit), and first lock over a 5 us
       fiber in every ``top-lock_*`` test. Latency and asymmetry re-trims
       while locked in ``top-reconfig_rx_lat``, ``top-reconfig_tx_lat`` and
       ``top-reconfig_asym``.
   * - R4
     - The candidate channel never got t3, so it could never qualify.
     - critical
     - Each channel takes its own port's RX and TX streams.
     - ``unit-exch`` and ``unit-exchm`` (the candidate pairs its own port's
       Delay_Req and Delay_Resp), and ``top-reconfig_switchover`` (a
       second master link on port 1 qualified as the candidate, then a
       handover while locked).
   * - R5
     - SFD items and parse results were paired by order. A reset or a stopped
       clock mid-frame shifted every later timestamp onto the wrong frame.
     - critical
     - Both carry a frame number, the core side pairs by it and drops
       orphans, and a reset handshake clears the port's merge line and queue.
     - ``unit-rxts`` (reset mid-frame), ``top-reset_rx``, ``top-reset_core``
       and ``top-rx_clock_stop``.
   * - R6
     - With a one-step master no offset was formed because the Sync's
       originTimestamp was not extracted.
     - critical
     - The parser extracts it and the exchange takes t1 from it.
     - ``unit-parser``, ``unit-exch`` and ``top-lock_m20_1step``.
   * - R7
     - Alignment acting through the time loop at the message rate oscillated
       at slow Sync rates, and lock was declared before PPS was aligned.
     - major
     - Alignment moves the setpoint and the TOD together every epoch, and an
       aligned status has its own threshold.
     - Periodic-output measurement in the closed-loop tests,
       ``top-lock_slow_sync`` (one Sync every 16,384 cycles, eight times
       slower) and ``top-align_step`` (a 300 ns jump of the master's time
       while aligned, with re-lock and re-align times against bounds from
       the loop gains).
   * - R8
     - APB4 drains one word every two cycles for all FIFOs, so back-to-back
       event frames on every port can only be absorbed for a burst.
     - major
     - The drain rate and the longest lossless burst per depth are stated, a
       record pops on its last word, and one-step records can be switched
       off.
     - ``top-linerate_lossless`` and ``top-linerate_overflow`` at depth 16 on
       four ports in CI, and the same at depths 8 and 64 in ``make long``.
       The burst formula and table are in ``interface.rst``.
   * - R9
     - One PPS per second cannot be simulated in CI, so the PPS target was
       measured nowhere.
     - major
     - The periodic output follows the PPS rule with a programmable period.
     - Periodic-output measurement in the closed-loop tests.
   * - R10
     - Records need more macros than planned at depth 64, and the block
       exceeds 40,000 cells.
     - minor
     - The macro count follows the record width, and layout runs at a reduced
       size.
     - Layout is run unit by unit (``make layout UNIT=<unit>``), and
       ``make layout-report`` tabulates the runs. Every unit is signed off,
       ``mto_ddmtd`` and ``mto_servo`` on the commits of their last RTL
       changes and the other five on commit ``dc02a19``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A port whose link partner is 25 ppm below the core at N = 14 is
       outside the unambiguous range, so every record from it was coarse.
     - major
     - The tracker unwraps with the rate seeded from the measured d, so every
       port with a beat keeps a valid phase. The no-beat band around
       d = -2^-N still gives coarse records.
     - ``unit-ddmtd`` at -25 ppm. The no-beat band around d = -2^-N is
       open.
   * - S2
     - Delay on the Gray counter copies shifts the instant at which the RX
       domain sees them change. At 900 ps the merge trusted the rising copy
       while it still showed the previous cycle, an error of one cycle that
       depends on phase.
     - major
     - The SDC must bound the minimum and maximum delay of both copies,
       including both clock insertions and the DDMTD sampler offset, to stay
       inside the merge window margin.
     - ``syn/mto.sdc`` bounds both copies. The copies and the first flops
       of their synchronizers are both in ``mto_ddmtd``, whose unit
       constraints carry both bounds. ``make layout UNIT=mto_ddmtd`` meets
       them after clock tree synthesis and detailed route at both corners,
       with 20.3 ps of slack on the minimum and 32.8 ps on the maximum
       (``make layout-report``). The bounds of the top-level clock tree that
       feeds the unit are not covered.
   * - S3
     - A non-first IPv4 fragment of a UDP datagram can carry payload that
       looks like a one-step Sync, and the editor would damage it and write
       a good FCS.
     - major
     - The parser accepts IPv4 only with a fragment offset of zero and MF
       clear.
     - ``unit-parser`` and ``unit-txts`` (fragment cases pass unchanged).
   * - S4
     - The time loop subtracted the pending step remaining at the loop update
       from an offset measured earlier, so a slewed-out step was counted
       again.
     - major
     - The remaining known step is taken with each t2 and t3 and removed in
       the exchange arithmetic.
     - ``unit-tod`` (the pending step with each timestamp), ``unit-exch``
       and ``unit-exchm`` (p2 and p3 removed exactly).
   * - S5
     - A record whose SFD fell just before a step took the new generation
       with a pre-step timestamp, so one pair mixed both sides of the step.
     - critical
     - The generation travels with the TOD through the history and the
       lookahead, the record carries it and the generation of its latency,
       and the exchange discards a record whose two differ.
     - ``unit-exch`` (generation filter) and ``top-step_epoch``, which
       places Sync SFDs from 3 cycles before to 19 cycles after the step's
       epoch boundary.
   * - S6
     - Moving the proportional difference into the integrator on a gain
       change puts a phase correction into the time loop's rate trim.
     - major
     - The transfer applies to the frequency loop only. A time-loop gain
       change keeps the trim and uses the new gains from the next offset.
     - ``unit-servo`` (a time-loop gain change keeps the trim).

Review of the reconfiguration plan
----------------------------------

The pending step, the Delay_Req table, the candidate channel and the
switchover were reviewed as written in the specification, before their tests
ran, by a reviewer who had no part in them. T11 was found while the units
were joined at the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Every commit restarted both exchange channels. At 16 Sync/s a gain
       commit stopped the offsets for up to three message intervals, could
       run the servo into the exchange timeout, re-seeded the delay filter
       from one sample and counted in-flight Follow_Ups as stale.
     - major
     - Only a change of the channel's identity restarts it. A generation
       change releases held messages silently, keeps the gates and the
       filter, and shifts the filter by the mean path delay change of the
       new latencies.
     - ``unit-exch`` and ``unit-exchm``.
   * - T2
     - The switchover rebase used the phase of a port whose tracker had no
       valid phase, so the phase error after the handover was arbitrary.
     - major
     - A switchover needs a valid phase on the new port. Without a valid
       phase on the old port the rebase keeps the last phase-locked error.
     - ``unit-regs`` (no valid phase on the new port). The rebase without a
       valid old phase is in the model and the RTL but has no directed
       test.
   * - T3
     - A REF_PORT change that is not qualified is applied while locked,
       and the time loop then sees the new port's raw offset.
     - major
     - No change. Whether a switchover is qualified depends on run-time
       status that the range check cannot see when the commit is written.
       The servo restarts acquisition with the FFW held, and the time loop
       moves the TOD at the slew limit. The user guide gives the
       qualification sequence.
     - ``unit-servo`` (restart from PLL and from holdover).
   * - T4
     - The rate trim has no per-epoch limit, so after a large offset the
       TOD can move by more than ``SLEW_MAX`` per epoch through the trim.
     - major
     - No change. ``SLEW_MAX`` bounds phase moves and ``TRIM_MAX`` bounds the
       rate, and commits no longer cause offset jumps (T1 and the pending
       step). The acceptance monitors account for the trim.
     - Top-level reconfiguration tests, which check the slew bound with the
       trim accounted.
   * - T5
     - A commanded step cleared the pending step, although ``OFFSET``, from
       which firmware forms the step, already excludes it.
     - minor
     - A step keeps the pending step.
     - ``unit-tod``.
   * - T6
     - A switchover between references more than about 2.1 s apart
       saturates the pending step silently.
     - minor
     - No change. Listed in the known issues. Firmware steps the TOD for
       such differences.
     - Not tested.
   * - T7
     - The candidate offset has no age limit, so a switchover long after the
       candidate stopped can use a stale offset.
     - minor
     - Each exchange channel counts the epochs since its last offset as the
       servo counts ``ofs_gap``. With ``EXCH_TIMEOUT`` not zero,
       ``sts_cand_valid`` and ``sts_ref_valid`` clear when that count
       reaches ``EXCH_TIMEOUT``, so the switchover is not qualified, and set
       again with the next offset.
     - ``unit-exch`` (both flags age out and come back in the specified
       cycles), ``unit-exchm`` (random timeouts against the model) and
       ``unit-regs`` (switchover to an aged-out candidate).
   * - T8
     - The qualification ignored the master identity, so a commit to
       another master used an offset measured against the candidate's.
     - minor
     - The new ``MASTER_*`` must equal the old ``CAND_MASTER_*``.
     - ``unit-regs``.
   * - T9
     - Clearing ``servo_en`` sets the FFW to zero at once.
     - minor
     - No change. Disabling the servo is not a reconfiguration while
       locked, and the user guide states the behaviour.
     - ``unit-servo``.
   * - T10
     - The offset shift of a latency change is not exact against the
       exchange's rounding of the mean path delay.
     - minor
     - The specification states the one-LSB bound.
     - ``unit-regs`` (the amount), ``unit-exch`` (the rounding).
   * - T11
     - The pending step of a commit was formed one cycle after
       ``m_step_valid``, so the first leading TOD value of the new generation
       lacked it and a timestamp taken in that cycle mixed the new latency
       with the old pending step.
     - major
     - ``m_step_valid`` and ``m_pstep_valid`` both come in cycle E + 2 and the
       TOD holds the generation back by one cycle, so the step, the pending
       step and the new latencies start on one leading value.
     - ``unit-tod``, ``unit-regs`` and ``top-step_epoch``.

Code review
-----------

The landed block was read as a reviewer at a chip company would read it. The
findings below are those that the reconfiguration and line-rate work did not
already name.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The exchange held one Delay_Req, so a late, out-of-order or lost
       Delay_Resp stalled the delay path unless firmware waited a full
       round trip between Delay_Reqs.
     - major
     - A four-entry table matched by sequenceId, with eviction of the
       oldest, expiry after ``EXCH_TIMEOUT`` epochs and two new counters,
       at one RX and one TX record per cycle.
     - ``unit-exch`` and ``unit-exchm`` (out of order, late, duplicated,
       lost, evicted, expired), and ``top-dreq_rate_2step``, a lock test with
       Delay_Reqs at more than twice the round-trip rate, 30 % of the
       answers 4 to 16 us late and 8 % lost. It sent 135 Delay_Reqs, saw 11
       evictions and 1 expiry as the model expected, and held lock and
       alignment to the end of the traffic.
   * - C2
     - A third SOF while two TX frames were open reused a slot, so a record
       could carry another frame's timestamp. On the RX side a third open
       frame took the next frame's pairing number.
     - critical
     - A TX frame that finds both slots held gets no slot, no record and no
       edit and counts in TX_BAD. The RX pairing numbers track three open
       frames, and an SOF closer than 9 cycles to the last taken one gets
       no item.
     - ``unit-txts`` and ``unit-rxts`` with random streams of good frames,
       runts, frames without a terminate, back-to-back SOFs and error
       characters, every record checked against the testbench's own model
       and the counters balanced.
   * - C3
     - ``DGL_WIN`` reset to 1024, which suits N = 13 to 16 only.
     - major
     - The reset value is 2^(N-6), from 16 at N = 10 to 1024 at N = 16.
     - ``unit-regs`` at N = 10, 14 and 16. Every closed-loop test but
       ``top-lock_m20_2step`` runs on the reset value and checks it.
   * - C4
     - Use case 1 was never run at N = 16 from a 20 ppm offset.
     - major
     - The detector settles the side of the helper with the RX cycle
       count, gives count values outside the range, and the FLL needs only a
       running link instead of ``in_range``.
     - ``unit-ddmtd`` (detector sweep and tracker capture range at N =
       16), and in ``make long`` at N = 16 from -20 ppm with a one-step and
       a two-step master (aligned 23.3 and 15.8 ms after the enable, PPS
       -3.8 and -4.6 ps, timestamps peak 5.7 and 27.8 ps) and at N = 14 with
       four ports from +20 and -20 ppm (aligned 9.1 and 5.8 ms, PPS -9.6
       and -0.7 ps, timestamps peak 11.0 ps). From +20 ppm at N = 16 with
       a two-step master the servo locked 14.6 ms and aligned 64.8 ms
       after the enable (PPS 9.4 ps, timestamps peak 7.3 ps), and with a
       one-step master it locked 14.9 ms and aligned 64.8 ms after the
       enable (PPS 9.0 ps, timestamps peak 7.0 ps). Alignment of a residue
       near half a cycle takes 256 epochs (43 ms) at 5 ps per epoch. With
       eight ports and 64-entry FIFOs at N = 16 the servo aligned 64.8 ms
       after the enable from +20 ppm (PPS 9.4 ps) and 15.8 ms from -20 ppm
       (PPS -2.7 ps, timestamps peak 27.8 ps), and a line-rate burst on
       every port gave exactly one record per event frame.
   * - C5
     - No timestamp accuracy figure existed at N = 14, the default build.
     - major
     - A CI test at N = 14 starts with the loops preset and holds and
       sweeps the RX phase across a core edge.
     - ``top-merge_preset_n14`` in CI (2,629 RX timestamps on the
       reference clock, 2,061 of them with the RX edge within 10 ps of a
       core edge, 2.4 ps rms and peak 4.2 ps; 1,130 on port 1's own clock,
       peak 3.4 ps; 21 TX, peak 3.7 ps). ``top-merge_edge_n14`` in ``make
       long`` acquires from +20 ppm and aligns 7.72 ms after the servo
       enable, then scores 8,850 RX timestamps on the reference clock
       (5.6 ps rms, peak 13.6 ps), 3,744 on port 1's own clock (7.8 ps rms,
       peak 14.6 ps) and 70 TX timestamps (6.6 ps rms, peak 11.8 ps), none
       beyond 50 ps.
   * - C6
     - Lost, stale, duplicated and misaddressed messages, an outlier, a
       second master and a PLL holding ready low were tested only in unit
       testbenches.
     - major
     - The master model produces these faults, and the firmware of the
       test checks the counters, the interrupts and the per-epoch limits.
     - ``top-exch_faults_2step`` (ten faults, each counted and raising
       its interrupt as the model expects, lock and alignment held, TOD
       error peak 6.0 ps, FFW steps at most 0.34 of ``FFW_DMAX``) and
       ``top-exch_timeout_2step`` (holdover 43.9 us after the last offset,
       inside the one-epoch window of the timeout, and locked and aligned
       again 8.7 us after the offsets resume).
   * - C7
     - A servo port comment said reconfiguration was not part of the
       release, and the full CI run took 43 minutes.
     - minor
     - The unused ``slew_rem`` servo input is gone. CI runs the tests and
       then the mutants, each on every core. The closed-loop testbench
       runs each test group, the APB driver and the FIFO service in
       processes of their own, because the simulator inlined every task
       into one C++ function of 210,000 lines that took over 20 minutes to
       compile. A top build now takes about 2 minutes and the simulation
       runs about ten times faster.
     - ``.ci/run`` (its time is given in the README).
   * - C8
     - A switchover away from a port whose phase was not valid rebased the
       setpoint to ph[r] + ``e_p``, but its own update still formed the
       error from the old port's untrusted phase, so the FFW jumped and the
       lock was lost.
     - major
     - The update of such a switchover takes ``e_p`` as its error.
     - ``unit-servo`` (a directed switchover with ``ph_ok`` of the old port
       high and then low, each checked exactly against its own rule for
       the switchover update and the six after it).
   * - C9
     - The testbench's unlock threshold of 40 ps equalled the phase loop's
       lag of the alignment ramp (``ALIGN_MAX``/alpha = 5 ps / (1/8)), so a
       lock declared before alignment started was lost in two seeds of four
       of ``top-lock_m20_2step``.
     - minor
     - The user guide gives the rule ``UNLOCK_PH_THR`` >= 2 x
       ``ALIGN_MAX``/alpha, and the testbench programs 80 ps.
     - ``top-lock_m20_2step`` on seeds 1 and 4 to 6, and every closed-loop
       test on the new value.
   * - C10
     - At N = 16 the alignment ramp charges the time loop's integrator with
       the ramp rate, so the phase passes the target when the ramp ends. The
       residue of the -20 ppm runs went from 226 ps through zero to -56 ps,
       and the timestamps in the first milliseconds after alignment were 15
       to 21 ps off the master on average.
     - minor
     - None yet. Every figure is within its target. Feeding the alignment
       rate forward into the FFW would remove the overshoot and allow a
       larger ``ALIGN_MAX``. It is in the known issues.
     - ``top-lock_m20_2step_p1_n16_d8`` and ``top-lock_m20_2step_p8_n16_d64``
       in ``make long``.
   * - C11
     - The interface did not give the outcome of a core reset during an APB
       transfer, of a switchover candidate on the reference port, or of a
       pulse width committed while the pulse is high.
     - minor
     - ``doc/interface.rst`` now gives each outcome. A transfer caught by
       the reset completes after it without an error and changes nothing,
       a candidate on the reference port is legal and is never a
       switchover, and a new width applies from the next pulse.
     - ``unit-regs``, ``unit-exch`` and ``unit-tod`` directed cases.

Exchange size
-------------

The flow's synthesis of ``mto_exch`` for the unit layout showed the finding
below. It was fixed without a separate review, and every output of the
exchange keeps its values and cycles, which the reference model checks in
``unit-exch`` and ``unit-exchm``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - At one port ``mto_exch`` mapped to 47,166 cells with 9,187 flops,
       more than one place and route run can take. Each channel had its
       own difference pipeline although the two channels rarely complete a
       pair in the same cycle, the record fields were registered twice on
       the way to the pairing stage, and most pipeline registers held their
       value when no sample passed.
     - major
     - The channels share one difference pipeline. A candidate pair that
       meets a reference pair waits one cycle in its own pair registers and
       then skips the alignment register in front of its gate, and its
       results appear in their documented cycles. Because completing
       records of one channel are at least 4 cycles apart, the reference
       cannot ask in the next cycle and nothing overwrites a waiting pair.
       The port select compares the filter fields before its register, and
       the pairing stage runs one cycle after the record instead of two.
       Its counts leave one cycle later to keep their cycles.
       ``EXCH_TIMEOUT`` is read by the Delay_Req table in cycle n + 1
       instead of n + 2 for this reason. In the core a commit is applied at
       an epoch and seen from the next cycle, and the table reads the same
       value in either cycle. The delay filters and gates stay one per
       channel. Their state is read in fixed cycles, and a shared gate would
       move the candidate's results by a cycle whenever both channels
       complete a pair together. Pipeline
       registers load in every cycle, the offset register that duplicated
       the prediction is gone, the filter is seeded through its own adder,
       the filter step and the offset compare share their adders, and a big
       Sync pair carries its seconds and nanoseconds in the difference
       itself. With one port both channels select the same record bits,
       and synthesis keeps one copy. The unit now maps to 29,142 cells with
       6,086 flops (``doc/implementation.rst``).
     - ``unit-exch`` and ``unit-exchm`` against the reference model, the
       bound assertions ``a_wait_bound``, ``a_wait_issued``, ``a_ref_first``
       and ``a_late_alone``, the exchange rows of the mutant table, and the
       closed-loop tests that use the exchange.

Sign-off constraints
--------------------

The constraints were read against the timestamp budget after the units were
laid out. The finding below changed the SDC and the sign-off of
``mto_ddmtd``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Each DDMTD sampler path was bounded alone, to T/32 from its clock
       port. A layout in which ``clk`` reaches its sampler in 5 ps and
       ``rx_clk`` reaches its own in 80 ps meets that bound, yet every phase
       of the port reads 75 ps late, more than the whole 50 ps budget, and
       the ``hclk`` skew between the two flops adds to it unbounded. The
       difference also changes between corners, so ``RX_LAT`` cannot trim
       it.
     - major
     - The difference between each ``rx_clk`` sampler path and the ``clk``
       sampler path, with the ``hclk`` skew between the two flops, is held
       to T/512 (5 ps) at both corners (``sampler_skew_max``). No SDC
       command bounds a difference of two paths, so the ``mto_ddmtd`` run
       groups the sampled clock pins and places the sampler flops side by
       side, and the sign-off measures the difference. Each Gray copy bound
       is one timing path from the ``clk`` flop to the RX synchronizer flop
       with both clock arrivals in it, so it does not depend on a difference
       of separately bounded paths.
     - ``make layout UNIT=mto_ddmtd`` on commit ``9753a06``: both sampler
       flops on one ``hclk`` leaf buffer, a difference of 0.8 ps at both
       corners (``make layout-report``).
       A run of the same unit without the pin group and the sampler
       placement gave 12.2 ps. The top-level clock tree in front of the
       unit is not laid out (``README.md``, Known issues).

Tracker after a frequency step
------------------------------

A closed-loop run with a frequency step while the phase was valid showed the
finding below. It changed ``mto_ddmtd_tracker`` and the DDMTD and phase part
of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At N = 16 a port runs 0.977 ppm slow with a valid phase. 200 to
       1,500 cycles after one of its beat edges, ``clk`` and ``hclk`` step
       up together by 7.129 ppm, as at an FFW step of the FLL, so d becomes
       -8.106 ppm and the step times the new beat period is 1.003 cycles.
       The tracker counts the whole cycles between samples from its own
       rate, which is now one cycle per beat off, and the residual wrapped
       to half a cycle stays small. Once ``ph_ok`` was set, new ``fdet``
       values were ignored, so ``ph_ok`` stayed set for the next 18 beat
       periods while the records ran a sawtooth error of up to 1.6 ns.
     - major
     - Every ``fdet`` that comes while ``ph_ok`` is set is compared with
       the rate. Two in a row that find it 2^-(N+5) or more off on the
       same side seed the rate again, clear ``ph_ok`` and make the next
       sample set the phase. Every d in range is at least 2^-N / 4 from an
       alias. A single far value is ignored, because an RX phase step moves
       one beat period, and ``unit-ddmtd`` steps the phase by 0.1 cycle and
       expects ``ph_ok`` to stay set.
     - ``unit-ddmtd_step``, which fails on the tracker without the check,
       and ``make ddmtd-model`` over every d in range and step time at
       N = 10, 14 and 16.
