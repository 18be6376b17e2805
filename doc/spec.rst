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

The ports and registers are described in ``interface.rst``.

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
during cycle c. Cycle 0 is the first cycle in which ``rst`` is low. The
helper clock ``hclk`` runs at ``clk`` x (1 - 2^-N), with N = DDMTD_LOG2N, and
is derived from the same oscillator as ``clk``.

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

===========  ==========================  ====================================
Clock        Reset (synchronous, high)   Logic
===========  ==========================  ====================================
clk          ``rst``                     TOD, servo, exchange, registers, TX
                                         paths, core side of every RX path
rx_clk[p]    ``rx_rst[p]``               RX pass-through, parser, SFD capture,
                                         FCS check of port p
hclk         ``hrst``                    DDMTD samplers, deglitchers, tags
===========  ==========================  ====================================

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

A frame whose SOF word arrives while the RX side of its crossing FIFOs is
still in flush is not taken. It passes to the MAC unchanged but gives no
record. It is counted only when its status is BAD_FCS, ABORT, RUNT or
MALFORMED and its end arrives no earlier than four cycles before the flush
ends, because the status of such a frame reaches the crossing after the
flush. Counted in ``rx_clk`` cycles from the first cycle in
which the reset is low, the flush lasts as follows for a reset held for L
cycles (L >= 3):

==============  ==========================================
Reset           SOF words not taken, ``rx_clk`` cycles
==============  ==========================================
``rx_rst[p]``   the first max(10, 16 - L)
``rst``         the first max(14, 20 - L) or max(15, 21 - L),
                by the phase of ``rx_clk`` against ``clk``
==============  ==========================================

For ``rst`` the count starts at the first ``rx_clk`` cycle that begins after
``rst`` has gone low.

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

``mto_sync_word #(WIDTH = 32)``: four-phase handshake for slow words.
``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``, ``s_data[WIDTH-1:0]``,
``m_clk``, ``m_rst``, ``m_valid``, ``m_data[WIDTH-1:0]``. A word is taken
when ``s_valid`` and ``s_ready`` are both high. ``m_valid`` is a one-cycle
pulse with ``m_data``, which holds until the next pulse. ``s_ready`` stays
low until the previous word has been acknowledged and the acknowledge has
returned to zero, so a word takes about twelve cycles of the slower clock.

A return-to-zero request is used instead of a toggle because it stays
consistent when only one side is reset. A word in flight across a reset of
either side is lost, never delivered twice. ``s_ready`` stays low for seven
``s_clk`` cycles after ``s_rst``, and ``m_rst`` must be held for at least
three ``m_clk`` cycles.

``mto_async_fifo #(WIDTH = 32, DEPTH_LOG2 = 3)``: Gray-pointer FIFO with a
reset handshake. ``s_clk``, ``s_rst``, ``s_valid``, ``s_ready``,
``s_data[WIDTH-1:0]``, ``m_clk``, ``m_rst``, ``m_valid``, ``m_ready``,
``m_data[WIDTH-1:0]``, ``s_flush``, ``m_flush``. The read side is
first-word-fall-through. A reset on either side empties the FIFO on both
sides. ``s_flush`` (write clock) and ``m_flush`` (read clock) are high from
the reset until both sides have seen it. While a side's flush is high that
side accepts nothing (``s_ready`` low, ``m_valid`` low). A flush pulse from
the other side's reset is visible as ``m_flush`` or ``s_flush``, so a unit
can drop its own state that depends on the FIFO contents.

The handshake works as follows. A reset raises the side's request level and
zeroes its pointer in the same cycle. The other side, on seeing the request,
enters its flush, zeroes its own pointer and raises an acknowledge four
cycles later. The requesting side drops its request when it sees the
acknowledge. Each side stays in flush while it has a request, sees the other
side's request or is still acknowledging, and for seven cycles after that.
Request and acknowledge levels cross through two flops and the Gray pointers
through three, so a side always sees the other's request before the pointer
jump that came with it. Words written on the write side between a read-side
reset and the moment the write side sees it are lost with the rest.

``m_valid`` rises three or four read clock edges after the write clock edge
that wrote the word. ``DEPTH_LOG2`` must be at least 2, and the two clocks
must be within a factor of 1.5 of each other (every crossing in this design
is between clocks of about 390 MHz). Both resets must be held for at least
three cycles.

``mto_sync_fifo #(WIDTH = 32, DEPTH = 16)``: ``clk``, ``rst``, ``s_valid``,
``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``,
``level[$clog2(DEPTH):0]``. First-word-fall-through, push and pop in one
cycle allowed when not empty. Storage is ``mto_ram_1r1w``.

The head entry is held in a register and the next one in a stage, and
entries only wait in the RAM while both are full. The stage takes the RAM read
data in the cycle after the read, or keeps a copy of it in ``stage_reg`` when
the head does not take it then. ``stage_reg`` also takes an entry that
bypasses the RAM. A push into an empty FIFO is therefore at ``m_valid`` in
the next cycle, and pops can follow each other in every cycle.
``s_ready`` is low when ``level`` equals ``DEPTH``, even if a pop happens in
the same cycle. ``DEPTH`` must be at least 2.

``mto_ram_1r1w #(WIDTH = 32, DEPTH = 16)``: ``clk``, ``wr_en``,
``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``. Read data is
registered and is valid only in the cycle after ``rd_en``, so a user must copy
it when it is needed later. Arrays up to 4,096 bits are flops. Larger ones
are built from ASAP7 ``fakeregfile_64x64`` macros, as many side by side as ``WIDTH`` needs and
stacked for ``DEPTH``. The macro's write mask is tied to all ones. Its
Liberty view does not promise that the read data holds while ``ren_in`` is
low, nor what a read of the address being written in the same cycle returns.
The simulation model in ``dv/models`` therefore makes the read data unknown
after every clock edge without a read and after such a read (a new random
word each time under Verilator). A user must not read an address in the
cycle in which it is written. ``mto_sync_fifo`` never does, because the RAM
is empty whenever the two pointers are equal.

``mto_rec_fifo #(WIDTH = 123, DEPTH = 16)``: the record FIFO with its
conservation counters. ``clk``, ``rst``, ``s_valid``, ``s_data``, ``pop``,
``m_data``, ``level[6:0]``, ``seen_inc``, ``drop_inc``, ``read_inc``. A
push into a full FIFO is dropped (even with a pop in the same cycle).
``pop`` on an empty FIFO does nothing. ``m_data`` is the head entry (zero
when empty). The three pulses feed the saturating counters. They are high in
the cycle of the push or pop they count, and ``level`` changes at the
following edge, so the counters and ``level`` always agree. ``DEPTH`` is at
most 64.

``mto_crc64``: CRC-32 (IEEE 802.3, reflected, polynomial 0x04C11DB7) over
one 64-bit word per cycle with a partial last word. The parser uses it for the
FCS check, and the one-step editor uses it to recompute the FCS.

==============  ===  =====  ================================================
Signal          Dir  Width  Meaning
==============  ===  =====  ================================================
``clk``         in   1
``rst``         in   1
``s_valid``     in   1      Word of a frame
``s_first``     in   1      First word of the frame
``s_lane4``     in   1      With ``s_first``: the frame starts on lane 4,
                            lanes 0 to 3 are ignored
``s_last``      in   1      Last word of the frame
``s_bytes``     in   4      With ``s_last``: lanes 0 to ``s_bytes`` - 1
                            belong to the frame (0 to 8)
``s_data``      in   64     Octets in lane order
``m_valid``     out  1      Pulse two cycles after ``s_last``
``m_crc``       out  32     CRC-32 of the frame, first FCS octet in bits
                            7:0, held until the next ``m_valid``
==============  ===  =====  ================================================

A frame of one word has ``s_first`` and ``s_last`` together. A new frame can
start in the cycle after ``s_last``. To compute an FCS you feed the frame
without it and append ``m_crc``. To check one you feed the frame with its FCS
and compare ``m_crc`` with the residue 0x2144DF1C. Whole words go through a
64-bit XOR network in one cycle. The last word is split: its first four
octets are processed with the whole words, and the remaining zero to three
octets in the following cycle. A frame starting on lane 4 is handled as four
zero octets ahead of the data, from the start value 0x9226F562, which those
octets turn into all ones.

