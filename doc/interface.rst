Interface
=========

This page specifies everything that can be seen at the ports of ``mbt_top``:
the pins, the reset, the APB4 protocol and the register map. The behaviour of
the sequencer and the NCO steering behind the registers is in
:doc:`control`, and the meaning and number format of each unit's settings are
in that unit's page (:doc:`frontend`, :doc:`decimation`, :doc:`tracking`,
:doc:`acquisition`, :doc:`holdover`, :doc:`measurement` and :doc:`records`).

Ports
-----

The block has one clock, the 600 MHz ADC sample clock. Every input except
``rst_ni`` and ``pps_i`` is sampled on the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 6 16 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 600 MHz ADC sample clock
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously and released through
       ``mbt_reset_sync`` on the second rising clock edge after it rises
   * - ``adc_valid_i``
     - in
     - 1
     - One sample per channel is taken in every clock where it is high
   * - ``adc_data_i``
     - in
     - 4 x 16
     - ``adc_data_i[c]`` is channel ``c``. 14-bit two's complement,
       left-justified. The two LSBs are ignored.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes, ``pstrb_i[b]`` for ``pwdata_i[8b+7:8b]``
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``pready_o``
     - out
     - 1
     - Low while the block is in reset
   * - ``prdata_o``
     - out
     - 32
     - Read data, valid while ``pready_o`` is high in a read
   * - ``pslverr_o``
     - out
     - 1
     - Transfer error, valid while ``pready_o`` is high
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata_o``
     - out
     - 64
     - AXI4-Stream data, one record beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a record
   * - ``pps_i``
     - in
     - 1
     - Asynchronous pulse, synchronized by ``mbt_sync``. Its rising edge sets
       ``FLAGS.PPS`` and drives the time of day of the records. The edge
       clock of the records (see :doc:`records`) begins at the second rising
       clock edge after ``pps_i`` rises, one edge after the one that first
       samples it high, and an accepted edge shows ``ticks`` = 0 in the
       clock after the edge clock. After reset, ``ticks`` reads 0 in the
       clock that begins at the release edge and n in the n-th clock after
       it. The synchronizer samples ``pps_i`` in reset too, and an edge
       counts only after a low sample, so a pulse that is high across the
       reset release gives no edge.

The AXI4-Stream carries measurement, event and status records, one record per
packet, as specified in :doc:`records`. Every record type is enabled after
reset (``RECORD_ENABLE`` = 7), so measurement records start with the first
complete measurement interval and an event record follows every sequencer
transition and acquisition event, whether the host has set ``ENABLE`` or not.
When the sink holds ``m_axis_tready_i`` low, the record FIFO fills and later
records are dropped whole, which sets ``FLAGS.RECORD_DROP``.

Reset
-----

There is one reset domain. While ``rst_ni`` is low, and until the reset
synchronizer releases on the second rising edge of ``clk_i`` after ``rst_ni``
rises, the block is in reset:

* ``pready_o`` is low, so an APB transfer started in reset waits. It completes
  normally, with its one wait state, once reset has been released.
* ``m_axis_tvalid_o`` is low, and stays low in the first clock after the
  release.
* ADC samples are ignored. The NCO phase accumulator holds zero.
* Every register takes its reset value from the map below, the sequencer is
  in IDLE and every sticky flag is clear.

The first APB access after the release completes normally. A setup phase in
the first clock after the release is legal and sees exactly one wait state.

APB4 protocol
-------------

Every transfer, read or write, has exactly one wait state. The master drives
the setup phase for one clock (``psel_i`` high, ``penable_i`` low) and then
the access phase. The slave holds ``pready_o`` low in the first access clock
and raises it in the second, where ``prdata_o`` and ``pslverr_o`` are valid.
The master may start the next setup phase in the clock after that.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 42

   * - Clock
     - ``psel_i``
     - ``penable_i``
     - ``pready_o``
     - What happens
   * - 1 (setup)
     - 1
     - 0
     - 0
     - Address, direction, data and strobes are presented
   * - 2 (access)
     - 1
     - 1
     - 0
     - The access takes place at the end of this clock: a register is
       written, a read value is captured, a COMMIT is decided
   * - 3 (access)
     - 1
     - 1
     - 1
     - ``prdata_o`` and ``pslverr_o`` are valid

We call clock 2 the access clock of a transfer. An effect of a write is seen
by a read whose access clock comes later, so a read straight after a write
returns the new value. ``prdata_o`` is zero in a write and in a transfer that
returns an error, and it is zero whenever ``pready_o`` is low.

``pslverr_o`` is raised in these cases, and only in these:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Effect
   * - Read or write to an unmapped address
     - Nothing is written, ``prdata_o`` is zero
   * - Write to a read-only register
     - Nothing is written, whatever ``pstrb_i`` holds
   * - Write to COMMIT that asks for a commit of an illegal shadow set
     - The active set is unchanged and ``FLAGS.COMMIT_REFUSED`` is set

A write to a read-write register changes only the bytes whose ``pstrb_i`` bit
is set. A write with ``pstrb_i`` zero is accepted without error and changes
nothing. The same holds for the write-only COMMIT register and the
write-one-to-clear FLAGS register, where a data bit whose byte strobe is low
is taken as zero. A read of the write-only COMMIT register returns zero
without error. Bits that the map does not list are reserved. They read as zero
and writes to them are ignored.

Configuration sets
------------------

Every configuration register is shadowed. The host writes the shadow set at
any time, and reading a configuration register returns its shadow value. The
units never see the shadow set. A write to COMMIT checks the whole shadow set
and, if it is legal, copies it to the active set that drives the units. A
refused COMMIT leaves the active set and the shadow set as they were, so the
host can correct the offending fields and commit again.

Each field belongs to one of two classes, given in the register tables.

Restart class
   ``CIC_RATIO``, ``CIC_SHIFT``, ``CIC_GAIN``, ``HB_COUNT``, ``FIR_DECIM``,
   the 63 FIR coefficients, every acquisition setting (``ACQ_*``) and the
   measured channels (``MEAS_ACTIVE``). These change the chain itself, the
   search plan or the record layout, so a commit that carries them flushes
   the front end and the decimation chain, drops the measurement interval in
   progress, and sends a running sequencer back to SEARCH, which restarts the
   acquisition unit with the new settings. The acquisition unit needs its
   settings stable while it is busy, which a live change could not promise.
Live class
   Every other configuration field. These take effect at the next loop-sample
   boundary without disturbing the chain.

Restart-class fields reach the units in the clock after the COMMIT access
clock, together with a one-clock flush pulse to ``u_frontend``, ``u_decim``
and ``u_meas``. A commit is a restart commit when at least one restart-class
register was written (with any strobe set, whether or not its value changed)
since the last accepted COMMIT, or when the COMMIT write sets ``RESTART``. If
the sequencer is not in IDLE at the access clock, a restart commit also sends
it to SEARCH (see :doc:`control`). A COMMIT without restart-class changes
neither flushes nor disturbs the sequencer.

A loop-sample boundary is a clock in which the decimation chain delivers a
loop-rate set (``u_decim.set_o.valid``). The live-class fields of an accepted
COMMIT are held as pending and copied to the active set by the first boundary
in a clock after the COMMIT access clock. While the sequencer is in IDLE, and
for a restart commit, there is no loop to disturb, so the pending live set is
copied in the clock after the COMMIT access clock without waiting for a
boundary. The units then see the live-class fields in the second clock after
the COMMIT access clock, one clock after the restart-class fields. A restart
commit that changes the nominal frequency therefore starts
the new search from the new value. If a second COMMIT is accepted before the
pending set was applied, it replaces the pending set whole, so the units never
see a mix of two commits. ``STATUS.LIVE_PENDING`` is high while a live set
waits.

The output and time registers (``PPS_PERIOD`` to ``STATUS_REQUEST``) are not
part of the configuration sets. They act in the clock after their access
clock, without a COMMIT, and reading them returns the value in use.

Commit checks
~~~~~~~~~~~~~

A COMMIT is legal when every check below passes on the shadow set. The
register ``SHADOW_CHECK`` shows the result of each check on the current
shadow set, so the host can read why a COMMIT would be refused. Here R is
``CIC_RATIO``, H is ``HB_COUNT``, D is ``FIR_DECIM``, M is ``WINDOW_HALF``
and N is R x 2^(H+1) x D, the ADC samples per loop sample. lg(x) is the
position of the leading one of a positive integer, the largest e with
2^e <= x (lg(600) is 9).

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Check
     - Legal when
   * - 0
     - ``RATIO``
     - 16 <= R <= 1000
   * - 1
     - ``DECIM``
     - 1 <= D <= 8
   * - 2
     - ``HB``
     - H <= 6
   * - 3
     - ``LOOP_RATE``
     - 600 <= N <= 120,000, so that the loop rate 600 MHz / N lies between
       5 kSPS and 1 MSPS
   * - 4
     - ``BAND``
     - K >= 1, ``STEP_BINS`` <= K, ``INBAND_LO`` >= M + G and
       ``INBAND_HI`` + M + G <= 1023, where
       K = ``INBAND_HI`` - ``INBAND_LO`` - 2M, and G is
       ``GUARD_GAP`` + ``GUARD_BINS`` when ``GUARD_BINS`` is not zero and 0
       when it is
   * - 5
     - ``LIMITS``
     - ``FMIN`` < ``FMAX``, as signed 64-bit numbers
   * - 6
     - ``OUTPUT_RATE``
     - 600,000 <= P x N <= 600,000,000, where P is ``DUMP_LENGTH`` (0
       counts as 1), so that the record rate (loop rate / P) lies between
       1 Hz and 1 kHz
   * - 7
     - ``HOLDOVER``
     - ``LOSS_THRESH`` < ``RECOVERY_THRESH`` (signed), ``LOSS_COUNT``,
       ``RECOVERY_COUNT``, ``ALPHA_SHIFT`` and ``BETA_SHIFT`` are not zero,
       and N x 2^I < 2^32, where I is ``INTERVAL_LOG2`` as the C/N0
       estimator limits it (between min(``SUB_LOG2``, 10) + 1 and 24)
   * - 8
     - ``CIC_SHIFT``
     - 2^S x R^5 <= 2^50, where S is ``CIC_SHIFT``
   * - 9
     - ``LOCK_DWELL``
     - Convergence is off (below), or else the mantissa m of the PLL
       coefficient named below is positive, ``LOCK_DWELL`` is not zero, and
       with W = lg(``LOCK_DWELL``), k = ``PLL_SUM_LOG2`` and s the
       coefficient's shift:

       * second order (``PLL_THIRD_ORDER`` = 0), ``PLL_C2``:
         2W + lg(m) + lg(N) + k - s >= 29
       * third order, ``PLL_C3``:
         3W + lg(m) + 2 lg(N) + 2k - s >= 48
   * - 10
     - ``FLL_DWELL``
     - Convergence is off, or ``FLL_CONV_DWELL`` >= 2^(F+1), where F is
       ``FLL_AVG_SHIFT``

The reset set passes every check.

Band
   K is the in-band width (``INBAND_HI`` - ``INBAND_LO`` + 1 bins) minus the
   signal window (2M + 1 bins), so the band check says that the sweep step is
   no larger than that and that the window fits inside the spectrum at both
   band edges. When the line test is on (``GUARD_BINS`` > 0), the guard bins
   of a window at either band edge must fit too. For example, with in-band
   bins 256 to 767 and M = 1, K is 509 and ``STEP_BINS`` may be 0 to 509.
   With ``GUARD_GAP`` = 1 and ``GUARD_BINS`` = 2 as well, G is 3, so
   ``INBAND_LO`` must be at least 4 and ``INBAND_HI`` at most 1019.

