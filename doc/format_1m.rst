S1G_1M format
=============

A 1 MHz channel carries one PPDU format, S1G_1M. The receiver takes it when
``CHAN`` holds the 1 MHz value, in both builds. This page gives the figures of the
format that the RTL, the boot tables and the reference model use, and the source
of each. The text of IEEE Std 802.11-2020, clause 23, was not at hand, so every
figure was checked against public restatements of it or against public receivers
that decode 1 MHz PPDUs of a commercial transmitter. What no public source
settles is marked as the project's reading and listed in
``doc/known_issues.rst``.

Tone plan and timing
--------------------

The channel is sampled at 1 Msps, 32 cycles of the 32 MHz clock per sample. A
32-point FFT gives 31.25 kHz tones. Tones -13 to 13 are used except DC: 24 data
tones and pilots at -7 and 7.

.. list-table::
   :header-rows: 1

   * - Field
     - Samples
     - Contents
   * - STF
     - 160
     - Four 40-sample symbols with no guard, six tones
   * - LTF1
     - 160
     - A 16-sample double guard, LTF1A and LTF1B (32 each), then LTF1C and LTF1D,
       each after an 8-sample guard
   * - SIG
     - 240
     - Six symbols of 8 + 32 samples at MCS 10
   * - Data
     - 40 per symbol
     - 36 per symbol with short GI, from the second data symbol on

The data field starts 560 samples after the start of the STF. With one
space-time stream nothing sits between the SIG and the data.

The STF tones, as the project reads them, are those of the table below, each
scaled by the square root of one half. They are multiples of 4, so the STF
repeats every 8 samples, 20 times in all. The STF of an MCS 10 PPDU is sent 3 dB
above the other fields.

.. list-table::
   :header-rows: 1

   * - Tone
     - -12
     - -8
     - -4
     - 4
     - 8
     - 12
   * - Value
     - 1+j
     - -1-j
     - 1+j
     - -1-j
     - -1-j
     - 1+j

Every LTF1 symbol carries the same sequence. From tone -13 up to -1 it is
1 -1 1 -1 -1 1 -1 1 1 -1 1 1 1, and from tone 1 up to 13 it is
-1 -1 -1 1 -1 -1 -1 1 -1 1 1 1 -1.

Pilots
------

Data symbol n (n = 0 for the first data symbol) carries p\ :sub:`n+6` on tone -7
and -p\ :sub:`n+6` on tone 7 when n is even, and the opposite signs when n is odd,
where p is the 127-entry pilot polarity sequence of the other widths. The offset
of 6 counts the SIG symbols. SIG symbol i follows the same rule with p\ :sub:`i`.

With traveling pilots, pattern n mod 13 of the boot table gives the two pilot
tones of data symbol n, and the pilots are sent at 1.5 times the value above, as
at the other widths.

SIG field
---------

The SIG holds 36 bits, each field sent least significant bit first. It has no
ID, uplink or bandwidth field, so a 1 MHz PPDU passes the ID filter.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - B0 to B1
     - Space-time streams minus one
   * - B2
     - Short GI
   * - B3
     - Coding, 1 for LDPC
   * - B4
     - LDPC extra symbol, reserved and 1 with BCC
   * - B5
     - STBC
   * - B6
     - Reserved, sent as 1
   * - B7 to B10
     - MCS
   * - B11
     - Aggregation
   * - B12 to B20
     - LENGTH
   * - B21 to B22
     - Response indication
   * - B23
     - Smoothing
   * - B24
     - Traveling pilots
   * - B25
     - NDP indication
   * - B26 to B29
     - CRC-4
   * - B30 to B35
     - Tail

The CRC-4 is that of the 48-bit SIG (generator D\ :sup:`4` + D + 1, register preset
to ones, remainder complemented, c3 sent first) taken over B0 to B25. The 36
bits are coded at rate 1/2 with tail termination, and the 72 coded bits are sent
at MCS 10, 12 to a symbol.

MCS 10 and the repetition
-------------------------

MCS 10 is BPSK at rate 1/2 and exists only at 1 MHz. Each symbol takes 12 coded
bits c\ :sub:`0` to c\ :sub:`11` and sends them twice: first as they are, then each
XORed with the mask s = 1 0 0 0 0 1 0 1 0 1 1 1 (s\ :sub:`0` first). The 24 bits go
through the interleaver as any 24-bit BPSK symbol. The SIG of every S1G_1M PPDU
is coded the same way. An LDPC-coded MCS 10 PPDU takes 12 codeword bits per
symbol, repeats them in the same way and skips the interleaver.

