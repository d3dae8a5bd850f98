Registers
=========

The receiver has one APB4 slave port with a 12-bit byte address and 32-bit data. Registers sit
below 0x400 and the tables loaded at boot sit from 0x400 up. The C header ``sw/kd_regs.h``
carries every address, field and reset value listed here.

Access rules
------------

A transfer completes in its first access cycle (``PREADY`` high, no wait state), except a
transfer to the traveling-pilot table, which can wait as described under `Concurrent requests`_.
Every writable register honours ``PSTRB``: a byte lane whose strobe is low keeps its old value.
``PPROT`` is ignored. While ``rst_n`` is low, ``PREADY`` and ``PSLVERR`` stay low and no
transfer completes. A transfer can start in the first cycle after reset.

``PSLVERR`` is asserted, and nothing is written, for:

* an address that is not in the map below, including any address with ``PADDR[1:0]`` not zero,
* a write to a read-only register,
* a write to ``CHAN`` with a value that is no width of the build (the access-point build refuses
  3, 5, 6 and 7, the station build also refuses 2),
* a write to any table unless the receiver is disabled and idle, which means ``CTRL.RX_EN`` is 0,
  the front state is LISTEN, the back state is IDLE and no PPDU is outstanding (``STATUS`` bits
  4 and 0 to 3 show this).

Reads of the tables are allowed at any time.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - BUILD
     - RO
     - see below
     - Build identification
   * - 0x004
     - CTRL
     - RW
     - 0x00000010
     - Receive enable, filters, smoothing, gain loop, LDPC decoding
   * - 0x008
     - CHAN
     - RW
     - 0x00000000
     - [2:0] channel width (0: 2 MHz, 1: 4 MHz, 2: 8 MHz, 4: 1 MHz)
   * - 0x00C
     - ID_MATCH0
     - RW
     - 0x00000000
     - First ID filter pair
   * - 0x010
     - ID_MATCH1
     - RW
     - 0x00000000
     - Second ID filter pair
   * - 0x014
     - MAC_LO
     - RW
     - 0x00000000
     - Station address bytes 0 to 3 (byte 0 in [7:0], first on air)
   * - 0x018
     - MAC_HI
     - RW
     - 0x00000000
     - [15:0] station address bytes 4 and 5
   * - 0x01C
     - DET_CFG
     - RW
     - 0x00000380
     - Detector threshold and power-rise margin
   * - 0x020
     - AGC_CFG
     - RW
     - 0x00402833
     - Gain loop target, energy-detect threshold, manual gain
   * - 0x024
     - CARRIER_CFG
     - RW
     - 0x00000002
     - [7:0] carrier-loss margin in dB
   * - 0x028
     - STATUS
     - RO
     - 0x00000010
     - Receiver state
   * - 0x02C
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [5:0] interrupt enables, same bits as IRQ_STATUS
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [5:0] interrupt status
   * - 0x034
     - RXV0
     - RO
     - 0x00000000
     - Receive vector, SIG fields
   * - 0x038
     - RXV1
     - RO
     - 0x00000000
     - Receive vector, RSSI and CFO
   * - 0x03C
     - RXV2
     - RO
     - 0x00000000
     - Receive vector, SNR, SFO, sequence number and more SIG fields
   * - 0x040
     - ERR_STATUS
     - W1C
     - 0x00000000
     - Error flags
   * - 0x044
     - COUNT_CLEAR
     - WO
     - 0x00000000
     - Writing 1 to bit 0 clears every counter; reads return 0
   * - 0x048
     - SAMPLE_COUNT
     - RO
     - 0x00000000
     - [23:0] index of the next sample, which is the number of samples since reset modulo
       2^24
   * - 0x04C
     - LDPC_CFG
     - RW
     - 0x0B05080B
     - LDPC iteration cap of each width
   * - 0x050
     - LDPC_CODEWORDS
     - RO
     - 0x00000000
     - Decoded LDPC codewords
   * - 0x054
     - LDPC_FAILED
     - RO
     - 0x00000000
     - LDPC codewords whose delivered hard decisions fail a parity check
   * - 0x058
     - LDPC_ITERATIONS
     - RO
     - 0x00000000
     - LDPC iterations summed over the decoded codewords
   * - 0x05C
     - RXV3
     - RO
     - 0x00000000
     - Receive vector, format
   * - 0x080 + 4u
     - DUTY[u]
     - RO
     - 0x00000000
     - Cycles with the enable of unit u high, u = 0 to 12
   * - 0x0C0 + 4k
     - EVENT[k]
     - RO
     - 0x00000000
     - Event counter k, k = 0 to 6