Output rate and holdover
   The last condition of ``HOLDOVER`` keeps the ADC samples of a C/N0
   interval within the 32 bits that the holdover unit's rate conversion uses.
   For example, at 1 MSPS (N = 600) I may be at most 22, and at 5 kSPS
   (N = 120,000) at most 15. ``OUTPUT_RATE`` at 1 MSPS allows
   ``DUMP_LENGTH`` from 1,000 (1 kHz) to 1,000,000 (1 Hz).

CIC pre-shift
   The mixer output is below 2^17 in magnitude and the CIC's DC gain is R^5,
   so the comb output after the pre-shift stays below 2^(17+S) x R^5. The
   last comb keeps bits 67:41 of the 68-bit frame (see :doc:`frontend`), which
   holds that without wrapping exactly when 2^S x R^5 <= 2^50. The largest
   legal shift for each R is therefore the one that the host formula gives
   (30 at R = 16, 18 at R = 75, 16 at R = 100, 0 at R = 1000). Every smaller
   shift is legal as well. It lowers the CIC output by 2^(Smax - S), which
   ``CIC_GAIN`` (below 2) cannot make up, so the lane samples are that much
   smaller and lose as many bits of resolution, but they are exact.

Lock dwell
   :doc:`holdover` needs the dwell to cover about four time constants of the
   slowest mode of the PLL in use. For the loops of the design procedure in
   :doc:`tracking` that time constant is sqrt(2) / (wn T) updates in both
   orders, and the realized discrete loops stay at or below it over the
   whole Bn T range of that page. The coefficient registers give wn T
   without the clock rate, because T is N x 2^k ADC samples:

   .. code-block:: text

      second order:  (wn T)^2 = c2 T   = m x N   x 2^(k - s - 24)
      third order:   (wn T)^3 = c3 T^2 = m x N^2 x 2^(2k - s - 40)

   Replacing m, N and ``LOCK_DWELL`` by their leading ones can only make
   each side smaller, so a set that passes has a dwell of at least
   2^2.5 / (wn T) = 5.66 / (wn T) updates in the second order and
   2^(8/3) / (wn T) = 6.35 / (wn T) in the third, four time constants or
   more. The shortest legal dwell is always a power of two, so it loses
   nothing to its own rounding. The rounding of m and N can hide up to 2 bits
   of the left side in the second order and 3 in the third, and a step of W
   moves it by 2 or 3 bits, so the shortest legal dwell can be up to
   2^(3/2) = 2.8 times four time constants in the second order and
   2^(11/6) = 3.6 times in the third (which adds the half bit between 47.5
   and 48). For example, the main-path settings of :doc:`tracking`
   (``PLL_C2`` = 0x453BC55B, so m = 18,149,141 and s = 27, with N = 600 and
   k = 10) need 2W >= 13, so ``LOCK_DWELL`` must be at least 128 updates,
   where four time constants of the realized loop are 76 updates. A 10 Hz
   third-order loop at 64 us updates (N = 600, k = 6, ``PLL_C3`` =
   0x461B2A2E, m = 18,377,896, s = 46) needs 3W >= 40, so at least 16,384
   updates, where four time constants of the realized loop are about 8,000.
   The check takes the coefficients as the procedure makes them, with a
   damping of 0.7071. A loop of lower damping or of another prototype has a
   slower mode than its c2 or c3 shows, and the host must then size the dwell
   itself. A zero or negative mantissa is never a stable loop of the
   procedure and fails the check.

   A loop so narrow for its T that no 16-bit dwell passes is refused
   whatever the dwell, even when a 16-bit dwell would cover four time
   constants. This is a limit of the rule. For example, a 2.5 Hz third-order
   loop at 64 us updates (N = 600, k = 6, m = 18,496,962, s = 52) needs
   3W >= 46, so W would have to be 16, and every dwell is refused although
   four time constants of the realized loop are about 32,000 updates. Longer
   sums bring such a loop back into range, because each step of k adds 3 to
   the left side (k = 7 needs W = 15 here).

FLL dwell
   ``FLL_DWELL`` is rule 5 of the FLL settings in :doc:`tracking`, two time
   constants of the convergence average. An ``FLL_AVG_SHIFT`` of 15 can
   never pass, because the dwell is 16 bits wide.

Convergence off
   Convergence is off when ``FLL_CONV_THRESH`` is 0 and ``FLL_CONV_DWELL`` is
   not. The convergence test then never passes, ``fll_converged`` stays low
   and the sequencer does not enter PLL, so neither dwell has any effect and
   both dwell checks pass. A threshold of 0 is not enough on its own, because
   ``fll_converged`` is ``D >= FLL_CONV_DWELL`` (see :doc:`tracking`) and a
   dwell of 0 is met from the first FLL update. With both fields at 0 the
   sequencer enters PLL, so both checks apply and ``FLL_DWELL`` fails. The
   reset set (threshold 0, dwell 1, every other tracking field 0) has
   convergence off and commits.

Values that are not checked
   ``BIN_FREQ`` is not checked against R, H and D. The acquisition unit uses
   it as written, so a value other than round(2^38 / N), for example
   458,129,845 (1B4E81B5) for the reset set at 1 MSPS, moves every sweep
   step, retune and reported frequency (``ACQ_FREQ``, ``ACQ_OFFSET``) by the
   ratio of the two values, and a verified line is then looked for at the
   wrong frequency. ``HANDOVER_UPDATES`` is legal up to 65,535: the handover
   count stops at 65,535, which meets h >= 65,535, so the largest value gives
   a handover of 65,535 PLL updates (67 s at 1 ms updates) before
   ``HANDOVER_DONE`` rises and the lock dwell starts. The order of
   ``UNLOCK_THRESH`` and ``LOCK_THRESH``, of ``GAIN_INIT`` and ``GAIN_MAX``,
   and ``BW_DB`` against the loop rate and ``SUB_LOG2`` are not checked, and
   the units use these fields as written. ``GAIN_INIT`` and ``GAIN_MAX`` are
   not checked against any range either, but the AGC limits its gain to
   [-24.0, GAIN_HI] with GAIN_HI = min(``GAIN_MAX``, 23.996), and a
   ``GAIN_MAX`` below -24.0 acts as -24.0 (see :doc:`tracking`). For example
   ``AGC_GAIN_CFG`` = 0x0100E7FF commits, and the AGC reset then loads -24.0
   rather than -24.004.

The checks run as a pipeline of three clocks that starts in the access clock
of each shadow write, so their result is ready in the third clock after it.
Access clocks are at least three clocks apart, so the host never sees the
latency. A COMMIT or a read of ``SHADOW_CHECK`` reflects every write whose
access clock came before its own, including a write in the transfer just
before. The ``OUTPUT_RATE`` product takes all three clocks: R x D in the
first, the partial products with P kept in carry-save form in the second, and
the two bound compares in the third. ``CIC_SHIFT`` looks up the largest R for
S in a constant table in the second clock and compares in the third.
``LOCK_DWELL`` starts like the product, in the access clock, from the values
being written. It takes the leading ones of m and ``LOCK_DWELL`` in the first
clock, sums the terms in the second and adds lg(N), which comes from the
R x D of the ``OUTPUT_RATE`` product, in the third.

Register map
------------

All registers are 32 bits wide at word-aligned byte offsets. Values wider
than 32 bits are split into a ``_LO`` register (bits 31:0) and a ``_HI``
register (bits 63:32). Reset values are given in hexadecimal. The field
formats of the unit settings are those of the unit pages named in each
table.

Summary
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - Register map version
   * - 0x008
     - ``CONTROL``
     - RW
     - ``ENABLE``
   * - 0x00C
     - ``COMMIT``
     - WO
     - Commit the shadow set
   * - 0x010
     - ``STATUS``
     - RO
     - Sequencer, NCO owner, lock, pending set
   * - 0x014
     - ``FLAGS``
     - W1C
     - Sticky event flags
   * - 0x018
     - ``AGC_STATUS``
     - RO
     - AGC gain
   * - 0x01C
     - ``TRK_STATUS``
     - RO
     - Lock metric and phase error
   * - 0x020, 0x024
     - ``NCO_FREQ_LO``, ``NCO_FREQ_HI``
     - RO
     - NCO frequency
   * - 0x028
     - ``NCO_RATE``
     - RO
     - NCO rate
   * - 0x030, 0x034
     - ``ACQ_FREQ_LO``, ``ACQ_FREQ_HI``
     - RO
     - Last verified frequency
   * - 0x038
     - ``ACQ_PEAK``
     - RO
     - Last acquisition event, peak bin and fraction
   * - 0x03C
     - ``ACQ_METRIC``
     - RO
     - Peak-to-noise and sweep count of the last event
   * - 0x040
     - ``SHADOW_CHECK``
     - RO
     - Commit checks on the shadow set
   * - 0x044
     - ``ACQ_OFFSET``
     - RO
     - Line offset of the last acquisition event
   * - 0x048
     - ``CN0_STATUS``
     - RO
     - Last C/N0 result
   * - 0x04C
     - ``HOLD_STATUS``
     - RO
     - Holdover levels and failed narrow searches
   * - 0x050, 0x054
     - ``HOLD_FREQ_LO``, ``HOLD_FREQ_HI``
     - RO
     - Holdover frequency estimate
   * - 0x058
     - ``HOLD_RATE``
     - RO
     - Holdover rate estimate
   * - 0x060 to 0x074
     - ``PPS_*``, ``SECONDS``, ``RECORD_ENABLE``, ``STATUS_REQUEST``
     - RW, WO
     - Time and record control, not shadowed
   * - 0x078, 0x07C
     - ``TIME_SECONDS``, ``TIME_TICKS``
     - RO
     - Time of day
   * - 0x080
     - ``FIFO_LEVEL``
     - RO
     - Record FIFO level
   * - 0x100 to 0x11C
     - ``FE_*``
     - RW
     - Front-end settings
   * - 0x120
     - ``DEC_CFG``
     - RW
     - Halfband count and FIR decimation
   * - 0x140 to 0x160
     - ``TRK_*``
     - RW
     - Tracking loop settings
   * - 0x180, 0x184
     - ``AGC_*``
     - RW
     - AGC settings
   * - 0x1A0 to 0x1BC
     - ``ACQ_*``
     - RW
     - Acquisition settings
   * - 0x1C0 to 0x1CC
     - ``CN0_CFG``, ``HOLD_*``
     - RW
     - C/N0 and holdover settings
   * - 0x1D0, 0x1D4
     - ``MEAS_ACTIVE``, ``MEAS_DUMP``
     - RW
     - Measurement settings
   * - 0x1E0 to 0x1F4
     - ``SEQ_*``
     - RW
     - Sequencer settings and host NCO values
   * - 0x200 to 0x2F8
     - ``DEC_COEF0`` to ``DEC_COEF62``
     - RW
     - Programmable FIR coefficients

Every offset not listed in the tables below is unmapped (for example 0x02C,
0x05C, 0x084, 0x10C, 0x2FC and everything from 0x300 up).

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 10 42

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 31:0
     - ``ID``
     - 4D425452
     - ASCII "MBTR"
   * - 0x004
     - ``VERSION``
     - 31:0
     - ``VERSION``
     - 00010000
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CONTROL``
     - 0
     - ``ENABLE``
     - 0
     - Live, not shadowed. Rising: the sequencer leaves IDLE for SEARCH.
       Falling: it returns to IDLE from any state.
   * - 0x00C
     - ``COMMIT``
     - 0
     - ``GO``
     - 0
     - Write 1 to check the shadow set and commit it. Writing 0 does nothing.
   * - 0x00C
     - ``COMMIT``
     - 1
     - ``RESTART``
     - 0
     - With ``GO``: make this a restart commit even if no restart-class
       register was written

