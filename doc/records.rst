Records and time
================

The output unit (``rtl/output/``, top module ``mbt_output``) turns
measurement results, sequencer transitions, acquisition events and host
status requests into records and sends them on the 64-bit AXI4-Stream. It also
keeps the time of day from the PPS input, and every record carries the time at
which its contents were valid.

The unit has four parts:

* ``mbt_timestamp`` counts seconds and clocks and follows the PPS.
* ``mbt_record_builder`` notices the triggers, queues them with their time and
  contents, and writes each record beat by beat.
* ``mbt_record_fifo`` holds the beats in a single-port RAM behind
  ``mbt_ram_sp`` and admits only whole records.
* ``mbt_axis_tx`` reads the FIFO ahead into a prefetch buffer and drives the
  stream from a register.

Records
-------

A record is a sequence of 64-bit beats and leaves as one AXI4-Stream packet,
with ``m_axis_tlast_o`` high on its last beat. Every record starts with a
header beat and a time beat, followed by a body that depends on the type.
Fields are unsigned unless the table says signed, and reserved bits are zero.

Header (beat 0)
~~~~~~~~~~~~~~~

======  ==============  ==============================================================
Bits    Field           Value
======  ==============  ==============================================================
63:60   ``TYPE``        ``record_type_e``: 1 measurement, 2 event, 3 status
59:56   ``BEATS``       number of beats in the record, header included (3 to 6)
55:40   ``SEQUENCE``    sequence number, 0 for the first record after reset, one
                        more for every admitted record, wrapping at 2^16
39:35   reserved
34:32   ``STATE``       sequencer state (``seq_state_e``) in the trigger clock
31:27   reserved
26      ``PPS_REJECT``  a PPS edge was rejected since the previous admitted record
25      ``TIME_LATE``   measurement only: the time of the last set was not found
                        and the time of the trigger clock was used (see Time of a
                        record)
24      ``MEAS_SAT``    measurement only: ``meas_result_t.sat``
23:16   ``SAT``         measurement only: ``meas_result_t.flags`` (``sat_flags_t``).
                        Bits 16 to 23 are ``mixer``, ``cic_comb``, ``cic_gain``,
                        ``comp_fir``, ``halfband1``, ``halfband``, ``prog_fir``
                        and ``agc``, the order of ``FLAGS`` bits 0 to 7
15:0    ``DROPPED``     records dropped since the previous admitted record, held at
                        65,535 when more
======  ==============  ==============================================================

Time (beat 1)
~~~~~~~~~~~~~

======  ================  =========================================================
Bits    Field             Value
======  ================  =========================================================
63:32   ``SECONDS``       ``timestamp_t.seconds``
31      ``FREE_RUNNING``  ``timestamp_t.free_running``
30      reserved
29:0    ``TICKS``         ``timestamp_t.ticks``, clocks since the start of the
                          second
======  ================  =========================================================

Measurement record
~~~~~~~~~~~~~~~~~~

One record per ``meas_result_t`` with ``valid`` high. Beat 2 carries channel 0,
and then each active channel k of 1 to 3 (``active[k]`` set), in increasing
k, has one beat. An inactive channel takes no beat, so the record has
3 + popcount(``active[3:1]``) beats.

====  ======  ==============  ==================================================
Beat  Bits    Field           Value
====  ======  ==============  ==================================================
2     63:60   ``ACTIVE``      ``active``
2     59:44   ``LAST_INDEX``  ``last_index``
2     43:16   reserved
2     15:0    ``POWER_DB``    ``power_db``, signed Q8.8 dB
3+    63:62   ``CHANNEL``     k
3+    61:32   reserved
3+    31:16   ``REL_PHASE``   ``rel_phase[k]``, signed, pi = 2^15
3+    15:0    ``REL_DB``      ``rel_db[k]``, signed Q8.8 dB
====  ======  ==============  ==================================================

For example, with channels 0 and 2 active the record has four beats, and beat
3 has ``CHANNEL`` = 2.

Event record
~~~~~~~~~~~~

An event record is written for every sequencer transition and for every
acquisition event. Its beat 2 starts with a two-bit ``SOURCE``.

A sequencer transition is a clock in which ``seq_state_i`` differs from its
value in the clock before (IDLE after reset). The record has three beats.

