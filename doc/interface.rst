Receiver interface
==================

The receiver is delivered as two tops around one core. ``kd_rx_sta`` is the
station build and ``kd_rx_ap`` is the access-point build. Both have one clock,
``clk`` at 32 MHz, and one synchronous active-low reset, ``rst_n``. Every port
is synchronous to ``clk``, including the APB port and the ADC strobes, so the
block contains no clock-domain crossing.

.. list-table:: Builds
   :header-rows: 1

   * - Parameter
     - ``kd_rx_sta``
     - ``kd_rx_ap``
   * - Receive chains
     - 1
     - 2, maximal-ratio combined
   * - Channel widths
     - 1, 2 and 4 MHz
     - 1, 2, 4 and 8 MHz
   * - MCS
     - 0 to 7, and 10 at 1 MHz
     - 0 to 9, and 10 at 1 MHz
   * - FFT sizes
     - 32, 64, 128
     - 32, 64, 128, 256
   * - Decoded bits per cycle
     - 2
     - 4

The receiver decodes BCC-coded and LDPC-coded S1G_SHORT and single-user
S1G_LONG PPDUs with one spatial stream, unaggregated or as A-MPDUs. LDPC
decoding is on while ``CTRL.LDPC_EN`` is set. A PPDU that uses LDPC while it
is clear, STBC, more than one stream, MU, NDP, a width other than the
configured one or an MCS outside the build is reported as unsupported.

Ports
-----

.. list-table:: ADC ports, per chain ``c`` (``c`` = 0 only in the station build)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``adc<c>_valid``
     - in
     - 1
     - Sample strobe, one cycle per sample at 2, 4 or 8 Msps (every 16, 8 or
       4 cycles). Both chains assert it in the same cycle.
   * - ``adc<c>_i``, ``adc<c>_q``
     - in
     - 12
     - Two's complement sample, valid with the strobe.
   * - ``gain<c>_index``
     - out
     - 7
     - Gain index to the RF front end, 1 dB per step.

A strobe on chain 1 without one on chain 0 in the same cycle is dropped and
counted as a chain error (``ERR_STATUS`` bit 0, interrupt status bit 5).