``CONTROL`` acts in the clock after its access clock. Setting ``ENABLE`` while
the sequencer is in IDLE also loads the host NCO values (see
:doc:`control`). Writing the value it already has does nothing.

Status
~~~~~~

Status registers are live: a read returns the value in the access clock. Each
64-bit value is read coherently through its ``_LO`` register. A read of
``NCO_FREQ_LO`` captures the whole frequency and the rate in that same clock.
A later read of ``NCO_FREQ_HI`` or ``NCO_RATE`` returns the captured upper
half and rate, not the live ones, until the next read of ``NCO_FREQ_LO``.
``ACQ_FREQ_LO`` does the same for ``ACQ_FREQ_HI``, ``HOLD_FREQ_LO`` for
``HOLD_FREQ_HI`` and ``HOLD_RATE``, and ``TIME_SECONDS`` for ``TIME_TICKS``.
Before the first such read after reset the captured values are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 18 8 40

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x010
     - ``STATUS``
     - 2:0
     - ``STATE``
     - 0
     - Sequencer state: 0 IDLE, 1 SEARCH, 2 VERIFY, 3 FLL, 4 PLL,
       5 HOLDOVER, 6 REACQUIRE
   * -
     -
     - 5:4
     - ``OWNER``
     - 0
     - NCO owner: 0 host, 1 acquisition, 2 tracking, 3 holdover
   * -
     -
     - 8
     - ``FLL_CONVERGED``
     - 0
     - From the tracking unit
   * -
     -
     - 9
     - ``HANDOVER_DONE``
     - 0
     - From the tracking unit
   * -
     -
     - 10
     - ``PLL_LOCKED``
     - 0
     - From the tracking unit
   * -
     -
     - 11
     - ``AGC_FROZEN``
     - 1
     - From the AGC. High in every state but FLL and PLL, so it is set after
       reset.
   * -
     -
     - 12
     - ``ACQ_BUSY``
     - 0
     - From the acquisition unit
   * -
     -
     - 13
     - ``ACQ_VERIFYING``
     - 0
     - From the acquisition unit
   * -
     -
     - 16
     - ``LIVE_PENDING``
     - 0
     - A committed live-class set waits for a loop-sample boundary
   * -
     -
     - 31:24
     - ``RECOVERY_COUNT``
     - 0
     - HOLDOVER entries and PLL-to-FLL returns counted against the recovery
       budget, held at 255 when larger
   * - 0x018
     - ``AGC_STATUS``
     - 15:0
     - ``GAIN_LOG2``
     - 0
     - Applied AGC gain, log2 of the amplitude gain, signed Q8.8
   * - 0x01C
     - ``TRK_STATUS``
     - 15:0
     - ``LOCK_METRIC``
     - 0
     - Running average of normalized I, signed Q1.15
   * -
     -
     - 31:16
     - ``PHASE_ERROR``
     - 0
     - Last phase discriminator output, signed Q1.15 of pi
   * - 0x020
     - ``NCO_FREQ_LO``
     - 31:0
     - ``FREQ[31:0]``
     - 0
     - NCO frequency, signed 48.16 in units of 600 MHz / 2^48. Read
       captures ``FREQ[63:32]`` and ``RATE``.
   * - 0x024
     - ``NCO_FREQ_HI``
     - 31:0
     - ``FREQ[63:32]``
     - 0
     - Captured at the last ``NCO_FREQ_LO`` read
   * - 0x028
     - ``NCO_RATE``
     - 31:0
     - ``RATE``
     - 0
     - Signed, 2^-16 frequency LSB per sample. Captured at the last
       ``NCO_FREQ_LO`` read.
   * - 0x030
     - ``ACQ_FREQ_LO``
     - 31:0
     - ``FREQ[31:0]``
     - 0
     - Absolute NCO frequency of the last verified line. Read captures
       ``FREQ[63:32]``.
   * - 0x034
     - ``ACQ_FREQ_HI``
     - 31:0
     - ``FREQ[63:32]``
     - 0
     - Captured at the last ``ACQ_FREQ_LO`` read
   * - 0x038
     - ``ACQ_PEAK``
     - 9:0
     - ``PEAK_BIN``
     - 0
     - Peak bin of the last event, natural order, 512 is DC
   * -
     -
     - 14:12
     - ``EVENT``
     - 0
     - Kind of the last event: 1 candidate, 2 verified, 3 rejected,
       4 sweep end, 5 sideband candidate, 6 line held, 7 sideband rejected
   * -
     -
     - 31:16
     - ``FRAC_BIN``
     - 0
     - Interpolated offset from the peak bin, signed, 1/64 bin
   * - 0x03C
     - ``ACQ_METRIC``
     - 15:0
     - ``PEAK_LOG2``
     - 0
     - Window power over noise density, log2 Q8.8
   * -
     -
     - 31:16
     - ``SWEEP_COUNT``
     - 0
     - Sweep count reported with the last event
   * - 0x040
     - ``SHADOW_CHECK``
     - 10:0
     - ``FAIL``
     - 0
     - One bit per commit check that the shadow set fails now, numbered as
       in the check table. Zero means a COMMIT would be accepted.
   * - 0x044
     - ``ACQ_OFFSET``
     - 31:0
     - ``LINE_OFFSET``
     - 0
     - Offset of the line from the search frame in bins, signed, sign
       extended from 20 bits
   * - 0x048
     - ``CN0_STATUS``
     - 15:0
     - ``CN0``
     - 0
     - Last C/N0 result, dB-Hz, signed Q8.8
   * -
     -
     - 16
     - ``NO_SIGNAL``
     - 0
     - The last result found no carrier (reads 8000 in ``CN0``)
   * -
     -
     - 17
     - ``SAT``
     - 0
     - The last result was limited
   * - 0x04C
     - ``HOLD_STATUS``
     - 0
     - ``LOW``
     - 0
     - The last C/N0 interval counted in FLL, PLL or HOLDOVER was below the
       loss threshold. Cleared with ``LOSS`` and ``RECOVERED`` on the entry
       to FLL from VERIFY.
   * -
     -
     - 1
     - ``LOSS``
     - 0
     - Loss declared
   * -
     -
     - 2
     - ``RECOVERED``
     - 0
     - Recovery declared
   * -
     -
     - 3
     - ``TIMEOUT``
     - 0
     - Holdover timeout reached
   * -
     -
     - 4
     - ``LOADED``
     - 0
     - The NCO load of this HOLDOVER visit was written
   * -
     -
     - 5
     - ``SEEDED``
     - 0
     - A verified line has seeded the estimates since reset
   * -
     -
     - 6
     - ``FRESH``
     - 0
     - The estimates are still extrapolated from the seed
   * -
     -
     - 15:8
     - ``REACQ_FAILED``
     - 0
     - Failed narrow searches since the last narrow start
   * - 0x050
     - ``HOLD_FREQ_LO``
     - 31:0
     - ``FREQ[31:0]``
     - 0
     - Holdover frequency estimate at its reference time, NCO frequency
       units. Read captures ``FREQ[63:32]`` and ``RATE``.
   * - 0x054
     - ``HOLD_FREQ_HI``
     - 31:0
     - ``FREQ[63:32]``
     - 0
     - Captured at the last ``HOLD_FREQ_LO`` read
   * - 0x058
     - ``HOLD_RATE``
     - 31:0
     - ``RATE``
     - 0
     - Holdover rate estimate, NCO rate units, signed. Captured at the last
       ``HOLD_FREQ_LO`` read.
   * - 0x078
     - ``TIME_SECONDS``
     - 31:0
     - ``SECONDS``
     - 0
     - Seconds of the time of day. Read captures ``TIME_TICKS``.
   * - 0x07C
     - ``TIME_TICKS``
     - 29:0
     - ``TICKS``
     - 0
     - Clocks since the start of the second, captured at the last
       ``TIME_SECONDS`` read
   * -
     -
     - 30
     - ``FREE_RUNNING``
     - 0
     - No PPS edge accepted since reset, or since the flywheel took over,
       captured with ``TICKS``. The field reads its reset value 0 until the
       first ``TIME_SECONDS`` read captures the live value, which is 1 from
       reset until the first accepted edge.
   * - 0x080
     - ``FIFO_LEVEL``
     - 7:0
     - ``BEATS``
     - 0
     - Record beats admitted to the FIFO and not yet read from it

The C/N0 and holdover meanings are those of :doc:`holdover`, and the time and
FIFO values those of :doc:`records`.

``ACQ_FREQ`` is captured from the acquisition unit at every verified event.
``ACQ_PEAK``, ``ACQ_METRIC`` and ``ACQ_OFFSET`` are captured at every
acquisition event of any kind (candidate, verified, rejected, sweep end), all
fields in the same clock. The acquisition unit holds its result fields between
events, so a sweep end repeats the peak of the event before it.

Flags
~~~~~

``FLAGS`` at 0x014 holds sticky flags, all reset to zero. An event sets its
flag, and writing 1 to the bit clears it. A flag whose event arrives in the
same clock as its clear stays set. Saturation bits are set by the front end's
pulses directly and by the flags of each loop-rate set that the decimation
chain and the AGC deliver.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Set by
   * - 0
     - ``SAT_MIXER``
     - Mixer output saturated
   * - 1
     - ``SAT_CIC_COMB``
     - CIC comb output saturated
   * - 2
     - ``SAT_CIC_GAIN``
     - CIC gain correction saturated
   * - 3
     - ``SAT_COMP_FIR``
     - Compensating FIR saturated
   * - 4
     - ``SAT_HALFBAND1``
     - First halfband saturated
   * - 5
     - ``SAT_HALFBAND``
     - Shared halfband engine saturated
   * - 6
     - ``SAT_PROG_FIR``
     - Programmable FIR saturated
   * - 7
     - ``SAT_AGC``
     - AGC output saturated
   * - 8
     - ``VALID_GAP``
     - ``adc_valid_i`` was low for a clock outside reset
   * - 9
     - ``CLAMP_HIT``
     - The NCO reached a tracking limit, or the steering clamped a loaded
       frequency to a limit
   * - 10
     - ``COMMIT_REFUSED``
     - A COMMIT was refused because the shadow set failed at least one of
       the 11 commit checks
   * - 11
     - ``INTEGRATOR_SAT``
     - A tracking loop integrator saturated
   * - 12
     - ``PPS``
     - A rising edge of ``pps_i`` was seen
   * - 13
     - ``AGC_GAIN_LIMIT``
     - An AGC gain update was limited to -24.0 or GAIN_HI (see :doc:`tracking`)
   * - 14
     - ``PPS_REJECT``
     - A PPS edge fell outside the acceptance window and was rejected
   * - 15
     - ``PPS_MISSING``
     - A second ended by flywheel because no PPS edge came in its window
   * - 16
     - ``RECORD_DROP``
     - At least one record was dropped
   * - 17
     - ``HOLDOVER_SAT``
     - A holdover estimate or its rate was limited

Front end
~~~~~~~~~