Parser (``mto_ptp_parser``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One instance per port in each direction. It runs in its own clock (``rx_clk``
or ``clk``), takes one MII word every cycle and never stalls.

===================  ===  =====  ==========================================
Signal               Dir  Width  Meaning
===================  ===  =====  ==========================================
``clk``              in   1      ``rx_clk`` or ``clk``
``rst``              in   1      Reset of that clock
``s_data``           in   64     MII data
``s_ctrl``           in   8      MII control
``m_sof``            out  1      Pulse one cycle after the SOF word was at
                                 ``s_data``
``m_sof_lane``       out  3      SOF lane (0 or 4) with ``m_sof``
``m_eof``            out  1      Pulse: frame ended and ``m_*`` below are
                                 valid, 4 cycles after the word holding the
                                 character that ended the frame
``m_status``         out  3      ``MTO_PST_*`` code
``m_ptp``            out  1      PTPv2 message with its whole header and
                                 body present
``m_event``          out  1      ``m_ptp`` and messageType below 4
``m_msg``            out  350    Parse result bundle (``MTO_PR_*``)
``m_fcs_ok``         out  1      Frame ended by a terminate and FCS correct
``m_hdr_off``        out  11     Byte offset of the PTP header from the
                                 first destination address octet
``m_one_step``       out  1      Pulse: one-step Sync candidate, 4 cycles
                                 after the word holding header octet 15
``m_one_step_off``   out  11     Header offset with ``m_one_step``
===================  ===  =====  ==========================================

A frame is PTP when its EtherType, after zero to two VLAN tags (0x8100 or
0x88A8), is 0x88F7, or it is IPv4 (IHL 5 to 15, protocol 17, fragment offset
zero and MF clear) or IPv6 (next header 17) with UDP destination port 319 or
320, and versionPTP is 2. A PTP message shorter than its type needs (34-byte
header plus 10-byte timestamp for Sync, Delay_Req and Follow_Up, and the
requestingPortIdentity on top for Delay_Resp) is malformed. The status codes
are:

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

Frames
^^^^^^

A start character on lane 0 or 4 opens a frame. The preamble and SFD octets
are not checked, but a control character among them cancels the start, and
such a start produces neither ``m_sof`` nor ``m_eof``. Every ``m_sof`` is
followed by exactly one ``m_eof``, and the ``m_eof`` of one frame can come
after the ``m_sof`` of the next.

A frame ends at the first control character after its SOF lane. A terminate
ends it normally. Any other control character (error, idle, or the start of
the next frame) ends it with status ABORT, and the octets after it up to the
next start are ignored. The FCS check applies only to frames ended by a
terminate, so an aborted frame reports ABORT, never BAD_FCS, and its
``m_fcs_ok`` is low. A terminate on lanes 0 to 3 followed by a start on
lane 4 of the same word is accepted, although the minimum gap does not allow
it.

``m_eof`` comes exactly 4 cycles after the word holding the character that
ended the frame. ``m_status``, ``m_ptp``, ``m_event``, ``m_fcs_ok`` and
``m_hdr_off`` hold until the next ``m_eof``. ``m_msg`` is valid in the
``m_eof`` cycle only, because the next frame's fields can overwrite it from
the following cycle.

Classification and length
^^^^^^^^^^^^^^^^^^^^^^^^^

The header offset ``m_hdr_off`` is 14 plus 4 per VLAN tag for an EtherType
of 0x88F7. IPv4 adds 4 x IHL + 8 and IPv6 adds 48. The IPv4 header checksum,
the UDP length and checksum, transportSpecific and minorVersionPTP are not
checked, and a third VLAN tag makes the frame NOT_PTP.

The payload is the frame without its 4-octet FCS, padding included. Every
octet that decides the class, up to versionPTP at header offset 1, must lie
in the payload, otherwise the frame is NOT_PTP. A PTP frame is MALFORMED when
the payload ends before the header offset plus the length its messageType
needs, or when messageLength is below that length:

===============================================  ======
messageType                                      Octets
===============================================  ======
Sync, Delay_Req, Pdelay_Req, Follow_Up           44
Delay_Resp, Pdelay_Resp, Pdelay_Resp_Follow_Up   54
Announce, Signaling, Management and the others   34
===============================================  ======

Because padding counts, a message cut short inside an Ethernet frame padded
to 64 octets is caught only by its messageLength.

``m_ptp`` is high for a PTP frame that is neither MALFORMED nor a runt,
whatever its FCS. ``m_msg`` holds the octets at fixed offsets from the header
for every messageType: body_ts is octets 34 to 43 and req_port_id octets 44
to 53, so they carry originTimestamp, preciseOriginTimestamp or
receiveTimestamp and requestingPortIdentity for the types that have them.
The encapsulation field is ``MTO_ENC_ETH``, ``MTO_ENC_IPV4`` or
``MTO_ENC_IPV6``.

One-step candidates
^^^^^^^^^^^^^^^^^^^

``m_one_step`` flags a frame for the TX one-step editor as soon as its
correctionField has been captured, long before ``m_eof``. It pulses for a
PTPv2 Sync with twoStepFlag clear and a messageLength of at least 44, carried
over Ethernet or over IPv4 UDP to port 319 or 320, 4 cycles after the word
that holds header octet 15, and only when the frame continues past that word.
IPv6 frames and IPv4 fragments never give it. ``m_one_step_off`` is the header
offset, and the correctionField in ``m_msg`` is valid in the same cycle. The
pulse does not depend on the FCS or on how the frame ends, which the TX path
handles itself.

Pipeline
^^^^^^^^

========  ==============================================================
Stage     Work
========  ==============================================================
Input     Start and preamble check, ``m_sof`` register
1         Frame end, byte offsets, FCS, octets 12 to 31, VLAN tags
Decode    EtherType, IPv4 and IPv6 checks, header offset
2         Header fields, captured per lane by comparing the word's offset
          from the header with each field octet
3         Length checks, status, outputs
========  ==============================================================

Fields are taken from the words as they stream past, so any field can
straddle two words and nothing is buffered. The VLAN tag count is decided
from the lanes of the word that holds the tags, because an Ethernet header
can start in that same word. The IP header offset is ready two cycles after
octet 31, which is before the first word that can hold the UDP port. The
summary of a frame is copied into stage 3 before a following frame reloads
stage 1, so frames can follow each other with no gap.

RX path (``mto_rxts``, one per port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RX domain passes ``s_rx_*`` to ``m_rx_*`` with a fixed latency of 2
``rx_clk`` cycles and drives Idle while ``rx_rst`` is high. In parallel the
parser runs on the input word. At the SOF of a taken frame the RX domain
writes an SFD item into the SFD FIFO, and at its end it writes a result into
the result FIFO. A frame that is not taken sends only its status, through the
status FIFO. All three FIFOs are ``mto_async_fifo`` instances.

=======  =======  =====  ====================================================
FIFO     Entries  Width  Entry
=======  =======  =====  ====================================================
SFD      4        17     ``{frame[3:0], cnt_rise[5:0], cnt_fall[5:0], lane4}``
Result   4        341    ``{frame[3:0], status[2:0], event, fields[332:0]}``
Status   16       4      ``{orphan, status[2:0]}``
=======  =======  =====  ====================================================

The result carries only the message fields that the exchange and the host
records read: ``{req_id, body_ts, seq_id, src_id, corr, two_step, domain,
msg_type}``. The encapsulation and the other 15 flag bits are not carried,
and they are zero in ``m_rec``.

``frame`` is a 4-bit counter incremented at each taken SOF and cleared by
``rx_rst``. An SOF is taken when neither the SFD FIFO nor the result FIFO is
in flush and the last taken SOF is at least 9 ``rx_clk`` cycles back. A frame
that starts in the flush after ``rx_rst`` is not taken, because its item
would be refused while its result, written later, would get through and be
counted as an orphan. The SOFs of frames of 64 octets or more are always 9
words apart or more, so the spacing rule only affects a frame that follows a
runt or a frame cut short. It keeps the SFD, result and merge queues within
the sizes they have for the minimum frame spacing.

A frame ends at its first control character, and its ``m_eof`` can come after
the ``m_sof`` of the next one, so up to three frames are open at a time (three
only when the middle one lasts a single word). The RX domain keeps, for every
open frame in order, whether it was taken and whether it kept the spacing. At
``m_eof`` the oldest open frame ends. If it was taken, its result takes the
number of the oldest open taken frame and is written one cycle after
``m_eof``, so that it never enters its FIFO ahead of its own item. If it was
not taken, its status is written to the status FIFO when it is BAD_FCS,
ABORT, RUNT or MALFORMED, and an OK frame that was not taken because of the
spacing is written with ``orphan`` set. A frame not taken during a flush and
with status OK or NOT_PTP sends nothing.

The status FIFO is read whenever no result is done and no queue entry is
dropped in that cycle, so no counter gets two pulses at once. It can refuse a
write only in a long run of frames of one word each, which it cannot drain
faster than they come, and such a status is not counted.

Each bit of ``gray_rise`` and ``gray_fall`` passes through its own
``mto_sync_bit``, which is legal because the counters are Gray coded. These
synchronizers are placed in ``mto_ddmtd``, one pair for each port, and
reach ``mto_rxts`` as ``rx_gray_rise`` and ``rx_gray_fall`` in the port's RX
clock, so that the copies and the flops that sample them are laid out
together. The first flop samples the counters at every ``rx_clk`` edge, and the sample
taken by edge e leaves the second flop in the cycle after edge e + 1. The
parser raises ``m_sof`` in the cycle after edge e that received the SOF word,
so the item is written one cycle after ``m_sof``, when the synchronizer output
holds exactly the counters at edge e. The values are converted from Gray to
binary before the write. The correction constant is therefore 0 and no
arithmetic is applied to the sample, which keeps it exact when the RX and core
clocks slip against each other.

The item is written at RX edge e + 2, crosses three pointer flops and is
registered once more. With m the core cycle that contains edge e,
``m_sfd_valid`` is high in cycle m + 7 at the latest, or m + 8 when the first
pointer flop resolves late. This leaves eight cycles to ``MTO_HIST_D``.
Because taken SOFs are 9 cycles apart or more, the SFD and result FIFOs each
hold at most two entries, and the checker asserts that neither refuses a
write outside a flush.

The core side pops every SFD item at once, passes it to ``mto_ddmtd`` and
notes its lane by frame number. The latency term for both lanes
(``-RX_LAT`` and ``MTO_LANE4_OFS - RX_LAT``) is registered every cycle
together with ``cfg_gen``, which becomes the record's ``cfg_gen``. Each merged
timestamp then passes three stages (select the term, add it below the second,
wrap the nanoseconds with a carry or borrow into the seconds) into a
four-entry queue, so the queue holds final timestamps. ``s_mts_gen`` and
``s_mts_pstep`` travel with the timestamp and go into ``MTO_RXR_GEN`` and
``MTO_RXR_PSTEP`` of the record.

One result at a time is held and compared with the queue head by the 4-bit
difference ``d = frame(result) - frame(head)``:

==========================================  ===============================
Condition                                   Action
==========================================  ===============================
d = 0                                       Paired, result and head done
d = 1 to 7 (head older)                     Head dropped as orphan
d = 8 to 15 (head newer)                    Result dropped as orphan
Queue empty, an item still on its way       Result waits
Queue empty, nothing on its way             Result dropped as orphan
Merged timestamp arrives at a full queue    Oldest entry dropped as orphan
==========================================  ===============================

An item is on its way from the SFD FIFO output to the queue, including the
merge. The wait is bounded by the merge latency. At most one orphan is
counted per cycle, so a result that would be dropped in the cycle of a queue
overflow waits one cycle. A paired result with status OK gives a record to
``mto_exch`` in the next cycle, and an event record is pushed into the RX
record FIFO in the same cycle.

A flush of the SFD FIFO clears the queue and the three stages. Items already
inside the merge come back later with stale frame numbers. They are counted
while the flush is high and discarded in order when they return, which relies
on the fixed merge latency. A flush of the result FIFO discards the held
result. Nothing is counted for flushed items and results.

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
``s_mts_pstep``        in   48         Pending step that came with that TOD
``s_mts_coarse``       in   1          No valid phase was available
``s_mts_tag``          in   4          Frame number
``m_rec_valid``        out  1          Record to the exchange
``m_rec``              out  510        ``MTO_RXR_*``
``cfg_rx_lat``         in   32         Active ``RX_LAT``
``cfg_gen``            in   8          Active generation
``fifo_pop``           in   1          Pop the host record FIFO
``fifo_data``          out  123        Head entry (``MTO_HREC_*``)
``fifo_level``         out  7          Entries
``cnt_inc``            out  9          Counter increment pulses
=====================  ===  =========  ====================================

Bit k of ``cnt_inc`` is counter k of the per-port counter table. Bits 0 to 2
come from the record FIFO. Bits 3 to 6 pulse when a result with that status
is done or such a status is read from the status FIFO, bit 7 with each
general record and bit 8 with each orphan, including a status read with
``orphan`` set.

TX path (``mto_txts``, one per port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TX path delays every word by ``MTO_TX_LAT`` = 13 cycles from ``s_tx_*`` to
``m_tx_*`` through a delay line of 13 stages, which are cleared to Idle by
``rst``. The one-step editor (``mto_txts_edit``) works on the words inside the
delay line, so every word of every frame leaves exactly 13 cycles after it
entered, whether the frame is edited or not, and frames can follow each other
with no gap.

=========================  ===  =====  =======================================
Signal                     Dir  Width  Meaning
=========================  ===  =====  =======================================
``s_tx_data``              in   64     MII data from the MAC
``s_tx_ctrl``              in   8      MII control from the MAC
``m_tx_data``              out  64     MII data to the PCS, 13 cycles later
``m_tx_ctrl``              out  8      MII control to the PCS
``tod_la``                 in   94     TOD of the edge 12 cycles ahead
``tod_la_gen``             in   8      Generation of ``tod_la``
``tod_la_pstep``           in   48     Pending step with ``tod_la``
``cfg_tx_lat``             in   32     Active ``TX_LAT``
``cfg_gen``                in   8      Active generation
``cfg_one_step_en``        in   1      Active ``TX_CTRL.one_step_en`` bit
``cfg_one_step_norec``     in   1      Active ``TX_CTRL.one_step_norec`` bit
``m_rec_valid``            out  1      Record to the exchange
``m_rec``                  out  186    ``MTO_TXR_*``
``fifo_pop``               in   1      Pop the host record FIFO
``fifo_data``              out  123    Head entry (``MTO_HREC_*``)
``fifo_level``             out  7      Entries
``cnt_inc``                out  4      Counter increment pulses
=========================  ===  =====  =======================================

Timestamps and records
^^^^^^^^^^^^^^^^^^^^^^

The parser runs on the input word. A SOF word on ``s_tx_data`` in cycle c
gives ``m_sof`` in cycle c + 1 and leaves on ``m_tx_data`` in cycle c + 13,
launched by edge c + 13. In cycle c + 1 ``tod_la`` is TOD(c + 1 + 12), the
TOD of that launch edge, so ``MTO_TX_LA`` equals ``MTO_TX_LAT`` minus the
parser latency. In that cycle the path captures ``tod_la``, ``tod_la_gen``,
``tod_la_pstep``, ``cfg_gen``, ``cfg_one_step_en``, ``cfg_one_step_norec``
and the sum of ``TX_LAT`` and the lane offset. Two stages add the sum below
the second and wrap the nanoseconds with a carry into the seconds. The
timestamp waits in one of two frame slots, because a frame can start before
the previous one has ended.

A frame ends at its first control character, so up to three frames can be
open at a time, and three only when the middle one lasts a single word. The
path numbers the open frames in order and gives a frame a slot at its
``m_sof`` when one is free, counting a slot released by an ``m_eof`` in the
same cycle as free. A frame that finds both slots held gets none. It gives no
record, it is never edited, and its ``m_eof`` pulses TX_BAD whatever its
status. No slot is ever taken from an open frame, so every record carries the
timestamp of its own frame.

In the cycle after an ``m_eof`` of a frame that holds a slot, with status OK
and an event message, the path emits the record (``MTO_TXR_*``, with ``gen``
from ``tod_la_gen`` and ``pstep`` from ``tod_la_pstep``) to ``mto_exch`` and
pushes the host record (``MTO_HREC_*``, coarse 0) into the TX record FIFO.
``cnt_inc`` bits 0 to 2 are TX_SEEN, TX_DROP and TX_READ from the record
FIFO, and bit 3 (TX_BAD) pulses once for each ``m_eof`` with status BAD_FCS,
ABORT, RUNT or MALFORMED or of a frame without a slot.

When ``cfg_one_step_norec`` was set at the SOF of an edited frame, that frame
gives neither a record nor a host record, and it is counted in neither TX_SEEN
nor TX_DROP. The timestamp is already in the frame, and the host FIFO keeps
its room for the other event messages. TX_BAD still counts an edited frame
whose status is bad.

One-step editing
^^^^^^^^^^^^^^^^

A frame is edited when it holds a slot, ``cfg_one_step_en`` was set at its
SOF, the parser flags it with ``m_one_step`` (a PTPv2 Sync with twoStepFlag
clear and a messageLength of at least 44, over Ethernet or IPv4 UDP) and it
is long enough. IPv6 frames and IPv4 fragments are never edited. The edit
writes the frame's TX timestamp, which is the same value that goes into its
record, into these octets, offsets being from the PTP header:

=================  ======  ================================================
Field              Octets  New value
=================  ======  ================================================
UDP checksum       -2, -1  Zero, IPv4 only
correctionField    8-15    Old value plus the timestamp fraction (2^-16 ns),
                           a 64-bit add that wraps
originTimestamp    34-39   Timestamp seconds
originTimestamp    40-43   Timestamp nanoseconds
FCS                last 4  Old FCS XOR CRC(old frame) XOR CRC(new frame)
=================  ======  ================================================

The FCS rule keeps the syndrome of the frame, so a frame that arrives with a
good FCS leaves with a good FCS, and one that arrives with a bad FCS leaves
with the same error. Every other octet and every control character passes
unchanged. Any of these fields can straddle two words, and the FCS can start
on any lane.

Note that the seconds, nanoseconds and fraction come from one 94-bit value
formed at SOF. A second rollover of the TOD while the frame is on the wire
therefore has no effect on the octets, and a carry from ``TX_LAT`` into the
next second is already in the seconds field.

Edit decision
^^^^^^^^^^^^^

The editor decides at the front of the delay line and edits near its end. A
frame is committed when octets 0 to L - 1 are all data, where L is the
larger of 64 and the header offset plus 48. That is the shortest frame that
holds the whole Sync and its FCS and is no runt. The check is made on the
word that holds octet L - 1 as it enters stage 0, so a frame that ends early,
a runt or a frame with an error character before octet L is never edited and
passes unchanged.

A committed frame is edited in all its fields. If its first control
character turns out to be anything other than a terminate (an error character
after octet L, for example), the FCS is left as it is and the control
character passes unchanged, so the receiver still sees the error and drops
the frame. The parser reports such a frame as ABORT and it gives no record.

The lookahead works because PTP headers start 2 octets past a multiple of 4
(``m_hdr_off`` is 14, 18 or 22 over Ethernet, and 22 plus 4 times the sum of
the tag count and IHL over IPv4). The first edited octet is then at most 6
words before octet L - 1, and the commit, registered at stage 1, is in place
before that word reaches the edit at stage 8. ``m_one_step`` comes at least
one cycle before the word with octet L - 1 enters stage 0, so the commit
always finds its candidate.

Editor pipeline
^^^^^^^^^^^^^^^

=============  =============================================================
Stage          Work
=============  =============================================================
0              Frame extent, ``m_one_step`` taken with the header offset,
               correctionField and timestamp, commit check
1 to 7         Delay
8              Frame extent, CRC of the old frame, field edit into stage 9
9              CRC of the new frame
10             Delay
11             CRC difference XORed into the FCS octets into stage 12
12             Output register
=============  =============================================================

The correctionField sum is formed when ``m_one_step`` is taken, as a 16-bit add
of the fraction with a carry into a 48-bit increment. The editor holds one set
of edit values, and the next candidate can only replace them after the last
originTimestamp word of the previous frame has left stage 8. Each frame is
matched to the commit by the parity of its SOF count, which the front and the
edit stage keep separately. The word that holds the first FCS octet is the
last word fed to both CRCs, so the new CRC is ready when that word reaches
stage 11, and the octets of an FCS that straddles two words are completed in
the next cycle.

Coarse-fine merge (``mto_ddmtd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mto_ddmtd`` keeps a 6-bit core cycle counter ``cnt`` (incremented at every
rising ``clk`` edge) and two Gray copies of it: ``gray_rise`` updated at the
rising edge, and ``gray_fall`` updated at the falling edge with the value of
``cnt``. ``gray_fall`` is the only falling-edge register of the block, and the
SDC constrains the half-cycle path from ``cnt`` into it. Both copies are
synchronized into every RX domain inside ``mto_ddmtd``. An RX edge in core cycle m at fraction phi of the cycle (phi
is the RX edge's lag behind the rising ``clk`` edge, in cycles) sees
``cnt_rise = m`` when phi is inside the rising window, and sees ``cnt_fall =
m - 1`` for phi < 0.5 or ``m`` for phi > 0.5 when phi is inside the falling
window. Within a few picoseconds of a core edge a copy may show either value,
so an RX edge at phi close to 0 or 1 may be attributed to either cycle.

When an SFD item arrives, the merge picks the counter from the tracked phase
phi of the port:

* for 0.25 <= phi < 0.75 it takes m = ``cnt_rise``;
* for phi < 0.25 it takes m = ``cnt_fall`` + 1;
* for phi >= 0.75 it takes m = ``cnt_fall``.

The item waits in a two-entry queue of its port until cycle m + 17. In that
cycle the merge takes TOD(m) and its generation from ``hist_tod`` and
``hist_gen`` delayed by one register, and the phase of cycle m as the tracked
phase minus 16 times the tracker rate, formed one cycle earlier. It outputs
``TOD(m) + phi x T`` rounded down to 2^-16 ns, with the generation of TOD(m).
phi x T is ``floor(phi x 42949673 / 2^40)`` in 2^-16 ns for the 32-bit phase,
formed by two 16 x 26-bit constant multiplies with an error below 2^-16 ns.
``m_mts_valid`` is high in cycle m + 22 for every item.

``mto_rxts`` delivers each item before cycle m + 16. The merge runs one cycle
later than that because an RX edge close to a core edge may be attributed to
m - 1, and its item must still be in time. An item that arrives after its
merge cycle is dropped, so ``mto_rxts`` counts it as an orphan, and the
checker reports it.

For an item that took ``cnt_fall``, the phase of cycle m decides again between
m = ``cnt_fall`` (phi >= 0.5) and m = ``cnt_fall`` + 1. If the phase has
crossed the cycle boundary since the item arrived, phi is clamped to 0, which
changes the result by less than the distance the phase moved meanwhile. A
port without a valid phase when the item arrives gives ``coarse = 1``, phi =
0.5 and m = ``cnt_rise``. Because ``gray_rise`` changes T/32 to T/8 after the
``clk`` edge, such a record is between 5T/8 (1.6 ns) early and 15T/32
(1.2 ns) late against the RX edge. ``coarse`` is also set when ``ph_ok``
drops before the merge cycle. That record keeps the fine value formed with
the phase that the tracker had, which can be off by up to half a cycle, and
the counter copy chosen from that phase. It is within one cycle (2.56 ns) of
the RX edge.

==================  ===  =========  =======================================
Signal              Dir  Width      Meaning
==================  ===  =========  =======================================
``hclk``, ``hrst``  in   1          Helper clock and reset
``rx_clk``          in   P          Sampled by ``hclk``, and clocks the RX
                                    cycle counter of its port
``gray_rise``       out  6          To every RX domain
``gray_fall``       out  6          To every RX domain
``s_sfd_*``         in   P x ...    From each ``mto_rxts``
``m_mts_*``         out  P x ...    To each ``mto_rxts``, in cycle m + 22
``hist_tod``        in   94         TOD of cycle now - 16
``hist_gen``        in   8          Its generation
``cfg_dgl_win``     in   16         Deglitch window
``ph``              out  P x 32     Tracked phase of each port, now
``ph_ok``           out  P          Phase valid
``ph_sample``       out  P          Pulse when a phase sample was applied
``m_fdet``          out  P x 32     d in 2^-40, signed, saturating
``m_fdet_valid``    out  P          Pulse at each new ``m_fdet``
``in_range``        out  P          d inside the unambiguous range
``stopped``         out  P          RX clock stopped
==================  ===  =========  =======================================

DDMTD and phase
~~~~~~~~~~~~~~~

``hclk`` samples every ``rx_clk`` and ``clk`` in ``mto_ddmtd_sampler``, whose
flops are the only cells that take a clock as data, followed by a two-flop
``mto_sync_bit``. Every input has the same depth, so the depth cancels in the
phase. Each beat waveform has a period of 2^N - 1 helper cycles and glitches
near its edges. The deglitcher accepts a rising beat edge when the waveform
has been low for ``DGL_WIN`` helper cycles, then marks the first and last
rising transition before it has been high for ``DGL_WIN`` cycles, and tags the
edge with the mean of the two tags of a helper counter modulo 2^N - 1, with
one extra fraction bit. ``DGL_WIN`` reaches the helper domain through
``mto_sync_word`` and is resent continuously, so a helper reset alone picks
it up again (it is 16 until then). The window must be longer than the glitch
zone, about 6 sigma x (2^N - 1) / (T x \|1 + d x 2^N\|) helper cycles for an
RX jitter of sigma rms, and shorter than half the beat period, which is at
least 2^(N-2) helper cycles in range. With 5 ps rms jitter, 64 suits N = 10
and 1024 suits N = 14. The reset value of ``DGL_WIN`` is 2^(N-6), which is 16
at N = 10 and 256 at N = 14, and is the window the closed-loop tests use.

The phase of a port is its tag minus the latest core-clock tag, modulo
2^N - 1, in units of T / (2^N - 1). It is rescaled to a 32-bit cycle fraction
by ``p x 2^(32-N) + p x 2^(32-2N)``, which leaves out less than 2^-2N of a
cycle. Each sample word carries the phase, the beat period (the distance to
the previous edge) and the age of the edge, all in half helper cycles. The age
keeps counting until ``mto_sync_word`` takes the word into ``clk``.

Let d be the RX frequency minus the core frequency, as a fraction. The phase
phi then changes by -d cycles per core cycle. Successive samples are one RX
beat apart, B = (1 - 2^-N) / \|2^-N + d\| helper cycles. The beat period
alone fits two frequencies, d and -2 x 2^-N - d, one on either side of the
helper, so the frequency detector first settles the side.

A 4-bit Gray counter of RX cycles in ``rx_clk`` is sampled into ``clk`` and
summed over windows of 2^(N+4) core cycles, the first of which starts at
reset. The sum S is good to two RX cycles. At the end of a window the port
runs ahead of the helper (2^-N + d > 0) when S exceeds 2^(N+4) - 16, which
leaves a margin of two at the edge of the no-beat band. The verdict of a
window is applied 128 core cycles after the window ends, because ``stopped``
is raised up to 69 cycles after the last RX edge. A window in which the port
was stopped, or which is followed by a stop within those 128 cycles, leaves
the side unknown until a later window settles it.

A window can prove the port ahead before it ends. k core cycles into a window
without a stop, the port runs ahead once the running sum s satisfies
s - k + floor(k / 2^N) >= 3 and k >= 2^N, which takes about 3 / (2^-N + d)
core cycles (3 x 2^N at d = 0, 12 x 2^N at the lower edge of the phase range).
The proof sets the side at once, so a port near d = 0 gets its side within a
quarter of the first window.

While the port is known to run ahead, each sample with a beat period starts a
restoring divider of 47 steps that forms

   d x 2^40 = (2(2^N - 1) - 2B) x 2^(40-N) / 2B

and resolves d to about 2^-2N from two beats. A port behind the helper, or one
whose side is unknown, gets no value from its beats, because the value of the
wrong side can send the FLL away from the master. Instead, every verdict
that finds the port behind, and every verdict after a window that gave no beat
value, issues the count of the window::

   d x 2^40 = (S - 2^(N+4)) x 2^(36-N)           (saturated to 32 bits)

which is good to 2^-N / 8. Such a value clears ``in_range``. Ports in the
no-beat band, where the beat period exceeds the 2^(N+4) helper cycles a
sample can span or there is no beat at all, therefore get a count value once
per window as well. The side holds until the next verdict, so a port whose
frequency jumps from ahead to behind gives values of the wrong side until
then. An FLL with a gain below one never makes that jump, because it moves d
towards zero.

================================  =====================  ====================
Port                              First value            Next values
================================  =====================  ====================
Ahead, beats within 2^(N+4)       One beat after the     Every beat, B helper
helper cycles                     side is proven         cycles
Behind, or in the no-beat band    2^(N+4) + 130 cycles   Every 2^(N+4) cycles
                                  after a clean window
                                  begins
================================  =====================  ====================

At N = 16 a window lasts 2.7 ms. A port at d = +20 ppm (beyond the phase
range) is proven ahead within 0.3 ms and then gives a value every 73 us, good
to within 0.01 x 2^-N. A port at d = -20 ppm runs behind and gets a count
value every 2.7 ms, good to 1.9 ppm. Outside 2^-N / 8 every value has the sign
of d and at least three quarters of its size, so an FLL with a gain below one
per value pulls in from both sides of the helper and across the no-beat band.
Near d = 0 only beat values come, and their resolution is far finer than the
handover threshold of 2^-N / 8 (1.9 ppm at N = 16).

A port is ``in_range`` when it is known to run ahead of the helper, 2^-N + d
exceeds 2^-N / 4, d is below 2^-N, a sample came within the last 2^(N+4)
core cycles, and the RX clock runs. Ports in the no-beat band (\|2^-N + d\|
below 2^-N / 4) and ports behind the helper get ``fdet`` but no valid phase.

Each port's tracker is an alpha-beta filter in the core domain with a 48-bit
phase (unit 2^-48 cycle) and a signed 40-bit rate (unit 2^-48 cycle per core
cycle). The phase advances by the rate every cycle. A sample is compared with
the prediction at the instant of its beat edge, which lies A core cycles
before the comparison:

``A = (a / 2 + 3.5) x (1 + 2^-N) + 2.5 + 22``

where a is the age in the word. The 3.5 helper cycles are the sampler depth
and the half cycle by which the first high sample follows the edge, 2.5 is the
mean delay of ``mto_sync_word``, and 22 is the latency of the shift-and-add
multiply that forms rate x A. The residual ``sample - (phase - rate x A)`` is
wrapped to half a cycle. Because the crossing delay is known to within half a
core cycle, the attribution leaves an error below \|d\| x T / 2, which is
1.3 ps at N = 10 and 0.1 ps at N = 14 at the edge of the range.

After reset, a stop or a gap, samples set the phase outright. The next
``fdet`` seeds the rate (rate = -d), the sample after it sets the phase once
more, and from then on phase and rate are corrected by alpha = 2^-2 and
beta = 2^-(N+4) of the residual. Until two
samples in a row have had a small residual, every ``fdet`` re-seeds the rate.
A seed that moves the rate by 2^-(N+6) or more also makes the next sample set
the phase again, because the phase last set outright was rolled forward from
its edge with the old rate. Over the age of a sample, which at N = 16 is
about the deglitch window, that error could pass the residual test and then
disturb the rate through beta. A residual of 1/8 cycle or more loads the
rate from the last ``fdet`` at once and makes the next sample set the phase.
``ph_ok`` needs ``in_range``, two samples in a row whose residual is below
1/8 cycle, and no gap of more than two beat
periods (the last one measured) without a sample.

The whole cycles that pass between samples are counted from the rate, so a
rate that is a whole number of cycles per beat off gives small residuals.
Every ``fdet`` that comes while ``ph_ok`` is set is therefore compared with
the rate. When two in a row find the rate 2^-(N+5) or more off on the same
side, the second one seeds the rate again, clears ``ph_ok`` and makes the
next sample set the phase outright. ``ph_ok`` returns with the third sample
after it, or later when the next ``fdet`` moves the rate by 2^-(N+6) or more
and the phase is set once more. A single far value is ignored, because a
phase step of the RX clock changes the beat period of one beat. Every d in range is at least
2^-N / 4 from such an alias, and beat values are good to about 0.01 x 2^-N,
so the check catches every alias and leaves a steady port alone.

A helper reset restarts the tracker as after reset when the port's first beat
edge after it comes after that of ``clk``. The core side sees the reset by the
first sample after it, which carries no beat period. When the port's edge
comes first, it gives no sample and the next sample carries a beat period, so
the phase is unchanged, because both tags count from the same restarted
helper counter. That sample comes two beat periods or more after the last
one, so the gap rule can still clear ``ph_ok``. Whenever ``ph_ok`` drops, it
returns with the third to fifth sample after the first one that follows the
release, which is within six beat periods, two deglitch windows and 64 cycles
of the release of ``hrst``.

A stopped RX clock (no RX cycle counted in 64 core cycles) sets ``stopped``
and clears ``in_range`` and ``ph_ok``. With the synchronizer this happens 66
to 69 core cycles after the last RX edge. The frequency detector ignores the
first two samples after a stop. The beat period of the first one spans the
stop, and the second one may start at an edge made by the clock starting
again at an arbitrary point of the beat. The tracker restarts as after reset,
so ``ph_ok`` returns only after a fresh ``fdet``, a new phase and two good
samples, and after a window without a stop has settled the side again. That
takes at most two windows of 2^(N+4) cycles and five beat periods from the
first RX edge after the stop. The
Gray counter has no reset, because only the differences of its samples are
used. Its differences enter the window sum from the third cycle after reset,
so the first window starts with those three cycles counted.

The jitter of a sample grows as 1 / \|1 + d x 2^N\| towards the no-beat band,
because the beat edge gets slower. With 5 ps rms jitter on the RX edges the
unit testbench (``make unit-ddmtd``) measures a tracked phase error of about
1.5 ps rms at N = 10 (1.7 ps at d = -0.67 x 2^-N) and 1 ps rms at N = 14 and
16, with 0.4 to 1.0 ps rms from d = -11 to +15 ppm at N = 16. While the core
and RX frequencies are steady, as in phase lock, merged timestamps are within
about 5 ps rms of the RX edge, most of which is the jitter of the edge itself.
The same testbench sweeps d from -30 to +30 ppm at N = 16. Beat values are
within 0.01 x 2^-N of d there, and count values within 0.05 x 2^-N, including
the no-beat point d = -2^-N itself.

After a step of either frequency the tracked phase is off until the tracker
has followed the step. A step that moves d by 2^-(N+5) or more is caught by
the ``fdet`` check above, which clears ``ph_ok`` within about four beat
periods of the new d (B) after the step, and ``ph_ok`` returns within about
nine. Until then, records without the coarse bit can be off by up to half a
cycle, and a rate left a whole number of cycles per beat off is among these
cases. A smaller step is followed through alpha and beta with ``ph_ok`` set,
and the tracked phase can be up to about 470 ps off meanwhile. The FLL moves
the FFW by at most ``FFW_DMAX`` per epoch (7.6 ppm at the values of the
closed-loop testbench), which is above 2^-(N+5) at N = 14 and 16. A phase
more than a quarter cycle off can also make the merge take the wrong counter
copy.

``make ddmtd-model`` runs a model of the tracker, not a simulation of the
RTL, with the deglitcher, 5 ps rms RX jitter and the ``fdet`` values of the
divider. At N = 10, 14 and 16 it steps d once by up to 0.6 x 2^-N, or two or
three times within four beats, over every d in range and every step time, and
gives the following worst error of the tracked phase while ``ph_ok`` is set:

==========================  =================
Time after the last step    Worst error
==========================  =================
0 to 4 B                    1,280 ps
4 to 8 B                    320 ps
8 to 16 B                   190 ps
16 to 32 B                  60 ps
After 32 B                  10 ps
==========================  =================

The error stays within 200 ps from 8 B on and within 50 ps from 17 B on. No
case ends with ``ph_ok`` set on a whole-cycle alias, against 263 to 339 of
14,130 single steps per N without the check. In steady state the difference
of rate and ``fdet`` has a standard deviation of at most 0.004 x 2^-N (at
N = 10), an eighth of the threshold, and no steady port lost ``ph_ok``.

TOD (``mto_tod``)
~~~~~~~~~~~~~~~~~

The TOD register runs ``MTO_TX_LA`` = 12 cycles ahead of the current cycle,
and a delay line provides the current TOD and the history. Every control input
acts on the leading register, so the TX lookahead, the current TOD and the
history are exact copies of one sequence. If L(k) is the leading value in
cycle k, then TOD(c) = L(c - 12), ``tod_la`` in cycle k is L(k) and
``hist_tod`` is L(k - 28).

The leading TOD holds 48-bit seconds, nanoseconds and a 48-bit fraction of a
nanosecond. The arithmetic below is in 2^-48 ns, and the seconds wrap modulo
2^48. Each cycle adds the nominal period, the rate trim, the slew share (of
the loop and of a pending step) and, when one is due, an alignment move or a
step::

   L(k) = L(k-1) + T48 + trim + share + move + step
   T48  = 2 x 2^48 + MTO_T_FRAC48

``MTO_T_FRAC48`` is 0x8F5C28F5C28F, 0.56 ns in units of 2^-48 ns rounded
down.

The sub-second add is split into three pipeline stages: the fraction, then the
nanoseconds one cycle later with the carry and the wrap at 10^9, then the
seconds with the carry or borrow of the wrap. Each increment is first brought
into the range -10^9 to 10^9 ns, so one wrap in either direction is enough.

After reset L(k) is zero for k <= 2 and advances from cycle 3, so without
commands L(k) = (k - 2) x T48. The delay line also resets to zero, so the
current TOD is zero up to cycle 14.

Commands
^^^^^^^^

The table gives, for each command, the first leading value whose increment
includes it.

===================  =================  =====================================
Command in cycle v   First value with   Amount
                     the command
===================  =================  =====================================
``s_trim_valid``     L(v + 8)           ``s_trim`` (signed 40 bits) replaces
                                        the rate trim of every later
                                        increment
``s_align_valid``    L(v + 10)          move = floor(-``s_align_move`` x T48 /
                                        2^32), once
``s_step_valid``     L(v + 5)           s_step_sec x 10^9 x 2^48 +
                                        s_step_ns x 2^48 + s_step_frac x
                                        2^32, once, with ``s_step_sec``
                                        signed
Slew share of        L(k + 7)           share(k), once
cycle k
Pending share of     L(k + 8)           pshare(k) x 2^16, once
cycle k
===================  =================  =====================================

The alignment move uses the same rounded period as the count, so a move of a
whole cycle (``s_align_move`` = 2^32) is exactly one nominal increment. It is
formed by a constant multiply in 16-bit pieces over four cycles.

``s_step_valid`` comes from ``mto_regs`` in the second cycle in which
``cfg_gen`` shows the generation of the commit (cycle E + 2 of the epoch E
that applies it). The generation travels with the leading TOD:
``tod_la_gen`` in cycle k is ``cfg_gen`` of cycle k - 6, so L(v + 5) is both
the first stepped value and the first value of the new generation. The
generation is held back by the one cycle that ``mto_regs`` needs to form the
pending step of the same commit (see Forming the pending step).
``hist_gen`` is ``tod_la_gen`` of 28 cycles earlier.

Slew
^^^^

``slew_rem`` (signed 64 bits, 2^-48 ns) and the share register move from
cycle k to k + 1 as follows, with the first matching row:

==================  =========================  ===========================
Condition in k      ``slew_rem`` in k + 1      share(k + 1)
==================  =========================  ===========================
``s_step_valid``    0                          0
``s_slew_valid``    sat64(slew_rem +           0
                    ``s_slew_add``)
otherwise           slew_rem - share(k + 1)    clamp(slew_rem, C)
==================  =========================  ===========================

C = ``SLEW_MAX`` x 2^(32-N), taken from the active ``SLEW_MAX`` of cycle k.
Because 32 - N >= 16, C is exact and 2^N x C = ``SLEW_MAX`` x 2^32, so in any
2^N consecutive cycles the slew moves the TOD by at most ``SLEW_MAX`` (in
2^-16 ns). A command cycle takes no share. A step clears ``slew_rem``, but
shares already formed still reach the TOD. While a pending step drains, C is
reduced by the pending share (see Pending step in the TOD).

Residue
^^^^^^^

``tod_res`` in cycle c is the residue of TOD(c) against the 2.56 ns grid,
formed from the bus value with S = ``tod_ns`` x 2^32 + ``tod_frac``::

   tod_res = bits 37:6 of ((S x 25) mod 2^38)

This is frac(S x 2^-32 x 25/64) in 2^-32 cycles, rounded down. Read as signed,
it lies between -0.5 and 0.5 cycle.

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
``pstep_rem``      out  64     Remaining pending step (``PSTEP``)
``tod_la_pstep``   out  48     Pending step after ``tod_la``
``hist_pstep``     out  48     Pending step after ``hist_tod``
``cfg_slew_max``   in   32     Active ``SLEW_MAX``
``cfg_gen``        in   8      Active generation
``s_slew_valid``   in   1      Slew command from the servo
``s_slew_add``     in   64     Slew amount in 2^-48 ns, signed
``s_align_valid``  in   1      Alignment move from the servo
``s_align_move``   in   32     Move in 2^-32 cycles, signed
``s_trim_valid``   in   1      Rate trim from the servo
``s_trim``         in   40     Trim in 2^-48 ns per cycle, signed
``s_step_valid``   in   1      Commanded step from ``mto_regs``
``s_step_sec``     in   48     Step seconds, signed
``s_step_ns``      in   30     Step nanoseconds
``s_step_frac``    in   16     Step fraction in 2^-16 ns
``s_pstep_valid``  in   1      Pending step from ``mto_regs``
``s_pstep_add``    in   64     Pending step amount in 2^-32 ns, signed
=================  ===  =====  ==========================================


PPS and periodic output
~~~~~~~~~~~~~~~~~~~~~~~

Each output fires on the first cycle c for which TOD(c) + T/2 reaches its
due time, so it leaves on the core edge nearest to the due time. The output is
high from cycle c for ``PPS_WIDTH`` or ``PER_WIDTH`` cycles, and a new firing
restarts the count. The PPS due time is the next whole second. The periodic
due times are ``PER_START`` + k x ``PER_PERIOD`` while ``PER_CTRL.enable`` is
set. When a due time is already behind TOD + T/2 without having fired (after a
step, or when the output is enabled late), the periodic due time advances by
one period every other cycle until it is ahead, without firing, and PPS
re-arms on the next whole second.

The comparison uses X(c) = TOD(c) + T/2 formed on the TOD bus value, with T/2
= 1 ns + 0x47AE147A x 2^-32 ns. Seconds are compared modulo 2^48 as a signed
difference, so the outputs keep working when the seconds wrap. A step is seen
at the first current TOD that includes it.

For PPS, with the due second D (1 after reset), each cycle c applies the first
matching row:

==========================  ===============================================
Condition                   Action
==========================  ===============================================
TOD(c) is the first value   D = seconds of X(c) + 1, no pulse
after a step
Seconds of X(c) >= D        Pulse from cycle c, D = D + 1
==========================  ===============================================

The periodic output is decided for cycle c in cycle c - 2, with the
configuration of that cycle. It keeps the due time, an armed flag and a flag
that the next due time is ready, which is false in the cycle after the due
time changes::

   load    = enable and not enable at the previous decision
   reached = X(c) >= due
   advance = enable and not load and no step at c and reached and next ready
   pulse from c when advance and armed
   due     = PER_START if load, due + PER_PERIOD if advance
   armed   = 0 if not enable, load or step at c; 1 if not reached

``PPS_WIDTH`` and ``PER_WIDTH`` are read in cycle c - 1. Change
``PER_START`` and ``PER_PERIOD`` only while the periodic output is disabled.
Due times closer together than two cycles fire late.

Exchange (``mto_exch``)
~~~~~~~~~~~~~~~~~~~~~~~

The exchange pairs the PTP messages of the reference port into offset and
mean path delay samples, filters the delay, gates both against outliers and
sends accepted offsets to the servo. It runs two channels of one module
(``mto_exch_chan``): the reference channel on ``REF_PORT``, whose offsets go
to the servo, and the candidate channel on ``CAND_CTRL.port``, which
qualifies a new reference for a switchover and whose offsets go only to the
registers. Each channel takes the RX and TX records of its own port.

The two channels share one pipeline for the timestamp differences
(``mto_exch_diff``). The reference pair always takes the pipeline when it
asks. A candidate pair completed in the same cycle waits one cycle, and its
difference then skips the cycle of alignment that every other difference
spends before the gates, so both channels keep the timing given below.

======================  ===  =====  ==========================================
Signal                  Dir  Width  Meaning
======================  ===  =====  ==========================================
``s_rx_valid``          in   P      RX record of each port
``s_rx_rec``            in   510P   ``MTO_RXR_*``
``s_tx_valid``          in   P      TX record of each port
``s_tx_rec``            in   186P   ``MTO_TXR_*``
``cfg_*``               in          Active ``REF_PORT``, ``DOMAIN``,
                                    ``MASTER_ID``/``MASTER_PORT`` (80 bits),
                                    ``OWN_ID``, ``ASYM`` (P x 32),
                                    ``DLY_GATE``, ``OFS_GATE``,
                                    ``RESEED_CNT``, ``DLY_FILT``, ``cfg_gen``
``cfg_cand_en``         in   1      Active ``CAND_CTRL.enable``
``cfg_cand_port``       in   3      Active ``CAND_CTRL.port``
``cfg_cand_master_id``  in   80     Active ``CAND_MASTER_ID`` and
                                    ``CAND_MASTER_PORT``
``cfg_exch_timeout``    in   16     Active ``EXCH_TIMEOUT``
``cfg_rx_lat``          in   32P    Active ``RX_LAT`` of every port
``cfg_tx_lat``          in   32P    Active ``TX_LAT`` of every port
``epoch``               in   1      Epoch pulse from the servo
``tod_step``            in   1      ``m_step_valid`` of a commit with a step
``reseed``              in   1      Pulse from the servo, re-seeds both gates
                                    of the reference channel
``m_ofs_valid``         out  1      Pulse with an accepted offset
``m_ofs``               out  64     Offset in 2^-16 ns, signed
``sts_ofs``             out  64     Last accepted offset
``sts_mpd``             out  32     ``mpd_f`` saturated to 0 to 2^32 - 1
``sts_ofs_big``         out  1      Last Sync pair was beyond two seconds
``sts_big_sec``         out  32     Seconds of the last big Sync pair, signed
``sts_big_ns``          out  32     Nanoseconds of that pair, signed
``cnt_inc``             out  10     Increment pulse of ``XCNT[k]`` on bit k
``m_cand_ofs_valid``    out  1      Pulse with an accepted candidate offset
``sts_cand_valid``      out  1      ``CAND_STS.valid``
``sts_cand_ofs``        out  64     Last accepted candidate offset
``sts_cand_mpd``        out  32     Candidate ``mpd_f``, saturated as
                                    ``sts_mpd``
``sts_ref_valid``       out  1      The reference channel has an accepted
                                    offset that has not aged out
``cand_cnt_inc``        out  10     Increment pulse of ``CXCNT[k]`` on bit k
======================  ===  =====  ==========================================

The rest of this section describes one channel. For the candidate channel
read ``CAND_CTRL.port`` for ``REF_PORT`` and ``cfg_cand_master_id`` for
``cfg_master_id``, so it takes the records and the ``ASYM`` of its own port
and expects the requestingPortIdentity ``{OWN_ID_HI, OWN_ID_LO,
CAND_CTRL.port + 1}``. The candidate channel uses the same domain, gate,
filter and timeout settings as the reference channel, and its ``reseed``
input is tied low. It restarts and follows generation changes as the
reference channel does (see Gates), with ``CAND_CTRL.port``,
``CAND_CTRL.enable`` and the candidate master identity in place of the
reference's. While the enable is clear the channel restarts in every cycle,
so it drops every record, counts nothing and sends no offset. The first
records judged after an enable are those presented in the first cycle in
which ``cfg_cand_en`` is set.

``sts_ref_valid`` and ``sts_cand_valid`` show that the channel holds an
offset that is recent enough to use. Each channel keeps the age of its last
accepted offset in epochs, which clears with every accepted offset and
saturates at 65535. An epoch pulse in cycle E adds one to the age when the
channel sent no offset in cycles E' + 1 to E, where E' is the previous epoch
pulse. These are the cycles from which the servo takes the offset of the same
epoch (see Update timing), so the epoch that takes the last offset does not
count and the age is the number of later epochs. The flag sets together with
the first ``m_ofs_valid`` (or ``m_cand_ofs_valid``) after a restart and stays set
while ``EXCH_TIMEOUT`` is zero or the age is below it. When the epoch pulse in
cycle E brings the age to ``EXCH_TIMEOUT``, the flag is low from cycle E + 3,
and the next accepted offset sets it again in its own cycle. This is the
epoch at which the servo in PLL, with ``time_en`` set, judges the reference
lost for the same offsets. ``EXCH_TIMEOUT`` is read in every cycle, and a new value acts on the flag from
the next cycle. A restart clears the flag and the age (see Timing).
``sts_cand_ofs`` and ``sts_cand_mpd`` keep their values across a restart,
while the channel is disabled and after the offset has aged out, as
``sts_ofs`` and ``sts_mpd`` do.

Records
^^^^^^^

Only the RX and TX records of the reference port are used. Records of every
other port are ignored and not counted. The exchange takes one RX and one TX
record per cycle with no backpressure. The messages used are RX Sync,
Follow_Up and Delay_Resp and TX Delay_Req. Every other message type is
ignored without counting.

A used record is kept when all of the following hold, and is otherwise
counted as FILTERED:

* ``domainNumber`` equals ``DOMAIN``;
* the record's ``gen`` and ``cfg_gen`` fields both equal ``cfg_gen`` in the
  cycle the record is presented;
* for RX Sync, Follow_Up and Delay_Resp, sourcePortIdentity equals
  ``cfg_master_id`` = ``{MASTER_ID_HI, MASTER_ID_LO, MASTER_PORT}``;
* for Delay_Resp, requestingPortIdentity equals ``{OWN_ID_HI, OWN_ID_LO,
  REF_PORT + 1}``.

The ``coarse`` flag of an RX record is not used. When an RX and a TX record of
the same cycle are both filtered, the second increment is emitted in the next
cycle. A backlog of up to 3 increments is held and emitted one per cycle.

The configuration is read in the cycle in which each step uses it. It changes
only at a commit, which also changes the generation (see Gates).

Pairing
^^^^^^^

The channel holds a two-step Sync ``{seq, t2, c_sync, p2}``, the sequenceId
of the last kept Sync, and a table of four Delay_Req entries ``{seq, t3, p3,
age}``, each with a valid flag. p2 and p3 are the pending steps carried by
the records (``MTO_RXR_PSTEP``, ``MTO_TXR_PSTEP``). Kept records are paired
as follows.

=============  ============================================================
Record         Action
=============  ============================================================
Sync           If a last sequenceId is held and the Sync's sequenceId is
               not that value plus one (modulo 2^16), GAP is counted. The
               held two-step Sync is always discarded and the last
               sequenceId is replaced. With twoStepFlag (flags bit 9) set,
               the Sync is held. With it clear, the Sync completes a Sync
               pair with t1 = originTimestamp, t2 = its timestamp, c_s =
               its correctionField and its p2.
Follow_Up      With a held Sync of the same sequenceId, it completes a Sync
               pair with t1 = preciseOriginTimestamp, the held t2 and p2,
               and c_s = held correctionField + its correctionField
               (modulo 2^64), and the held Sync is released. Otherwise
               STALE_FUP is counted and the held Sync stays.
TX Delay_Req   An entry of the same sequenceId is overwritten with t3 = its
               timestamp, its p3 and age 0. Otherwise the record takes a
               free entry, or, when all four are valid, the entry whose
               last write (an overwrite included) is the oldest, which is
               then lost and counted as DREQ_EVICT.
Delay_Resp     With a valid entry of the same sequenceId, it completes a
               delay pair with that entry's t3 and p3, t4 =
               receiveTimestamp and c_r = its correctionField, and the
               entry is released. Otherwise STALE_DRESP is counted, so a
               duplicated Delay_Resp counts once as stale.
=============  ============================================================

When an RX Delay_Resp and a TX Delay_Req arrive in the same cycle, the
Delay_Resp is matched against the table as it was before that cycle, and an
entry it releases counts as free for the Delay_Req. Delay_Resps can
therefore come late and in any order, and a lost one costs only its entry.

At every ``epoch`` pulse the age of each valid entry increments. With
``EXCH_TIMEOUT`` not zero, an entry whose age reaches ``EXCH_TIMEOUT`` is
released and counted as DREQ_EXPIRE. Expiries of the same pulse are counted
one per cycle, within four cycles. A restart of the channel clears the table
without counting.

An epoch pulse acts on the table together with the records presented in the
same cycle, in this order:

1. The Delay_Resp is matched and releases its entry, which does not age.
2. Every other valid entry ages and may expire.
3. The Delay_Req finds the entries released in steps 1 and 2 free, and its
   entry starts at age 0.

An entry therefore expires at the ``EXCH_TIMEOUT``-th epoch pulse after the
cycle in which it was written, and a Delay_Resp presented with that pulse
still matches it.

A record that completes a pair is a completing record. Completing records
must be at least 4 cycles apart, because the filter and the gates need that
long to update their state. The minimum frame spacing guarantees 9 cycles.

Differences
^^^^^^^^^^^

Each pair gives one difference ``X = A - B - C + Q`` with ``A = t2, B = t1,
C = c_s, Q = p2`` for a Sync pair (``X = ms``) and ``A = t4, B = t3, C = c_r,
Q = -p3`` for a delay pair (``X = sm``). Q moves each local timestamp to
where the TOD will be once the pending step has drained, so a latency
re-trim or a switchover does not move the offsets. Only the p2 of the Sync
record and the p3 of the Delay_Req are used. The pending steps carried by
Follow_Up and Delay_Resp records are ignored. Timestamps are taken as
``{sec, ns, frac}`` with ``frac = 0`` for a wire timestamp, and every field
is unsigned. With exact integers:

* ``dsec = A.sec - B.sec``;
* if ``dsec < -2`` or ``dsec > 2`` the pair is big;
* otherwise ``D = (dsec x 10^9 + A.ns - B.ns) x 2^16 + A.frac - B.frac``
  and ``X = (D - C + Q) mod 2^64``, read as signed 64 bits, with Q
  sign-extended.

A big Sync pair sets ``sts_ofs_big`` and loads ``sts_big_sec`` with ``dsec``
saturated to 32 bits signed and ``sts_big_ns`` with ``(A.ns - B.ns) mod
2^32``. It sends nothing to the servo and clears the latest ``ms``. Every
Sync pair that is not big clears ``sts_ofs_big``. A big delay pair is dropped.

Delay and offset
^^^^^^^^^^^^^^^^

Every Sync pair that is not big replaces the latest ``ms``. A delay pair that
is not big gives a delay sample when a latest ``ms`` is held. Otherwise it is
dropped. With exact integers and ``k = DLY_FILT``:

* ``mpd = floor((ms + sm) / 2)``;
* ``d = mpd - mpd_f``;
* the filter update is ``mpd_f = mpd_f + rsh(d, k)``, and the seed is
  ``mpd_f = mpd``. Both results fit in 64 bits.

A Sync pair that is not big gives an offset when ``mpd_f`` has been seeded
since the channel last restarted (see Gates). Otherwise it is dropped. The offset and its error against the prediction are:

* ``ofs = (ms - mpd_f - ASYM[REF_PORT]) mod 2^64``, read as signed 64 bits,
  with ``ASYM`` sign-extended;
* ``q = ofs - ofs_pred``, exact.

Gates
^^^^^

The delay gate and the offset gate each hold a seed flag and an 8-bit count of
consecutive rejections. A sample x (``d`` or ``q``) with gate value G
(``DLY_GATE`` or ``OFS_GATE``, unsigned) is an outlier when ``G != 0`` and
``|x| > G``. Each sample is decided in this order:

1. With the seed flag set, the sample is a seed. The flag and the count clear.
2. Otherwise an outlier is dropped and counted (DLY_OUTLIER or OFS_OUTLIER),
   and the count increments. When the count reaches or exceeds ``RESEED_CNT`` (0 acts
   as 1), the seed flag sets, the count clears and RESEED is counted in the
   same cycle.
3. Otherwise the sample is accepted and the count clears.

A seed or accepted delay sample updates ``mpd_f`` as above. A seed or
accepted offset sets ``ofs_pred``, ``sts_ofs`` and ``m_ofs`` to the offset,
pulses ``m_ofs_valid`` and counts OFFSETS.

Reset, a commanded step (``tod_step``, the ``m_step_valid`` pulse of the
commit, in cycle m) and a change of the channel's identity restart the
channel. A step restarts it because every later offset moves by the step, so
the gates and the delay filter must start again. The identity changes are a
change in cycle m of ``cfg_ref_port`` (``cfg_cand_port`` or ``cfg_cand_en`` for the
candidate channel), ``cfg_domain``, ``cfg_master_id`` (``cfg_cand_master_id``)
or ``cfg_own_clock_id`` against its value in the previous cycle. A restart
clears the held Sync, the last sequenceId, the Delay_Req table, the latest
``ms`` and the seeded state of ``mpd_f``, sets both seed flags and clears both
counts. Every record and epoch pulse presented before cycle m is dropped,
with its pending counter increments and outputs that are due after cycle m.
Records presented in cycle m and later are judged against the new state.
``mpd_f`` and ``ofs_pred`` keep their values, so ``sts_mpd`` and ``sts_ofs``
still show the last results.

A generation change without a restart (``cfg_gen`` differs from its value in
the previous cycle, and nothing above changed) keeps the channel running, so a
gain, limit or latency commit does not interrupt the offsets. The held Sync
and every Delay_Req entry belong to the old generation from then on. A
Follow_Up or Delay_Resp that matches one of them releases it without a pair
and without counting it as stale, and a held Sync of the old generation is
discarded by the next Sync as usual. The latest ``ms`` is cleared. The last
sequenceId, the seed flags, the counts, ``ofs_pred`` and the seeded state of
``mpd_f`` are kept,
and ``mpd_f`` is shifted by the change of the mean path delay that the
commit's latencies cause on the channel's port p:

   mpd_f = mpd_f + floor(-(Δrx + Δtx) / 2)

with Δrx and Δtx the changes of ``RX_LAT[p]`` and ``TX_LAT[p]`` (active value
after the change minus the value before, exact, 2^-16 ns). The shift is
applied before any delay sample of the new generation reaches the filter,
which is always the case because such a sample needs a new Delay_Req. The
offsets stay continuous across the change because the pending step (see
Reconfiguration) removes the offset shift of the same commit. A change of
``ASYM`` needs no shift, because it enters only the offset.

Records presented before cycle m are paired, filtered and gated against the
old state, so a pair completed before the change still gives its delay sample
or offset with the unshifted ``mpd_f``. The shift takes the filter slot of a
delay pair completed in cycle m + 1 and survives a later restart. No
completing record may therefore be presented in cycles m to m + 4. This
holds in the core, because a record of the new generation needs an SFD taken
after the commit and then its whole frame, and records of the old generation
presented from cycle m on are filtered. Generation changes must be at least
14 cycles apart, which commits applied at epochs always are.

The ``reseed`` pulse in cycle m sets both seed flags and clears both counts
for every decision made after cycle m. It leaves the pairing state and
``mpd_f`` in place.

Timing
^^^^^^

With the completing or counted record presented in cycle n, or the epoch
pulse in cycle n, results appear as follows. Both channels have the same
timing.

==============  ==========================================================
Cycle           Result
==============  ==========================================================
n + 2           FILTERED (plus any backlog)
n + 3           STALE_FUP, STALE_DRESP, GAP, DREQ_EVICT
n + 3 to n + 6  DREQ_EXPIRE, one per entry that expires at the epoch pulse
n + 9           ``sts_ofs_big``, ``sts_big_sec``, ``sts_big_ns``
n + 13          DLY_OUTLIER and RESEED from the delay gate
n + 14          ``mpd_f`` updated
n + 15          ``sts_mpd``, ``sts_cand_mpd``
n + 15          ``m_ofs_valid``, ``m_ofs``, ``sts_ofs``, ``sts_ref_valid`` set,
                OFS_OUTLIER, OFFSETS and RESEED from the offset gate
n + 15          ``m_cand_ofs_valid``, ``sts_cand_ofs``, ``sts_cand_valid`` set
==============  ==========================================================

After a restart in cycle m, ``sts_ref_valid`` or ``sts_cand_valid`` is low
from cycle m + 1. After a generation change in cycle m, the shifted ``mpd_f``
appears in cycle m + 15 and in ``sts_mpd`` or ``sts_cand_mpd`` in cycle m + 16.

The delay gate decides in cycle n + 12 and the offset gate in cycle n + 14,
so a ``reseed`` pulse in cycle m applies to delay samples with n >= m - 11 and
to offsets with n >= m - 13.

A record presented before a generation change completes with the
configuration of the cycle in which each step uses it. ``EXCH_TIMEOUT`` is
read in cycle n + 1, ``ASYM`` in cycle n + 7, ``DLY_GATE``, ``DLY_FILT`` and
``RESEED_CNT`` of the delay gate in cycle n + 12, and ``OFS_GATE`` and
``RESEED_CNT`` of the offset gate in cycle n + 14.

Servo (``mto_servo``)
~~~~~~~~~~~~~~~~~~~~~

The servo updates its loops once per epoch. The epoch timer pulses ``epoch``
for one cycle every 2^N cycles. The epoch cycles are 2^N, 2 x 2^N, and so on. In the epoch cycle
``mto_regs`` applies a pending commit, so the new active bank and generation
are seen from the next cycle.

Update timing
^^^^^^^^^^^^^

For an epoch cycle E with previous epoch cycle E' (or reset), the update
uses these inputs:

==========================  ================================================
Input                       Value used
==========================  ================================================
Reference port              ``cfg_ref_port`` in cycle E, or in cycle E + 1
                            for a switchover
``ph``, ``ph_ok``           Of the reference port in cycle E
``link``, ``stopped``,      Of the reference port in cycle E
``in_range``
``tod_res`` (r)             In cycle E
``s_fdet``                  The last one with ``s_fdet_valid`` of the
                            reference port in cycles E' + 1 to E. The epoch
                            has a new ``fdet`` if there is one
``s_ofs`` (o)               The last one with ``s_ofs_valid`` in cycles E' + 1
                            to E. The epoch has a new offset if there is one
``ph_sample``               Whether the reference port had a pulse in
                            cycles E' + 1 to E (the epoch has a phase
                            sample)
Gains, limits, thresholds,  The active bank of cycle E + 1, so a commit
``servo_en``, ``time_en``,  applied at E is used by this update, including
``align_en``,               its judgement of the reference
``EXCH_TIMEOUT``
==========================  ================================================

Every result of the update appears in cycle E + 64: the loop registers, the
state and the ``sts_*`` outputs take their new values at edge E + 64, and
``m_slew_valid``, ``m_align_valid``, ``m_trim_valid`` and ``exch_reseed`` are
one-cycle pulses in cycle E + 64. The latency is the same whatever the state
and the enables. ``m_trim_valid`` is issued at every epoch with the trim
register, ``m_slew_valid`` only when the time loop runs and ``m_align_valid`` only
when the alignment runs.

A ``REF_PORT`` change is a ``cfg_ref_port`` in cycle E + 1 that differs from
the one in cycle E.

The reference is usable (``ref_ok``) when ``link`` is high, ``stopped`` is
low and ``in_range`` is high.

Loop state
^^^^^^^^^^

Every register below is cleared by reset, and the state resets to FREE.

============  =========  ==================================================
Register      Width      Meaning
============  =========  ==================================================
``ffw``       40 signed  Frequency word, 2^-48 (also ``sts_ffw``)
``I_f``       64 signed  Frequency integrator, 2^-48
``sp``        32         Phase setpoint, 2^-32 cycles
``I_t``       64 signed  Time integrator, 2^-48 ns per cycle
``trim``      40 signed  Rate trim, 2^-48 ns per cycle (also ``sts_trim``)
``o_last``    64 signed  Offset of the last epoch that had a new offset
``lock_cnt``  8          Consecutive epochs inside the lock thresholds
``algn_cnt``  8          Consecutive epochs inside the alignment threshold
``ffw_avg``   40 signed  Holdover frequency word, 2^-48
``trim_avg``  40 signed  Holdover rate trim, 2^-48 ns per cycle
``ph_gap``    4          Consecutive PLL epochs without a phase sample
``ofs_gap``   16         Consecutive PLL epochs without a new offset
============  =========  ==================================================

States
^^^^^^

The state is 3 bits wide, with codes 0 (FREE), 1 (FLL), 2 (PLL) and 3 (HOLD,
holdover). Each update is decided by the state at its start, and the first
matching row applies:

=========  ===============================  ===============================
State      Condition                        Update
=========  ===============================  ===============================
any        ``servo_en`` clear               Clear ``ffw``, ``I_f``, ``sp``,
                                            ``I_t``, ``trim``, ``ffw_avg``
                                            and ``trim_avg`` at once,
                                            without the FFW rate limit. Go
                                            to FREE
FREE       ``servo_en`` set                 Go to FLL
PLL, HOLD  ``REF_PORT`` change that is not  Restart: pulse ``exch_reseed``,
           a switchover                     go to FLL. The FFW does not
                                            move
FLL        ``link`` low or ``stopped``      Hold
FLL        new ``fdet`` with ``|fdet|`` <   Handover: ``sp`` = ``ph``,
           2^(37-N), and ``ph_ok``          ``I_f`` = ``ffw``, pulse
                                            ``exch_reseed``, go to PLL. The
                                            FFW does not move
FLL        new ``fdet``                     Frequency-locked update
FLL        no new ``fdet``                  Hold
PLL        reference lost                   Holdover move, go to HOLD
PLL        not ``ph_ok``                    Hold
PLL        otherwise                        Phase-locked update, alignment
                                            if ``align_en``, time loop if
                                            ``time_en`` and a new offset,
                                            lock status, averages
HOLD       ``ref_ok`` and ``ph_ok``         Exit: pulse ``exch_reseed``, go
                                            to FLL. The FFW does not move
HOLD       otherwise                        Holdover move
=========  ===============================  ===============================

The FLL needs only a running link, not ``in_range``, because at N = 16 a
20 ppm oscillator offset lies outside the DDMTD range and pull-in starts
there. A hold leaves every loop register and the FFW unchanged. Every update other
than a phase-locked update clears ``locked``, ``aligned``, ``lock_cnt`` and
``algn_cnt``. ``o_last`` takes o at every epoch that has a new offset,
whatever the state.

Reference loss
^^^^^^^^^^^^^^

An update that starts in PLL first counts the gaps and then judges the
reference with the new counts. ``ph_gap`` clears when the epoch has a phase
sample and otherwise increments, saturating at 15. ``ofs_gap`` clears when the
epoch has a new offset or ``time_en`` is clear, and otherwise increments,
saturating at 65535. An update that starts in any other state clears both
counters. The reference is lost when any of these holds:

* ``ref_ok`` is low (link loss, a stopped RX clock or ``in_range`` low)
* ``ph_gap`` is 8 or more
* ``time_en`` is set, ``EXCH_TIMEOUT`` is not zero and ``ofs_gap`` is at
  least ``EXCH_TIMEOUT``

The limit of 8 covers two beat periods at any frequency in range. An
in-range port runs ahead of the helper by more than 2^-N / 4, so its beat
period is below 4 x 2^N core cycles, which is four epochs. Empty epochs are
normal while the FLL pulls in, so the phase-sample and exchange causes are
judged in PLL only, and a loss in FLL holds the loops as before.

The update of the epoch that judges the reference lost enters holdover, so
``sts_servo_state`` reads 3 from cycle E + 64. A change of ``link``,
``stopped`` or ``in_range`` in cycle c is therefore seen in state 3 from
cycle E + 64, where E is the first epoch cycle at or after c. A missing
phase sample is seen at the eighth epoch in PLL without one, and a missing
offset at epoch ``EXCH_TIMEOUT``.

Holdover
^^^^^^^^

Every phase-locked update ends by updating the averages from the new ``ffw``
and ``trim``::

   ffw_avg  = ffw_avg + rsh(ffw - ffw_avg, 4)        when locked is set
   trim_avg = trim_avg + rsh(trim - trim_avg, 4)
   ffw_avg  = ffw, trim_avg = trim                   otherwise

``locked`` is the value just judged by the same update. Before lock the
averages therefore follow the loop, and a holdover before lock keeps the
values of the last phase-locked update. Other updates leave the averages
alone, except that a clear ``servo_en`` clears them.

The holdover move runs at the entry to HOLD and at every update in HOLD
that does not exit. It drives the FFW towards the average through the normal
limits, so the FFW moves by at most ``FFW_DMAX`` per epoch, and sets the trim
from its average at once::

   ffw_raw = ffw_avg
   ffw     = ffw + clamp(clamp(ffw_raw, A_f) - ffw, FFW_DMAX)
   trim    = clamp(trim_avg, A_t)
   I_t     = trim

``I_f`` and ``sp`` keep their values, and neither the time loop nor the
alignment runs, so ``m_slew_valid`` and ``m_align_valid`` stay low while
``m_trim_valid`` still carries the frozen trim.

The exit leads to FLL, as from FREE, with the FFW, ``I_f`` and ``I_t``
unchanged. The FLL then hands over to PLL under the usual rule, which sets
``sp`` and ``I_f`` again, and the time loop resumes from the frozen trim. The
``exch_reseed`` pulse of the exit re-seeds the exchange gates before the
offsets are used again. After an exchange timeout the reference port is
usually still usable, so the servo leaves holdover at the next epoch and
returns to it after another ``EXCH_TIMEOUT`` epochs in PLL if the offsets do
not resume.

Arithmetic
^^^^^^^^^^

All values below are integers in the units given. Each ``gain()`` result is
64 bits signed (see Fixed-point helpers), and every sum marked ``sat64`` is
formed exactly and then saturated to 64 bits signed.

Frequency-locked update (``fdet`` in 2^-40)::

   ffw_raw = sat64(ffw + gain(FLL_GAIN, fdet))

Phase-locked update (e and phases in 2^-32 cycles)::

   e       = (sp - ph) mod 2^32, read as signed
   p_f     = gain(FREQ_KP, e)
   k_f     = gain(FREQ_KI, e)
   i_try   = sat64(I_f + k_f)
   ffw_raw = sat64(p_f + i_try)

Both updates then limit the FFW in range and rate, with ``FFW_MAX`` above
0x7FFFFFFF acting as 0x7FFFFFFF::

   A_f     = min(FFW_MAX, 0x7FFFFFFF) x 2^8
   ffw_lim = clamp(ffw_raw, A_f)
   ffw     = ffw + clamp(ffw_lim - ffw, FFW_DMAX)

In a phase-locked update ``I_f`` takes ``i_try``, except that it keeps its
value when the new ``ffw`` differs from ``ffw_raw`` and k_f pushes further
into the limit, that is k_f > 0 and ``ffw_raw`` > ``ffw``, or k_f < 0 and
``ffw_raw`` < ``ffw``. A frequency-locked update leaves ``I_f`` alone.

Alignment uses the ``sp`` from before the update, so e is formed first::

   a  = clamp(gain(ALIGN_GAIN, r), ALIGN_MAX)
   sp = (sp + a) mod 2^32

``m_align_move`` is a (32 bits signed), and the TOD moves by -a x T.

Time loop (o in 2^-16 ns)::

   slew_add = sat64(-gain(TIME_KP, o) x 2^32)          (2^-48 ns)
   k_t      = gain(TIME_KI, o)
   t_try    = sat64(I_t - k_t)                         (2^-48 ns per cycle)
   A_t      = min(TRIM_MAX, 0x7FFFFFFF) x 2^8
   trim     = clamp(t_try, A_t)

``I_t`` takes ``t_try``, except that it keeps its value when k_t < 0 and
t_try > A_t, or k_t > 0 and t_try < -A_t.

The only rounding in a phase-locked update is in ``gain()`` with a positive
shift, which is within 1/2 LSB of the exact product. Compared with a
floating-point loop that has the same gains, no limits and the same phase
samples, and that starts from the same ``sp``, ``I_f`` and FFW, the FFW of
the k-th phase-locked update after a phase step or a frequency ramp must
therefore lie within (k + 1)/2 LSB (2^-48), as long as neither FFW limit is
reached and ``FREQ_KP`` does not change.

Gain changes
^^^^^^^^^^^^

A change of ``FREQ_KP`` is bumpless. The servo keeps the error and the gain
behind the proportional term of the present FFW:

=========  =========  ==================================================
Register   Width      Meaning
=========  =========  ==================================================
``e_p``    32 signed  e of the last phase-locked update, 2^-32 cycles
``kp_p``   23         ``FREQ_KP`` of the last phase-locked update
=========  =========  ==================================================

Both clear at reset and when ``servo_en`` is clear. A handover sets ``e_p``
to zero and ``kp_p`` to ``FREQ_KP``, because ``I_f`` then equals the FFW. A
phase-locked update sets them to its own e and ``FREQ_KP``. Other updates
leave them alone.

Every phase-locked update first moves the proportional difference into
``I_f`` and then forms ``i_try`` from the new value::

   d_f = sat64(gain(kp_p, e_p) - gain(FREQ_KP, e_p))
   I_f = sat64(I_f + d_f)

This ``I_f`` is also the value kept when the integration is held. Because the
update of epoch E uses the active bank of cycle E + 1, the transfer is made
by the first phase-locked update after a commit that changed ``FREQ_KP``
(``commit_applied`` in cycle E + 1), and d_f is zero while ``FREQ_KP`` stays
the same. When e equals the ``e_p`` of the previous update, ``ffw_raw`` is
exactly the value the old gain would have given, so the FFW moves only by
k_f at the commit epoch, and not at all when k_f is zero. The FFW limits and
the saturation of ``I_f`` still apply.

A commit made in FLL or in holdover has no effect, because the servo returns
to PLL only through a handover, which clears ``e_p``. A change of
``FREQ_KI`` needs no transfer, because it acts only on the next k_f. A change
of ``TIME_KP`` or ``TIME_KI`` leaves ``I_t`` and ``trim`` unchanged, and the
new gains are used from the next new offset, which can be the offset of the
commit epoch itself.

Lock status
^^^^^^^^^^^

Each phase-locked update judges the lock after the loops, with magnitudes
formed exactly (``|e|`` on 33 bits, ``|o_last|`` on 65 bits) and ``o_last``
already updated by this epoch. The update is outside the lock when either
condition holds:

* ``|e|`` > ``UNLOCK_PH_THR``
* ``time_en`` is set and ``|o_last|`` > ``UNLOCK_OFS_THR``

It is inside the lock when ``|e|`` < ``LOCK_PH_THR`` and, with ``time_en``
set, ``|o_last|`` < ``LOCK_OFS_THR``.

Outside clears ``locked`` and ``lock_cnt``. Inside increments ``lock_cnt``
(saturating at 255) and sets ``locked`` when the new count is at least
``LOCK_CNT``. Otherwise ``lock_cnt`` clears and ``locked`` keeps its value.

The alignment status follows with the new ``locked``. When ``locked`` is clear
or ``|r|`` > ``UNALIGN_THR``, ``aligned`` and ``algn_cnt`` clear. When
``|r|`` < ``ALIGN_THR``, ``algn_cnt`` increments (saturating at 255) and ``aligned``
sets when the new count is at least ``LOCK_CNT``. Otherwise ``algn_cnt``
clears and ``aligned`` keeps its value.

Status outputs
^^^^^^^^^^^^^^

===================  =====  ===============================================
Signal               Width  Value
===================  =====  ===============================================
``sts_servo_state``  3      State code
``sts_locked``       1      ``locked``
``sts_aligned``      1      ``aligned``
``sts_ref_ok``       1      ``ref_ok`` judged at the last epoch
``sts_ffw``          40     ``ffw``
``sts_trim``         40     ``trim``
``sts_phase_err``    32     e of the last phase-locked update
``sts_residue``      32     r of the last epoch
``sts_switchover``   1      Pulse in cycle E + 64 of a switchover update
===================  =====  ===============================================

FFW output
^^^^^^^^^^

The output keeps the last value the PLL accepted (zero after reset). In every
cycle where ``m_ffw_valid`` is low or ``m_ffw_ready`` is high, the next cycle
offers the current ``ffw`` on ``m_ffw_data`` and raises ``m_ffw_valid`` if it
differs from the last accepted value, counting a transfer in the present
cycle. While a transfer waits, the data holds. A new FFW is therefore offered
from cycle E + 65 when no transfer is waiting, and at once after the
handshake otherwise. Because every update obeys ``FFW_DMAX`` against the one
before, a value offered after k epochs of waiting differs from the accepted
one by at most k x ``FFW_DMAX``, except after a change to FREE.

Reconfiguration
~~~~~~~~~~~~~~~

A gain change transfers the proportional difference into the frequency
loop's integrator so the FFW holds at the commit epoch (see Gain changes). The
time loop keeps its trim integrator and uses the new gains from the next
offset. A change of the reference's PHY latency or delayAsymmetry, and a
switchover to a qualified candidate, become a known pending step. The TOD is
slewed by that amount at part of the slew limit while every timestamp carries
the part still to come, and the exchange removes that stored part. The
offsets seen by the time loop therefore stay continuous across the commit,
lock holds, and the outlier gates are not disturbed.

Pending step in the TOD
^^^^^^^^^^^^^^^^^^^^^^^

``mto_tod`` keeps ``pstep_rem`` (signed 64 bits, 2^-32 ns), the movement of
the TOD still to come. From cycle k to k + 1, with the first matching row:

=====================  ==========================================  ==========
Condition in k         ``pstep_rem`` in k + 1                      pshare(k + 1)
=====================  ==========================================  ==========
``s_pstep_valid``      sat64(pstep_rem + ``s_pstep_add``)          0
``s_step_valid``       pstep_rem                                   0
otherwise              pstep_rem - pshare(k + 1)                   clamp(pstep_rem, Cp)
=====================  ==========================================  ==========

Cp = max(1, floor(``SLEW_MAX`` x 2^(15-N))) in 2^-32 ns, with ``SLEW_MAX``
of cycle k. Cp x 2^16 is half of the per-cycle slew limit C (rounded down at
N = 16), except for ``SLEW_MAX`` = 1 at N = 16, where it equals C.

pshare(k) reaches the same leading value as the loop's share of cycle k + 1
(see Commands), and that loop share is limited to C - \|pshare(k) x 2^16\|,
with C of cycle k, or to zero when this is negative. The two together
therefore never move the TOD by more than ``SLEW_MAX`` in any 2^N consecutive
cycles, and the loop keeps at least C - Cp x 2^16 while a pending step drains.
The pending share joins one cycle after a loop share formed in the same cycle,
so that the loop's limit comes from a register. For the same reason a pending
share formed in the cycle before ``SLEW_MAX`` is lowered still uses the old
Cp, and in the windows that contain the change the larger of the two values is
the bound.

A step leaves the pending step in place. Firmware forms a step from
``OFFSET``, which already excludes the pending step, so the pending step is
still owed after the step.

``s_pstep_valid`` comes from ``mto_regs`` in the same cycle as ``s_step_valid``
would (cycle E + 2). ``tod_la_pstep`` in cycle k is floor(P(k) / 2^16), saturated to
48 bits signed (2^-16 ns), with

   P(k) = pstep_rem(k - 4) + pshare(k - 7) + pshare(k - 6) + pshare(k - 5)
   + pshare(k - 4)

P(k) is the movement still to come after L(k), with every command up to cycle
k - 5 included. A step in cycle k - 5 is the last one that reaches L(k), so
with ``s_pstep_valid`` in cycle v, L(v + 5) is both the first value of the new
generation and the first whose pending step includes ``s_pstep_add``.
``hist_pstep`` is ``tod_la_pstep`` of 28 cycles earlier, so it belongs to
``hist_tod``.

Timestamps carry the pending step
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every RX record to the exchange carries in ``MTO_RXR_PSTEP`` the
``hist_pstep`` that came with the TOD its timestamp was formed from, and
every TX record carries in ``MTO_TXR_PSTEP`` the ``tod_la_pstep`` that came
with the lookahead value that stamped its SFD. The host record FIFOs do not
carry it.

Forming the pending step
^^^^^^^^^^^^^^^^^^^^^^^^

At a commit applied at epoch cycle E, ``mto_regs`` forms the amount from the
old active bank and the shadow bank being applied, with every field read as
it is in cycle E. Let r be the new ``REF_PORT``, and Δrx, Δtx and Δa the
changes of ``RX_LAT[r]``, ``TX_LAT[r]`` and ``ASYM[r]`` (new minus old, exact,
2^-16 ns). The measured offset of port r moves by

   s = floor((Δtx - Δrx) / 2) - Δa

and the TOD must move by -s to follow it. Because the exchange rounds the
mean path delay down, an offset after the change can still differ by one LSB
(2^-16 ns) from the one before it when Δrx + Δtx is odd, depending on the
parity of each sample.

==========================================  =================================
Commit                                      ``m_pstep_add`` (2^-32 ns)
==========================================  =================================
``REF_PORT`` unchanged                      -s x 2^16
``REF_PORT`` changed, qualified switchover  sat64(-(s + o_c - o_r) x 2^16)
``REF_PORT`` changed, not qualified         none (``m_pstep_valid`` stays low)
==========================================  =================================

A switchover is qualified when, in cycle E, the old active
``CAND_CTRL.enable`` is set, the old active ``CAND_CTRL.port`` equals the new
``REF_PORT``, the new ``MASTER_ID`` and ``MASTER_PORT`` equal the old active
``CAND_MASTER_ID`` and ``CAND_MASTER_PORT`` (the offset was measured against
that master), ``PORT_STS.phase_ok`` of the new ``REF_PORT`` is set, the
candidate channel has an accepted offset that has not aged out
(``sts_cand_valid``), and the reference channel has one too
(``sts_ref_valid``). With ``EXCH_TIMEOUT`` not zero, a candidate whose
offsets stopped is therefore not qualified once its last offset has aged out.
The flags of cycle E include the ageing at every earlier epoch but not at E
itself. o_c and o_r are the last accepted offsets of the candidate channel
and of the reference channel in cycle E (``sts_cand_ofs`` and ``sts_ofs``).
With ``REF_PORT`` unchanged, \|s\| is below 2^34, so the amount always fits
in 64 bits.

``commit_handover`` is a pulse in cycle E + 1, with ``commit_applied``, for
every qualified switchover, even when its amount is zero. ``m_pstep_valid`` is
a pulse in cycle E + 2, one cycle after ``commit_applied``, with
``m_pstep_add`` in the same cycle, and it is raised only when the amount is not
zero. ``m_step_valid`` of a commit that carries ``COMMIT.step`` comes in the
same cycle, and the TOD holds the generation back by one cycle to match, so
the first leading value of the new generation has the step, the new pending
step and the new latencies together.

The amount is pipelined as follows:

==============  ===========================================================
Cycle           Work
==============  ===========================================================
Every cycle,    Δrx, Δtx and Δa of the shadow ``REF_PORT`` against the next
first stage     value of the active bank
Every cycle,    -2s = 2Δa - Δtx + Δrx + d0, with d0 the low bit of
second stage    Δtx - Δrx, so that -s is exact after one arithmetic shift
E               Qualification and ``commit_handover`` from the flags. The
                sum o_r - o_c - s in carry-save form and its low 33 bits,
                with both offsets taken as zero when ``REF_PORT`` is
                unchanged
E + 1           High 33 bits, saturation and the zero test
==============  ===========================================================

The free-running stages hold the amount of cycle E because their inputs do
not move in the two cycles before an apply. A shadow write and the commit
request after it are two cycles apart, the request is accepted at least one
cycle before its epoch, and two applies are at least two cycles apart. The
bound checker asserts this. The 66-bit sum is split across cycles E and
E + 1 because in one cycle, with the saturation behind it, it leaves too
little of the 2.56 ns cycle for a path that starts in ``mto_exch``.

Switchover
^^^^^^^^^^

You qualify a new reference on the candidate channel while the servo follows
the old one, and then commit ``REF_PORT`` (with ``MASTER_ID`` and
``MASTER_PORT`` of the new master) in one commit. An update is a switchover
when ``servo_en`` is set, the update starts in PLL and ``commit_handover`` is
high in cycle E + 1. Before the phase error is formed, the servo rebases the
phase setpoint so that the phase error and the FFW hold:

   sp = (sp + ph[r] - ph[r_old]) mod 2^32

Both phases are those of cycle E, r is ``cfg_ref_port`` in cycle E + 1 and
r_old the one in cycle E. When ``ph_ok`` of r_old is low in cycle E, its
phase is not trusted and the rebase keeps the error of the last phase-locked
update instead (sp = (ph[r] + ``e_p``) mod 2^32). ``mto_regs`` qualifies a
switchover only with ``ph_ok`` of r high in cycle E. The update then runs as usual on port r, so it
takes ``ph``, ``ph_ok``, ``link``, ``stopped``, ``in_range`` and the phase
sample flag of port r. e equals the error against r_old, or ``e_p`` when the
phase of r_old is not trusted, the alignment adds
to the rebased ``sp``, and a holdover entry or a hold keeps the rebased
``sp``. The switchover itself changes nothing else. The state stays PLL unless
the usual rules leave it, ``locked``, ``aligned`` and the gap counts are not
cleared, and ``exch_reseed`` is not pulsed. ``sts_switchover`` pulses in
cycle E + 64 and sets ``IRQ_STATUS.switchover``. The reference channel
restarts on the new port (see Gates) and the offset difference is removed by
the pending step.

``commit_handover`` has no effect on an update that starts in FREE, FLL or
HOLD, or on an update whose commit clears ``servo_en``. Such an update judges
the reference port of cycle E, and ``sts_ref_ok`` reports that port. A
``REF_PORT`` change that is not a switchover restarts acquisition, as
in the States table. An update in PLL or HOLD goes to FLL as a holdover exit
does, with the FFW, ``I_f`` and ``I_t`` unchanged, and pulses
``exch_reseed``. An update in FLL still uses the old port, and the port of
cycle E + 1 is used from the next epoch on.

Merge windows and the SDC
^^^^^^^^^^^^^^^^^^^^^^^^^

The Gray counter copies and the DDMTD samplers are timed together. The SDC
bounds the minimum and maximum delay from the ``clk`` pins to the first RX
synchronizer flops of both copies, relative to the DDMTD sampler paths, to
within T/8 at every corner, which keeps the merge windows' margin.

The phase of a port is measured between two sampler flops, so the difference
between the ``rx_clk`` path and the ``clk`` path into them, with the ``hclk``
skew between the two flops, is a constant error in every timestamp of the
port. It changes with the corner, so ``RX_LAT`` cannot trim it out. This
difference must stay within T/512 (5 ps), a tenth of the 50 ps timestamp
budget, at every corner. Each Gray copy bound is one timing path that holds
both clock arrivals, so it needs no such rule, and its margin of about T/8
dwarfs the 5 ps that the sampler difference can add to the measured phase.

Registers and commit
~~~~~~~~~~~~~~~~~~~~

``mto_regs`` is the APB4 completer and holds the shadow and active banks, the
commit control, the TOD snapshot, the saturating counters and the interrupt
status. The register map is ``registers.csv``. The active bank leaves the
unit as named ``cfg_*`` signals with the widths of their fields, including
``cfg_cand_en``, ``cfg_cand_port`` and ``cfg_cand_master_id`` (80 bits, as
``cfg_master_id``). ``mto_regs`` also drives ``cfg_gen`` (the low 8 bits of
``GEN``), ``m_step_valid`` and the step amount, and forms the pending step of
each commit (``mto_regs_pstep``).

======================  ====  ==========  ======================================
Signal                  Dir   Width       Meaning
======================  ====  ==========  ======================================
``epoch``               in    1           Epoch pulse from the servo
``cfg_*``               out   per field   Active bank
``cfg_gen``             out   8           Active generation
``commit_applied``      out   1           Pulse in the cycle after an applied
                                          commit
``m_step_valid``        out   1           Pulse in cycle E + 2 of the commit
                                          epoch E, one cycle after
                                          ``commit_applied``, when
                                          ``COMMIT.step`` was set
``m_step_sec``          out   48          Step seconds, signed
``m_step_ns``           out   30          Step nanoseconds
``m_step_frac``         out   16          Step fraction in 2^-16 ns
``commit_handover``     out   1           Pulse with ``commit_applied`` for
                                          a qualified switchover
``m_pstep_valid``       out   1           Pending step, in cycle E + 2 of
                                          the commit epoch E
``m_pstep_add``         out   64          Pending step amount in 2^-32 ns,
                                          signed
``tod_*``               in    48, 30, 32  Current TOD for ``SNAP``
``sts_*``               in    various     Status register sources
``sts_ffw_wait``        in    1           ``m_ffw_valid`` high and
                                          ``m_ffw_ready`` low, driven in
                                          ``mto_top``
``sts_ofs``             in    64          Reference channel's last accepted
                                          offset (also o_r)
``sts_cand_valid``,     in    1           The candidate and the reference
``sts_ref_valid``                         channel have an offset that has
                                          not aged out
``sts_cand_ofs``        in    64          Candidate channel's last accepted
                                          offset (o_c)
``sts_cand_mpd``        in    32          For ``CAND_MPD``
``pstep_rem``           in    64          Pending step still to come, for
                                          ``PSTEP_HI`` and ``PSTEP_LO``
``sts_switchover``      in    1           Pulse from the servo, sets
                                          ``IRQ_STATUS.switchover``
``cnt_inc_port``        in    16 x P      Per-port counter increments
``cnt_inc_exch``        in    10          Exchange counter increments
``cand_cnt_inc``        in    10          Candidate channel counter
                                          increments
``rx_fifo_data``        in    123 x P     RX record FIFO head (``MTO_HREC_*``)
``rx_fifo_level``       in    7 x P       RX record FIFO level
``rx_fifo_pop``         out   P           Pop the RX record FIFO
``tx_fifo_*``           both              Same for the TX record FIFOs
``irq``                 out   1           Interrupt, level high, from a
                                          flop
======================  ====  ==========  ======================================

Bus timing
^^^^^^^^^^

The address is decoded and the read data are registered in the setup phase
(``s_apb_psel`` high, ``s_apb_penable`` low). A read therefore returns the
state of the setup cycle. The decode is the combinational submodule
``mto_regs_decode``, and ``mto_regs`` holds its results in flops. Every side
effect (a shadow write, a commit request, a capture, a record pop, an
interrupt clear or enable write) takes place at the end of the access phase.
``s_apb_pready`` is the inverse of ``rst``, so a transfer never waits once
reset has been released.

``s_apb_pslverr`` is raised in the access phase in these cases, and the
transfer then changes nothing:

* the address is outside the map. This includes addresses with
  ``s_apb_paddr[1:0]`` not zero, the gaps between registers, and the rows of
  ports at or above ``NUM_PORTS``;
* a write to a read-only register;
* a write to a shadow register, or a commit request, while
  ``COMMIT_STS.pending`` is set. The pending state is taken in the access
  cycle.

A read outside the map returns zero. Reserved bits read as zero and ignore
writes. On shadow registers every byte lane is written only when its
``s_apb_pstrb`` bit is set. ``COMMIT.commit`` and ``SNAP.capture`` act only
when ``s_apb_pstrb[0]`` is set. ``s_apb_pprot`` is not used.

Commit
^^^^^^

Each shadow field is range checked every cycle and the result is registered.
Because an access phase never directly follows another, the registered result
always includes the last shadow write when a commit request arrives. A
refused commit sets ``COMMIT_STS.refused`` and writes the word offset of the
lowest failing register to ``COMMIT_STS.field``. It does not raise
``s_apb_pslverr``. An accepted request clears ``refused``, ``applied`` and
``field``, sets ``pending`` and stores ``COMMIT.step`` with it.

A pending request is applied in the next ``epoch`` cycle. A request accepted
in an epoch cycle waits for the following epoch. With the epoch pulse in
cycle e:

=========  ==============================================================
Cycle      Effect
=========  ==============================================================
e          The old active bank and generation are still seen
e + 1      New active bank, ``cfg_gen`` and ``GEN`` incremented,
           ``commit_applied`` high for one cycle, ``pending`` clear and
           ``applied`` set. ``commit_handover`` is high for this cycle
           for a qualified switchover.
e + 2      ``m_step_valid`` when ``COMMIT.step`` was set, and
           ``m_pstep_valid`` and ``m_pstep_add`` when the commit has a
           pending step (see Forming the pending step)
=========  ==============================================================

``m_step_sec``, ``m_step_ns`` and ``m_step_frac`` hold the active ``STEP_*``
values at all times, so you only sample them with ``m_step_valid``.

Both banks reset to the reset column of the table. ``DGL_WIN`` resets to
2^(N-6) of the built N, which is the window the closed-loop tests use,
so every build works from reset:

=====  ====  ====  ====  ====  ====  ====  ====
N      10    11    12    13    14    15    16
=====  ====  ====  ====  ====  ====  ====  ====
Reset  16    32    64    128   256   512   1024
=====  ====  ====  ====  ====  ====  ====  ====

Status, snapshot and interrupt
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The status registers (``SERVO_STS`` to ``CAND_MPD``, ``PORT_STS``,
``FDET``, ``PSTEP_HI`` and ``PSTEP_LO``) read their inputs as they are in the
setup cycle. ``CAND_STS.valid`` is ``sts_cand_valid``. ``CAND_STS.count`` is
kept in ``mto_regs_cnt``. It increments, saturating at 255, in every cycle in
which ``cand_cnt_inc`` bit 7 (OFFSETS) is high, and clears in every other
cycle in which ``sts_cand_valid`` is low, so it counts the accepted candidate
offsets since the channel last restarted or its offset last aged out. A
``SNAP.capture`` write copies ``tod_sec``, ``tod_ns`` and ``tod_frac`` in its
access cycle, which is the TOD before any step applied in that cycle.

The interrupt status is kept in ``mto_regs_irq``. Its sources are taken
without a register stage from these signals:

=========================  ==================================================
Status bits                Source
=========================  ==================================================
``lock`` to                Edges of ``sts_locked``, ``sts_aligned`` and
``holdover_exit``          ``sts_servo_state`` == 3, each against its own
                           copy from the previous cycle. The copies reset
                           to zero, which is the reset state of the servo
``switchover``             ``sts_switchover``
``commit_applied``         ``epoch`` with ``COMMIT_STS.pending`` set
``commit_refused``         A commit request with the registered range check
                           failing
``stale_fup`` to           ``cnt_inc_exch`` bits 1 to 5
``ofs_outlier``
``ffw_wait``               ``epoch`` with ``sts_ffw_wait``
``ref_range``              ``sts_in_range`` of ``cfg_ref_port`` low
``rx_nonempty``,           ``rx_fifo_level`` and ``tx_fifo_level`` not zero
``tx_nonempty``
``rx_overflow``,           ``cnt_inc_port`` bits 16p + 1 and 16p + 10
``tx_overflow``
=========================  ==================================================

Each status register takes ``(status & ~clear) | set`` at every edge, where
clear holds the written ones of a status write in its access phase. ``irq``
is the OR of status and enable over both pairs of registers, registered once.

Counters
^^^^^^^^

Each counter increments by one for every cycle in which its ``cnt_inc_port``,
``cnt_inc_exch`` or ``cand_cnt_inc`` bit is high, and stays at 0xFFFFFFFF
once there. Port p uses bits ``cnt_inc_port[16*p+k]`` for k = 0 to 12 (see
the counter table in ``interface.rst``), ``XCNT[k]`` uses ``cnt_inc_exch[k]``
and ``CXCNT[k]`` uses ``cand_cnt_inc[k]``, for k = 0 to 9. Slots 13 to 15 of
every port have no counter, read as zero without an error, and ignore their
increment bits, so you can read a port's block of 16 words in one sweep. They
are read-only like the other counters.

Record windows
^^^^^^^^^^^^^^

``rx_fifo_data`` and ``tx_fifo_data`` are the head entries of the record
FIFOs (``MTO_HREC_*``) and the windows format them as in ``interface.rst``.
An entry counts as present when its FIFO level is not zero. The ``coarse``
bit is always zero in the TX window. A read of word 3 pops the entry with a
one-cycle ``rx_fifo_pop`` or ``tx_fifo_pop`` pulse in the access phase, but
only when the entry was present in the setup cycle. The next transfer can
therefore read the new head at once. Reads of words 0 to 2, reads of an empty
window and writes never pop.

Map generation
^^^^^^^^^^^^^^

``rtl/mto_regmap.vh`` (offsets, field positions, reset values, range checks
and the shadow bank layout), ``sw/mto_regs.h`` (the C header for firmware)
and ``dv/unit/tb_regs_exp.svh`` (the expectations of the unit testbench) are
generated from ``registers.csv``. After you change the table, run the
following from the repository root and commit the three files with it::

   python3 scripts/gen_regs.py

Shadow registers must stay contiguous, one block of global registers and one
block per port, because the generator lays the banks out by word.

A reset value can be an expression of the parameters with ``+``, ``-``,
``*``, ``^`` (power) and parentheses, such as ``2^(DDMTD_LOG2N-6)`` for
``DGL_WIN``. The Verilog map evaluates it with the parameters of the
instance, and the C header gives it as a macro of the parameter
(``MTO_DGL_WIN_WIN_RESET(n)``, with n = N). The generator stops when the
value does not fit the field or its range for a legal parameter value.
