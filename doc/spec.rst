Marettimo-PTP design specification
==================================

Marettimo-PTP sits between the MACs and the PCSs of a switch ASIC. It
timestamps every PTP event frame in both directions, rewrites one-step Sync
frames on transmit, pairs the messages of the reference port into offset and
mean path delay, and closes two loops. The frequency loop steers the board's
jitter-cleaner PLL through the fractional frequency word (FFW) so that the core
clock is phase locked to the reference port's recovered clock. The time loop
steers the time of day (TOD). An alignment term moves the frequency loop's
phase setpoint and the TOD together until core clock edges fall on the TOD's
2.56 ns grid, so PPS and periodic pulses leave on a core edge with no error.

The ports and registers are described in ``interface.rst``. This document
gives the internal structure, the arithmetic and the interfaces between units.

.. code-block:: text

             rx_clk[p]                  clk                          clk
   PCS RX ──► mto_rxts ─────────────────────────────► MAC RX
              │ parser, SFD, FCS    SFD item ─┐
              │ async FIFOs ─────────────────►│ pairing, record FIFO ──► mto_regs ◄──► APB4
              │                               ▼            │                 │
   hclk ──► mto_ddmtd samplers ─► phase ─► tracker ─► merge ◄── TOD history  │ config, status
                                              │                   ▲          │
                                              ▼                   │          ▼
                                          mto_servo ─────────► mto_tod ──► pps, per_out, TOD bus
                                              ▲   │ FFW             ▲
                                              │   └──► PLL          │ lookahead
                                          mto_exch ◄── RX and TX records
   MAC TX ──► mto_txts (parser, SFD timestamp, fixed latency, two-step queue) ──► PCS TX


Conventions
-----------

Clocks and cycles
~~~~~~~~~~~~~~~~~

``clk`` has period T = 2.56 ns (390.625 MHz). Cycle c of ``clk`` begins at
rising edge c. Every ``clk`` register updated at edge c holds its new value
during cycle c. The helper clock ``hclk`` runs at ``clk`` x (1 - 2^-N), with N
= DDMTD_LOG2N, and is derived from the same oscillator as ``clk``.

MII words and the timestamp point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each MII word has 64 data bits and 8 control bits. Lane k is data bits
8k+7:8k and control bit k, and lane 0 is first on the wire. The start character
(0xFB with its control bit set) is on lane 0 or lane 4. Six preamble octets
(0x55) and the SFD (0xD5) follow, so the first destination address octet is in
the next word, on the same lane as the start character. That word is the SOF
word and that lane is the SOF lane. The IEEE 1588 message timestamp point is
the start of the first destination address octet.

An RX word is received at the ``rx_clk`` rising edge that samples it on
``s_rx_data``. A TX word is launched at the ``clk`` rising edge that updates
``m_tx_data`` with it. PHY latencies are measured from those edges for lane 0,
and each lane adds 0.32 ns. Therefore:

* RX timestamp = TOD at the receiving ``rx_clk`` edge + 0.32 ns x lane - RX
  PHY latency;
* TX timestamp = TOD(c) + 0.32 ns x lane + TX PHY latency, where edge c
  launches the SOF word.

The lane 4 offset is 1.28 ns, which is 83886 in units of 2^-16 ns
(``MTO_LANE4_OFS``).

Time formats
~~~~~~~~~~~~

========================  ===================================================
Name                      Format
========================  ===================================================
TOD (internal)            48-bit seconds, 30-bit ns (0 to 999,999,999),
                          48-bit fraction of a ns
TOD bus (``m_tod_*``)     48-bit seconds, 30-bit ns, 32-bit fraction
Timestamp (94 bits)       ``{sec[47:0], ns[29:0], frac[15:0]}``, fraction in
                          2^-16 ns (``MTO_TS_*``)
Wire timestamp (80 bits)  ``{sec[47:0], ns[31:0]}`` as in the PTP header
Interval (signed)         two's complement in 2^-16 ns, as correctionField
Phase                     32-bit fraction of a ``clk`` cycle, unit 2^-32 T
========================  ===================================================

A timestamp is rounded towards minus infinity to 2^-16 ns wherever it is
formed from a finer value.

Fixed-point helpers
~~~~~~~~~~~~~~~~~~~

The loops and the exchange use two helper operations, defined once here.