Field formats are in :doc:`frontend`. The reset values of the CIC fields are
those of the formulas there for R = 75.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 14 10 26

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Class
     - Description
   * - 0x100
     - ``FE_CIC``
     - 9:0
     - ``CIC_RATIO``
     - 04B
     - restart
     - CIC ratio R, 16 to 1000
   * -
     -
     - 21:16
     - ``CIC_SHIFT``
     - 12
     - restart
     - Left shift of the mixer output, at most the value of the host
       formula (``CIC_SHIFT`` check)
   * - 0x104
     - ``FE_CIC_GAIN``
     - 17:0
     - ``CIC_GAIN``
     - 39EAB
     - restart
     - Gain correction, unsigned 1.17
   * - 0x108
     - ``FE_PHASE``
     - 23:0
     - ``PHASE_WORD``
     - 000000
     - live
     - Phase offset added to the top of the NCO phase
   * - 0x110
     - ``FE_FMIN_LO``
     - 31:0
     - ``LIMIT_LO[31:0]``
     - 00000000
     - live
     - Lower tracking limit, NCO frequency units
   * - 0x114
     - ``FE_FMIN_HI``
     - 31:0
     - ``LIMIT_LO[63:32]``
     - 80000000
     - live
     -
   * - 0x118
     - ``FE_FMAX_LO``
     - 31:0
     - ``LIMIT_HI[31:0]``
     - FFFFFFFF
     - live
     - Upper tracking limit, NCO frequency units
   * - 0x11C
     - ``FE_FMAX_HI``
     - 31:0
     - ``LIMIT_HI[63:32]``
     - 7FFFFFFF
     - live
     -

Decimation chain
~~~~~~~~~~~~~~~~

Field formats are in :doc:`decimation`. At reset the FIR is a pure delay
(coefficient 31 is 1FFFF, the largest positive 1.17 value, the others zero),
and with R = 75, H = 2 and D = 1 the reset set gives a loop rate of 1 MSPS and
passes every commit check.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 16 12 10 26

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Class
     - Description
   * - 0x120
     - ``DEC_CFG``
     - 2:0
     - ``HB_COUNT``
     - 2
     - restart
     - Active halfbands H, 0 to 6
   * -
     -
     - 11:8
     - ``FIR_DECIM``
     - 1
     - restart
     - FIR decimation D, 1 to 8
   * - 0x200 + 4k
     - ``DEC_COEFk``
     - 17:0
     - ``FIR_COEF[k]``
     - see above
     - restart
     - Coefficient k of 63 (k = 0 to 62), signed 1.17

Tracking and AGC
~~~~~~~~~~~~~~~~

Field formats are in :doc:`tracking`. Every field here is live class. Each
loop coefficient holds a mantissa in bits 31:6 and a right shift in bits 5:0.
The tracking unit also receives two values that have no register of their
own: the tracking limits ``FMIN`` and ``FMAX`` of the front end, and the ADC
samples per loop sample, R x 2^(H+1) x D, taken from the active restart
fields (600 for the reset set).

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 22 10 32

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x140
     - ``TRK_SUM``
     - 3:0
     - ``FLL_SUM_LOG2``
     - 0
     - log2 of the FLL coherent sum length
   * -
     -
     - 11:8
     - ``PLL_SUM_LOG2``
     - 0
     - log2 of the PLL coherent sum length
   * -
     -
     - 16
     - ``PLL_THIRD_ORDER``
     - 0
     - 1 selects the third-order PLL
   * -
     -
     - 23:20
     - ``LOCK_AVG_SHIFT``
     - 0
     - Lock average shift
   * -
     -
     - 27:24
     - ``FLL_AVG_SHIFT``
     - 0
     - FLL convergence average shift
   * - 0x144
     - ``TRK_FLL_C1``
     - 31:0
     - ``FLL_C1``
     - 0
     - FLL coefficient 1, signed
   * - 0x148
     - ``TRK_FLL_C2``
     - 31:0
     - ``FLL_C2``
     - 0
     - FLL coefficient 2, signed
   * - 0x14C
     - ``TRK_PLL_C1``
     - 31:0
     - ``PLL_C1``
     - 0
     - PLL coefficient 1, signed
   * - 0x150
     - ``TRK_PLL_C2``
     - 31:0
     - ``PLL_C2``
     - 0
     - PLL coefficient 2, signed
   * - 0x154
     - ``TRK_PLL_C3``
     - 31:0
     - ``PLL_C3``
     - 0
     - PLL coefficient 3, signed
   * - 0x158
     - ``TRK_HANDOVER``
     - 15:0
     - ``HANDOVER_UPDATES``
     - 0
     - PLL updates that still carry the FLL terms, any value with either
       loop order
   * - 0x15C
     - ``TRK_FLL_CONV``
     - 15:0
     - ``FLL_CONV_THRESH``
     - 0
     - FLL convergence threshold, unsigned, 2^-20 turn per update
   * -
     -
     - 31:16
     - ``FLL_CONV_DWELL``
     - 1
     - Consecutive passing FLL updates for convergence. It must not be 0,
       and while ``FLL_CONV_THRESH`` is not zero it must be at least
       2^(``FLL_AVG_SHIFT`` + 1) (``FLL_DWELL`` check)
   * - 0x160
     - ``TRK_LOCK``
     - 15:0
     - ``LOCK_THRESH``
     - 0
     - Lock threshold, signed Q1.15
   * -
     -
     - 31:16
     - ``UNLOCK_THRESH``
     - 0
     - Unlock threshold, signed Q1.15
   * - 0x180
     - ``AGC_TARGET``
     - 15:0
     - ``TARGET``
     - 0
     - Carrier power per sample after the AGC, log2, unsigned Q8.8
   * -
     -
     - 19:16
     - ``LOOP_SHIFT``
     - 0
     - AGC loop gain is 2^-``LOOP_SHIFT``
   * - 0x184
     - ``AGC_GAIN_CFG``
     - 15:0
     - ``GAIN_INIT``
     - 0
     - Gain loaded at an AGC reset, log2 of the amplitude gain, signed Q8.8
   * -
     -
     - 31:16
     - ``GAIN_MAX``
     - 0
     - Largest gain, log2 of the amplitude gain, signed Q8.8

Acquisition
~~~~~~~~~~~

Field formats are in :doc:`acquisition`. Every field here is restart class.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 22 10 32

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x1A0
     - ``ACQ_BIN_FREQ``
     - 31:0
     - ``BIN_FREQ``
     - 1B4E81B5
     - One bin in NCO frequency LSBs (600 MHz / 2^48)
   * - 0x1A4
     - ``ACQ_STEP``
     - 9:0
     - ``STEP_BINS``
     - 000
     - Sweep step in bins
   * -
     -
     - 23:16
     - ``EXCL_BINS``
     - 00
     - Half width of an exclusion entry in bins
   * -
     -
     - 31:24
     - ``EXCL_SWEEPS``
     - 00
     - Sweep ends an exclusion entry lives, 0 disables the list
   * - 0x1A8
     - ``ACQ_SPAN``
     - 7:0
     - ``SPAN_STEPS``
     - 00
     - Steps on each side of the centre
   * -
     -
     - 15:8
     - ``NARROW_STEPS``
     - 00
     - Steps on each side in a narrow search
   * -
     -
     - 23:16
     - ``N_SPECTRA_M1``
     - 00
     - Spectra averaged per step, minus one
   * -
     -
     - 31:24
     - ``N_VERIFY_M1``
     - 00
     - Spectra averaged in verification, minus one
   * - 0x1AC
     - ``ACQ_RATE``
     - 31:0
     - ``SEARCH_RATE``
     - 0
     - NCO rate loaded at a wide start, signed
   * - 0x1B0
     - ``ACQ_BAND``
     - 9:0
     - ``INBAND_LO``
     - 000
     - First in-band bin, natural order, 512 is DC
   * -
     -
     - 25:16
     - ``INBAND_HI``
     - 3FF
     - Last in-band bin
   * -
     -
     - 29:28
     - ``WINDOW_HALF``
     - 0
     - M, the signal window is 2M + 1 bins
   * - 0x1B4
     - ``ACQ_SETTLE``
     - 15:0
     - ``SETTLE``
     - 0000
     - Loop samples dropped after an NCO write
   * -
     -
     - 23:16
     - ``VERIFY_WINDOW``
     - 00
     - Largest distance of a verified peak from bin 512
   * -
     -
     - 31:24
     - ``SIDEBAND_STEPS``
     - 00
     - Sweep steps searched on each side of a verified line, 0 turns the
       sideband search off
   * - 0x1B8
     - ``ACQ_THRESH``
     - 15:0
     - ``CAND_THRESH``
     - 0000
     - Candidate threshold, log2 Q8.8
   * -
     -
     - 31:16
     - ``VERIFY_THRESH``
     - 0000
     - Verification threshold, log2 Q8.8
   * - 0x1BC
     - ``ACQ_LINE``
     - 15:0
     - ``LINE_RATIO``
     - 0000
     - Line test ratio, unsigned 8.8
   * -
     -
     - 17:16
     - ``GUARD_GAP``
     - 0
     - Bins between the peak window and its guard bins
   * -
     -
     - 21:20
     - ``GUARD_BINS``
     - 0
     - Guard bins on each side, 0 turns the line test off

A peak window of 2M + 1 bins passes the line test when ``GUARD_BINS`` is 0,
or when its power sum is strictly greater than ``LINE_RATIO`` / 256 times
the power sum of its guard bins. These are the ``GUARD_BINS`` bins on each
side that start ``GUARD_GAP`` bins past the window's edge, so with the window
at bins p - M to p + M the upper guard bins are p + M + ``GUARD_GAP`` + 1 to
p + M + ``GUARD_GAP`` + ``GUARD_BINS``. The ``BAND`` check keeps them inside
the spectrum. :doc:`acquisition` gives the details.

C/N0 and holdover
~~~~~~~~~~~~~~~~~

Field formats are in :doc:`holdover`. Every field here is live class. The
holdover unit also receives the ADC samples per loop sample and the PLL order,
as the tracking unit does, and the tracking limits ``FMIN`` and ``FMAX``, which
bound the held frequency. The reset set suits 1 MSPS: 0.256 ms sub-blocks and intervals of
2^15 loop samples (33 ms). An interval of 2^15 is the longest that passes the
``HOLDOVER`` check at every legal loop rate, so a COMMIT that only changes the
loop rate is never refused because of the reset C/N0 settings.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 22 10 32

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x1C0
     - ``CN0_CFG``
     - 3:0
     - ``SUB_LOG2``
     - 8
     - Sub-block of 2^b loop samples, values above 10 act as 10
   * -
     -
     - 12:8
     - ``INTERVAL_LOG2``
     - 0F
     - C/N0 interval of 2^I loop samples, limited to b + 1 to 24
   * -
     -
     - 31:16
     - ``BW_DB``
     - 20E8
     - 10 log10(f_loop / 2^(b+1)), signed Q8.8 dB (32.91 dB)
   * - 0x1C4
     - ``HOLD_THRESH``
     - 15:0
     - ``LOSS_THRESH``
     - 1E00
     - Loss threshold, signed Q8.8 dB-Hz (30.0)
   * -
     -
     - 31:16
     - ``RECOVERY_THRESH``
     - 2100
     - Recovery threshold, signed Q8.8 dB-Hz (33.0), above ``LOSS_THRESH``
   * - 0x1C8
     - ``HOLD_QUALIFY``
     - 15:0
     - ``QUALIFY_THRESH``
     - 2300
     - Intervals below it never correct the estimates, signed Q8.8 dB-Hz
       (35.0)
   * -
     -
     - 19:16
     - ``ALPHA_SHIFT``
     - 2
     - Frequency correction gain 2^-``ALPHA_SHIFT``, 1 to 15
   * -
     -
     - 23:20
     - ``BETA_SHIFT``
     - 5
     - Rate correction gain 2^-``BETA_SHIFT``, 1 to 15
   * - 0x1CC
     - ``HOLD_COUNT``
     - 7:0
     - ``LOSS_COUNT``
     - 02
     - Intervals below ``LOSS_THRESH`` that declare loss, 1 to 255
   * -
     -
     - 15:8
     - ``RECOVERY_COUNT``
     - 02
     - Intervals above ``RECOVERY_THRESH`` that declare recovery, 1 to 255
   * -
     -
     - 31:16
     - ``TIMEOUT``
     - 0010
     - C/N0 results in HOLDOVER before REACQUIRE

