Telemetry packets and time
==========================

The demodulator's output unit (``rtl/tlm_output/``, top module
``mbt_tlm_output``) turns the on-time symbols of the demodulator into 8-bit
soft decisions, packs them into symbol packets, writes status and event
packets, and sends all of them on the 64-bit AXI4-Stream. It keeps the time
of day from the PPS input with the receiver's ``mbt_timestamp``, so the time
fields and the PPS rules are exactly those of the receiver's records page.

The unit has these parts:

* ``mbt_timestamp`` (the receiver's) keeps the time.
* ``mbt_tlm_soft`` rounds and saturates each on-time symbol to 8 bits per
  dimension.
* ``mbt_tlm_symbol_packer`` opens and closes symbol packets, packs the soft
  values into beats and writes them into the symbol FIFO.
* ``mbt_tlm_symbol_fifo`` holds symbol packets in a RAM behind ``mbt_ram_sp``
  and keeps a reservation for the open packet.
* ``mbt_tlm_record_builder`` writes status and event packets into the
  receiver's ``mbt_record_fifo``.
* ``mbt_tlm_queue_arbiter`` gives the transmitter's read port to one queue
  for a whole packet at a time.
* ``mbt_axis_tx`` (the receiver's) drives the stream.

Packets
-------

Every packet is a sequence of 64-bit beats and leaves as one AXI4-Stream
packet, with ``m_axis_tlast_o`` high on its last beat. Beat 0 is a header and
beat 1 carries the time. Fields are unsigned unless the table says signed, and
reserved bits are zero. The top 30 bits of the header have the same layout in
every packet type.

=======  ==============  ==========================================================
Bits     Field           Value
=======  ==============  ==========================================================
63:60    ``TYPE``        ``tlm_packet_e``: 4 symbol, 5 status, 6 event
59:50    ``BEATS``       beats in the packet, header included
49:34    ``SEQUENCE``    sequence number of the packet's queue (see Queues), 0 for
                         the first admitted packet after reset, one more for every
                         admitted packet, wrapping at 2^16
=======  ==============  ==========================================================

The time beat is the receiver's:

======  ================  =========================================================
Bits    Field             Value
======  ================  =========================================================
63:32   ``SECONDS``       ``timestamp_t.seconds``
31      ``FREE_RUNNING``  ``timestamp_t.free_running``
30      reserved
29:0    ``TICKS``         ``timestamp_t.ticks``
======  ================  =========================================================

Symbol packet
~~~~~~~~~~~~~

A symbol packet holds ``COUNT`` consecutive symbols, 1 to N. It has a header,
the time of its first symbol, D = ceil(``COUNT`` / P) data beats and a
trailer, so ``BEATS`` = D + 3. P is the number of symbols a beat holds: 8 for
BPSK and 4 for QPSK.

Header (beat 0):

=======  ================  ========================================================
Bits     Field             Value
=======  ================  ========================================================
63:60    ``TYPE``          4
59:50    ``BEATS``         D + 3
49:34    ``SEQUENCE``      symbol queue sequence number
33       ``MODULATION``    ``tlm_mod_e`` latched at open: 0 BPSK, 1 QPSK
32:22    ``COUNT``         symbols in the packet, 1 to 1,024
21:19    ``CLOSE``         why the packet closed (table below)
18:16    reserved
15:0     ``DROPPED``       symbol packets dropped since the previous admitted symbol
                           packet, held at 65,535 when more
=======  ================  ========================================================

Data beats (beats 2 to D + 1) carry the soft values in arrival order. Symbol j
of the packet (j = 0 for the first) sits in beat 2 + floor(j / P):

==========  ============================  =======================================
Modulation  Place of symbol j, k = j % P  Contents
==========  ============================  =======================================
BPSK        bits 8k + 7 : 8k              I soft value
QPSK        bits 16k + 7 : 16k            I soft value
QPSK        bits 16k + 15 : 16k + 8       Q soft value
==========  ============================  =======================================

The first symbol of a beat is therefore in its lowest byte. When ``COUNT`` is
not a multiple of P, the bytes after the last symbol of the last data beat are
zero. For example, a QPSK packet of 6 symbols has data beats 2 and 3, and beat
3 holds symbols 4 and 5 in bits 31:0 with bits 63:32 zero.

Trailer (beat D + 2):

=======  ================  ========================================================
Bits     Field             Value
=======  ================  ========================================================
63:60    ``TYPE``          4
59:50    reserved
49:34    ``SEQUENCE``      as in the header
33       ``MODULATION``    as in the header
32:22    ``COUNT``         as in the header
21:8     reserved
7        ``LOOP_SAT``      ``demod_status_i.loop_sat`` was high
6        ``TIMING_SAT``    ``demod_status_i.timing_sat`` was high
5        ``DEMOD_SAT``     ``demod_status_i.sat`` was high
4        ``BE_ALARM``      ``demod_status_i.be_alarm`` was high
3        ``TIMING_FLAG``   ``demod_status_i.timing_flag`` was high
2        ``SOFT_SAT``      a soft value of this packet saturated
1        ``SLIP``          ``demod_status_i.symbol_slip`` was high
0        ``LOCK_LOW``      ``demod_status_i.carrier_locked`` was low
=======  ================  ========================================================

Bits 7 to 0 other than ``SOFT_SAT`` are set when their condition held in at
least one clock from the clock of the packet's first symbol to its close clock,
both included. A clean packet has a trailer with bits 7:0 all zero.

``CLOSE`` values:

=====  ==============  =============================================================
Value  Name            The packet closed because
=====  ==============  =============================================================
0      FULL            it holds N symbols
1      DISABLED        ``enable_i`` was low
2      SYMBOLS_OFF     ``cfg_i.symbol_enable`` was low
3      LEFT_TRACK      ``state_i`` was not TRACK
4      REQUEST         ``close_i`` was high
5      GAP             no symbol came for 2^20 clocks
=====  ==============  =============================================================

Status packet
~~~~~~~~~~~~~

A status packet has six beats with the values of its inputs in the trigger
clock.

=====  ======  ======================  ===============================================
Beat   Bits    Field                   Value
=====  ======  ======================  ===============================================
0      63:60   ``TYPE``                5
0      59:50   ``BEATS``               6
0      49:34   ``SEQUENCE``            record queue sequence number
0      33:31   ``STATE``               ``state_i``
0      30      ``MODULATION``          ``modulation_i``
0      29      ``ENABLE``              ``enable_i``
0      28      ``PACKET_OPEN``         ``packet_open_o``
0      27:18   reserved
0      17      ``PPS_REJECT``          a PPS edge was rejected since the previous
                                       admitted status or event packet
0      16      reserved
0      15:0    ``DROPPED``             status and event packets dropped since the
                                       previous admitted one, held at 65,535
1      63:0    time                    time of the trigger clock
2      63:0    ``NCO_FREQ``            ``nco_status_i.freq``, signed 48.16
3      63:32   ``NCO_RATE``            ``nco_status_i.rate``, signed
3      31:0    ``RATE_OFFSET``         ``demod_status_i.rate_offset``, signed
4      63:48   ``ESN0``                ``demod_status_i.esn0_db``, signed Q8.8 dB
4      47:32   ``AGC_GAIN``            ``demod_status_i.agc_gain``, signed Q8.8
4      31:16   ``LOCK_METRIC``         ``demod_status_i.lock_metric``, signed Q1.15
4      15:0    ``BE_ERROR``            ``demod_status_i.be_error``, signed
5      63:48   ``SYMBOL_DROPS``        symbol packets dropped since reset, held at
                                       65,535
5      47:32   ``RECORD_DROPS``        status and event packets dropped since reset,
                                       held at 65,535
5      31:6    reserved
5      5       ``BE_ALARM``            ``demod_status_i.be_alarm``
5      4       ``TIMING_FLAG``         ``demod_status_i.timing_flag``
5      3       ``TIMING_SETTLED``      ``demod_status_i.timing_settled``
5      2       ``HANDOVER_DONE``       ``demod_status_i.handover_done``
5      1       ``FLL_CONVERGED``       ``demod_status_i.fll_converged``
5      0       ``CARRIER_LOCKED``      ``demod_status_i.carrier_locked``
=====  ======  ======================  ===============================================

``PACKET_OPEN`` and ``RECORD_DROPS`` are the values in the trigger clock,
before any drop of that clock is counted. ``SYMBOL_DROPS`` comes from the
packer, which runs four clocks behind the inputs, so it may miss the drops of
the last four clocks.

Event packet
~~~~~~~~~~~~

An event packet has three beats. Beat 0 is the status packet's beat 0 with
``TYPE`` = 6 and ``BEATS`` = 3, beat 1 is the time of the trigger clock, and
beat 2 holds the transition:

======  ==========  ==================================================
Bits    Field       Value
======  ==========  ==================================================
63:12   reserved
11:8    ``CAUSE``   ``event_i.cause`` (``tlm_cause_e``)
7:6     reserved
5:3     ``FROM``    ``event_i.from``
2:0     ``TO``      ``event_i.to``
======  ==========  ==================================================

``STATE`` in beat 0 is ``state_i`` in the trigger clock. The sequencer's
state register changes with its event, so ``STATE`` may still show ``FROM``.

Symbol packets
--------------

Soft decisions
~~~~~~~~~~~~~~

A symbol is a clock in which ``symbol_i.valid`` and ``symbol_i.on_time`` are
both high. Its soft values are the I and Q components shifted right by
``cfg_i.soft_shift``, rounded half to even and saturated to 8 bits signed.
For example, with a shift of 6 an I of 416 (6.5 units) gives 6 and an I of
480 gives 8, and any I of 8,160 or more gives 127. A value counts as
saturated when its quotient before rounding lies outside -128 to 127, or when
it rounds up past 127, so a quotient of -128.5 gives -128 and counts as
saturated. Every symbol is rounded,
whatever the state, and ``soft_sat_o`` pulses once for every symbol whose I
(BPSK) or I or Q (QPSK) saturated, with the modulation of ``modulation_i`` in
the symbol's clock. Symbols must come at least 16 clocks apart, which the
demodulator keeps with a wide margin (at least 150 clocks).

Opening and closing
~~~~~~~~~~~~~~~~~~~

All rules below are judged on the values at the unit's ports in one clock.
The unit delays them together, so it acts on them a few clocks later, but
never changes the outcome.

A symbol is taken when ``state_i`` is TRACK, ``enable_i`` is high and
``cfg_i.symbol_enable`` is high. Every taken symbol joins a packet. When no
packet is open, the symbol opens one, and that clock is the packet's open
clock. At open the unit latches ``modulation_i`` and N =
``cfg_i.packet_symbols`` (values below 64 act as 64, above 1,024 as 1,024),
and the packet is either admitted or dropped (next section). Later symbols
join it until it closes. A packet closes in the first clock, from its open
clock on, in which one of these holds:

* the symbol of that clock makes ``COUNT`` equal to N (``FULL``),
* ``enable_i`` is low (``DISABLED``),
* ``cfg_i.symbol_enable`` is low (``SYMBOLS_OFF``),
* ``state_i`` is not TRACK (``LEFT_TRACK``),
* ``close_i`` is high (``REQUEST``),
* 2^20 clocks have passed since the clock of its last symbol (``GAP``).

When several hold in one clock, the first in this list gives ``CLOSE``. A
symbol and a close in one clock go together: the symbol joins the packet and
the packet closes after it. Only ``close_i`` can meet a taken symbol, since
the other conditions stop the symbol from being taken. A symbol that opens a
packet in a clock with ``close_i`` high therefore makes a packet of one
symbol that closes in its own open clock.

A close request meets a packet boundary as follows. When ``close_i`` is high
and no packet is open, a taken symbol makes a one-symbol packet that is
dropped whole and counted in ``DROPPED``, because a restart is waiting. So
once ``packet_open_o`` is low in a clock with ``close_i`` high, no symbol
from that clock on reaches the stream until ``close_i`` falls.

The gap rule only bounds a packet's life when the demodulator stops
producing symbols in TRACK. At the lowest symbol rate (1 ksym/s, 600,000
clocks a symbol) it never fires.

Header written last
~~~~~~~~~~~~~~~~~~~

At open, the packet reserves N_max = D_max + 3 beats in the symbol FIFO, with
D_max = ceil(N / P), and the slot starts at the FIFO's write address. The
time of the first symbol goes in slot beat 1. Each data beat is written to
its place in the slot as soon as its P symbols are in. At close the unit
writes the partly filled data beat (if any), the trailer and the time beat,
and then the header, in that order. The header carries the true ``COUNT`` and
``BEATS``. The header write makes the packet visible to the read side with
exactly ``BEATS`` beats, and returns the other N_max - ``BEATS`` beats of the
reservation, so the next packet's slot starts right after this one's trailer.

``packet_open_o`` is high from the clock after a taken symbol reaches the
unit's input until the header of its packet is written, and it covers the
symbols still in the unit's pipeline (four clocks). A symbol taken in a clock
with ``close_i`` high does not raise it. A dropped packet holds it high while
it is open. After a close, it falls within 16 clocks of the close clock, and
with ``close_i`` held high it stays low.

Admission and drops
~~~~~~~~~~~~~~~~~~~

A packet is admitted in its open clock when the symbol FIFO has at least
N_max free beats at the start of that clock, and the closing writes of the
previous packet are finished. Otherwise it is dropped whole: it still opens,
takes its symbols and closes by the same rules, but nothing of it is written.
A dropped packet adds one to the drop count at its open clock, and
``symbol_drop_o`` pulses five clocks after that open clock.

An admitted packet takes the next symbol sequence number, and its header
takes the drop count as it stood at its open clock, after which the count
restarts from zero. The count holds at 65,535. Every taken symbol is thus in
exactly one admitted or dropped packet, and the sum of ``DROPPED`` over the
admitted packets plus the count still pending equals the dropped packets.

The closing writes of a packet take at most 12 clocks after its close clock,
because the symbol FIFO grants a waiting write within two clocks. The
demodulator's symbols come at least 150 clocks apart, so a drop because the
previous packet is still closing needs a packet that closes early less than
12 clocks before a symbol in TRACK. The gap rule is the only normal cause of
that.

Life of a packet
~~~~~~~~~~~~~~~~

An open packet holds at most N symbols, and at most 2^20 clocks pass between
two of its symbols or between its last symbol and its close, so it closes at
most 1,024 x 2^20 clocks after its open clock. Its header is written within
12 more clocks. The read side never waits on an open packet, so the life of
a packet only delays its own symbols.

Status and event packets
------------------------

An event trigger is a clock with ``event_i.valid`` high and
``cfg_i.event_enable`` high. A status trigger is a clock with
``cfg_i.status_enable`` high and either a pulse on ``status_req_i`` or the
interval ending. For the interval the unit keeps the number of
symbols left. It loads ``cfg_i.status_interval`` in the first clock after
reset, in every clock in which ``cfg_i.status_enable`` is low or
``cfg_i.status_interval`` is zero, and when an interval ends. Every symbol
takes one off, and the symbol that finds one left ends the interval in its
clock. A symbol in a clock that loads the count is not counted, and a new
``status_interval`` takes effect when the current interval ends. A request
and the end of an interval in one clock make one status packet.

Each trigger captures the time and all its fields in its own clock. The unit
has one waiting place for an event and one for a status packet. A trigger
that finds its place taken is dropped whole and counted. When both places
are taken, the older trigger is served first, and an event before a status
packet of the same clock. Each waiting trigger asks the record FIFO for room
for the whole packet, with the receiver's admission: the packet is admitted
when the FIFO has at least ``BEATS`` free beats, and is otherwise dropped
whole and counted. The builder never waits for room. A place is free again
within 32 clocks of its trigger, so two triggers of one kind that are 32 or
more clocks apart are never dropped for this reason.

An admitted status or event packet takes the next record sequence number, and
its header takes the drop count and the PPS reject flag as they stood before
the admission clock, after which both restart. Drops in the admission clock
count towards the next packet. ``record_drop_o`` pulses two clocks after the
trigger clock of a trigger dropped for a taken place, and in the clock after a
refused admission.

A status request while a symbol packet is open makes a status packet in the
record queue as usual. It leaves as soon as the transmitter is between
packets, ahead of the open symbol packet.

Queues and the stream
---------------------

There are two queues: the symbol FIFO for symbol packets and the record FIFO
for status and event packets. Each has its own sequence number, and the time
beats order the two.

The arbiter takes closed packets from the two queues in turn. When the
transmitter's read port is between packets, the arbiter offers it to one
queue. If that queue has a closed packet, the arbiter reads the whole packet
from it and then offers the port to the other queue first. If it has none, it
offers the port to the other queue in the next clock. The arbiter switches
only at a packet boundary, so the stream never mixes two packets, and a
packet is only started once all of its beats are in the RAM, so the stream
never waits on a writer in the middle of a packet.

The stream follows the receiver's rules: once ``m_axis_tvalid_o`` is high,
``m_axis_tdata_o`` and ``m_axis_tlast_o`` hold until a clock with
``m_axis_tready_i`` high, and ``m_axis_tvalid_o`` stays high until then. It
is low in reset and in the first clock after it. Every admitted packet leaves
exactly once, and each queue's packets leave in admission order, so
``SEQUENCE`` goes up by one from packet to packet of the same type family
(symbol, or status and event). A gap in ``SEQUENCE`` never happens.

With ``m_axis_tready_i`` high and only one queue holding packets, the stream
carries one beat in every clock. A switch of queues costs a few clocks,
and a RAM shared with its writer gives the read at least every other clock.

FIFO sizes
~~~~~~~~~~

==============  =======  ==================================  ========================
FIFO            Beats    RAM                                 Admission
==============  =======  ==================================  ========================
Symbol FIFO     2,048    two 2,048 x 32 arrays behind        reservation of N_max at
                         ``mbt_ram_sp``, one address         open
Record FIFO     128      128 x 64 behind ``mbt_ram_sp``      whole packet
==============  =======  ==================================  ========================

The largest symbol packet is QPSK with N = 1,024, 259 beats, so the symbol
FIFO holds seven of them. The symbol FIFO's RAM has one port. The packer's
writes and the transmitter's reads take turns when both ask in one clock, as
in the record FIFO. A beat read in the admission clock frees its place for the
next clock, not for that admission.

``symbol_level_o`` is the beats reserved by the open packet plus the beats
held for closed packets, and ``record_level_o`` is the record FIFO's level
(admitted beats not yet read). Both count beats in the RAMs only. The
transmitter holds up to three more.

Time
----

``time_o`` and the PPS ports are those of ``mbt_timestamp``. The time of a
symbol is ``time_o`` in the clock in which the symbol is on ``symbol_i``, so
the ``TICKS`` of a packet is the clock at which its first symbol left the
demodulator. The demodulator's pages give the latency from the ADC to that
clock. The time of a status or event packet is that of its trigger clock.

Ports
-----

``mbt_tlm_output`` (parameter ``SYMBOL_DEPTH``, a power of two, 2,048 by
default):

==================  =====  =====================  ===============================================
Port                Dir    Type                   Notes
==================  =====  =====================  ===============================================
clk_i, rst_ni       in     logic                  600 MHz, asynchronous active-low reset
cfg_i               in     tlm_out_cfg_t
modulation_i        in     tlm_mod_e              active setting, latched at open
state_i             in     tlm_state_e            sequencer state
enable_i            in     logic                  ENABLE
close_i             in     logic                  level: close the open symbol packet
packet_open_o       out    logic                  see Header written last
symbol_i            in     tlm_interp_t           on-time symbols
event_i             in     tlm_event_t            sequencer transitions
demod_status_i      in     tlm_demod_status_t
nco_status_i        in     nco_status_t           ``freq`` and ``rate`` used
status_req_i        in     logic                  pulse: one status packet now
pps_i               in     logic                  PPS after the synchronizer
pps_period_i        in     logic [29:0]           as ``period_i`` of ``mbt_timestamp``
pps_window_i        in     logic [29:0]           as ``window_i``
pps_rearm_i         in     logic                  as ``rearm_i``
seconds_load_i      in     logic
seconds_i           in     logic [31:0]
time_o              out    timestamp_t            time of the current clock
pps_accept_o        out    logic                  as in ``mbt_timestamp``
pps_reject_o        out    logic
pps_missing_o       out    logic
symbol_drop_o       out    logic                  pulse: a symbol packet was dropped
record_drop_o       out    logic                  pulse: a status or event packet was dropped
soft_sat_o          out    logic                  pulse: a soft value saturated
symbol_level_o      out    logic [15:0]           symbol FIFO level in beats
record_level_o      out    logic [15:0]           record FIFO level in beats
m_axis_tvalid_o     out    logic
m_axis_tready_i     in     logic
m_axis_tdata_o      out    logic [63:0]
m_axis_tlast_o      out    logic
==================  =====  =====================  ===============================================

``symbol_drop_o``, ``record_drop_o`` and ``soft_sat_o`` come from registers,
and ``packet_open_o`` is an OR of register bits. No stream beat leaves while ``rst_ni`` is low or in the
clock after it, and every input is ignored while ``rst_ni`` is low.

Reuse of receiver modules
~~~~~~~~~~~~~~~~~~~~~~~~~

``mbt_axis_tx`` takes the place and width of the header's beat count as
parameters (``BEATS_LSB`` and ``BEATS_W``, 56 and 4 by default), and
``SEQUENCE_CHECK`` (1 by default) turns off its check that consecutive
packets have consecutive sequence numbers, which does not hold with two
queues. The unit sets 50, 10 and 0. The receiver's instance is unchanged.
``mbt_timestamp``, ``mbt_record_fifo``, ``mbt_round_sat`` and ``mbt_ram_sp``
are used as they are.

Assertions
----------

The concurrent assertions are:

* ``mbt_tlm_symbol_fifo``: reserved and held beats within the depth, no read
  without a closed packet's beat, writes only inside the open reservation,
  admission only when the reservation fits, the header written last with a
  length no larger than the reservation, the read and write addresses in step
  with the counts.
* ``mbt_tlm_symbol_packer``: ``COUNT`` never above N, the gap counter within
  its limit, the life of an open packet within its bound, ``packet_open_o``
  low within 16 clocks of a close, a write request held until granted, and
  symbols at least 16 clocks apart on ``symbol_i``.
* ``mbt_tlm_queue_arbiter``: one queue granted at a time, no switch inside a
  packet, the read port's beat count of a packet equal to its ``BEATS``.
* ``mbt_tlm_output``: the stream handshake (``TVALID`` held, ``TDATA`` and
  ``TLAST`` stable under backpressure), ``TLAST`` exactly on beat ``BEATS``,
  each queue's ``SEQUENCE`` one more than its previous packet, and no
  ``TVALID`` in reset.

Proofs
------

``formal/tlm_symbol_fifo.sby`` proves the symbol FIFO and the packer at small
sizes, each property also present as a concurrent assertion in its harness.

==========  ==========================================  ================  ====================
Task        Harness and sizes                           Engine            Result
==========  ==========================================  ================  ====================
order       ``mbt_tlm_symbol_fifo_props``, DEPTH = 8,   smtbmc yices,     proved unbounded
            slots of 1 to 8 beats, body beats written   k-induction,      (6 s)
            once in any order and the header last       k = 4
            with any true length
life        ``mbt_tlm_packet_life_props``, N up to 9,   abc pdr           proved unbounded
            gap limit 2^2 clocks, writes granted                          (8 s)
            within two clocks
==========  ==========================================  ================  ====================

The ``order`` task follows one watched beat, picked freely among all writes,
and checks that it is read exactly when all beats committed before it have
left, with its data, so a lost, repeated or reordered beat fails it. The
``life`` task shows that an open packet lives fewer than N x 2^GAP_W clocks
and that its closing writes end within 12 clocks. Two ``cover`` tasks reach a
full FIFO, a refused reservation, a short packet committed behind others, both
ports asking, and the longest packet life. The times are those of one run of
SymbiYosys on this file.