====  ======  ==========  ==================================================
Beat  Bits    Field       Value
====  ======  ==========  ==================================================
2     63:62   ``SOURCE``  1
2     61:6    reserved
2     5:3     ``FROM``    state in the clock before
2     2:0     ``TO``      state in the trigger clock (equal to ``STATE``)
====  ======  ==========  ==================================================

An acquisition event is a clock in which ``acq_status_i.event_kind`` is not
``ACQ_EV_NONE``. The record has four beats and copies the fields of
``acq_status_t`` in that clock.

====  ======  =================  =============================================
Beat  Bits    Field              Value
====  ======  =================  =============================================
2     63:62   ``SOURCE``         2
2     61:59   ``EVENT``          ``event_kind``
2     58:43   ``SWEEP_COUNT``    ``sweep_count``
2     42:33   ``PEAK_BIN``       ``peak_bin``
2     32      reserved
2     31:16   ``FRAC_BIN``       ``frac_bin``, signed, 1/64 bin
2     15:0    ``PEAK_LOG2``      ``peak_log2``, Q8.8
3     63:0    ``FREQ``           ``freq``, signed 48.16 NCO units
====  ======  =================  =============================================

Status record
~~~~~~~~~~~~~

A status record is written when the host asks for one (``status_req_i``). It
has five beats with the values of its inputs in the trigger clock.

====  ======  ====================  ==========================================
Beat  Bits    Field                 Value
====  ======  ====================  ==========================================
2     63:0    ``NCO_FREQ``          ``nco_status_i.freq``
3     63:32   ``NCO_RATE``          ``nco_status_i.rate``, signed
3     31:16   ``AGC_GAIN``          ``agc_status_i.gain_log2``, signed Q8.8
3     15:0    ``CN0``               ``cn0_i``, the last C/N0 result
                                    (``CN0_STATUS.CN0``), signed Q8.8 dB-Hz
4     63:48   ``LOCK_METRIC``       ``track_status_i.lock_metric``
4     47:32   ``PHASE_ERROR``       ``track_status_i.phase_error``
4     31:4    reserved
4     3       ``AGC_FROZEN``        ``agc_status_i.frozen``
4     2       ``PLL_LOCKED``        ``track_status_i.pll_locked``
4     1       ``HANDOVER_DONE``     ``track_status_i.handover_done``
4     0       ``FLL_CONVERGED``     ``track_status_i.fll_converged``
====  ======  ====================  ==========================================

Triggers and the queue
----------------------

A trigger is one of the four causes above, seen in one clock. The record type
must also be enabled in ``enable_i`` (bit 0 measurement, bit 1 event, bit 2
status). A trigger of a disabled type is ignored and not counted anywhere.
Every enabled trigger captures, in its own clock, the current time (see
below), the sequencer state and all body fields, so a record shows the inputs
of the trigger clock whatever happens later.

Several triggers can come in one clock, for example a transition and an
acquisition event. They reach the queue in the clock after their trigger clock
(see Latency) and enter a queue of four entries in the fixed order transition,
acquisition event, measurement, status, and records leave in queue order. When
the queue has fewer free entries than triggers reaching it in a clock, the
first ones in that order are queued and the others are dropped whole and
counted in ``DROPPED``. Entries leave the queue at the speed of the builder
(next section), so the queue can only overflow when more than four triggers
come within about 50 clocks, which the sequencer and the acquisition unit do
not do in normal operation.

An entry keeps its place up to and including the clock in which it leaves the
queue, and the place is free for new triggers from the next clock. A refused
record leaves in its admission clock and an admitted one in the clock of its
last write. While a record is written, at most three entries wait behind it.
For example, when a transition, an acquisition event, a measurement and a
status request reach a queue that holds only the record being written, the
first three are queued and the status request is dropped.

Admission and drops
~~~~~~~~~~~~~~~~~~~

The builder takes the oldest entry and asks the FIFO for room for the whole
record. It asks in every clock in which the queue holds an entry and no
admitted record is still being written. After a refusal, and after the last
write of an admitted record, the next entry asks in the clock that follows,
with no idle clock between. If the FIFO has at least ``BEATS`` free beats, the
record is admitted: it takes the next sequence number, and its header takes
the drop count and the PPS reject flag as they stand in the admission clock,
after which both restart. Otherwise the record is dropped whole and the drop
count goes up by one. The builder never waits for room, so a full stream drops
records but never stalls the triggers.

