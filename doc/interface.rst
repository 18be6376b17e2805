Marettimo-PTP interface
=======================

The block is instantiated as ``mto_top``. Its internal structure and
arithmetic are in ``spec.rst``.

Parameters
----------

=================  =======  =========  =====================================
Parameter          Default  Range      Meaning
=================  =======  =========  =====================================
``NUM_PORTS``      4        1 to 8     Ethernet ports
``DDMTD_LOG2N``    14       10 to 16   N, with ``hclk`` = ``clk`` x (1 - 2^-N)
``TS_FIFO_DEPTH``  16       8 to 64    Entries of each record FIFO (power of
                                       two)
=================  =======  =========  =====================================

Ports
-----

P is ``NUM_PORTS``. Per-port buses are flat, port p in ``[64*p +: 64]`` and
``[8*p +: 8]``. Every input is sampled and every output is launched at the
rising edge of the clock named. Resets are synchronous and active high, and
each must be held for at least three cycles of its clock.

====================  ===  ======  =========  ==============================
Port                  Dir  Width   Clock      Meaning
====================  ===  ======  =========  ==============================
``clk``               in   1                  Core clock, 390.625 MHz
``rst``               in   1       clk        Core reset
``hclk``              in   1                  DDMTD helper clock
``hrst``              in   1       hclk       Helper reset
``rx_clk``            in   P                  Recovered RX clock of each port
``rx_rst``            in   P       rx_clk[p]  RX reset of each port
``s_rx_data``         in   64P     rx_clk[p]  RX MII from the PCS
``s_rx_ctrl``         in   8P      rx_clk[p]
``m_rx_data``         out  64P     rx_clk[p]  RX MII to the MAC, 2 cycles later
``m_rx_ctrl``         out  8P      rx_clk[p]
``s_tx_data``         in   64P     clk        TX MII from the MAC
``s_tx_ctrl``         in   8P      clk
``m_tx_data``         out  64P     clk        TX MII to the PCS, 13 cycles later
``m_tx_ctrl``         out  8P      clk
``link_up``           in   P       async      Link status from each PCS
``s_apb_psel``        in   1       clk        APB4 completer
``s_apb_penable``     in   1       clk
``s_apb_pwrite``      in   1       clk
``s_apb_paddr``       in   12      clk
``s_apb_pwdata``      in   32      clk
``s_apb_pstrb``       in   4       clk
``s_apb_pprot``       in   3       clk        Ignored
``s_apb_prdata``      out  32      clk
``s_apb_pready``      out  1       clk
``s_apb_pslverr``     out  1       clk
``m_ffw_valid``       out  1       clk        FFW to the jitter-cleaner PLL
``m_ffw_ready``       in   1       clk
``m_ffw_data``        out  40      clk        Signed, LSB 2^-48 of nominal
``pps``               out  1       clk        Pulse per second
``per_out``           out  1       clk        Periodic output
``irq``               out  1       clk        Interrupt, level high
``m_tod_sec``         out  48      clk        TOD of the current cycle
``m_tod_ns``          out  30      clk
``m_tod_frac``        out  32      clk        2^-32 ns
====================  ===  ======  =========  ==============================

``m_tod_*`` during cycle c holds TOD(c), the time of rising edge c.

The FFW is a fractional frequency word, and the PLL sets the core frequency
to nominal x (1 + FFW x 2^-48). ``m_ffw_data`` is stable while ``m_ffw_valid``
is high and ``m_ffw_ready`` is low.

The MII carries one word every cycle with no valid or backpressure, in XGMII
coding. The SOF lane, the timestamp point and the PHY latency reference are
defined in ``spec.rst`` (Conventions).

APB4
----

The completer has no wait states. ``s_apb_pready`` is high in every access
phase except while ``rst`` is high, when it is low. ``s_apb_pslverr`` is
raised in the access phase for an address outside the map, a write to a
read-only register, and a write to the shadow bank or a commit request while a
commit is pending. Such a write changes nothing. Addresses with
``s_apb_paddr[1:0]`` not zero, the gaps between registers and the rows of
ports at or above ``NUM_PORTS`` are outside the map. A read outside the map
returns zero. Writes honour ``s_apb_pstrb`` byte by byte. Reads of write-only
registers return zero. A read of a record word with an empty FIFO returns
zero. A read returns the state of its setup cycle, so a change made by the
hardware in the access cycle is seen by the next read.

A transfer that has its setup or access phase in a cycle with ``rst`` high is
lost. It ends in the first access cycle after the release with
``s_apb_pslverr`` low and ``s_apb_prdata`` zero, and a write in it changes
nothing, so every register keeps its reset value. A transfer whose setup phase
is in the first cycle after the release is served normally.

Commit
------