Measurement
~~~~~~~~~~~

Field formats are in :doc:`measurement`. ``ACTIVE`` is restart class and
``DUMP_LENGTH`` is live class, so each has a register of its own.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 12 10 28

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Class
     - Description
   * - 0x1D0
     - ``MEAS_ACTIVE``
     - 3:0
     - ``ACTIVE``
     - F
     - restart
     - Measured channels, bit c for channel c. Channel 0 is always measured.
   * - 0x1D4
     - ``MEAS_DUMP``
     - 19:0
     - ``DUMP_LENGTH``
     - 003E8
     - live
     - Loop samples per measurement record, 0 counts as 1. The reset value
       gives 1 kHz at 1 MSPS.

Time and records
~~~~~~~~~~~~~~~~

These registers are not shadowed (see Configuration sets). Their meaning is
given in :doc:`records`. A write-only register reads as zero without error.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 16 12 28

   * - Offset
     - Register
     - Access
     - Bits
     - Field
     - Reset
     - Description
   * - 0x060
     - ``PPS_PERIOD``
     - RW
     - 29:0
     - ``PERIOD``
     - 23C34600
     - Nominal clocks per second (600,000,000), loaded at the first edge
       after reset or a re-arm
   * - 0x064
     - ``PPS_WINDOW``
     - RW
     - 29:0
     - ``WINDOW``
     - 0000EA60
     - Acceptance window in clocks on each side of the expected edge
       (60,000, 100 ppm)
   * - 0x068
     - ``PPS_REARM``
     - WO
     - 0
     - ``REARM``
     - 0
     - Write 1 to accept the next PPS edge wherever it falls
   * - 0x06C
     - ``SECONDS``
     - WO
     - 31:0
     - ``SECONDS``
     - 0
     - Seconds for the next accepted edge. Any write with a strobe set loads
       them, and bytes without a strobe are taken as zero.
   * - 0x070
     - ``RECORD_ENABLE``
     - RW
     - 0
     - ``MEAS``
     - 1
     - Measurement records
   * -
     -
     -
     - 1
     - ``EVENT``
     - 1
     - Event records
   * -
     -
     -
     - 2
     - ``STATUS``
     - 1
     - Status records
   * - 0x074
     - ``STATUS_REQUEST``
     - WO
     - 0
     - ``GO``
     - 0
     - Write 1 to send a status record

Sequencer
~~~~~~~~~

Every field here is live class. The units of the waits are described in
:doc:`control`.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 20 10 32

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x1E0
     - ``SEQ_NOMINAL_LO``
     - 31:0
     - ``NOMINAL[31:0]``
     - 0
     - Host NCO frequency and search centre, NCO frequency units
   * - 0x1E4
     - ``SEQ_NOMINAL_HI``
     - 31:0
     - ``NOMINAL[63:32]``
     - 0
     -
   * - 0x1E8
     - ``SEQ_NOMINAL_RATE``
     - 31:0
     - ``NOMINAL_RATE``
     - 0
     - Host NCO rate, NCO rate units, signed
   * - 0x1EC
     - ``SEQ_TIMEOUT``
     - 15:0
     - ``VERIFY_TIMEOUT``
     - 0010
     - VERIFY wait, units of 1,024 loop samples
   * -
     -
     - 31:16
     - ``FLL_TIMEOUT``
     - 0400
     - FLL wait, tracking updates
   * - 0x1F0
     - ``SEQ_PLL``
     - 15:0
     - ``PLL_TIMEOUT``
     - 0400
     - PLL wait for first lock, tracking updates
   * -
     -
     - 31:16
     - ``LOCK_DWELL``
     - 0400
     - Lock time, counted from the end of the handover, that clears the
       recovery budget and after which C/N0 intervals can correct the
       holdover estimates, tracking updates. Bounded below by the PLL
       coefficients (``LOCK_DWELL`` check).
   * - 0x1F4
     - ``SEQ_RECOVERY``
     - 7:0
     - ``RECOVERY_BUDGET``
     - 04
     - HOLDOVER entries and PLL-to-FLL returns allowed before the sequencer
       falls back to REACQUIRE
   * -
     -
     - 15:8
     - ``REACQ_LIMIT``
     - 04
     - Failed narrow searches before REACQUIRE gives up for SEARCH, 0 acts
       as 1

Host NCO values
---------------

The host drives the NCO only while the sequencer is in IDLE. It does so
through the nominal frequency and rate, which are loaded into the NCO (load
mode, both words) in two cases. An accepted COMMIT whose access clock finds
the sequencer in IDLE loads the nominal values of that COMMIT, clamped with
the tracking limits of that COMMIT. The load reaches the steering in the
third clock after the access clock, the clock after the committed set reaches
the units, because the steering clamps against the active limits. A write
that sets ``ENABLE`` while the sequencer is in IDLE loads the active nominal
values, clamped to the active limits, and the load happens before the
sequencer leaves IDLE. Outside IDLE a COMMIT changes no NCO value, and the
new nominal frequency is used as the search centre from the next search
onward. When the sequencer returns to IDLE from any other state, the NCO
keeps its last frequency and its rate is set to zero, so it stays there.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - COMMIT access clock equal to a loop-sample boundary
     - The boundary applies only a live set that was pending before it. The
       new live set is applied at the next boundary.
   * - Two COMMITs before a boundary
     - The later live set replaces the earlier one whole.
   * - Restart commit while the sequencer runs
     - Flush, then SEARCH from any state. A restart commit in IDLE only
       flushes.
   * - Host NCO values while another unit owns the NCO
     - Not loaded. Only the search centre changes.
   * - NCO write by a unit that is not the owner
     - Dropped. The owner is judged in the clock in which the write reaches
       the steering (see :doc:`control`).
   * - ``ENABLE`` cleared during an FFT or a sweep
     - The sequencer enters IDLE, the acquisition unit is cancelled and
       reports no event for the interrupted spectrum, and the NCO stays at
       its last frequency with zero rate.
   * - ``ENABLE`` cleared in the same clock as an acquisition or tracking
       event or a timeout
     - IDLE wins.
   * - Restart commit in the same clock as a sequencer event
     - SEARCH wins.
   * - Flag event and W1C clear of that flag in one clock
     - The flag stays set.
   * - ``NCO_FREQ_HI`` read without a ``NCO_FREQ_LO`` read before it
     - Returns the value captured at the last ``NCO_FREQ_LO`` read. The same
       holds for ``ACQ_FREQ_HI``, ``HOLD_FREQ_HI``, ``HOLD_RATE`` and
       ``TIME_TICKS``.
   * - Restart commit in the middle of a measurement interval
     - The interval is dropped without a record, and the next loop sample
       starts a new one.
   * - ``STATUS_REQUEST`` written while records of other types are queued
     - The status record follows them in queue order (see :doc:`records`).
   * - Write to a configuration register after a COMMIT and before the
       boundary that applies it
     - Changes only the shadow set. The pending set is the one checked and
       accepted by the COMMIT.
   * - COMMIT access clock equal to a loop update (``u_track.sum_o.valid``)
       or to its NCO write, which follows 54 clocks later
     - The update keeps the set it was computed with and its write passes to
       the NCO. The live set of the COMMIT reaches the loop at the next
       loop-sample boundary. Every update whose sum ends with the set of that
       boundary or a later one uses the new set, and every earlier update the
       old one. The set passes the AGC (115 clocks) before the loop sees it,
       and an update is written 56 clocks after its last set, so no update is
       in progress at a boundary (600 clocks apart at 1 MSPS). A restart
       commit lets a loop write through only when the write reaches the
       steering in the access clock or the clock after it, because tracking
       still owns the NCO there. The write of an update in the access clock
       comes 54 clocks later, in SEARCH, and is dropped like every write
       overtaken by a change to ``TRK_OFF`` (see :doc:`tracking`). The new
       search writes the NCO once it starts.
   * - COMMIT access clock equal to a record dump (the last set of a
       measurement interval, ``RESULT_LATENCY`` (44) clocks earlier, has
       been summed)
     - The interval is complete, so its record is built and sent with the
       channel mask and length it started with. A new ``DUMP_LENGTH`` applies
       from the interval that starts with the next loop sample. A restart
       commit drops nothing here, and the next interval starts with the first
       set after the flush.
   * - ``ENABLE`` cleared in HOLDOVER or REACQUIRE
     - The sequencer is in IDLE from the second clock after the access clock.
       The host owns the NCO from then on, which keeps its frequency with zero rate. A
       holdover load not yet written is never written, the loop writes
       nothing, and the measurement interval in progress is dropped, so no
       measurement record holds samples from before the stop.

Telemetry demodulator
---------------------

The telemetry demodulator ``mbt_tlm_top`` is the second top level of the
repository. It has the same ports as ``mbt_top`` and follows the same reset
and APB4 rules, but it has its own register file, its own stream and its own
PPS input. The sequencer and the NCO steering behind these registers are in
:doc:`tlm_control`.

Demodulator ports and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port list is that of ``mbt_top`` in `Ports`_, name for name and width for
width. ``pprot_i`` is ignored, and ``adc_data_i[c]`` is channel ``c`` as in
the receiver, of which ``FE_CHAIN.CHANNEL`` picks one. The AXI4-Stream carries
symbol, status and event packets, one packet per TLAST, as specified in
:doc:`tlm_output`. ``pps_i`` passes through ``mbt_sync``, and its rising edge
sets ``FLAGS.PPS`` and drives the packet timestamps. As in the receiver, the
edge clock begins at the second rising clock edge after ``pps_i`` rises, an
accepted edge shows ``ticks`` = 0 in the clock after the edge clock, and after
reset ``ticks`` reads 0 in the clock that begins at the release edge. An edge
counts only after the synchronizer has sampled ``pps_i`` low, in reset or
after it, so a pulse that is high across the reset release gives no edge.

Reset is as in `Reset`_. While ``rst_ni`` is low, and until ``mbt_reset_sync``
releases it on the second rising clock edge after ``rst_ni`` rises,
``pready_o`` and ``m_axis_tvalid_o`` are low, ADC samples are ignored, every
register holds its reset value, the sequencer is in IDLE and every flag is
clear. An APB transfer started in reset waits, and it completes normally with
its one wait state once reset has been released.

Demodulator bus protocol
~~~~~~~~~~~~~~~~~~~~~~~~

The protocol is the receiver's, given in `APB4 protocol`_: one wait state for
every transfer, the access clock as defined there, byte strobes on every
writable register, reserved bits reading as zero and ``prdata_o`` zero in a
write, in an error and while ``pready_o`` is low. ``pslverr_o`` is raised for
an unmapped address, for a write to a read-only register and for a COMMIT of
an illegal shadow set, and for nothing else. A read of a write-only register
returns zero without an error.

Demodulator configuration sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every configuration register is shadowed as in `Configuration sets`_. The
host writes the shadow set, a read returns the shadow value, and a write of
``GO`` to COMMIT checks the whole shadow set. A legal set is accepted and a
refused one answers PSLVERR, sets ``FLAGS.COMMIT_REFUSED`` and leaves the
active set, the pending set and the shadow set as they were.