.. list-table::
   :header-rows: 1

   * - MCS
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
   * - N_CBPS
     - 24
     - 48
     - 48
     - 96
     - 96
     - 144
     - 144
     - 144
     - 192
     - 192
     - 24
   * - N_DBPS
     - 12
     - 24
     - 36
     - 48
     - 72
     - 96
     - 108
     - 120
     - 144
     - 160
     - 6

N_CBPS of MCS 10 counts both copies. For the LDPC codeword layout the receiver
takes N_CBPS 12 and N_DBPS 6 at MCS 10, the bits before the repetition. The
station build takes MCS 0 to 7 and 10, and the access-point build MCS 0 to 10.

Interleaver and LDPC tone mapping
---------------------------------

The 1 MHz interleaver has 8 columns and 3 N_BPSCS rows and applies the same two
permutations as at the other widths. With one stream no frequency rotation
applies. LDPC symbols are tone mapped with D_TM = 8, so point k of a symbol goes
to data tone 8 (k mod 3) + floor(k / 3), MCS 10 included after the repetition.

Lengths
-------

LENGTH has 9 bits. An unaggregated PPDU carries at most 511 bytes, and an
A-MPDU at most 511 symbols. The longest PPDU is an unaggregated 511-byte PSDU at
MCS 10: 4,102 bits at 6 per symbol make 684 data symbols, and the PPDU lasts
560 + 684 x 40 = 27,920 samples (27.9 ms).

Sources
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Source
     - State
   * - 32-point tone plan, 24 data tones, pilots at +/-7
     - Keysight Signal Studio for WLAN 802.11ah, "802.11ah Introduction", key
       features table. The notes of the gr-halow project, section "visual
       verification of number of OFDM subcarriers in halow", which quote
       IEEE Std 802.11-2020, subclause 23.3.7.
     - Confirmed
   * - Field durations, LTF1 guards, 560 us to the data
     - The same gr-halow notes, which restate Table 23-7 of IEEE Std 802.11-2020
       and time the 560 us on a recording. The receive module of the gr-halow-mesh
       project, which places its LTF1, SIG and data windows this way.
     - Confirmed
   * - STF tones, periodic at 8 samples
     - Six tones per the same Table 23-7. The tone values are the project's
       reading.
     - Tone count confirmed, values not
   * - 3 dB STF boost at MCS 10
     - Stated in the project's plan and found by its reviewer in public material.
       The clause text was not read.
     - Not read in the standard
   * - LTF sequence
     - The receive module of gr-halow-mesh, which decodes FCS-valid 1 MHz PPDUs
       of a commercial transmitter at MCS 0 to 7 and 10 ("Raw-IQ PHY acceptance
       status", section "Measured over-air matrix").
     - Confirmed by a working receiver
   * - SIG layout and CRC-4 over B0 to B25
     - The MathWorks WLAN Toolbox function for S1G signaling bits, after Table
       24-18 of IEEE P802.11ah/D5.0, and the gr-halow-mesh receiver.
     - Confirmed
   * - MCS 10 repetition and its mask
     - The gr-halow notes, section "Todo", quoting IEEE Std 802.11-2020,
       subclause 23.3.9.5, and the gr-halow-mesh receiver, which decodes MCS 10
       with it.
     - Confirmed
   * - Interleaver, 8 columns and 3 N_BPSCS rows
     - The gr-halow-mesh receiver (MCS 0 to 7 decoded on air) and the gr-halow
       notes on the standard's interleaver figure.
     - Confirmed by a working receiver, not by the text
   * - Pilot values and polarity of the data symbols
     - The gr-halow-mesh receiver. It falls back to no pilot phase, so its
       results do not prove the rule.
     - Weakly confirmed
   * - Pilots of the SIG symbols
     - The project's reading.
     - Not confirmed
   * - D_TM = 8 at 1 MHz
     - The project's reading.
     - Not confirmed
   * - MCS 9 at 1 MHz with one stream
     - The project's reading: N_DBPS is whole (160), and public surveys name
       only 2 MHz as the width without MCS 9.
     - Not confirmed
   * - Traveling-pilot patterns
     - Stand-ins built by a rule, as at 4 and 8 MHz.
     - Not the standard's values
   * - LENGTH limits and the 684-symbol PPDU
     - Follow from the 9-bit LENGTH and N_DBPS 6.
     - Derived