The drop count adds every trigger dropped at the queue and every record
refused by the FIFO, and it holds at 65,535. A trigger is dropped at the queue
in the clock it reaches the queue, and a refused record is dropped in its
admission clock. These are the clocks that ``record_drop_o`` refers to. In a
clock that admits a record, the header takes the count from before that clock,
and drops in that same clock start the new count. A record therefore reports the drops that happened between the
admission of the record before it and its own admission. As long as the count
does not saturate, the number of enabled triggers equals the number of
admitted records plus the sum of ``DROPPED`` over them plus the count still
pending.

A trigger dropped at the queue is newer than the records waiting there, and
its drop is reported on the first of them admitted after the drop clock. That
record comes up to three places ahead of the place the dropped record would
have had in the stream. A queue drop leaves four entries ahead of the dropped
trigger. The head among them is already being written, or is admitted or
refused in the drop clock, so at most three can still be admitted after it.
When all of them are refused, the drop goes to the next admitted record
together with theirs.

``PPS_REJECT`` works the same way: it is set by every rejected PPS edge and
cleared by the admission of a record, and an edge rejected in the admission
clock goes to the next record.

Time
----

``mbt_timestamp`` keeps ``timestamp_t`` (seconds, ticks, free-running flag)
and presents it on ``time_o``. The time of a clock is the value on ``time_o``
in that clock. From one clock to the next ``ticks`` goes up by one, except at
the start of a new second.

Normal operation
~~~~~~~~~~~~~~~~

``pps_i`` comes from the PPS synchronizer in the top level. An edge is a clock
in which ``pps_i`` is high and was low in the clock before. In the first clock
after reset the clock before counts as high, so an input that is high from the
release makes no edge until it has been low. Let ``t`` be
``ticks`` in the edge clock, E the expected period in clocks and W the window
in clocks. An edge is accepted when

   E - 1 - W <= t <= E - 1 + W

and in the clock after an accepted edge the time shows ``seconds + 1`` (or the
loaded seconds, below), ``ticks`` = 0 and ``free_running`` = 0. With a perfect
PPS every E clocks the edges all come at ``t = E - 1``, so ``ticks`` runs from
0 to E - 1.

E is the last measured period. At an accepted edge that ends a second which
itself began with an accepted edge, E becomes ``t + 1``, the clocks from the
edge before. W is taken from ``window_i`` at every accepted edge. Both hold
until the next accepted edge. E is limited to 64 to 671,088,640 clocks (1.12 s
at 600 MHz), so that ``ticks`` can never wrap. The window actually used is

   W = min(``window_i``, floor(E / 2) - 1)

so that the windows of two seconds never touch, which the late-edge case below
depends on. For example, with E = 600,000,000 the window is at most
299,999,999 clocks, and any larger ``window_i`` acts as that.

The first edge after reset, and the first edge after a re-arm (a pulse on
``rearm_i`` in an earlier clock), is accepted wherever it falls. At that edge E
is loaded from ``period_i`` (limited in the same way) and W from ``window_i``,
and the period measurement starts from it. After reset, before the first
edge, E is 600,000,000 and W is 0.

Missing and rejected edges
~~~~~~~~~~~~~~~~~~~~~~~~~~

An edge outside the window, while the unit is not armed, is rejected. It
changes no state and raises ``pps_reject_o`` (see Ports) and the header flag.

A PPS is declared missing only when its window closes. In the clock where
``t = E - 1 + W`` and no edge is seen, the second ends by flywheel: the next
clock shows ``seconds + 1``, ``ticks = W`` (the clocks since the expected
edge) and ``free_running`` = 1, and ``pps_missing_o`` pulses. E and W are
kept, so the next second is judged by the same window, counted from the
expected edge. ``free_running`` stays set in every record until an edge is
accepted again. It is also 1 from reset until the first accepted edge.

Since E > 2W + 1, an edge one clock after the window closed falls on
``ticks = W`` of the flywheel second, outside that second's window, so it is
rejected. It is not counted as a second, and time does not step back to
``ticks`` = 0. An edge in the last window clock itself is accepted and no
flywheel happens. Every following late edge stays outside the window until
the window of the next second opens.

Before the first accepted edge the same flywheel runs at E = 600,000,000 and
W = 0, so time moves on without a PPS. While armed, the flywheel still runs
with the E and W in use, and only the acceptance rule changes.

Seconds load
~~~~~~~~~~~~