Restart class
   ``CHANNEL``, ``CIC_RATIO``, ``CIC_SHIFT``, ``CIC_GAIN``, ``HB_COUNT``, the
   33 matched-filter taps, the 33 + 33 band-edge taps, ``MODULATION``,
   ``STEP`` and ``STEP_RECIP``. These change the chain, the filters or the
   symbol layout, so the chain is flushed and a running sequencer goes back
   to PULL_IN.
Live class
   Every other configuration field, including the output settings. They take
   effect at the next symbol boundary without disturbing the chain.

A commit is a restart commit when a register of a restart-class field was
written (any strobe set, changed or not) since the last accepted COMMIT, or
when the COMMIT write also sets ``RESTART``. Every register holds fields of one
class only, as the tables show.

A symbol boundary is a clock in which the demodulator delivers an on-time
symbol (``u_demod.symbol_o.valid``). The live fields of an accepted COMMIT
wait as a pending set and are copied to the active set by the first symbol
boundary in a clock after the access clock. In IDLE they are copied in the
clock after the access clock, since no loop runs there. A second accepted
COMMIT before that replaces the pending set whole. ``STATUS.LIVE_PENDING`` is
high while a live set waits.

A restart commit first closes the open symbol packet. From the clock after
the access clock the register file holds ``close`` high to the output unit
(``STATUS.RESTART_PENDING`` reads 1), and the output unit closes the open
symbol packet with the symbols it holds and opens no new one while
``close`` is high. In the first clock in which ``close`` is high and the
output unit's ``packet_open`` is low, the restart is applied: in the next
clock the restart fields and the pending live fields reach the units
together, with a one-clock flush pulse to the front end, the decimation chain
and the sequencer, and ``close`` falls. The sequencer clears the loops of the
demodulator as it enters PULL_IN, or at the next ``ENABLE`` when it is in
IDLE. With no packet
open, the restart fields are therefore in use from the second clock after the
access clock. The output unit closes the packet in the first clock with
``close`` high and lowers ``packet_open`` within 16 clocks of that
(``TLM_CLOSE_BOUND``, see :doc:`tlm_output`), so a restart commit takes effect
at most 18 clocks after its access clock. A second accepted COMMIT that lands
on the clock where the restart would be applied delays it by one clock. If the sequencer is not in IDLE when
the restart is applied, it enters PULL_IN (see :doc:`tlm_control`).

The time registers (``PPS_PERIOD`` to ``STATUS_REQUEST``) are not shadowed.
They act in the clock after their access clock, and a read returns the value
in use.

Demodulator host NCO values
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host owns the NCO only in IDLE. The nominal frequency and rate are loaded
into the NCO (load mode, both words, clamped to the tracking limits) on an
accepted COMMIT whose access clock finds the sequencer in IDLE, taking the
values and the tracking limits of that COMMIT, and on a write that sets
``ENABLE`` in IDLE, taking the active values. A COMMIT load reaches the
steering in the clock after the committed set reaches the units, which is the
third clock after the access clock unless a restart commit waits for an open
packet. A second COMMIT accepted before then replaces the load, which then
takes the values of the later COMMIT. The same values set the centre of the
sweep (see :doc:`tlm_control`). When the
sequencer returns to IDLE, the NCO keeps its frequency and its rate is set to
zero.

Demodulator commit checks
~~~~~~~~~~~~~~~~~~~~~~~~~

A COMMIT is accepted when every check below passes on the shadow set, and
``SHADOW_CHECK`` shows one bit per failing check. R is ``CIC_RATIO``, H is
``HB_COUNT``, S is ``CIC_SHIFT`` and W is ``STEP`` as an unsigned Q0.32
fraction. lg(x) is the position of the leading one of a positive integer, as
in the receiver's checks. A loop coefficient holds a signed mantissa m in bits
31:6 and a right shift s in bits 5:0, so its value is m x 2^-s.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - Bit
     - Check
     - Legal when
   * - 0
     - ``RATIO``
     - 16 <= R <= 1000
   * - 1
     - ``HB``
     - H <= 6
   * - 2
     - ``MF_RATE``
     - R x 2^H >= 38, so the matched filter runs at 7.9 MSPS or less
   * - 3
     - ``CIC_SHIFT``
     - 2^S x R^5 <= 2^50, as for the receiver
   * - 4
     - ``STEP``
     - 0x40000000 <= ``STEP`` <= 0x80000000, so 0.25 <= W <= 0.5
   * - 5
     - ``STEP_RECIP``
     - 0x400000 <= ``STEP_RECIP`` <= 0x800000 (2.0 to 4.0 as Q3.21)
   * - 6
     - ``CLOCKS``
     - 600 <= ``SYMBOL_CLOCKS`` <= 600,000 and ``BE_CLOCKS`` >= 1
   * - 7
     - ``LIMITS``
     - ``FMIN`` < ``FMAX``, as signed 64-bit numbers
   * - 8
     - ``PACKET``
     - 64 <= ``PACKET_SYMBOLS`` <= 1024
   * - 9
     - ``TIMING_LOOP``
     - ``KP`` and ``KI`` each have 0 < m < 2^(s + 38 - T), where T is
       ``TARGET[15:8]`` + 1
   * - 10
     - ``FLL_LOOP``
     - m >= 0 for ``FLL_C1`` and ``FLL_C2``, and the product rule below holds
       for each
   * - 11
     - ``COSTAS_LOOP``
     - m >= 0 for ``COSTAS_C1``, ``COSTAS_C2`` and ``COSTAS_C3``, and the
       product rule below holds for each. ``COSTAS_C3`` is checked whatever
       ``THIRD_ORDER`` holds.
   * - 12
     - ``TIMING_ORDER``
     - ``INT_FLAG`` <= ``INT_LIMIT`` <= ``PROP_LIMIT``
   * - 13
     - ``LOCK_ORDER``
     - ``UNLOCK_THRESH`` <= ``LOCK_THRESH``, as signed numbers
   * - 14
     - ``AGC_ORDER``
     - ``GAIN_INIT`` <= ``GAIN_MAX``, as signed numbers
   * - 15
     - ``ALARM_ORDER``
     - ``CONV_THRESH`` < ``ALARM_THRESH``
   * - 16
     - ``SWEEP``
     - ``SWEEP_STEPS`` is 0, or ``SWEEP_STEP`` is 0, or
       lg(``SWEEP_STEPS``) + lg(``SWEEP_STEP``) <= 29

The loop rules are the stability bounds of :doc:`tlm_sync` and
:doc:`tlm_carrier`. The timing rule is exact. The carrier rules bound a
product of the mantissa with the symbol clocks N (``SYMBOL_CLOCKS``) and the
band-edge clocks F (``BE_CLOCKS``), and a zero mantissa always passes:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Coefficient
     - Legal when
   * - ``COSTAS_C1``
     - m x N <= 2^(19 + s)
   * - ``COSTAS_C2``
     - m x N <= 2^(13 + s)
   * - ``COSTAS_C3``
     - m x N^2 <= 2^(21 + s)
   * - ``FLL_C1``
     - m x N <= 2^(43 - b + s)
   * - ``FLL_C2``
     - m x N x F <= 2^(53 - b + s)

Here b is ``TARGET[15:8]`` - 8, or 0 when that is negative. It is an upper
bound of the log2 of the band-edge slope at the AGC target for the steepest
slope of :doc:`tlm_sync` (1.09 at roll-off 0.2 and 8 samples a symbol), so
the FLL rules are at least as strict as the carrier page asks. The register
file compares the products without a multiplier, as sums of upper bounds of
their logarithms. For each positive factor x with leading one at bit e, let i
be the six bits of x below the leading one, plus one if any lower bit is set,
and

.. code-block:: text

   L(x) = 64 e + ceil(64 log2(1 + i / 64))        (an upper bound of 64 log2 x)

A rule passes when the sum of L over its factors (with L(N) twice for
``COSTAS_C3``) is at most 64 times the exponent on the right. L(0) is 0. The
sum is never below 64 log2 of the product, so a set above a bound is always
refused. L exceeds 64 log2 x by at most 0.034 x 64, so a set can be refused
when its product lies within 4.8% (two factors) or 7.3% (three factors) below
the bound. The designs of the carrier page's procedure stay more than 15%
below their bounds. For example, N = 600 and k1 = 0.02144 (third-order loop,
Bn T = 0.01, loop delay of 8 symbols) give c1 = 599.5, written as m =
19,644,608 and s = 15 (``COSTAS_C1`` = 4AF0300F). Then L(m) + L(N) = 2,142
against 64 x 34 = 2,176, and the coefficient passes, with its product at 69%
of the bound.

The ``SWEEP`` check keeps the largest sweep offset, ``SWEEP_STEPS`` x
``SWEEP_STEP`` x 2^32 as a 64-bit frequency word, below 2^63, so that no
offset wraps.
It uses leading ones, so it can refuse a span up to four times smaller than
that. The reset set passes every check.

Settings that are not checked: the reciprocal against the step (the unit
uses ``STEP_RECIP`` as written, so a value other than 2^53 / ``STEP``,
rounded, scales every mu), ``SYMBOL_CLOCKS`` and ``BE_CLOCKS`` against R, H
and W, the sweep step against the FLL's pull-in range, the dwells, shifts
and block lengths, ``CIC_GAIN`` and the taps. The units use these fields as
written.

The checks run as a pipeline of two register stages that starts from the
shadow set in the clock after each shadow write, so the result is ready for
the next access clock, which is at least three clocks later. A COMMIT or a
read of ``SHADOW_CHECK`` reflects every write whose access clock came before
its own. The checks use compares, leading-one detections, a table of
``ceil(64 log2(1 + i / 64))`` and short adds, and no multiplier.

Demodulator register map
~~~~~~~~~~~~~~~~~~~~~~~~

All registers are 32 bits wide at word-aligned byte offsets, values wider than
32 bits are split into ``_LO`` and ``_HI`` words, and reset values are in
hexadecimal. The field formats are those of :doc:`tlm_frontend`,
:doc:`tlm_sync`, :doc:`tlm_carrier` and :doc:`tlm_output`. Every offset that
the tables do not list is unmapped, for example 0x044, 0x070, 0x120, 0x284,
0x384, 0x484 and everything from 0x488 up.

.. list-table::
   :header-rows: 1
   :widths: 16 26 10 48

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000, 0x004
     - ``ID``, ``VERSION``
     - RO
     - Block identifier and map version
   * - 0x008
     - ``CONTROL``
     - RW
     - ``ENABLE``
   * - 0x00C
     - ``COMMIT``
     - WO
     - Commit the shadow set
   * - 0x010
     - ``STATUS``
     - RO
     - Sequencer state, NCO owner, lock, pending sets
   * - 0x014
     - ``FLAGS``
     - W1C
     - Sticky event flags
   * - 0x018 to 0x03C
     - live status
     - RO
     - AGC, lock, Es/N0, NCO, symbol-rate offset, band-edge error, FIFO
       levels, time
   * - 0x040
     - ``SHADOW_CHECK``
     - RO
     - Commit checks on the shadow set
   * - 0x060 to 0x074
     - ``PPS_*``, ``SECONDS``, ``STATUS_REQUEST``
     - RW, WO
     - Time, not shadowed
   * - 0x100 to 0x11C
     - ``FE_*``
     - RW
     - Front end and chain
   * - 0x140 to 0x1A8
     - ``AGC_*``, ``TIM_*``, ``CAR_*``, ``LOCK_*``
     - RW
     - Demodulator settings
   * - 0x1C0 to 0x1D8
     - ``SEQ_*``
     - RW
     - Sequencer and host NCO values
   * - 0x1E0, 0x1E4
     - ``OUT_*``
     - RW
     - Packet settings
   * - 0x200 to 0x280
     - ``MF_COEF0`` to ``MF_COEF32``
     - RW
     - Matched-filter taps h[0] to h[32]
   * - 0x300 to 0x380
     - ``BE_RE0`` to ``BE_RE32``
     - RW
     - Band-edge taps, real parts
   * - 0x400 to 0x480
     - ``BE_IM0`` to ``BE_IM32``
     - RW
     - Band-edge taps, imaginary parts