Firmware writes the shadow bank (access SH in the register table), then writes
``COMMIT.commit`` = 1. In that cycle every shadow field is checked against its
range. If any is out of range, the request is refused. ``COMMIT_STS.refused``
is set, ``COMMIT_STS.field`` holds the word offset of the lowest-addressed
failing register, and nothing else changes. Otherwise ``COMMIT_STS.pending``
is set and the shadow bank is frozen. At the next epoch boundary the whole
shadow bank is copied into the active bank in one cycle, ``GEN`` increments,
``pending`` clears and ``applied`` sets. With ``COMMIT.step`` = 1 the staged
step is applied at the same epoch, in the first TOD value of the new
generation, which ``m_tod_*`` shows from cycle E + 19 of the epoch cycle E
that applies the commit. A change of ``RX_LAT``, ``TX_LAT`` or ``ASYM`` of the
reference port, and a qualified switchover, add a pending step that the TOD
drains at up to half of ``SLEW_MAX`` per epoch, and ``PSTEP_HI`` and
``PSTEP_LO`` show what is left.

Outcomes where requests meet:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - Shadow write while pending
     - Refused with PSLVERR, shadow unchanged
   * - Commit request while pending
     - PSLVERR, ignored
   * - Shadow write or commit request with its access phase in the epoch
       cycle that applies a commit
     - Refused with PSLVERR. ``pending`` clears in the next cycle
   * - Commit request in an epoch cycle
     - Applied at the next epoch, not this one
   * - ``SNAP`` capture while a commit is pending
     - Accepted, the TOD is captured at once
   * - TOD capture in a step cycle
     - Captures the TOD of the current cycle (pre-step)
   * - Step commit while a pending step drains
     - The remaining loop slew is cleared, and the pending step stays and
       drains on
   * - Re-trim or switchover commit while a pending step drains
     - The new amount is added to what is left, saturating at 64 bits
   * - TOD step and a PPS or periodic due time in one cycle
     - No pulse. PPS waits for the next whole second of the stepped TOD,
       and the periodic output skips the due times the step passed
   * - ``PPS_WIDTH`` or ``PER_WIDTH`` committed while its pulse is high
     - The pulse ends after the width that was active in the cycle before it
       rose. The new width applies from the next pulse
   * - ``PER_START`` or ``PER_PERIOD`` committed while ``PER_CTRL.enable``
       stays set
     - Not defined. Change them only while the periodic output is disabled
   * - New FFW while an earlier word waits for ``m_ffw_ready``
     - The waiting word holds, and ``IRQ_STATUS.ffw_wait`` is set at each
       epoch at which it still waits. The newest word is offered in the
       cycle after the transfer when it differs from the word taken
   * - Commit applied at an epoch of reference loss
     - The commit is applied first, and the update of that epoch judges the
       reference and updates the loops with the new bank. Holdover starts
       in cycle E + 64 under the new limits
   * - ``EXCH_TIMEOUT`` committed at or below the number of epochs since
       the last offset
     - ``CAND_STS.valid`` clears one cycle after the new bank is active,
       and in phase lock with ``time_en`` set the servo judges the
       reference lost at the commit epoch
   * - ``CAND_CTRL.port`` equal to ``REF_PORT``
     - Allowed. The candidate channel pairs the records of the reference
       port that come from the master in ``CAND_MASTER_*``, and its offsets
       reach only the ``CAND_*`` registers. A commit that keeps ``REF_PORT``
       is not a switchover, even when it moves ``MASTER_*`` to that master,
       so ``IRQ_STATUS.switchover`` is not set and the pending step takes no
       offset difference
   * - Switchover commit at the epoch at which the candidate offset ages
       out
     - Qualified, because the flags of the commit epoch leave out the
       ageing at that epoch
   * - Commit without a step and without a change of ``REF_PORT``,
       ``DOMAIN``, ``MASTER_*`` or ``OWN_ID_*``, while a Sync waits for its
       Follow_Up or a Delay_Req for its Delay_Resp
     - The Follow_Up or Delay_Resp releases it without a pair and is not
       counted as stale
   * - Delay_Resp and a fifth Delay_Req in one cycle
     - The Delay_Resp frees its entry first and the Delay_Req takes it, so
       nothing is evicted
   * - Delay_Resp with the epoch pulse at which its entry would expire
     - Matched, not expired
   * - Delay_Req with the sequenceId of a waiting entry
     - Overwrites that entry, no eviction
   * - RX and TX records both FILTERED in one cycle, or several expiries at
       one epoch
     - Each is counted, one per cycle
   * - Record word 3 read and a push in one cycle
     - Both happen when the FIFO is not full, level unchanged
   * - Push into a full record FIFO
     - Record dropped and counted, even if a pop happens in the same cycle
   * - Word 3 read of a FIFO that was empty in the setup cycle, with a push
       in the access cycle
     - Returns zero and pops nothing, so the record stays
   * - Push after a read of word 0 that found the FIFO empty and before the
       read of word 3
     - The read of word 3 pops the new record. Read words 1 to 3 only when
       word 0 shows a record
   * - Frame statuses of a long run of one-word frames on one RX port
     - Statuses that arrive faster than the RX path can count them are not
       counted
   * - ``TX_CTRL`` committed while a frame is in the TX path
     - The frame is edited and recorded as the value at its SOF says
   * - ``rx_rst[p]`` during a frame
     - The frame gives no record and is not counted. Records already in the
       RX record FIFO stay
   * - ``rst`` while frames pass
     - ``m_tx_*`` drive Idle from the first edge of the reset, so a frame
       in the TX path is cut. Every register, counter and record FIFO
       returns to its reset value
   * - Counter increment at saturation
     - Stays at 0xFFFFFFFF

