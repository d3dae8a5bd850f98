Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. The test runner reads the first table: a test named there may fail
without failing ``make test``, and the runner says so when it does. A test
that passes while it is still listed is reported too.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``unit/agc``
     - After a 90 dB level step at 2 MHz, chain 1 settles 3.0x dB above the
       target, just outside the bench's +/-3 dB band (printed as 54.0 dB
       against 51 dB). The loop's dead band is +/-3 dB on half-period
       windows, while the bench measures over six periods. Every other
       check of the bench passes.
   * - ``unit/eq:w4_short_mrc``
     - The case adds noise only 20 dB below the signal, so the noise alone
       gives an EVM of -18.2 dB and the bench's -25 dB limit cannot be met.
       The stimulus or the limit needs a decision. The equalized EVM is
       -16.9 dB, 1.3 dB above the noise alone.
   * - ``unit/eq:w2_traveling``
     - The same stimulus problem as above (-16.4 dB against -16.9 dB for the
       noise alone). With traveling pilots the pilot-based noise estimate
       also reads 3.9 dB high, beyond its 3.4 dB limit. About 1.5 dB of it
       comes from the 1.5 amplitude of traveling pilots. The rest is not
       understood.
   * - ``unit/eq:w8_flush_rotate``
     - The reported SNR is 36.75 dB against 40.2 +/- 3.4 dB expected, for the
       same reason as ``w2_data_noise`` below (noise 40 dB down). The flush
       part of the case passes.
   * - ``unit/eq:w2_data_noise``
     - The reported SNR is 26.5 dB against 30.2 dB expected. The CSI format
       saturates at 30.1 dB, so when most tones are above that the reported
       SNR reads low.

Missed targets and checks not run
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Sensitivity
     - Not measured yet.
   * - Listen power
     - Not measured yet.
   * - False detection on 100 ms of noise
     - Not measured yet.
   * - Latency at every width and MCS
     - Not measured yet.

Features not yet built or not shown
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Layout of the whole design
     - Only the sample ring has been placed and routed (``make pnr``).