``rsh(x, s)`` for s > 0 is ``(x + 2^(s-1)) >>> s`` (round half up), and for s
= 0 it is x. ``gain(K, e)`` for a gain register K with 16-bit unsigned
mantissa m and signed 7-bit shift s (legal -32 to 63) is ``rsh(e * m, s)`` for
s >= 0 and ``(e * m) <<< -s`` for s < 0. The product is formed at 96 bits and
the result saturates to 64 bits signed. ``sat(x, w)`` saturates x to w bits
signed. ``clamp(x, a)`` limits x to -a to +a.

Clocks and resets
-----------------

========  ==========================  ====================================
Clock     Reset (synchronous, high)   Logic
========  ==========================  ====================================
clk       ``rst``                     TOD, servo, exchange, registers, TX
                                      paths, core side of every RX path
rx_clk[p] ``rx_rst[p]``               RX pass-through, parser, SFD capture,
                                      FCS check of port p
hclk      ``hrst``                    DDMTD samplers, deglitchers, tags
========  ==========================  ====================================

Each reset is already synchronized to its clock by the integrator. A reset of
one domain alone behaves as follows.

* ``rx_rst[p]``: port p drives Idle (0x07 on every lane, control all ones)
  towards its MAC and writes nothing into its crossing FIFOs. The core side
  sees the reset through the FIFO reset handshake, discards every SFD item and
  result of that port not yet paired, and counts nothing for them. Records
  already in the RX record FIFO stay.
* ``rst``: every TX MII output drives Idle, ``m_ffw_valid`` is low, APB4
  ``s_apb_pready`` is low, and the core side of every crossing FIFO is held
  empty. The RX sides of the crossing FIFOs see the handshake and drop what
  they would write until it completes.
* ``hrst``: tags stop. The core side marks every phase invalid when no
  sample arrives, as in normal operation.

Every asynchronous FIFO has a reset handshake. A reset on either side resets
both pointer sets before either side uses the FIFO again.

Clock-domain crossings use only these wrappers (``rtl/common``):
``mto_sync_bit`` (two flops), ``mto_sync_word`` (toggle handshake),
``mto_async_fifo`` (Gray pointers) and Gray-coded counters sampled across
domains. The DDMTD sampler flops are the only cells that take a clock as data.

Units and their interfaces
--------------------------

All unit boundaries below are in the ``clk`` domain unless marked. Vectors of
per-port signals are flat, port p in slice ``[W*p +: W]``.