Records
-------

Each port has an RX and a TX record FIFO of ``TS_FIFO_DEPTH`` entries. A
record is read as four words, and the read of word 3 pops it.

====  ========  ===============================================
Word  Bits      Field
====  ========  ===============================================
0     31:16     sequenceId
0     15:8      domainNumber
0     7:4       messageType
0     3         1 when a record is present
0     2         coarse (RX only: no valid DDMTD phase)
1     31:16     timestamp fraction (2^-16 ns)
1     15:0      timestamp seconds 47:32
2     31:0      timestamp seconds 31:0
3     29:0      timestamp nanoseconds
====  ========  ===============================================

An RX record without the coarse bit is accurate while the core and RX
frequencies are steady, as in phase lock. After a step of either frequency it
can be off by up to half a cycle, and by a cycle more when the merge takes the
wrong counter copy, for about four beat periods, until the tracker clears
``ph_ok``, and by up to about 470 ps after a step too small to
clear it. It is within 200 ps from about eight beat periods after the step
(see ``spec.rst``, DDMTD and phase).

Record drain and lossless bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The APB4 completer takes one 32-bit transfer every two cycles at best, and
every FIFO shares it. A record is four words, so firmware that does nothing
else drains one record every 8 cycles in total. With F record FIFOs each
receiving an event frame every t cycles (t < 8F), a FIFO whose first record
arrives in the setup phase of a read of its word 0 waits 8F + 1 cycles for
its first pop while the other FIFOs hold records, and is then popped every 8F
cycles. A push in the cycle of a pop still finds a full FIFO full, so a burst
of B event frames per FIFO is lossless in depth D when

.. code-block:: text

   B - 1 - floor((floor((B - 1) x t) - 2) / 8F) < D

For minimum-size event frames at line rate (t = 10.5) on every port in both
directions (F = 2P), the longest bursts that are lossless at every phase of
the firmware's round are:

=====  =====  ======  ======  ======
P      D = 8  D = 16  D = 32  D = 64
=====  =====  ======  ======  ======
1      21     44      90      183
4      9      18      38      76
8      8      17      34      69
=====  =====  ======  ======  ======

The estimate B <= 1 + (D - 1) / (1 - t / 8F) gives one frame more at P = 1
with D = 32 and 64.

Counters
--------

Every counter is 32 bits, saturating, read-only, and cleared only by the core
reset. For every port and direction, seen = read + waiting + dropped.

Per-port counters ``CNT[p][k]``:

===  =================  ==================================================
k    Name               Counts
===  =================  ==================================================
0    RX_SEEN            RX event records offered to the record FIFO
1    RX_DROP            RX event records dropped because the FIFO was full
2    RX_READ            RX records popped
3    RX_BAD_FCS         RX frames with status BAD_FCS
4    RX_ABORT           RX frames with status ABORT
5    RX_RUNT            RX frames with status RUNT
6    RX_MALFORMED       RX frames with status MALFORMED
7    RX_GENERAL         RX general messages passed to the exchange
8    RX_ORPHAN          SFD items or results dropped without a partner,
                        and OK frames that started less than 9 words after
                        the last timestamped SOF
9    TX_SEEN            TX event records offered to the record FIFO
10   TX_DROP            TX event records dropped because the FIFO was full
11   TX_READ            TX records popped
12   TX_BAD             TX frames with status BAD_FCS, ABORT, RUNT or
                        MALFORMED, and frames that started while two
                        earlier frames held both timestamp slots
===  =================  ==================================================

Slots k = 13 to 15 have no counter and read as zero.

Exchange counters ``XCNT[k]``:

===  ================  ===================================================
k    Name              Counts
===  ================  ===================================================
0    FILTERED          Records of the reference port rejected by domain,
                       identity or generation
1    STALE_FUP         Follow_Up with no matching Sync
2    STALE_DRESP       Delay_Resp with no matching Delay_Req
3    GAP               Sync sequenceId gaps
4    DLY_OUTLIER       Delay samples rejected
5    OFS_OUTLIER       Offsets rejected
6    RESEED            Re-seeds after consecutive rejections
7    OFFSETS           Offsets passed to the servo
8    DREQ_EVICT        Delay_Req entries lost to a newer Delay_Req while
                       four were outstanding