Demodulator control, status and flags
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Status registers return the value in the access clock. ``NCO_FREQ_LO`` and
``TIME_SECONDS`` capture their other words as in the receiver: a read of
``NCO_FREQ_LO`` captures ``NCO_FREQ_HI`` and ``NCO_RATE``, and a read of
``TIME_SECONDS`` captures ``TIME_TICKS``. The captured words are zero before
the first such read.

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 20 10 37

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - 31:0
     - ``ID``
     - 4D425454
     - ASCII "MBTT"
   * - 0x004
     - ``VERSION``
     - 31:0
     - ``VERSION``
     - 00010000
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CONTROL``
     - 0
     - ``ENABLE``
     - 0
     - Not shadowed. Acts in the clock after the access clock. Set: the
       sequencer leaves IDLE. Clear: it returns to IDLE from any state.
   * - 0x00C
     - ``COMMIT``
     - 0
     - ``GO``
     - 0
     - Write 1 to check and commit the shadow set
   * -
     -
     - 1
     - ``RESTART``
     - 0
     - With ``GO``: a restart commit even without a restart-class write
   * - 0x010
     - ``STATUS``
     - 2:0
     - ``STATE``
     - 0
     - 0 IDLE, 1 PULL_IN, 2 SWEEP, 3 LOCK, 4 TRACK, 5 HOLD
   * -
     -
     - 5:4
     - ``OWNER``
     - 0
     - NCO owner: 0 host, 1 sweep, 2 loops, 3 none
   * -
     -
     - 8
     - ``FLL_CONVERGED``
     - 0
     - From the carrier unit
   * -
     -
     - 9
     - ``HANDOVER_DONE``
     - 0
     - From the carrier unit
   * -
     -
     - 10
     - ``SETTLED``
     - 0
     - The timing loop has run ``TIMING_SETTLE`` symbols (see
       :doc:`tlm_control`)
   * -
     -
     - 11
     - ``LOCKED``
     - 0
     - Carrier lock detector with hysteresis and dwells
   * -
     -
     - 12
     - ``BE_ALARM``
     - 0
     - Band-edge alarm level from the carrier unit
   * -
     -
     - 13
     - ``TIMING_FLAG``
     - 0
     - Timing integrator past ``INT_FLAG``, live
   * -
     -
     - 14
     - ``LIVE_PENDING``
     - 0
     - A committed live set waits for a symbol boundary
   * -
     -
     - 15
     - ``RESTART_PENDING``
     - 0
     - A restart commit waits for the open packet to close
   * -
     -
     - 19:16
     - ``CAUSE``
     - 0
     - Cause of the last sequencer transition (table in
       :doc:`tlm_control`)
   * -
     -
     - 31:23
     - ``SWEEP_INDEX``
     - 000
     - Sweep step in use, 0 to 510, 0 is the centre (see
       :doc:`tlm_control`)
   * - 0x014
     - ``FLAGS``
     - 22:0
     - see below
     - 0
     - Sticky flags, write 1 to clear
   * - 0x018
     - ``AGC_STATUS``
     - 15:0
     - ``GAIN``
     - 0
     - AGC gain, log2 amplitude, signed Q8.8
   * - 0x01C
     - ``LOCK_STATUS``
     - 15:0
     - ``LOCK_METRIC``
     - 0
     - Running mean of cos(M phi), signed Q1.15
   * -
     -
     - 31:16
     - ``ESN0``
     - 0
     - Last Es/N0 result, dB, signed Q8.8, held until the next block ends
   * - 0x020
     - ``NCO_FREQ_LO``
     - 31:0
     - ``FREQ[31:0]``
     - 0
     - NCO frequency, signed 48.16, units of 600 MHz / 2^48. Read captures
       ``FREQ[63:32]`` and ``RATE``.
   * - 0x024
     - ``NCO_FREQ_HI``
     - 31:0
     - ``FREQ[63:32]``
     - 0
     - Captured at the last ``NCO_FREQ_LO`` read
   * - 0x028
     - ``NCO_RATE``
     - 31:0
     - ``RATE``
     - 0
     - Signed, 2^-16 frequency LSB per clock, captured with ``FREQ[63:32]``
   * - 0x02C
     - ``RATE_OFFSET``
     - 31:0
     - ``RATE_OFFSET``
     - 0
     - Symbol-rate offset, the timing integrator, signed Q0.32 step units
   * - 0x030
     - ``BE_STATUS``
     - 15:0
     - ``BE_ERROR``
     - 0
     - Last averaged band-edge error, top 16 bits, signed
   * - 0x034
     - ``FIFO_LEVEL``
     - 15:0
     - ``SYMBOL``
     - 0
     - Symbol FIFO occupancy in beats
   * -
     -
     - 31:16
     - ``RECORD``
     - 0
     - Status and event FIFO occupancy in beats
   * - 0x038
     - ``TIME_SECONDS``
     - 31:0
     - ``SECONDS``
     - 0
     - Seconds of the time of day. Read captures ``TIME_TICKS``.
   * - 0x03C
     - ``TIME_TICKS``
     - 29:0
     - ``TICKS``
     - 0
     - Clocks since the start of the second, captured
   * -
     -
     - 30
     - ``FREE_RUNNING``
     - 0
     - No PPS edge accepted since reset, or since the flywheel took over,
       captured. The field reads 0 until the first ``TIME_SECONDS`` read,
       as in the receiver.
   * - 0x040
     - ``SHADOW_CHECK``
     - 16:0
     - ``FAIL``
     - 0
     - One bit per failing commit check, zero when a COMMIT would be accepted

``FLAGS`` holds sticky flags. An event sets its bit, and writing 1 clears it.
A flag whose event comes in the same clock as its clear stays set. The chain
saturation bits take the front end's pulses directly and the flags that each
chain sample carries when it is delivered.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Set by
   * - 0
     - ``SAT_MIXER``
     - Mixer output saturated
   * - 1
     - ``SAT_CIC_COMB``
     - CIC comb output saturated
   * - 2
     - ``SAT_CIC_GAIN``
     - CIC gain correction saturated
   * - 3
     - ``SAT_COMP_FIR``
     - Compensating FIR saturated
   * - 4
     - ``SAT_HALFBAND1``
     - First halfband saturated
   * - 5
     - ``SAT_HALFBAND``
     - Shared halfband engine saturated
   * - 6
     - ``SAT_DEMOD``
     - AGC output, matched filter or interpolator saturated (``sat`` of the
       demodulator status)
   * - 7
     - ``SAT_SOFT``
     - A soft decision saturated
   * - 8
     - ``VALID_GAP``
     - ``adc_valid_i`` was low for a clock outside reset
   * - 9
     - ``CLAMP_HIT``
     - The NCO reached a tracking limit, or the steering clamped a loaded
       frequency
   * - 10
     - ``COMMIT_REFUSED``
     - A COMMIT was refused
   * - 11
     - ``TIMING_FLAG``
     - The timing integrator was past ``INT_FLAG`` in some clock
   * - 12
     - ``TIMING_SAT``
     - The timing integrator was limited at ``INT_LIMIT``
   * - 13
     - ``LOOP_SAT``
     - An FLL or Costas integrator was limited
   * - 14
     - ``AGC_GAIN_LIMIT``
     - The AGC gain was limited
   * - 15
     - ``BE_ALARM``
     - The band-edge alarm was high in some clock
   * - 16
     - ``SYMBOL_SLIP``
     - The timing NCO skipped or repeated a symbol
   * - 17
     - ``LOCK_LOST``
     - The sequencer left TRACK for HOLD
   * - 18
     - ``PPS``
     - A rising edge of ``pps_i`` was seen
   * - 19
     - ``PPS_REJECT``
     - A PPS edge fell outside the acceptance window
   * - 20
     - ``PPS_MISSING``
     - A second ended by flywheel
   * - 21
     - ``SYMBOL_DROP``
     - A symbol packet was dropped whole
   * - 22
     - ``RECORD_DROP``
     - A status or event packet was dropped whole

Demodulator time registers
^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 8 18 7 7 14 12 34

   * - Offset
     - Register
     - Access
     - Bits
     - Field
     - Reset
     - Description
   * - 0x060
     - ``PPS_PERIOD``
     - RW
     - 29:0
     - ``PERIOD``
     - 23C34600
     - Nominal clocks per second (600,000,000)
   * - 0x064
     - ``PPS_WINDOW``
     - RW
     - 29:0
     - ``WINDOW``
     - 0000EA60
     - Acceptance window in clocks on each side of the expected edge
   * - 0x068
     - ``PPS_REARM``
     - WO
     - 0
     - ``REARM``
     - 0
     - Write 1 to accept the next PPS edge wherever it falls
   * - 0x06C
     - ``SECONDS``
     - WO
     - 31:0
     - ``SECONDS``
     - 0
     - Seconds for the next accepted edge, loaded by any write with a strobe
       set
   * - 0x074
     - ``STATUS_REQUEST``
     - WO
     - 0
     - ``GO``
     - 0
     - Write 1 to send one status packet

Demodulator configuration registers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The class column gives R for restart and L for live.