A pulse on ``seconds_load_i`` stores ``seconds_i`` as pending. The next edge
accepted in a later clock sets ``seconds`` to the pending value instead of
``seconds + 1``, and clears it. A second load before that replaces the
pending value. A flywheel second never applies it.

Outside host loads, time never repeats and never goes backwards: every clock
either adds one to ``ticks`` or starts a new second with ``seconds + 1``. A
host load takes the value given, even a smaller one.

Time of a record
~~~~~~~~~~~~~~~~

An event or status record carries the time of its trigger clock. A
measurement record carries the time of the last loop set of its interval.
The builder watches ``set_valid_i`` and ``set_index_i`` (the sets on
``u_agc.set_o``, the ones that ``mbt_meas`` integrates) and keeps the time of
the last four sets, by the two low bits of the set index together with the
rest of the index. A result looks up ``last_index``. When the entry holds that
index, the record carries its time. Otherwise (the result came more than
three sets after its last set) the record carries the time of its trigger
clock and sets ``TIME_LATE``. With the measurement unit's fixed latency of
49 clocks and sets at least 64 clocks apart, the lookup always finds the set.

The time of a set is the time of the clock in which it is on
``u_agc.set_o``. The latency from an ADC sample to that clock is the latency
of the front end, the decimation chain and the AGC for the configuration in
use.

Stream
------

The AXI4-Stream obeys the usual rules: once ``m_axis_tvalid_o`` is high,
``m_axis_tdata_o`` and ``m_axis_tlast_o`` hold until a clock with
``m_axis_tready_i`` high, and ``m_axis_tvalid_o`` stays high until then.
``m_axis_tvalid_o`` is low in reset and in the first clock after it. There
is no TKEEP, TSTRB, TID or TUSER. The sink may hold ``m_axis_tready_i`` low
for as long as it likes, and then the FIFO fills and later records are dropped
whole.

Every admitted record leaves exactly once and in admission order, so the
``SEQUENCE`` of consecutive packets goes up by one. A gap in ``SEQUENCE``
never happens, and lost records show only as ``DROPPED``.

FIFO and throughput
~~~~~~~~~~~~~~~~~~~

The FIFO holds ``DEPTH`` = 128 beats (a 128 x 64 RAM), and the transmitter
holds three more: two in its prefetch buffer and one in the stream register.
A record is admitted against the free beats of the RAM. The beats of a record
become readable only when its last beat is written, so the stream never shows
part of a record.

The RAM has one port and makes one access per clock. The builder writes one
beat per access and the transmitter reads one. When both want the RAM in the
same clock, they take turns, so each gets at least every other clock. A record
of n beats is written in at most 2n clocks.

The transmitter asks for a read whenever the beats in its prefetch buffer
plus the read in flight are fewer than two. That count comes from registers
only, so ``m_axis_tready_i`` never reaches the RAM enable. The stream register
loads when it is empty or its beat is taken in the same clock, from the
oldest beat of the buffer or, with the buffer empty, straight from the RAM
read. With no record being written and ``m_axis_tready_i`` high, the stream
therefore carries one beat in every clock, back to back across records.
While a record is written the RAM is shared and the stream carries at least
one beat every other clock. Measurement records come at most once per
600,000 clocks at the highest output rate, so the RAM is idle nearly all the
time.

Latency
~~~~~~~

With an empty FIFO, an idle builder and ``m_axis_tready_i`` high, the header
of a record is on the stream n + 5 clocks after its trigger clock, where n is
the number of beats: one clock in the builder's input register, one into the
queue, one for admission, n writes, and two for the read. The input register
delays every input of the builder alike (the PPS reject flag and the record
enables included), so it changes when a record leaves but not what it
contains or where it stands in the stream. It is later when the RAM is shared or the queue holds
older records. A model need not match this timing. The contents and the order
of the records are exact.

Ports
-----

``mbt_output``
~~~~~~~~~~~~~~