Shared building blocks (``rtl/common``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit uses these wrappers with exactly these ports. Parameters are
given with their defaults.

``mto_sync_bit #(STAGES = 2, RESET_VALUE = 0)``: ``clk``, ``rst``, ``d``,
``q``. Two (or more) flops into ``clk``.

``mto_sync_word #(WIDTH = 32)``: toggle handshake for slow words.
``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``, ``s_data[WIDTH-1:0]``,
``m_clk``, ``m_rst``, ``m_valid``, ``m_data[WIDTH-1:0]``. A word is taken
when ``s_valid`` and ``s_ready`` are both high. ``m_valid`` is a one-cycle
pulse with ``m_data``, which holds until the next pulse. ``s_ready`` stays
low until the previous word has been acknowledged.

``mto_async_fifo #(WIDTH = 32, DEPTH_LOG2 = 3)``: Gray-pointer FIFO with a
reset handshake. ``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``,
``s_data[WIDTH-1:0]``, ``m_clk``, ``m_rst``, ``m_valid``, ``m_ready``,
``m_data[WIDTH-1:0]``, ``s_flush``, ``m_flush``. The read side is
first-word-fall-through. A reset on either side empties the FIFO on both
sides. ``s_flush`` (write clock) and ``m_flush`` (read clock) are high from
the reset until both sides have seen it; while a side's flush is high that
side accepts nothing (``s_ready`` low, ``m_valid`` low). A flush pulse from
the other side's reset is visible as ``m_flush`` or ``s_flush``, so a unit
can drop its own state that depends on the FIFO contents.

``mto_sync_fifo #(WIDTH = 32, DEPTH = 16)``: ``clk``, ``rst``, ``s_valid``,
``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``,
``level[$clog2(DEPTH):0]``. First-word-fall-through, push and pop in one
cycle allowed when not empty. Storage is ``mto_ram_1r1w``.

``mto_ram_1r1w #(WIDTH = 32, DEPTH = 16)``: ``clk``, ``wr_en``,
``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``. Read data is
registered (one cycle after ``rd_en``). Arrays up to 4,096 bits are flops.
Larger ones are built from ASAP7 ``fakeregfile_64x64`` macros, as many side
by side as ``WIDTH`` needs and stacked for ``DEPTH``. A read and a write of
one address in one cycle return the old data.

``mto_rec_fifo #(WIDTH = 123, DEPTH = 16)``: the record FIFO with its
conservation counters. ``clk``, ``rst``, ``s_valid``, ``s_data``, ``pop``,
``m_data``, ``level[6:0]``, ``seen_inc``, ``drop_inc``, ``read_inc``. A
push into a full FIFO is dropped (even with a pop in the same cycle).
``pop`` on an empty FIFO does nothing. ``m_data`` is the head entry (zero
when empty). The three pulses feed the saturating counters.

``mto_crc64``: CRC-32 (IEEE 802.3, reflected, polynomial 0x04C11DB7) over
one 64-bit word per cycle with a partial last word. The parser uses it for the
FCS check, and the one-step editor uses it to recompute the FCS.

Parser (``mto_ptp_parser``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One instance per port in each direction. It runs in its own clock (``rx_clk``
or ``clk``), takes one MII word every cycle and never stalls.

===================  ===  =====  ==========================================
Signal               Dir  Width  Meaning
===================  ===  =====  ==========================================
``s_data``           in   64     MII data
``s_ctrl``           in   8      MII control
``m_sof``            out  1      Pulse one cycle after the SOF word was at
                                 ``s_data``
``m_sof_lane``       out  3      SOF lane (0 or 4) with ``m_sof``
``m_eof``            out  1      Pulse: frame ended and ``m_*`` below are
                                 valid, at most 4 cycles after the word
                                 holding the terminate or error character
``m_status``         out  3      ``MTO_PST_*`` code
``m_ptp``            out  1      PTPv2 message with its whole header and
                                 body present
``m_event``          out  1      messageType below 4
``m_msg``            out  350    Parse result bundle (``MTO_PR_*``)
``m_fcs_ok``         out  1      FCS correct
``m_hdr_off``        out  11     Byte offset of the PTP header from the
                                 first destination address octet
===================  ===  =====  ==========================================

A frame is PTP when its EtherType, after zero to two VLAN tags (0x8100 or
0x88A8), is 0x88F7, or it is IPv4 (IHL 5 to 15, protocol 17, fragment offset
zero and MF clear) or IPv6 (next header 17) with UDP destination port 319 or
320, and versionPTP is 2. A PTP message shorter than its type needs (34-byte
header plus 10-byte timestamp for Sync, Delay_Req, Follow_Up; plus the
requestingPortIdentity for Delay_Resp) is malformed. The status codes are:

====  ============  ======================================================
Code  Name          Condition (first that applies)
====  ============  ======================================================
2     BAD_FCS       the FCS check failed
3     ABORT         an error character, or a control character other than
                    terminate inside the frame
4     RUNT          fewer than 64 octets from destination address to FCS
5     MALFORMED     PTP, but too short for its messageType
1     NOT_PTP       not a PTP frame
0     OK            a PTP message
====  ============  ======================================================

Only frames with status OK produce records or reach the exchange.

RX path (``mto_rxts``, one per port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RX domain passes ``s_rx_*`` to ``m_rx_*`` with a fixed latency of 2
``rx_clk`` cycles. In parallel the parser runs on the input word. At each SOF
the RX domain samples both Gray core-cycle counters (see Coarse-fine merge) and
writes an SFD item ``{frame, cnt_rise, cnt_fall, lane}`` into the SFD FIFO. At
each end of frame it writes a result ``{frame, status, event, msg}`` into the
result FIFO. ``frame`` is a 4-bit counter incremented at each SOF.

The core side pops SFD items, passes them to ``mto_ddmtd`` for the merge, and
keeps the merged timestamps in a four-entry queue. Each result is paired with
the queued timestamp of the same frame number. An item without its result or a
result without its item (because of a reset, a stopped clock or a lost start)
is dropped and counted as orphan. For a paired OK result the timestamp becomes
``ts = merged + lane offset - RX_LAT`` and the record goes to ``mto_exch``
(event and general messages) and, for event messages, to the RX record FIFO.
``cfg_gen`` is the active generation when ``RX_LAT`` was applied.

=====================  ===  =========  ====================================
Signal (core side)     Dir  Width      Meaning
=====================  ===  =========  ====================================
``m_sfd_valid``        out  1          SFD item to the merge
``m_sfd_cnt_rise``     out  6          Rising-edge counter at the SOF edge
``m_sfd_cnt_fall``     out  6          Falling-edge counter at the SOF edge
``m_sfd_tag``          out  4          Frame number, returned unchanged
``s_mts_valid``        in   1          Merged timestamp
``s_mts_ts``           in   94         TOD at the SOF edge
``s_mts_gen``          in   8          Generation of that TOD
``s_mts_coarse``       in   1          No valid phase was available
``s_mts_tag``          in   4          Frame number
``m_rec_valid``        out  1          Record to the exchange
``m_rec``              out  462        ``MTO_RXR_*``
``cfg_rx_lat``         in   32         Active ``RX_LAT``
``cfg_gen``            in   8          Active generation
``fifo_pop``           in   1          Pop the host record FIFO
``fifo_data``          out  123        Head entry (``MTO_HREC_*``)
``fifo_level``         out  7          Entries
``cnt_inc``            out  8          Counter increment pulses (table)
=====================  ===  =========  ====================================

``m_sfd_cnt_rise`` and ``m_sfd_cnt_fall`` are the values the two counters had
at the ``rx_clk`` edge that received the SOF word. The RX domain samples the
counters through two flops and removes that constant depth, and the parser
latency, exactly in binary after Gray decoding.

TX path (``mto_txts``, one per port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TX path delays every word by ``MTO_TX_LAT`` = 13 cycles from ``s_tx_*`` to
``m_tx_*``, edited or not. The parser runs on the input word. At ``m_sof`` the
path reads ``tod_la``, which is the TOD of the cycle whose edge will launch the
SOF word, adds the lane offset and ``TX_LAT``, and holds the timestamp until
the frame's end. Every OK event message yields one record to ``mto_exch`` and
one entry in the TX record FIFO. ``cfg_gen`` is the active generation when
``TX_LAT`` was applied. The one-step editor is described with the transmit
path in the next release of this document.

Coarse-fine merge (``mto_ddmtd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mto_ddmtd`` keeps a 6-bit core cycle counter ``cnt`` (incremented at every
rising ``clk`` edge) and two Gray copies of it: ``gray_rise`` updated at the
rising edge, and ``gray_fall`` updated at the falling edge with the value of
``cnt``. Both go to every RX domain. An RX edge in core cycle m at fraction
phi of the cycle (phi is the RX edge's lag behind the rising ``clk`` edge, in
cycles) sees ``cnt_rise = m`` when phi is inside the rising window, and sees
``cnt_fall = m - 1`` for phi < 0.5 or ``m`` for phi > 0.5 when phi is inside
the falling window.

The merge uses the tracked phase phi of the port, rolled back to cycle m:

* for 0.25 <= phi < 0.75 it takes m = ``cnt_rise``;
* for phi < 0.25 it takes m = ``cnt_fall`` + 1;
* for phi >= 0.75 it takes m = ``cnt_fall``.

The merge runs at cycle m + ``MTO_HIST_D`` (16), reads ``hist_tod`` (TOD and
generation of cycle now - 16, so of cycle m), and outputs
``TOD(m) + phi x T`` rounded down to 2^-16 ns, with the generation of TOD(m).
phi x T is formed from the 32-bit phase by a constant multiply with an error
below 2^-16 ns. The tracked phase at cycle m is the phase now minus 16 times
the tracker rate. A port without a valid phase gives ``coarse = 1`` and phi =
0.5.

==================  ===  =========  =======================================
Signal              Dir  Width      Meaning
==================  ===  =========  =======================================
``hclk``, ``hrst``  in   1          Helper clock and reset
``rx_clk``          in   P          Sampled as data only
``gray_rise``       out  6          To every RX domain
``gray_fall``       out  6          To every RX domain
``s_sfd_*``         in   P x ...    From each ``mto_rxts``
``m_mts_*``         out  P x ...    To each ``mto_rxts``, fixed latency
``hist_tod``        in   94         TOD of cycle now - 16
``hist_gen``        in   8          Its generation
``cfg_dgl_win``     in   16         Deglitch window
``ph``              out  P x 32     Tracked phase of each port, now
``ph_ok``           out  P          Phase valid
``ph_sample``       out  P          Pulse when a phase sample arrived
``fdet``            out  P x 32     d in 2^-40, signed, saturating
``fdet_valid``      out  P          Pulse at each new ``fdet``
``in_range``        out  P          d inside the unambiguous range
``stopped``         out  P          RX clock stopped
==================  ===  =========  =======================================

DDMTD and phase
~~~~~~~~~~~~~~~

``hclk`` samples every ``rx_clk`` and ``clk`` through a sampler flop and a
second flop. Each beat waveform has a period of 2^N - 1 helper cycles and
glitches near its edges. The deglitcher accepts a rising beat edge when the
waveform has been low for ``DGL_WIN`` helper cycles, then marks the first and
last rising transition before it has been high for ``DGL_WIN`` cycles, and
tags the edge with the mean of the two tags of a free-running helper counter,
with one extra fraction bit. The phase of a port is its tag minus the latest
core-clock tag, modulo 2^N - 1, in units of T / (2^N - 1). It is rescaled to a
32-bit cycle fraction by ``p x 2^(32-N) + p x 2^(32-2N)``, which is exact to
within 2^-(3N-32) of a cycle. Each sample crosses to ``clk`` through
``mto_sync_word``.

Let d be the RX frequency minus the core frequency, as a fraction. The phase
phi then changes by -d cycles per core cycle. Successive samples are one RX
beat apart, (1 - 2^-N) / (2^-N + d) helper cycles. The frequency detector
measures that beat period in helper cycles and derives d from it with a
sequential divider, and it counts RX cycles over 2^N core cycles to settle the
sign of 2^-N + d. It resolves d to better than 2^-N / 16 within two beats. A
port is ``in_range`` when 2^-N + d exceeds 2^-N / 4 and d is below 2^-N.

Each port's tracker is an alpha-beta filter in the core domain with a 48-bit
phase (unit 2^-48 cycle) and a signed 40-bit rate (unit 2^-48 cycle per core
cycle). Its rate is seeded from ``fdet`` (rate = -d). Each sample is
attributed to its core cycle, the prediction is compared with it after wrapping
the residual to half a cycle, and phase and rate are corrected by alpha = 2^-2
and beta = 2^-(N+4) of the residual. Because the prediction uses the measured
rate, the whole cycles that pass between samples are counted from d, so any
port with d in range keeps a valid phase. ``ph_ok`` needs ``in_range``, two
samples in a row whose residual is below 1/8 cycle, and no gap of more than two
expected beat periods without a sample. A stopped RX clock (no RX cycle counted
in 64 core cycles) clears ``ph_ok`` and sets ``stopped``.

TOD (``mto_tod``)
~~~~~~~~~~~~~~~~~

The TOD register runs ``MTO_TX_LA`` = 12 cycles ahead of the current cycle,
and a delay line provides the current TOD and the history. Every control input
acts on the leading register, so the TX lookahead, the current TOD and the
history are exact copies of one sequence.

Each cycle the leading TOD adds 2 ns and 0.56 ns (``MTO_T_FRAC48``, in 2^-48
ns), the rate trim (signed 40 bits in 2^-48 ns per cycle), and the slew share.
The slew share is ``clamp(slew_rem, floor(SLEW_MAX x 2^32 / 2^N))`` in 2^-48
ns, and it is subtracted from ``slew_rem``, so no epoch moves the TOD by more
than ``SLEW_MAX``. Nanoseconds wrap at 10^9 with a carry into the seconds. The
78-bit sub-second add is split over two pipeline stages with the carry
precomputed.

At an epoch boundary the servo may issue three commands, applied to the
leading TOD in the cycle after their valid:

* ``slew_valid`` with ``slew_add`` (signed 64 bits in 2^-48 ns) adds to
  ``slew_rem``;
* ``align_valid`` with ``align_move`` (signed 32-bit cycles in 2^-32) moves
  the TOD by ``-align_move x T`` at once (2.56 ns = 64/25 ns, formed by a
  constant multiply);
* ``trim_valid`` with ``trim`` replaces the rate trim.

``step_valid`` from ``mto_regs`` with ``{step_sec (signed 48), step_ns (30),
step_frac (16)}`` adds the step at once, clears ``slew_rem``, and is applied
in the same cycle as the generation change that goes with it. The generation
``cfg_gen`` travels with the leading TOD, so every history and lookahead value
carries the generation it was made under.

The residue is the position of the current TOD against the grid of 2.56 ns
within the second: ``res = frac(sub_second_ns x 25/64)``, wrapped to -0.5 to
0.5 and given in 2^-32 cycles. It needs only shifts and adds.

=================  ===  =====  ==========================================
Signal             Dir  Width  Meaning
=================  ===  =====  ==========================================
``tod_sec``        out  48     Current TOD seconds (also the ``m_tod_*``
``tod_ns``         out  30     bus)
``tod_frac``       out  32
``tod_la``         out  94     TOD of cycle now + 12
``tod_la_gen``     out  8
``hist_tod``       out  94     TOD of cycle now - 16
``hist_gen``       out  8
``tod_res``        out  32     Residue of the current TOD, signed
``slew_rem``       out  64     Remaining slew
``cfg_slew_max``   in   32     Active ``SLEW_MAX``
``cfg_gen``        in   8      Active generation
=================  ===  =====  ==========================================


PPS and periodic output
~~~~~~~~~~~~~~~~~~~~~~~

Each output fires on the first cycle c for which TOD(c) + T/2 reaches its
due time, so it leaves on the core edge nearest to the due time. The output is
high from cycle c for ``PPS_WIDTH`` or ``PER_WIDTH`` cycles. The PPS due time
is the next whole second. The periodic due times are ``PER_START`` + k x
``PER_PERIOD`` while ``PER_CTRL.enable`` is set. When a due time is already
behind TOD + T/2 without having fired (after a step, or when the output is
enabled late), the due time advances by one period per cycle until it is
ahead, without firing, and PPS re-arms on the next whole second.

Exchange (``mto_exch``)
~~~~~~~~~~~~~~~~~~~~~~~

The exchange runs one channel on the reference port ``REF_PORT`` (a candidate
channel is added with switchover). It takes that port's RX records (events
and general messages) and TX records. It keeps a record only when
``domainNumber`` equals ``DOMAIN``, ``gen`` equals ``cfg_gen`` in the record,
and ``gen`` equals the active generation. RX Sync, Follow_Up and Delay_Resp
must come from ``MASTER_ID``/``MASTER_PORT``. Delay_Resp must carry the own
clockIdentity and portNumber ``REF_PORT + 1`` as requestingPortIdentity. The
rest is counted as filtered.

Pairing:

* Sync with twoStepFlag clear: t1 = its originTimestamp, c_s = its
  correctionField, t2 = its timestamp. The Sync pair is complete.
* Sync with twoStepFlag set: t2 and c_s are held with its sequenceId. A
  Follow_Up with the same sequenceId supplies t1 = preciseOriginTimestamp and
  adds its correctionField to c_s. A Follow_Up with any other sequenceId, or
  with none held, is stale.
* A Sync whose sequenceId is not the last Sync's plus one (after the first)
  counts a gap and discards any held Sync.
* A TX Delay_Req gives t3 with its sequenceId. A Delay_Resp with that
  sequenceId gives t4 = receiveTimestamp and c_r = its correctionField. Any
  other Delay_Resp is stale.

With ``ms = t2 - t1 - c_s`` and ``sm = t4 - t3 - c_r`` (differences of
timestamps in 2^-16 ns, 64-bit signed):

* a complete delay pair gives the sample ``mpd = (ms + sm) >>> 1`` using the
  latest complete Sync pair of the same generation;
* a complete Sync pair gives ``ofs = ms - mpd_f - ASYM`` once ``mpd_f`` is
  seeded.

The delay filter is ``mpd_f += rsh(mpd - mpd_f, DLY_FILT)``. A delay sample is
an outlier when ``DLY_GATE`` is not zero and ``|mpd - mpd_f| > DLY_GATE``. An
offset is an outlier when ``OFS_GATE`` is not zero and ``|ofs - ofs_pred| >
OFS_GATE``, where ``ofs_pred`` is the last accepted offset. Outliers are
counted and dropped. The first sample after reset, a step, a generation
change or a reference change seeds the filter (``mpd_f = mpd``) or the
prediction, and ``RESEED_CNT`` consecutive outliers make the next sample a new
seed. Accepted offsets go to the servo as ``ofs_valid`` and ``ofs``.

A timestamp difference is formed from seconds and nanoseconds with the
seconds difference limited to -2 to 2, so it is exact. A larger difference
sets ``ofs_big`` with the seconds and nanoseconds for the status registers and
sends nothing to the servo. The unit accepts one record per cycle from each
stream and its arithmetic is pipelined.

Servo (``mto_servo``)
~~~~~~~~~~~~~~~~~~~~~

The epoch timer pulses ``epoch`` every 2^N cycles, first 2^N cycles after
reset. In the epoch cycle ``mto_regs`` applies a pending commit, so the new
active bank and generation are seen from the next cycle. The servo then, in
order, judges the reference and updates the loops, using ``ph`` of the
reference port as it was in the epoch cycle, ``tod_res`` of that cycle, and
the newest accepted offset since the previous epoch.

States: FREE (``servo_en`` clear, FFW 0, trim 0), FLL, PLL. Holdover follows
with reconfiguration. FREE goes to FLL when ``servo_en`` is set. FLL goes to
PLL at the first epoch whose newest ``fdet`` satisfies ``|fdet| < 2^(40-N-3)``
and whose reference has ``ph_ok``. At handover the setpoint takes the current
phase and the frequency integrator takes the current FFW, so the FFW does not
move.

FLL, each epoch that has a new ``fdet`` (d in 2^-40)::

   ffw_raw = ffw + gain(FLL_GAIN, fdet)

PLL, each epoch (e and phases in 2^-32 cycles, FFW and I_f in 2^-48)::

   e       = wrap32(sp - ph)
   p_f     = gain(FREQ_KP, e)
   i_try   = I_f + gain(FREQ_KI, e)
   ffw_raw = p_f + i_try

The FFW is then limited in range and rate::

   ffw_lim = clamp(ffw_raw, FFW_MAX x 2^8)
   ffw_new = ffw + clamp(ffw_lim - ffw, FFW_DMAX)

``I_f`` takes ``i_try`` unless ``ffw_new`` differs from ``ffw_raw`` and the
integral term has the sign of ``ffw_raw - ffw_new`` (conditional
integration).

Alignment, each PLL epoch with ``align_en``, with ``r = tod_res``::

   a  = clamp(gain(ALIGN_GAIN, r), ALIGN_MAX)
   sp = sp + a
   TOD moves by -a x T (align_valid)

Time loop, each epoch with ``time_en`` and a new offset ``o`` (2^-16 ns)::

   slew_add = -gain(TIME_KP, o) x 2^32        (2^-48 ns)
   t_try    = I_t - gain(TIME_KI, o)          (2^-48 ns per cycle)
   trim     = clamp(t_try, TRIM_MAX x 2^8)

``I_t`` takes ``t_try`` unless it was clamped in the direction of the update.

Lock: ``locked`` is set after ``LOCK_CNT`` consecutive PLL epochs with |e| <
``LOCK_PH_THR`` and (without ``time_en`` or) |o| < ``LOCK_OFS_THR`` for the
last offset, and cleared at the first epoch with |e| > ``UNLOCK_PH_THR`` or
|o| > ``UNLOCK_OFS_THR``. ``aligned`` is set after ``LOCK_CNT`` consecutive
locked epochs with |r| < ``ALIGN_THR`` and cleared when unlocked or |r| >
``UNALIGN_THR``.

FFW output: ``m_ffw_data`` takes ``ffw_new`` and ``m_ffw_valid`` rises when
the value changes and no transfer is waiting. While a transfer waits the data
holds. After the handshake, if a newer value exists it is offered at once.
Because every epoch's FFW obeys ``FFW_DMAX`` against the one before, a value
offered after k epochs of waiting differs from the accepted one by at most k
x ``FFW_DMAX``.

Registers and commit
~~~~~~~~~~~~~~~~~~~~

See ``interface.rst``. The active bank leaves ``mto_regs`` as named ``cfg_*``
signals with the widths of their fields. ``mto_regs`` also drives
``cfg_gen`` (the low 8 bits of ``GEN``), ``step_valid`` and the step amount.