9    DREQ_EXPIRE       Delay_Req entries dropped after ``EXCH_TIMEOUT``
                       epochs without a Delay_Resp
===  ================  ===================================================

``CXCNT[k]`` counts the same events for the candidate channel, with
OFFSETS counting the accepted candidate offsets.

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STATUS`` or ``IRQ_FIFO_STATUS`` is set
together with the same bit of ``IRQ_ENABLE`` or ``IRQ_FIFO_ENABLE``. Each
status bit is sticky. Its source sets it, and it stays set until you write 1
to it. Writing 0 leaves a bit unchanged, and byte lanes follow
``s_apb_pstrb``. ``IRQ_RAW`` and ``IRQ_FIFO_RAW`` read the set conditions as
they are in the setup cycle of the read. Reset clears every status and enable
bit. The interrupt registers are not part of the shadow bank, so writes take
effect at once and are accepted while a commit is pending.

Sources of ``IRQ_STATUS``:

===  ==================  ====================================================
Bit  Field               Set in every cycle in which
===  ==================  ====================================================
0    ``lock``            ``SERVO_STS.locked`` rises
1    ``unlock``          ``SERVO_STS.locked`` falls
2    ``align``           ``SERVO_STS.aligned`` rises
3    ``unalign``         ``SERVO_STS.aligned`` falls
4    ``holdover``        ``SERVO_STS.state`` changes to 3 (holdover)
5    ``holdover_exit``   ``SERVO_STS.state`` changes from 3 to another state
6    ``switchover``      The servo hands over to a qualified candidate
                         (cycle E + 64 of the commit epoch)
7    ``commit_applied``  A pending commit is applied (the epoch cycle)
8    ``commit_refused``  A commit request is refused by the range check
9    ``stale_fup``       ``XCNT`` STALE_FUP counts
10   ``stale_dresp``     ``XCNT`` STALE_DRESP counts
11   ``gap``             ``XCNT`` GAP counts
12   ``dly_outlier``     ``XCNT`` DLY_OUTLIER counts
13   ``ofs_outlier``     ``XCNT`` OFS_OUTLIER counts
14   ``ffw_wait``        The epoch pulses while ``m_ffw_valid`` is high and
                         ``m_ffw_ready`` is low
15   ``ref_range``       ``PORT_STS.in_range`` of the port in ``REF_PORT``
                         is low
===  ==================  ====================================================

``IRQ_FIFO_STATUS`` has one bit per port in each field, bit p for port p:

=====  ===============  =====================================================
Bits   Field            Set in every cycle in which
=====  ===============  =====================================================
7:0    ``rx_nonempty``  ``RXLVL[p]`` is not zero
15:8   ``rx_overflow``  ``CNT[p]`` RX_DROP counts
23:16  ``tx_nonempty``  ``TXLVL[p]`` is not zero
31:24  ``tx_overflow``  ``CNT[p]`` TX_DROP counts
=====  ===============  =====================================================

Bits of ports at or above ``NUM_PORTS`` read as zero and ignore writes.

Most sources are events that last one cycle. ``ref_range``, ``rx_nonempty``
and ``tx_nonempty`` are levels. Because a set and a clear of the same bit in
one cycle leave the bit set, such a bit stays set while its condition holds.
You therefore read the FIFO empty, or wait for the reference to return, before
you clear the bit. The timing, with the source in cycle c and the access phase
of a write in cycle a, is as follows:

===============================================  ============================
Case                                             Outcome
===============================================  ============================
Set condition in cycle c                         Status bit set from cycle
                                                 c + 1, ``irq`` high from
                                                 c + 2 if enabled
Write of 1 to a status bit in cycle a            Bit clear from cycle a + 1,
                                                 ``irq`` follows in a + 2
Write to an enable register in cycle a           New enables from cycle
                                                 a + 1, ``irq`` follows in
                                                 a + 2
Set and a write of 1 to one bit in one cycle     The set wins and the bit
                                                 stays set, so no event is
                                                 lost
===============================================  ============================

Registers
---------

The register table is ``registers.csv`` in this folder, one row per field,
with offset, access, bits, reset value and legal range. An empty range means
every value is legal. Access SH is a shadow-bank field. Reads return the
shadow value, and the active value takes effect at the commit. Access RW is
an ordinary read-write field, and W1C a sticky status field that you clear by
writing 1. The C header ``sw/mto_regs.h`` is generated from the same table.
A reset value can depend on a parameter, as ``DGL_WIN`` does with 2^(N-6),
and the header then gives it as a macro of the parameter
(``MTO_DGL_WIN_WIN_RESET(n)``).