.. list-table:: MPDU stream (AXI4-Stream master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tvalid``
     - out
     - 1
     - Beat valid.
   * - ``m_axis_tready``
     - in
     - 1
     - MAC ready. The MAC may hold it low for any time.
   * - ``m_axis_tdata``
     - out
     - 32
     - Four MPDU bytes, the first in bits 7:0.
   * - ``m_axis_tkeep``
     - out
     - 4
     - Byte enables. All ones except on a last beat that holds fewer than
       four bytes, where the low bytes are kept.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of an MPDU.
   * - ``m_axis_tuser``
     - out
     - 14
     - MPDU status, see below.

.. list-table:: ``m_axis_tuser`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Valid on
     - Description
   * - 3:0
     - ``seq``
     - every beat
     - PPDU sequence number, the same value as ``rxv_seq`` of the PPDU that
       carried the MPDU.
   * - 9:4
     - ``subframe``
     - every beat
     - A-MPDU subframe index, counting delimited MPDUs from 0. Zero for an
       unaggregated PPDU. An A-MPDU holds at most 64 MPDUs; more is outside
       this specification.
   * - 10
     - ``aggregated``
     - every beat
     - The MPDU came from an A-MPDU.
   * - 11
     - ``resync``
     - every beat
     - The MPDU was found by the delimiter signature scan after a delimiter
       whose CRC-8 failed.
   * - 12
     - ``fcs_ok``
     - last beat
     - The FCS (CRC-32) matched. Zero on other beats.
   * - 13
     - ``truncated``
     - last beat
     - The MPDU was cut short (carrier lost, or a PPDU that ended before the
       MPDU's length), or the buffer overflowed at this MPDU (see Output
       buffer). Zero on other beats.

The MAC must take the MPDU's status from its last beat. No MPDU is ever left
without its last beat, and MPDUs leave in air order, each at most once.
``tdata``, ``tkeep``, ``tlast`` and ``tuser`` are stable while ``tvalid`` is
high and ``tready`` is low. There is no flag for the last MPDU of a PPDU,
because it cannot be known when the MPDU's first beats leave. The MAC
separates PPDUs by ``seq``.

.. list-table:: Receive events
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_start``
     - out
     - 1
     - One-cycle pulse per detected PPDU.
   * - ``rx_end``
     - out
     - 1
     - One-cycle pulse per detected PPDU, after its ``rx_start``.
   * - ``rx_end_reason``
     - out
     - 3
     - Valid with ``rx_end``: 0 good, 1 SIG CRC, 2 unsupported, 3 filtered,
       4 carrier lost, 5 overflow.
   * - ``cca_busy``
     - out
     - 1
     - Energy detect, or a PPDU in progress up to its computed end (see
       Clear channel assessment).
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

.. list-table:: Receive vector
   :header-rows: 1

   * - Port
     - Width
     - Valid from
     - Description
   * - ``rxv_sig_valid``
     - 1
     - 
     - One-cycle pulse when the SIG or SIG-A of a PPDU has passed its CRC.
   * - ``rxv_seq``
     - 4
     - ``rx_start``
     - PPDU sequence number, one more than the previous PPDU's (modulo 16).
   * - ``rxv_format``
     - 2
     - ``rxv_sig_valid``
     - 0 S1G_SHORT, 1 S1G_LONG, 2 S1G_1M.
   * - ``rxv_bw``
     - 2
     - ``rxv_sig_valid``
     - SIG bandwidth field: 0 2 MHz, 1 4 MHz, 2 8 MHz, 3 16 MHz. An S1G_1M SIG has no such
       field, and the port reads 0.
   * - ``rxv_mcs``, ``rxv_length``, ``rxv_aggregated``, ``rxv_short_gi``,
       ``rxv_id``, ``rxv_uplink``, ``rxv_smoothing``,
       ``rxv_traveling_pilots``, ``rxv_response``
     - 4, 9, 1, 1, 9, 1, 1, 1, 2
     - ``rxv_sig_valid``
     - SIG or SIG-A fields as received.
   * - ``rxv_rssi``
     - 8
     - ``rxv_sig_valid``
     - Signed power at the antenna in dB, relative to the gain index 64
       reference (0 dB is 1 ADC LSB squared at gain index 64). The stronger
       chain in the access-point build.
   * - ``rxv_cfo``
     - 24
     - ``rxv_sig_valid``
     - Signed carrier offset as a phase step per sample, 2 pi = 2^24. At
       2 Msps one LSB is 0.119 Hz.
   * - ``rxv_quality_valid``
     - 1
     - 
     - One-cycle pulse with ``rx_end`` of a PPDU that reached its data, that
       is every PPDU except those ended by SIG CRC, unsupported or the ID
       filter. A PPDU that ends before the equalizer has measured it
       (overflow, carrier lost, the address filter) reports an SNR and SFO
       of zero.
   * - ``rxv_snr``
     - 8
     - ``rxv_quality_valid``
     - Unsigned SNR in dB with two fraction bits, estimated from the pilots
       (see below).
   * - ``rxv_sfo``
     - 16
     - ``rxv_quality_valid``
     - Signed sampling offset in ppm with eight fraction bits.

Every field holds its value until the next ``rx_start``.

``rxv_snr`` estimates the mean over the data tones of the per-tone SNR after
combining, where the noise of a tone is that of the data symbols plus the
error of the channel estimate (half the LTF noise, or 3/16 of it with
smoothing). From 10 dB to 50 dB it is within 0.5 dB + 4 sigma of that
value, with sigma = 10 log10(1 + sqrt(V)) and

   V = (1 + x)^2 / D + (A^2 s)^2 / T + x^2 / U

where D is the number of data symbols times the pilot count minus one, T the
number of distinct pilot tones over the PPDU, U the number of used tones,
s the share of the tone noise that comes from the channel estimate, A the
pilot amplitude (1, or 1.5 for traveling pilots) and x = (A^2 - 1) s. The
estimator itself is described in the equalizer guide (``doc/eq.rst``).

Each receive-vector value lies within the tolerance below of the value at the
antenna. The tolerances are four standard deviations of the estimator, as the
unit guides describe it, plus a fixed term for the measurement and the
arithmetic. L is the STF period (16, 32 or 64 samples at 2, 4 and 8 MHz).

.. list-table:: Receive-vector tolerances
   :header-rows: 1

   * - Quantity
     - Units
     - Value at the antenna
     - Tolerance
     - Conditions
   * - ``rxv_rssi``
     - dB
     - Mean power of STF periods 5 to 10 plus the noise, stronger chain
     - The largest deviation from that value of the power of any L/2-sample
       window that ends from 3 L before the STF end to 1.5 L after it, taken
       at the quantiles of its noise that leave four standard deviations
       outside, plus 0.3 dB of measurement and 0.5 dB of rounding
     - Any level from the noise to clipping, with the gain loop settled or at
       the manual gain without clipping
   * - ``rxv_cfo``
     - Hz (2^24 per turn and sample)
     - The carrier offset
     - 150 Hz + 4 sigma, with sigma = f_s / (10 pi L) x sqrt((1 + 1/(2r)) /
       (N r)), N = 3L/4 sample pairs and r the per-sample SNR of the STF on the
       stronger chain
     - Offsets within +/-50 kHz
   * - ``rxv_snr``
     - dB
     - The mean per-tone SNR after combining, as defined above
     - 0.5 dB + 4 sigma, as above
     - 10 to 50 dB
   * - ``rxv_sfo``
     - ppm
     - The sampling offset, 0 for a PPDU of one data symbol
     - 2 ppm + 4 sigma, with sigma the standard deviation of the difference of
       the pilot phase slopes of the first and last data symbols divided by
       N_sym - 1, from a pilot phase variance of 1 / (2 A^2 SNR) over the
       spread of the pilot positions, in ppm as 10^6 N_fft / (2 pi (N_fft +
       N_gi)) per radian of slope
     - PPDUs that reach their end

APB4 port
---------

``psel``, ``penable``, ``pwrite``, ``paddr`` (12 bits, byte address, word
aligned), ``pwdata``, ``pstrb``, ``pprot``, ``prdata``, ``pready`` and
``pslverr`` follow AMBA APB4. A write changes only the byte lanes whose
``pstrb`` bit is set. ``pprot`` is ignored. The
registers and tables are specified in the Registers section below.

Receive operation
-----------------

The receiver listens with only the gain loop, the energy detector and the
STF correlator running. A qualified STF starts a PPDU: ``rx_start`` pulses,
``cca_busy`` is asserted, the gain is frozen, and the PPDU gets the next
sequence number. After the SIG or SIG-A the receiver decides the PPDU's fate.

.. list-table:: PPDU outcomes
   :header-rows: 1

   * - Case
     - ``rx_end_reason``
     - Stream
     - Receiver
   * - LTF1 fails the width check against the configured width's sequence.
       This ends a 1 MHz PPDU at a wider receiver and a 2 MHz PPDU centred
       in a 4 or 8 MHz channel. A 2 MHz PPDU at a receiver set to 1 MHz is ended
       here in most cases, and otherwise by its SIG CRC. A 2 MHz PPDU in one half
       of a 4 MHz channel or off the centre of an 8 MHz channel, and a 4 MHz PPDU
       anywhere in an 8 MHz channel, centred or not, pass the check and are
       refused at their SIG as another width (fourth row). A PPDU ended here
       within 104 us of its start (208 us at 1 MHz), such as a 2 MHz PPDU at a
       receiver set to 1 MHz, can be detected a second time from its own STF,
       and that second detection is ended here as well
     - unsupported, with no ``rxv_sig_valid``
     - nothing
     - back in listen at once, before the SIG
   * - SIG CRC fails
     - SIG CRC
     - nothing
     - back in listen at once
   * - A reserved value, or a width and MCS pair that does not exist
     - unsupported
     - nothing
     - back in listen at once
   * - LDPC with ``CTRL.LDPC_EN`` clear, STBC, MU, NDP, more than one
       stream, another width, an MCS outside the build, or a data field that
       leaves no bit after the tail (aggregation 1 with LENGTH 0, or 1 MHz
       MCS 10 with LENGTH 1)
     - unsupported
     - nothing
     - sleeps to the computed end
   * - ID filter on and the ID and uplink indication match no enabled pair
     - filtered
     - nothing
     - sleeps to the computed end
   * - RA filter on and a protocol version 0 data, management or control
       frame whose receiver address is neither ``MAC_ADDR`` nor a group
       address (see Filters)
     - filtered
     - nothing, or in an A-MPDU judged on a later MPDU, the MPDUs up to and
       including the judged one
     - sleeps to the computed end
   * - Signal power falls below the noise floor plus ``CARRIER_CFG`` for two
       symbols
     - carrier lost
     - the MPDU in flight closes as truncated, and its bytes decoded from
       those two symbols follow the bytes the air carried, so only the bytes
       up to the fall are defined
     - back in listen at once, ``cca_busy`` held to the computed end
   * - Buffer full under a MAC stall
     - overflow
     - see Output buffer
     - the rest of the PPDU is dropped
   * - Every decoded bit consumed
     - good
     - every MPDU found
     - back in listen at the computed end
   * - No SIG within 4,096 samples of the detection
     - SIG CRC, ``ERR_STATUS`` bit 2
     - nothing
     - back in listen at once
   * - The back end goes idle with no terminal event, or the PPDU has no terminal
       event 4,096 cycles after its back end entered its drain, also when the next
       PPDU has entered its data since
     - carrier lost, ``ERR_STATUS`` bit 1
     - nothing more
     - back in listen

Exactly one ``rx_end`` follows every ``rx_start``. The first terminal event
of a PPDU decides its reason and later ones are ignored. A terminal event is
taken in every state, including after the computed end has passed (the
receiver address of a short frame at a high MCS can be decoded only after
it). ``rx_end`` is issued when the last byte of the PPDU has been written to
the output buffer or the PPDU was abandoned, so it never waits for a stalled
MAC. A PPDU that yields no MPDU at all (an A-MPDU whose only delimiter is
corrupt, say) still ends with ``rx_end`` good once its last decoded bit has
been consumed.

With ``CTRL.LDPC_EN`` set, an LDPC PPDU is received like a BCC one and has the
same outcomes. An LDPC codeword whose parity checks still fail at the
iteration cap is delivered as decoded, so the PPDU is not ended for it. The
MPDU that carries its wrong bits fails its FCS, and the LDPC counters under
Registers record the codeword.

The computed end is the sample index of the first sample after the PPDU,
derived from the SIG length, MCS, aggregation setting and guard interval and
counted from the timing measured on LTF1 (see Clear channel assessment). The
receiver is back in listen within 64 cycles (2 us) of it, or of its ``rx_end``
for a PPDU whose computed end has passed at its SIG report (a SIG with no data
symbol, which is refused). Decoding of the last
symbols continues after that, and the last byte and ``rx_end`` arrive within
768 cycles of the PPDU's last data sample. This limit holds at the reset
iteration caps of ``LDPC_CFG`` and for a MAC that takes each beat as it is
offered. Under MAC stalls the bytes wait in the output buffer below.

Carrier loss is judged against the noise floor that the receiver averages
while it listens. The floor follows a rise of the noise by 10 dB to within 1
dB within 12 ms and a fall of 10 dB to within 1 dB within 1 ms. A PPDU heard
in listen, for example after a SIG failure, raises it by about 1 dB per
millisecond.

A detection while the previous PPDU is still being decoded is accepted. Its
``rx_start`` is held until the previous PPDU's ``rx_end`` and follows it
directly, so ``rx_start`` and ``rx_end`` always alternate. An STF is detected
when at least four STF periods of noise precede it (32 us, 64 us at 1 MHz).
After a shorter gap it can be missed.

The FFT windows are placed a quarter of the guard interval (T_cp/4) before the
end of their guard, from the timing measured on LTF1, which includes the
channel's delay centroid. Paths must therefore arrive within T_cp/4 after the
delay centroid, which for paths of similar power is a spread of about half the
guard interval.

Inside a PPDU the detector needs a power rise of ``DET_CFG.RISE`` dB over the
power of the samples 88 to 104 us earlier (176 to 208 us at 1 MHz) before it
accepts a peak. The D-STF of an
S1G_LONG PPDU therefore never restarts detection, even when a SIG-A CRC
failure has sent the receiver back to listen in front of it.

Clear channel assessment
------------------------

``cca_busy`` is high while a detected PPDU is in progress, from its detection
to its computed end or until its SIG fails, and while energy detect is busy.
While the receiver is stopped (``CTRL.RX_EN`` clear and the last PPDU past its
computed end), energy detect is off and ``cca_busy`` is low.

The computed end is counted from the timing that the receiver measures on
LTF1 and places its FFT windows with. For every PPDU whose data decoded, the
computed end lies within three samples of the PPDU's true end, which is the
strobe of the first sample after its last sample. With energy detect idle,
the PPDU term of ``cca_busy`` falls between 1 and 4 cycles after the strobe of
the sample at the computed end. For a PPDU whose computed end has passed at its
SIG report, the PPDU term falls with its ``rx_end``.

Energy detect compares the antenna-referred power of the stronger chain,
measured over half an STF period (4, 8, 16 or 32 samples at 1, 2, 4 and 8 MHz,
128 cycles at every width), with the threshold in ``AGC_CFG`` bits [14:8]
and is updated every 64 cycles. When only noise follows a PPDU,
``cca_busy`` therefore falls within 192 cycles of the computed end, provided
that the threshold is set above the noise as described below.

You set the threshold from the noise floor of your radio, referred to the
antenna on the scale of ``rxv_rssi`` (0 dB is 1 ADC LSB squared at gain
index 64). Set it at least 8 dB above that floor. At 2 MHz the measurement
holds only 8 samples, so the power of noise alone varies by several dB from
one update to the next. With the 8 dB margin an update on noise exceeds the
threshold with a probability of about 2e-14, less than once a year at
500,000 updates per second, and the longer windows at 4 and 8 MHz do better.
A threshold below the noise floor keeps energy detect busy, and ``cca_busy``
then never falls. The reset value of 40 dB suits a radio whose noise floor
lies at 32 dB or below.

Filters
-------

The ID filter compares the SIG ID and uplink indication with two
programmable pairs, ``ID_MATCH0`` and ``ID_MATCH1``, each with its own enable.
A station typically programs its own ID in one pair and the ID used for group
traffic in the other. With the filter on, a PPDU is filtered only if it
matches no enabled pair.

The receiver-address filter judges one MPDU of each PPDU, at every width.
It decodes the MPDU's frame control field first. For protocol version 0
frames of the data, management and control types, the first address decides:
a group address (bit 0 of its first byte set) passes, as does ``MAC_ADDR``,
and any other address filters the PPDU. Extension frames (the S1G Beacon) and
protocol version 1 frames always pass. Every MPDU of an A-MPDU carries the
same receiver address, so the first judgement holds for the whole PPDU.

In an unaggregated PPDU, and in an A-MPDU whose first PSDU word is a valid
delimiter with EOF set and a nonzero length, the filter judges the first
MPDU. It holds the first ten bytes of that MPDU until the address is known,
so a filtered PPDU delivers nothing.

In any other A-MPDU a bit error in the first address must not drop your own
MPDUs, so the filter waits for the first MPDU whose FCS is good and that holds
at least ten bytes, and judges that one. The MPDUs before it are delivered
whatever their address, and so is the judged MPDU itself. If it filters the
PPDU, no later MPDU is delivered and ``rx_end`` reports filtered. An A-MPDU
with no such MPDU is never filtered.

Output buffer
-------------

MPDU bytes pass through a buffer of 1,024 words (4 KiB), so the MAC may stall
while the air goes on. A word is held from the cycle it is written until the
MAC takes it from the port, and the words waiting in the port's read FIFO are
held too. The last word of an MPDU is held back until it is known to be the
last.

A word can leave from the third cycle after it is written, unless it is held
back for the receiver address (Filters). The waiting words are offered in
order, and one leaves in every cycle in which ``m_axis_tready`` is high, with
no idle cycle between them. After a stall of any length, the first waiting
word therefore leaves in the cycle in which ``m_axis_tready`` rises, and
``m_axis_tvalid`` stays high until no word that can leave is waiting.

One word of the buffer is kept for the MPDU at which the buffer overflows.
Every word of an MPDU, its first, a middle or its last word, is written
normally only while at least two words are free. A word that finds exactly
one word free is the overflow word. It is written into that free word as the
last beat of its MPDU, with ``truncated`` set and ``fcs_ok`` clear, whatever
the MPDU's length and even when it holds the MPDU's last byte. The rest of the
PPDU is dropped and ``rx_end`` (overflow) follows that write. MPDUs already in
the buffer are delivered normally. The address of a first MPDU held back for
the receiver-address filter is judged when its word 2 arrives, before that word
is written, so a foreign PPDU whose word 2 would be the overflow word is
filtered and writes nothing. The free words are counted one cycle
before a word is written, so a word that the MAC takes in that cycle still
counts as held.

.. list-table:: What the MAC receives of the MPDU at which the buffer overflows
   :header-rows: 1

   * - Overflow word
     - Beats of that MPDU
   * - Its first word
     - One beat with the MPDU's first four bytes
   * - A middle word
     - Every beat up to and including that word
   * - Its last word
     - Every byte of the MPDU
   * - The only word of an MPDU of four bytes or less
     - One beat with those bytes, ``tkeep`` for their number

In every case the last of these beats has ``tlast`` and ``truncated`` set and
``fcs_ok`` clear, and no later MPDU of the PPDU is delivered. Under a MAC that
stalls from an empty buffer, the MPDUs fill exactly 1,024 words, and the
1,024th beat to leave is that truncated last beat. An MPDU that ends the PPDU
early (carrier lost, or a length past the PPDU) follows the same rule for its
truncated close.

The kept word is taken only by an overflow word. It is therefore free when a
PPDU starts, unless an earlier PPDU wrote its overflow word and the MAC has
not taken a word since. A PPDU whose first word finds no free word at all delivers nothing, and
``rx_end`` (overflow) follows that word. If the MAC takes words before the
first word of the PPDU is written, the rule above applies, so with exactly one
word free the PPDU's first MPDU leaves one truncated beat. A PPDU that writes
no word ends as it would with an empty buffer. A PPDU that ends for carrier
loss keeps that reason.

Reset
-----

While ``rst_n`` is low every output is inactive: ``m_axis_tvalid``,
``rx_start``, ``rx_end``, ``rxv_sig_valid``, ``rxv_quality_valid``,
``cca_busy``, ``irq``, ``pready`` and ``pslverr`` are low, ADC strobes are
ignored, and the gain index is the manual gain reset value (64). No port
accepts a transfer in reset. Reset clears all control state, the registers
take their reset values, and the tables must be loaded again. The content of
the output buffer is lost, so an MPDU that was in flight is never completed.
The first APB access may start in the first cycle after ``rst_n`` rises, and
the receiver listens as soon as ``CTRL.RX_EN`` is set.

Collisions
----------

Requests that meet on one register or table are listed under Concurrent
requests in the Registers section. The others are these.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Clearing ``CTRL.RX_EN`` during a PPDU
     - The PPDU completes with its ``rx_end``, then the receiver stops.
   * - APB table write while the receiver is enabled or not idle
     - Refused with ``PSLVERR``. The table is unchanged.
   * - A detection while the previous PPDU is decoded
     - Its ``rx_start`` waits for the previous ``rx_end``.
   * - A terminal event after an earlier one of the same PPDU
     - Ignored. The first decides the reason.
   * - An MPDU word into a full buffer
     - See Output buffer.

.. include:: registers.rst