A write to ``COUNT_CLEAR`` is not an error, and a read of it returns 0.

BUILD
~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access-point build
     - Station build
   * - [31:16]
     - Magic
     - 0x4B44
     - 0x4B44
   * - [15:12]
     - Version
     - 1
     - 1
   * - [11:10]
     - Receive chains
     - 2
     - 1
   * - [9:8]
     - Widest channel of 2 MHz and up (``CHAN`` coding). Both builds also receive 1 MHz.
     - 2
     - 1
   * - [7:4]
     - Highest MCS
     - 9
     - 7
   * - [3:0]
     - log2 of the largest FFT
     - 8
     - 7
   * - Value
     -
     - 0x4B441A98
     - 0x4B441577

CTRL
~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Reset
     - Meaning
   * - 0
     - RX_EN
     - 0
     - Receiver enabled. Clearing it takes effect when the current PPDU has ended.
   * - 1
     - ID_FILTER
     - 0
     - Drop PPDUs whose ID and uplink indication match no enabled ID_MATCH pair
   * - 2
     - RA_FILTER
     - 0
     - Drop PPDUs addressed to another station, by the rule of the Filters section
   * - 3
     - SMOOTHING
     - 0
     - Allow channel smoothing when the SIG asks for it
   * - 4
     - AGC_EN
     - 1
     - Gain loop on; with 0 the manual gain of AGC_CFG is used
   * - 5
     - LDPC_EN
     - 0
     - Decode LDPC PPDUs. With 0 an LDPC PPDU is reported as unsupported and the receiver
       sleeps to its computed end.

ID_MATCH0 and ID_MATCH1
~~~~~~~~~~~~~~~~~~~~~~~

Bits [8:0] hold the ID, bit 9 the uplink indication and bit 10 enables the pair. With
``CTRL.ID_FILTER`` set, a PPDU is received when it matches either enabled pair, so you can program
the station ID in one pair and a group ID in the other.

DET_CFG, AGC_CFG and CARRIER_CFG
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
   * - DET_CFG
     - [7:0]
     - Detection threshold
     - 0x80
   * - DET_CFG
     - [15:8]
     - Power-rise margin in dB
     - 3
   * - AGC_CFG
     - [6:0]
     - Target power in dB re 1 LSB^2
     - 51
   * - AGC_CFG
     - [14:8]
     - Energy-detect threshold in dB, antenna referred, set from the noise
       floor as given under Clear channel assessment
     - 40
   * - AGC_CFG
     - [22:16]
     - Manual gain index
     - 64
   * - CARRIER_CFG
     - [7:0]
     - Carrier-loss margin in dB over the noise floor
     - 2

LDPC_CFG
~~~~~~~~

Each field caps the iterations that the LDPC decoder runs on one codeword of a PPDU of that
width. The decoder stops earlier when every parity check of the codeword holds. A cap of 0 counts
as 1. Like the other configuration, the caps are sampled at detection, so a write takes effect
from the next PPDU on.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - [4:0]
     - Iteration cap at 2 MHz
     - 11
   * - [12:8]
     - Iteration cap at 4 MHz
     - 8
   * - [20:16]
     - Iteration cap at 8 MHz
     - 5
   * - [28:24]
     - Iteration cap at 1 MHz
     - 11

A higher cap lengthens the decoding of a codeword that does not converge. The reset values are
the caps that the receive latency of the interface specification is given for. The 2 MHz reset
is 11 rather than 12 because the station decoder takes 48 cycles per iteration of a 1,944-bit
codeword at rate 1/2, and a codeword that reaches the cap with its checks holding takes as many
again for the check pass. At a cap of 12 such a codeword ends a 2 MHz PPDU in the station build
after more than 768 cycles. The 1 MHz reset of 11 is the 2 MHz value and has not yet been measured
against the latency target at 1 MHz.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - Front state (0 LISTEN, 1 PREAMBLE, 2 DATA, 3 SLEEP)
   * - [3:2]
     - Back state (0 IDLE, 1 RUN, 2 DRAIN)
   * - 4
     - Idle: front LISTEN, back IDLE and no PPDU outstanding
   * - 5
     - ``cca_busy``
   * - 6
     - A PPDU is outstanding (detected and its ``rx_end`` not yet given)

IRQ_STATUS, IRQ_ENABLE and ERR_STATUS
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A status bit is set by its
cause and cleared by writing 1 to it. `Concurrent requests`_ gives the cycle in which each bit is
set and what happens when a write meets it.