==================  =====  ==================  ==================================================
Port                Dir    Type                Notes
==================  =====  ==================  ==================================================
clk_i, rst_ni       in     logic               600 MHz, asynchronous active-low reset
pps_i               in     logic               PPS after the synchronizer
period_i            in     logic [29:0]        nominal clocks per second
window_i            in     logic [29:0]        acceptance window, clocks each side
rearm_i             in     logic               pulse: accept the next edge unconditionally
seconds_load_i      in     logic               pulse: make ``seconds_i`` pending
seconds_i           in     logic [31:0]        seconds for the next accepted edge
enable_i            in     logic [2:0]         record types: 0 measurement, 1 event, 2 status
set_valid_i         in     logic               a loop set is on ``u_agc.set_o``
set_index_i         in     logic [15:0]        its index
meas_i              in     meas_result_t       measurement results
seq_state_i         in     seq_state_e         sequencer state
acq_status_i        in     acq_status_t        acquisition events and results
status_req_i        in     logic               pulse: write a status record
nco_status_i        in     nco_status_t        ``freq`` and ``rate`` used
agc_status_i        in     agc_status_t        ``gain_log2`` and ``frozen`` used
track_status_i      in     track_status_t      lock bits, lock metric and phase error used
cn0_i               in     cn0_db_t            C/N0 for the status record
m_axis_tvalid_o     out    logic
m_axis_tready_i     in     logic
m_axis_tdata_o      out    logic [63:0]
m_axis_tlast_o      out    logic
time_o              out    timestamp_t         time of the current clock
pps_accept_o        out    logic               pulse in the first clock of a second begun by an edge
pps_reject_o        out    logic               pulse in the clock after a rejected edge
pps_missing_o       out    logic               pulse in the first clock of a flywheel second
record_drop_o       out    logic               pulse: at least one record was dropped in the clock before
fifo_level_o        out    logic [7:0]         beats admitted and not yet read from the RAM
==================  =====  ==================  ==================================================

Unused fields of the status structs (for example ``acq_status_i.busy``) are
ignored.

In ``mbt_top`` the inputs come from these places:

==================  ====================================================================
Port                Source
==================  ====================================================================
pps_i               ``u_pps_sync.sync_o``
set_valid_i         ``u_agc.set_o.valid``
set_index_i         ``u_agc.set_o.index``
meas_i              ``u_meas.result_o``
seq_state_i         ``u_sequencer`` state
acq_status_i        ``u_acq.status_o``
nco_status_i        ``u_frontend.nco_status_o``
agc_status_i        ``u_agc.status_o``
track_status_i      ``u_track.status_o``
cn0_i               the C/N0 result (``cn0_status_t.cn0``)
others              the register file, below
==================  ====================================================================

Registers
~~~~~~~~~

The register file should provide these. None of them belongs to the shadowed
configuration set: they act when written.

==================  ======  ============  ======  ========================================================
Field               Bits    Reset         Access  Drives
==================  ======  ============  ======  ========================================================
PPS_PERIOD          30      0x23C34600    RW      ``period_i`` (600,000,000)
PPS_WINDOW          30      0x0000EA60    RW      ``window_i`` (60,000 clocks, 100 ppm)
PPS_REARM           1       0             WO      ``rearm_i``, a pulse when 1 is written
SECONDS             32      0             WO      ``seconds_i``, and a pulse on ``seconds_load_i`` when
                                                  written
RECORD_ENABLE       3       0x7           RW      ``enable_i``
STATUS_REQUEST      1       0             WO      ``status_req_i``, a pulse when 1 is written
TIME_SECONDS        32      0             RO      ``time_o.seconds``
TIME_TICKS          31      0             RO      ``time_o.ticks`` in 29:0, ``free_running`` in 30
FIFO_LEVEL          8       0             RO      ``fifo_level_o``
==================  ======  ============  ======  ========================================================

``TIME_TICKS`` should be captured when ``TIME_SECONDS`` is read, as for the
other 64-bit values. Three sticky flags fit the existing ``FLAGS`` scheme:
``PPS_REJECT`` from ``pps_reject_o``, ``PPS_MISSING`` from ``pps_missing_o``
and ``RECORD_DROP`` from ``record_drop_o``.

Submodules
~~~~~~~~~~

``mbt_timestamp``: ``clk_i``, ``rst_ni``, ``pps_i``, ``period_i``,
``window_i``, ``rearm_i``, ``seconds_load_i``, ``seconds_i``, ``time_o``,
``pps_accept_o``, ``pps_reject_o``, ``pps_missing_o``, all as in
``mbt_output``.

``mbt_record_builder``:

==================  =====  ==================  ==================================================
Port                Dir    Type                Notes
==================  =====  ==================  ==================================================
time_i              in     timestamp_t         ``mbt_timestamp.time_o``
pps_reject_i        in     logic               ``mbt_timestamp.pps_reject_o``
admit_req_o         out    logic               asks room for the record at the queue head
admit_beats_o       out    logic [3:0]         its beats, valid with ``admit_req_o``
admit_ok_i          in     logic               same clock: the record fits and is admitted
wr_valid_o          out    logic               a beat to write, held until ``wr_ready_i``
wr_data_o           out    logic [63:0]
wr_last_o           out    logic               last beat of the record
wr_ready_i          in     logic               the beat is written in this clock
record_drop_o       out    logic               as in ``mbt_output``
==================  =====  ==================  ==================================================

The trigger inputs (``enable_i`` to ``cn0_i``) are those of ``mbt_output``.

``mbt_record_fifo`` (parameter ``DEPTH``, a power of two, 128 by default):

==================  =====  ========================  ================================================
Port                Dir    Type                      Notes
==================  =====  ========================  ================================================
admit_req_i         in     logic                     from the builder
admit_beats_i       in     logic [3:0]
admit_ok_o          out    logic                     ``admit_req_i`` and free beats >= beats
wr_valid_i          in     logic
wr_data_i           in     logic [63:0]
wr_last_i           in     logic
wr_ready_o          out    logic                     the RAM writes the beat in this clock
rd_req_i            in     logic                     the transmitter has room for a beat
rd_grant_o          out    logic                     the RAM reads the next beat in this clock
rd_valid_o          out    logic                     the beat read in the clock before
rd_data_o           out    logic [63:0]              valid with ``rd_valid_o`` only
level_o             out    logic [$clog2(DEPTH):0]       admitted beats not yet read
==================  =====  ========================  ================================================

A read is granted only when a committed beat is waiting. Without a write
request every read request with a beat waiting is granted, and without a
read every write is. When both come, the one that did not have the RAM last
time both asked gets it.

``mbt_axis_tx``: ``rd_req_o``, ``rd_grant_i``, ``rd_valid_i``, ``rd_data_i``
(the other side of the FIFO read port) and the four stream ports. It has a
two-beat prefetch buffer and the stream register, asks for a read while the
buffered beats plus the read in flight are fewer than two (see FIFO and
throughput), and finds ``m_axis_tlast_o`` from ``BEATS`` in each header as
the beat arrives from the RAM. ``m_axis_tvalid_o``, ``m_axis_tdata_o`` and
``m_axis_tlast_o`` come straight from registers.

Assertions
----------

The concurrent assertions are:

* ``mbt_record_fifo``: the reserved and committed counts stay within
  ``DEPTH`` (``level_bound_a``), no read without a committed beat
  (``no_underflow_a``), no write outside the admitted record
  (``no_overflow_a``), admission only when the whole record fits
  (``admit_fits_a``), the registered free count equal to ``DEPTH`` less the
  reserved count (``free_count_a``), the record written has exactly the
  admitted number of beats (``record_length_a``), and the beats read equal
  the beats written less those held (``beat_balance_a``).
* ``mbt_axis_tx``: stream stability (``tvalid_hold_a``, ``tdata_stable_a``,
  ``tlast_stable_a``), the prefetch buffer never overfilled
  (``buffer_bound_a``, ``no_push_when_full_a``), a read only with room for
  its beat (``read_has_room_a``), no gap on the stream while a beat is
  buffered and TREADY is high (``back_to_back_a``), each packet's
  ``SEQUENCE`` one more than the packet before (``sequence_order_a``),
  ``TLAST`` exactly on beat ``BEATS`` (``tlast_position_a``), and no
  ``TVALID`` in reset (``reset_quiet_a``).
* ``mbt_timestamp``: ``ticks`` never reaches 2^30 - 1 (``ticks_range_a``),
  time moves on by one tick or starts a second in every clock
  (``time_monotonic_a``), a second start adds one second unless a load is
  applied (``second_step_a``), an edge is accepted only inside the window
  unless armed (``window_rule_a``), the flywheel fires only when the window
  closes (``flywheel_point_a``), and an edge in the first clock of a flywheel
  second is rejected (``late_edge_rejected_a``).

``mbt_record_fifo`` also has the same count properties as immediate
assertions in one clocked block, one expression each, for a formal proof at a
small ``DEPTH``. What such a proof must add to show that nothing is lost or
duplicated is a watched beat: pick any write, keep its data, and check that
the read with the same beat number returns it.
