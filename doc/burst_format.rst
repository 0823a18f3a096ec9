Burst format
============

A burst is offset-QPSK at 4 samples per symbol after the channelizer's root-raised-cosine
matched filter (roll-off 0.35). It consists of a preamble, a unique word (UW), a header and a
payload, and is followed by a guard of at least 8 symbols before the next burst on the same
channel.

.. list-table::
   :header-rows: 1

   * - Field
     - Symbols
     - Content
   * - Preamble
     - 256
     - Unmodulated carrier, every symbol I = Q = +1
   * - Unique word
     - 64
     - One of four patterns, selected per channel by ``CFG.UW_SELECT``
   * - Header
     - 46
     - 32 header bits, CRC-8, 6 tail bits, rate 1/2
   * - Payload
     - see below
     - RS codewords, interleaved, convolutionally coded, punctured
   * - Guard
     - 8 or more
     - No signal

Modulation
----------

Symbol *k* carries the bit pair (a\ :sub:`k`, b\ :sub:`k`). Bit 0 is sent as +1 and bit 1 as -1.
The I rail carries a\ :sub:`k` with its pulse centred at *kT*, the Q rail carries b\ :sub:`k`
centred at *kT* + *T*/2. The complex baseband signal is I + jQ. A positive frequency offset
makes the received phase increase with time.

Every coded bit stream is mapped two bits per symbol, the first bit to I and the second to Q.

Unique words
------------

The patterns are 128-bit strings in the order I\ :sub:`0`, Q\ :sub:`0`, I\ :sub:`1`,
Q\ :sub:`1`, and so on, written here with I\ :sub:`0` as the most significant bit. A set bit is
sent as -1.

.. list-table::
   :header-rows: 1

   * - UW_SELECT
     - Pattern
   * - 0
     - ``ab21157a2776f66a70887c31234cdbab``
   * - 1
     - ``464fde2cc82c35abc31fc5fc440d9f44``
   * - 2
     - ``33e055da6898e5c16f2c92bbec598335``
   * - 3
     - ``586e4bfc8e815c31253e6a25e37d0ba6``

The patterns were picked by ``dv/model/gen_uw.py`` from random balanced strings. Against a
constant preamble before them and silence after, no shift of either the plain correlation or
the correlation with every second half-symbol negated exceeds 22 out of 128, apart from the
plain correlation at the true position.

Convolutional code
------------------

The code has K = 7 and generators X = 171 and Y = 133 (octal). With the input bits
u\ :sub:`n`, the encoder outputs
X\ :sub:`n` = XOR over *j* = 0..6 of g\ :sub:`X`\ [6-*j*] u\ :sub:`n-j` and likewise for Y, so the
generator's most significant bit taps the current input. The encoder starts in the all-zero
state for the header and again for the payload, and each is terminated by 6 zero tail bits.
Each input bit produces X then Y.

The header is sent at rate 1/2. The payload is punctured with the patterns below, which restart
at the first payload bit and continue through the tail. Within each period the kept bits are sent
in the order listed.

.. list-table::
   :header-rows: 1

   * - Rate
     - Code
     - X
     - Y
     - Sent order
   * - 1/2
     - 0
     - 1
     - 1
     - X1 Y1
   * - 2/3
     - 1
     - 10
     - 11
     - X1 Y1 Y2
   * - 3/4
     - 2
     - 101
     - 110
     - X1 Y1 Y2 X3
   * - 5/6
     - 3
     - 10101
     - 11010
     - X1 Y1 Y2 X3 Y4 X5
   * - 7/8
     - 4
     - 1000101
     - 1111010
     - X1 Y1 Y2 Y3 Y4 X5 Y6 X7

Header
------

The 32 header bits are sent most significant bit first, followed by the CRC-8 and the tail.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Valid values
   * - 31:29
     - Inner rate code, as in the puncture table
     - 0 to 4
   * - 28
     - RS code, 0 for RS(255,223) with t = 16, 1 for RS(255,239) with t = 8
     - 0, 1
   * - 27:20
     - k', data bytes per codeword
     - 1 to 223 for t = 16, 1 to 239 for t = 8
   * - 19:17
     - Interleave depth I minus one
     - I up to 4 in the small build, up to 8 in the large build
   * - 16:0
     - Spare, passed to the report
     - any

The CRC-8 has the polynomial x\ :sup:`8` + x\ :sup:`2` + x + 1 (0x07), initial value 0xFF, no
reflection and no final XOR, computed over the 32 header bits in transmission order. A header
whose CRC fails, or with any field outside its valid values, ends the burst with ``hdr_fail``.

Reed-Solomon code
-----------------

The field is GF(2\ :sup:`8`) with p(x) = x\ :sup:`8` + x\ :sup:`4` + x\ :sup:`3` + x\ :sup:`2` + 1
(0x11D) and primitive element alpha = 0x02. The generator is the product of (x - alpha\ :sup:`i`)
for *i* = 0 to 2\ *t* - 1. Codewords are systematic with the data first, and the first byte sent
is the coefficient of highest degree. A shortened codeword carries k' data bytes and 2\ *t* parity
bytes, its leading k - k' zero data bytes are not sent. These are the conventions of
``reedsolo.RSCodec(2*t, fcr=0, prim=0x11d, generator=2)`` and of
``galois.ReedSolomon(255, k, c=0)`` over ``galois.GF(2**8)``.

Payload
-------

A burst carries I codewords of k' + 2\ *t* bytes each. Byte *j* of the payload, counting from 0,
is byte *j* div I of codeword *j* mod I. Bytes are sent most significant bit first, followed by
6 zero tail bits, so the encoder sees N = 8 I (k' + 2\ *t*) + 6 input bits.

With a puncture period of P input bits and M kept bits per period, the payload has
C = M floor(N / P) + m(N mod P) coded bits, where m(r) counts the kept bits in the first *r*
columns of the pattern. It is sent in ceil(C / 2) symbols. When C is odd the last symbol's Q bit
is 0.

.. list-table::
   :header-rows: 1

   * - Rate
     - P
     - M
     - Kept bits per column
   * - 1/2
     - 1
     - 2
     - 2
   * - 2/3
     - 2
     - 3
     - 2 1
   * - 3/4
     - 3
     - 4
     - 2 1 1
   * - 5/6
     - 5
     - 6
     - 2 1 1 1 1
   * - 7/8
     - 7
     - 8
     - 2 1 1 1 1 1 1

Operating range
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Range
   * - Symbol rate
     - 64 to 512 ksym/s per channel
   * - Es/N0
     - 4 dB to 30 dB, and noise-free, taken on the burst ahead of the matched filter
   * - Frequency offset
     - within ``CFG.ACQ_RANGE``, at most 0.25 of the symbol rate, applied ahead of the
       channelizer's matched filter as on air
   * - Amplitude
     - 128 to 1024 LSB per rail at the symbol instants, with the amplitude plus four standard
       deviations of the noise per rail below 2,048 LSB
   * - Timing offset
     - any

For example, the amplitude can be up to about 580 LSB at 4 dB, and 1024 LSB needs an Es/N0 of
about 12 dB or more.

Time of arrival
---------------

The time of arrival (TOA) is the optimum sampling instant of the I chip of the UW's last symbol
(symbol 63 of the UW) as sent, whatever the UW rotation, counted in the channel's samples. With the
UW turned by 90 or 270 degrees the received I rail carries the Q chips, half a symbol later, and the
TOA still names the I chip. The first sample of a channel accepted after reset is sample 0. The TOA
is reported as 16 times that instant, rounded to an integer, so its four fraction bits count 1/64
symbol.