.. list-table::
   :header-rows: 1

   * - Register
     - Bit
     - Set by
   * - IRQ_STATUS
     - 0
     - ``rx_start``
   * - IRQ_STATUS
     - 1
     - ``rxv_sig_valid``
   * - IRQ_STATUS
     - 2
     - ``rx_end``
   * - IRQ_STATUS
     - 3
     - ``rx_end`` with a reason other than good
   * - IRQ_STATUS
     - 4
     - ``rx_end`` with reason overflow
   * - IRQ_STATUS
     - 5
     - A chain-1 strobe without a chain-0 strobe (same cause as ERR_STATUS bit 0)
   * - ERR_STATUS
     - 0
     - A chain-1 strobe without a chain-0 strobe; the sample is dropped
   * - ERR_STATUS
     - 1
     - The back end went idle before any terminal event of its PPDU, or the PPDU had no terminal
       event 4,096 cycles after its back end entered its drain, and the controller ended the PPDU
       with reason carrier lost
   * - ERR_STATUS
     - 2
     - No SIG report came within 4,096 samples of a detection, and the controller ended the PPDU
       with reason SIG CRC

Receive vector
~~~~~~~~~~~~~~

The RXV registers mirror the receive vector ports. The sequence number changes at ``rx_start``,
the SIG fields, RSSI and CFO at ``rxv_sig_valid``, and SNR and SFO at ``rx_end``. A read in the
cycle of the pulse returns the new value, as the ports show it.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - RXV0
     - [8:0]
     - LENGTH
   * - RXV0
     - [12:9]
     - MCS
   * - RXV0
     - [14:13]
     - Bandwidth as coded in the SIG
   * - RXV0
     - 15
     - 1 for S1G_LONG, 0 for S1G_SHORT and S1G_1M
   * - RXV0
     - 16
     - Aggregation
   * - RXV0
     - 17
     - Short guard interval
   * - RXV0
     - 18
     - Smoothing
   * - RXV0
     - 19
     - Traveling pilots
   * - RXV0
     - [21:20]
     - Response indication
   * - RXV0
     - 22
     - Uplink indication
   * - RXV0
     - [31:23]
     - ID
   * - RXV1
     - [23:0]
     - CFO, 2 pi = 2^24 per sample, signed
   * - RXV1
     - [31:24]
     - RSSI, signed
   * - RXV2
     - [15:0]
     - SFO in ppm, signed Q8.8
   * - RXV2
     - [23:16]
     - SNR in dB, unsigned Q6.2
   * - RXV2
     - [27:24]
     - PPDU sequence number
   * - RXV2
     - 28
     - Coding (1 LDPC)
   * - RXV2
     - 29
     - STBC
   * - RXV2
     - 30
     - MU
   * - RXV2
     - 31
     - NDP
   * - RXV3
     - [1:0]
     - Format (0 S1G_SHORT, 1 S1G_LONG, 2 S1G_1M)

The SIG fields NSTS and LDPC extra symbol are not mirrored. An S1G_1M SIG has no bandwidth, uplink
or ID field, and those fields read 0.

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. `Concurrent requests`_ gives the cycle
in which each counter counts and the outcome of a clear or a read in that cycle. Duty counter u counts the cycles in
which the enable of unit u is high, in the order agc, ring, det, sync, fft, chest, eq, demap,
dint, vit, sig, mpdu, ldpc. The post-FFT duty is the sum of counters 5 to 12. For an LDPC PPDU
the LDPC decoder (counter 12) runs in place of the deinterleaver and the Viterbi decoder
(counters 8 and 9), which then count only the cycles of the SIG.

The LDPC decoder reports every codeword it has decoded, and three counters follow these reports.

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - LDPC_CODEWORDS
     - Decoded codewords
   * - LDPC_FAILED
     - Codewords whose delivered hard decisions fail at least one parity check
   * - LDPC_ITERATIONS
     - Iterations run, summed over the decoded codewords, each codeword's last iteration
       included

A codeword counts in LDPC_FAILED exactly when the hard decisions that it delivers do not satisfy
every parity check of its code. Only a codeword that runs to its cap can fail, because the early
stop needs every check to hold. Such a codeword still
delivers its hard decisions, and the PPDU goes on.
The damage shows as ``fcs_ok`` low on the MPDU that holds the wrong bits, or as a failed CRC of an
A-MPDU delimiter, after which the next MPDU is found by the signature scan (``resync``). The
average iteration count is LDPC_ITERATIONS divided by LDPC_CODEWORDS.