.. list-table::
   :header-rows: 1
   :widths: 8 20 7 18 10 5 32

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Class
     - Description
   * - 0x100
     - ``FE_CIC``
     - 9:0
     - ``CIC_RATIO``
     - 032
     - R
     - CIC ratio R, 16 to 1000
   * -
     -
     - 21:16
     - ``CIC_SHIFT``
     - 15
     - R
     - CIC pre-shift, at most the front end's formula
   * - 0x104
     - ``FE_CIC_GAIN``
     - 17:0
     - ``CIC_GAIN``
     - 36F9C
     - R
     - CIC gain correction, unsigned 1.17
   * - 0x108
     - ``FE_CHAIN``
     - 1:0
     - ``CHANNEL``
     - 0
     - R
     - ADC channel demodulated
   * -
     -
     - 10:8
     - ``HB_COUNT``
     - 0
     - R
     - Active halfbands H, 0 to 6
   * - 0x10C
     - ``FE_PHASE``
     - 23:0
     - ``PHASE_WORD``
     - 000000
     - L
     - Phase offset added to the top of the NCO phase
   * - 0x110, 0x114
     - ``FE_FMIN_LO``, ``_HI``
     - 31:0
     - ``LIMIT_LO``
     - 8000000000000000
     - L
     - Lower tracking limit, NCO frequency units
   * - 0x118, 0x11C
     - ``FE_FMAX_LO``, ``_HI``
     - 31:0
     - ``LIMIT_HI``
     - 7FFFFFFFFFFFFFFF
     - L
     - Upper tracking limit
   * - 0x140
     - ``AGC_TARGET``
     - 15:0
     - ``TARGET``
     - 1A00
     - L
     - Matched-filter output power, log2 Q8.8
   * -
     -
     - 19:16
     - ``BLOCK_LOG2``
     - 0
     - L
     - Detector block of 2^k samples
   * -
     -
     - 23:20
     - ``LOOP_SHIFT``
     - 0
     - L
     - Loop gain 2^-k
   * - 0x144
     - ``AGC_GAIN_CFG``
     - 15:0
     - ``GAIN_INIT``
     - 0000
     - L
     - Gain loaded at a clear, signed Q8.8
   * -
     -
     - 31:16
     - ``GAIN_MAX``
     - 0000
     - L
     - Largest gain, signed Q8.8
   * - 0x150
     - ``TIM_STEP``
     - 31:0
     - ``STEP``
     - 55555555
     - R
     - Nominal timing step W = 2 Rs / fs_mf, unsigned Q0.32
   * - 0x154
     - ``TIM_STEP_RECIP``
     - 23:0
     - ``STEP_RECIP``
     - 600000
     - R
     - 1 / W, unsigned Q3.21
   * - 0x158
     - ``TIM_KP``
     - 31:0
     - ``KP``
     - 7B317DD0
     - L
     - Timing proportional gain
   * - 0x15C
     - ``TIM_KI``
     - 31:0
     - ``KI``
     - 691FFE16
     - L
     - Timing integral gain
   * - 0x160
     - ``TIM_INT_LIMIT``
     - 23:0
     - ``INT_LIMIT``
     - 000000
     - L
     - Integrator limit, Q0.32 step units
   * - 0x164
     - ``TIM_INT_FLAG``
     - 23:0
     - ``INT_FLAG``
     - 000000
     - L
     - Integrator flag level
   * - 0x168
     - ``TIM_PROP_LIMIT``
     - 23:0
     - ``PROP_LIMIT``
     - 000000
     - L
     - Proportional path limit
   * - 0x170
     - ``CAR_MOD``
     - 0
     - ``MODULATION``
     - 0
     - R
     - 0 BPSK, 1 QPSK
   * - 0x174
     - ``CAR_FLL_C1``
     - 31:0
     - ``FLL_C1``
     - 0
     - L
     - FLL coefficient 1
   * - 0x178
     - ``CAR_FLL_C2``
     - 31:0
     - ``FLL_C2``
     - 0
     - L
     - FLL coefficient 2
   * - 0x17C
     - ``CAR_COSTAS_C1``
     - 31:0
     - ``COSTAS_C1``
     - 0
     - L
     - Costas coefficient 1
   * - 0x180
     - ``CAR_COSTAS_C2``
     - 31:0
     - ``COSTAS_C2``
     - 0
     - L
     - Costas coefficient 2
   * - 0x184
     - ``CAR_COSTAS_C3``
     - 31:0
     - ``COSTAS_C3``
     - 0
     - L
     - Costas coefficient 3
   * - 0x188
     - ``CAR_LOOP``
     - 0
     - ``THIRD_ORDER``
     - 0
     - L
     - 1 selects the third-order Costas loop
   * -
     -
     - 7:4
     - ``FLL_AVG_SHIFT``
     - 0
     - L
     - FLL error average shift
   * -
     -
     - 31:16
     - ``HANDOVER_UPDATES``
     - 0000
     - L
     - Costas updates with the FLL error added
   * - 0x18C
     - ``CAR_CONV``
     - 15:0
     - ``CONV_THRESH``
     - 0000
     - L
     - FLL converged below this averaged absolute error
   * -
     -
     - 31:16
     - ``CONV_DWELL``
     - 0001
     - L
     - for this many FLL updates
   * - 0x190
     - ``CAR_ALARM``
     - 15:0
     - ``ALARM_THRESH``
     - FFFF
     - L
     - Band-edge alarm above this averaged absolute error
   * -
     -
     - 31:16
     - ``ALARM_DWELL``
     - 0001
     - L
     - for this many FLL updates
   * - 0x194
     - ``CAR_SYMBOL_CLOCKS``
     - 19:0
     - ``SYMBOL_CLOCKS``
     - 00258
     - L
     - Nominal clocks per symbol, 600 MHz / Rs (600 at reset)
   * - 0x198
     - ``CAR_BE_CLOCKS``
     - 19:0
     - ``BE_CLOCKS``
     - 00190
     - L
     - Nominal clocks per band-edge error, 8 R 2^(H + k) with k =
       ``BE_BLOCK_LOG2`` (400 at reset)
   * - 0x19C
     - ``CAR_BE_BLOCK``
     - 3:0
     - ``BE_BLOCK_LOG2``
     - 0
     - L
     - Band-edge outputs per error, 2^k
   * - 0x1A0
     - ``LOCK_THRESH``
     - 15:0
     - ``LOCK_THRESH``
     - 0000
     - L
     - Lock threshold, signed Q1.15
   * -
     -
     - 31:16
     - ``UNLOCK_THRESH``
     - 0000
     - L
     - Unlock threshold, signed Q1.15
   * - 0x1A4
     - ``LOCK_DWELL``
     - 15:0
     - ``LOCK_DWELL``
     - 0000
     - L
     - Consecutive lock metrics (one a symbol) at or above
       ``LOCK_THRESH`` that lock or confirm a lock. A value below the
       floor that ``AVG_SHIFT`` sets counts as the floor (see
       :doc:`tlm_carrier`)
   * -
     -
     - 31:16
     - ``UNLOCK_DWELL``
     - 0000
     - L
     - Consecutive lock metrics below ``UNLOCK_THRESH`` that declare
       loss, 0 counts as 1
   * - 0x1A8
     - ``LOCK_AVG``
     - 3:0
     - ``AVG_SHIFT``
     - 0
     - L
     - Lock metric as a running mean of weight 2^-k, which also sets the
       floor of ``LOCK_DWELL``
   * -
     -
     - 7:4
     - ``ESN0_BLOCK_LOG2``
     - 0
     - L
     - Es/N0 block of 2^(k + 6) symbols
   * - 0x1C0, 0x1C4
     - ``SEQ_NOMINAL_LO``, ``_HI``
     - 31:0
     - ``NOMINAL``
     - 0
     - L
     - Predicted carrier, NCO frequency units, and the sweep centre
   * - 0x1C8
     - ``SEQ_NOMINAL_RATE``
     - 31:0
     - ``NOMINAL_RATE``
     - 0
     - L
     - Predicted rate, NCO rate units, signed
   * - 0x1CC
     - ``SEQ_SWEEP_STEP``
     - 31:0
     - ``SWEEP_STEP``
     - 0
     - L
     - Sweep step, bits 63:32 of a 48.16 frequency word, so one LSB is
       2^16 NCO frequency units (0.1397 Hz)
   * - 0x1D0
     - ``SEQ_SWEEP``
     - 7:0
     - ``SWEEP_STEPS``
     - 00
     - L
     - Steps on each side of the centre
   * - 0x1D4
     - ``SEQ_PULL_IN``
     - 15:0
     - ``FLL_TIMEOUT``
     - 0400
     - L
     - PULL_IN wait, FLL updates (``BE_CLOCKS`` each)
   * -
     -
     - 31:16
     - ``TIMING_SETTLE``
     - 0040
     - L
     - Symbols (``SYMBOL_CLOCKS`` each) before the timing loop counts as
       settled
   * - 0x1D8
     - ``SEQ_TIMEOUT``
     - 15:0
     - ``LOCK_TIMEOUT``
     - 0400
     - L
     - LOCK wait, symbols
   * -
     -
     - 31:16
     - ``HOLD_TIMEOUT``
     - 0400
     - L
     - HOLD wait, symbols
   * - 0x1E0
     - ``OUT_PACKET``
     - 10:0
     - ``PACKET_SYMBOLS``
     - 100
     - L
     - Symbols per packet N, 64 to 1024, latched at packet open
   * -
     -
     - 19:16
     - ``SOFT_SHIFT``
     - 0
     - L
     - Soft value = on-time component >> k, rounded and saturated
   * -
     -
     - 24
     - ``SYMBOL_ENABLE``
     - 1
     - L
     - Symbol packets
   * -
     -
     - 25
     - ``STATUS_ENABLE``
     - 1
     - L
     - Status packets
   * -
     -
     - 26
     - ``EVENT_ENABLE``
     - 1
     - L
     - Event packets
   * - 0x1E4
     - ``OUT_STATUS_INTERVAL``
     - 31:0
     - ``STATUS_INTERVAL``
     - 0
     - L
     - Symbols between status packets, 0 turns them off
   * - 0x200 + 4k
     - ``MF_COEFk``
     - 17:0
     - ``MF_COEF[k]``
     - see below
     - R
     - Matched-filter tap h[k], k = 0 to 32, signed Q1.17
   * - 0x300 + 4k
     - ``BE_REk``
     - 17:0
     - ``BE_RE[k]``
     - 0
     - R
     - Upper band-edge tap k, real part, signed Q1.17
   * - 0x400 + 4k
     - ``BE_IMk``
     - 17:0
     - ``BE_IM[k]``
     - 0
     - R
     - Upper band-edge tap k, imaginary part, signed Q1.17

At reset the matched filter is a pure delay (h[32] = 1FFFF, the others zero)
and the chain is set for 1 Msym/s at 6 samples a symbol: R = 50, H = 0,
fs_mf = 6 MSPS, W = 1/3 and 1/W = 3. The timing gains are the bilinear design
of :doc:`tlm_sync` for roll-off 0.35, an AGC target of 26.0, Bn Ts = 0.01 and
this W (kp = 492.8, ki = 6.570), and the carrier coefficients are zero.

Demodulator requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - COMMIT access clock equal to a symbol boundary
     - The boundary applies only a live set that was pending before it. The
       new set waits for the next boundary.
   * - Two accepted COMMITs before a boundary
     - The later live set replaces the earlier one whole.
   * - COMMIT access clock equal to a loop's NCO write
     - A live commit changes no owner, so the write passes. A restart commit
       lets the write through only when it reaches the steering before the
       sequencer has entered PULL_IN and the loops are cleared. The first
       loop write after that is computed from the reloaded NCO values.
   * - Restart commit inside an open symbol packet
     - ``close`` rises in the clock after the access clock. The output unit
       closes the packet with the symbols it holds and a header that carries
       their count. The restart is applied in the first clock with
       ``packet_open`` low, and its fields are in use in the clock after it,
       at most 18 clocks after the access clock.
   * - Accepted COMMIT while a restart waits
     - The new set replaces the waiting one whole and is still applied as a
       restart. A refused COMMIT changes nothing.
   * - ``ENABLE`` cleared inside an open symbol packet
     - The sequencer is in IDLE from the second clock after the access
       clock. The output unit closes the packet when it sees ``enable`` low,
       as :doc:`tlm_output` gives.
   * - ``ENABLE`` cleared in the same clock as a sequencer event, a timeout
       or an applied restart
     - IDLE wins.
   * - Applied restart in the same clock as a sequencer event
     - PULL_IN with cause ``RESTART`` wins.
   * - ``ENABLE`` set while a restart waits
     - The sequencer leaves IDLE as usual, and the restart, once applied,
       sends it back to PULL_IN.
   * - Flag event and W1C clear of that flag in one clock
     - The flag stays set.
   * - Host NCO values while the host is not the owner
     - Not loaded. The sweep centre still follows the active nominal values
       from the next entry to PULL_IN from IDLE.
   * - NCO write by a unit that is not the owner
     - Dropped. The owner is judged in the clock in which the write reaches
       the steering.
   * - ``NCO_FREQ_HI`` or ``TIME_TICKS`` read without the ``_LO`` read first
     - Returns the value captured at the last ``NCO_FREQ_LO`` or
       ``TIME_SECONDS`` read.
   * - Write to a configuration register between an accepted COMMIT and the
       boundary that applies it
     - Changes only the shadow set.