A PPDU that ends before all its codewords are decoded counts only the codewords that the
decoder reported before the receiver stopped it. A PPDU dropped by the receiver-address
filter on its first MPDU counts its first codeword only. One that overflows before its
computed end counts the codewords up to the one that carried the overflow, and perhaps the
next. One cut by carrier loss counts those decoded before the loss was decided. A PPDU that
overflows after its computed end, or during which ``CTRL.RX_EN`` is cleared, counts all its
codewords. The exact rule is in ``doc/ldpc.rst`` (Codewords of a PPDU that ends early).

.. list-table::
   :header-rows: 1

   * - k
     - Event counter k counts
   * - 0
     - Detections
   * - 1
     - ``rx_end`` with reason good
   * - 2
     - ``rx_end`` with reason SIG CRC
   * - 3
     - ``rx_end`` with reason unsupported
   * - 4
     - ``rx_end`` with reason filtered
   * - 5
     - ``rx_end`` with reason carrier lost
   * - 6
     - ``rx_end`` with reason overflow

Tables
------

The tables are written at boot while the receiver is disabled. The flop tables reset to zero.
The traveling-pilot positions sit in a RAM that is not reset, so their contents are undefined
until you write them.

.. list-table::
   :header-rows: 1

   * - Address
     - Table
     - Bits
   * - 0x400 + 0x80 f + 4 k
     - SIG layout of format f (0 S1G_SHORT SIG, 1 S1G_LONG SIG-A), field k = 0 to 18: 0 MU/SU,
       1 STBC, 2 uplink indication, 3 bandwidth, 4 NSTS, 5 ID, 6 short GI, 7 coding, 8 LDPC
       extra symbol, 9 MCS, 10 smoothing, 11 aggregation, 12 LENGTH, 13 response indication,
       14 traveling pilots, 15 NDP indication, 16 CRC, 17 tail, 18 reserved
       (``KD_SIG_FIELD_*`` in the header)
     - [5:0] offset of the first air bit, [11:8] width
   * - 0x500
     - CRC of the 48-bit SIG and SIG-A
     - [7:0] polynomial, [15:8] initial value, [23:16] output XOR, [29:24] covered bits. The
       first three are each aligned to bit 7, the polynomial without its x^W term, so CRC-4
       x^4 + x + 1 preset to ones with the remainder complemented is 0x30, 0xF0, 0xF0
   * - 0x504
     - CRC of the 36-bit S1G_1M SIG
     - as 0x500
   * - 0x580 + 4 k
     - SIG layout of S1G_1M, field k = 0 to 18
     - as 0x400
   * - 0x600 + 4 w
     - Pattern count of width w (0 2 MHz, 1 4 MHz, 2 8 MHz, 3 1 MHz)
     - [5:0] count, 1 to 32
   * - 0x800 + 0x200 w + 0x10 m + 4 j
     - Pilots 2j and 2j+1 of pattern m of width w (w as for the pattern count, so 1 MHz at 0xE00),
       in any tone order, pilot k taking pilot value k
     - [8:0] pilot 2j, [24:16] pilot 2j+1, signed subcarrier indices

Addresses 0x44C to 0x47F, 0x4CC to 0x4FF, 0x508 to 0x57F, 0x5CC to 0x5FF and 0x610 to 0x7FF are
unmapped. Unused bits read as 0. A layout entry of width 0 marks a field that the format does not
have, and field 18 is the reserved bit of the S1G_1M SIG, which the receiver does not check. The
controller gives the SIG parser the CRC entry of the configured width, 0x504 at 1 MHz and 0x500 at
the other widths.

The boot table shipped in ``dv/tables/kd_tables.txt`` holds stand-in traveling-pilot patterns
for 4, 8 and 1 MHz (widths 1, 2 and 3 at 0xA00, 0xC00 and 0xE00). They were built by a rule, not taken from
the standard, and must be replaced by the standard's patterns before you use the receiver at
those widths with traveling pilots. ``doc/model.rst`` lists which rows of the file were checked
against a statement of the standard.

Concurrent requests
-------------------

A transfer's access cycle is the cycle in which ``PSEL``, ``PENABLE`` and ``PREADY`` are high. A
write takes effect at the clock edge that ends its access cycle, and a read returns the value
that the register holds during its access cycle. A hardware update also takes effect at the edge
that ends one cycle, called its update cycle below.

.. list-table:: Update cycles
   :header-rows: 1

   * - Update
     - Update cycle
   * - IRQ_STATUS bits 0 to 4 set
     - The cycle of the port pulse that sets the bit (``rx_start``, ``rxv_sig_valid`` or
       ``rx_end``)
   * - IRQ_STATUS bit 5 and ERR_STATUS bit 0 set
     - The cycle after the chain-1 strobe
   * - ERR_STATUS bits 1 and 2 set
     - The cycle before the ``rx_end`` of the PPDU that the controller ends, once that PPDU's
       ``rx_start`` has been given
   * - Event counter 0 counts
     - The detection cycle, two cycles before the PPDU's ``rx_start`` (later when the
       ``rx_start`` is held behind an earlier PPDU)
   * - Event counters 1 to 6 count
     - The cycle of the ``rx_end`` pulse
   * - Duty counter u counts
     - Every cycle in which the enable of unit u is high
   * - LDPC counters count
     - The cycle of the decoder's codeword report, which no port shows

A status bit therefore reads set from the cycle after its update cycle, and ``irq`` rises in that
cycle too. A transfer meets an update when the update cycle is the transfer's access cycle, with
these outcomes.

.. list-table::
   :header-rows: 1

   * - Meeting in one cycle
     - Outcome
   * - A bit of IRQ_STATUS or ERR_STATUS set by hardware, and a write of 1 to that bit
     - The bit ends set, so the event is never lost. The other bits written with 1 are cleared.
   * - A counter's increment and a write to COUNT_CLEAR with bit 0 set
     - The clear wins. The counter ends at 0 and the increment of that cycle is lost. Every
       update from the next cycle on is counted.
   * - A counter's increment or a status bit set, and a read of that register
     - The read returns the value without the update. The next read shows it.

For example, a read with access cycle r after a clear with access cycle c returns the updates
of cycles c + 1 to r - 1, so the duty counter of a unit that is enabled throughout reads
r - c - 1. A codeword report in cycle t shows first in a read with access cycle t + 1 or later. It
survives a clear with access cycle t - 1 or earlier and is lost to a clear with access cycle t
or later. An event whose update cycle falls before the access cycle of a status clear is cleared
with it, even when you have not read it yet, so read IRQ_STATUS and write back exactly the bits
that you read.

.. list-table::
   :header-rows: 1

   * - Other meetings
     - Outcome
   * - The equalizer reads the pilot table while an APB transfer needs it
     - The equalizer reads the table whenever it waits for the tones of the next symbol, mostly
       the same word again. A transfer takes the RAM in any cycle in which the equalizer repeats
       its last read, and the equalizer gets the held copy of that word. A read of the pilot
       table therefore completes in its first access cycle or waits exactly one cycle, and a
       write, allowed only while the receiver is idle, waits at most two cycles. The data read
       is the table's content, whatever the equalizer does.
   * - An APB write to a configuration register during a PPDU
     - See `Configuration written during a PPDU`_.

Configuration written during a PPDU
-----------------------------------

A write to a configuration register changes it at once, and a read returns the new value from
the next cycle. The receiver samples every configuration register in the detection cycle of a
PPDU and receives that PPDU with the sampled values, also in the decoding that follows its
computed end. A write whose access cycle is the detection cycle is not sampled for that PPDU.
The units that run while the receiver listens (the gain loop, energy detect and the detector)
take the register values again as soon as the front state is back in LISTEN, which is at the
computed end, or at once after a SIG failure or a carrier loss.

.. list-table::
   :header-rows: 1

   * - Register and field
     - A write during a PPDU takes effect
   * - CTRL.RX_EN
     - When the PPDU's front state is back in LISTEN. The PPDU completes with its ``rx_end``.
   * - CTRL.ID_FILTER, ID_MATCH0, ID_MATCH1, CTRL.SMOOTHING, CTRL.LDPC_EN, CARRIER_CFG
     - From the next detection
   * - CTRL.RA_FILTER, MAC_LO, MAC_HI, LDPC_CFG
     - From the next detection. The PPDU keeps the values sampled at its detection until the
       back state is IDLE, so a short frame whose address is decoded after the computed end is
       filtered by them, and every LDPC codeword of the PPDU, also one decoded after the
       computed end, runs with the sampled cap.
   * - CHAN
     - From the cycle that the front state is back in LISTEN, for listening, and from the next
       detection for the PPDU
   * - CTRL.AGC_EN, AGC_CFG (target, manual gain and energy-detect threshold), DET_CFG
     - From the cycle that the front state is back in LISTEN. During the PPDU the gain is
       frozen, and energy detect uses the threshold sampled at detection.
   * - IRQ_ENABLE
     - At once, so ``irq`` follows in the cycle after the access cycle
   * - COUNT_CLEAR
     - At once, as described above

Writes to the tables are refused during a PPDU (see `Access rules`_), and reads of the tables
are answered at any time.
