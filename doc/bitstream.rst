Frogbit-LS bitstream specification
==================================

Frogbit-LS codes every stripe-line on its own, with the context modelling of LOCO-I as ITU-T T.87 defines it
for JPEG-LS. A stripe-line is SW = WIDTH / LANES pixels of one line of one stripe, and its code is the payload
of one packet. The packet header, the CRC and the transmit order are specified in *Frogbit-LS interface
specification*. This document defines the payload bit by bit: how the encoder turns the pixels of a
stripe-line into bits, and how the decoder turns the bits back into the same reconstructed pixels.

The coding follows ITU-T T.87, Annex A, except where this document says otherwise. The differences are
collected in `Differences from ITU-T T.87`_. The stream is not a JPEG-LS interchange stream: it has no
markers, no marker escaping and no frame or scan headers of its own.

Notation
--------

All arithmetic is on unbounded signed integers. ``a / b`` is integer division truncated towards zero and is
only ever applied to a non-negative dividend or to constants. ``a >> n`` is an arithmetic shift right, which
for a negative ``a`` rounds towards minus infinity. ``|a|`` is the absolute value. A bit string is written most
significant bit first, and "emit v in n bits" appends the n low bits of v, the most significant first. Ix is
the source pixel at position x of the current stripe-line, Rx the reconstructed pixel.

Stripe-lines, bands and state
-----------------------------

Pixel x of stripe s is pixel s x SW + x of the frame line, for x = 0 to SW - 1. Each stripe is coded as an
image of width SW on its own. No value crosses from one stripe to another.

A band is a run of consecutive lines of one stripe. A band starts at line 0 of every frame and, when
RESTART_LINES is not zero, at every line y with y mod RESTART_LINES = 0. Lines of a band are coded in order, and
each lane keeps its coding state from one line of a band to the next:

=============  =====================================================================================
State          Contents
=============  =====================================================================================
Regular        A, B, C and N for each of the 9 x 41 context store addresses
Interruption   A, N and Nn for each of the two run-interruption contexts, RItype 0 and 1
RUNindex       Index into the J table, 0 to 31
Row above      The reconstructed pixels of the previous line of the band, SW values
=============  =====================================================================================

The state carries over from line to line of a band even when NEAR changes between the lines.

Per-line constants
------------------

Every stripe-line has its own NEAR, 0 to 15, carried in its packet header. B is the bits per pixel of the
frame, 8 to 16. The constants of a line are:

.. code-block:: text

   MAXVAL    = 2^B - 1
   RANGE     = (MAXVAL + 2 * NEAR) / (2 * NEAR + 1) + 1
   qbpp      = the smallest q with 2^q >= RANGE
   LIMIT     = 2 * (B + max(8, B))          (4 * B, since B >= 8)
   RESET     = 64
   INITIAL_A = max(2, (RANGE + 32) >> 6)

RANGE is taken from a constant table in the hardware, since no divider sits on a signal path. The table
below gives RANGE with a row for every B and a column for every NEAR. qbpp and INITIAL_A follow from RANGE by
their formulas.

===  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
B    0      1      2      3      4      5      6      7      8      9      10     11     12     13     14     15
===  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
8    256    86     52     38     30     25     21     18     16     15     14     13     12     11     10     10
9    512    172    104    74     58     48     41     36     32     28     26     24     22     20     19     18
10   1024   342    206    148    115    94     80     70     62     55     50     46     42     39     37     34
11   2048   684    411    294    229    188    159    138    122    109    99     90     83     77     72     68
12   4096   1366   820    586    456    374    316    274    242    217    196    180    165    153    143    134
13   8192   2732   1640   1172   912    746    632    548    483    433    392    358    329    305    284    266
14   16384  5462   3278   2342   1822   1491   1262   1094   965    864    782    714    657    608    566    530
15   32768  10924  6555   4682   3642   2980   2522   2186   1929   1726   1562   1426   1312   1215   1131   1058
16   65536  21846  13108  9364   7283   5959   5043   4370   3856   3451   3122   2851   2623   2429   2261   2116
===  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

At B = 16 and NEAR = 15, for example, RANGE = 2116, qbpp = 12 and INITIAL_A = 33.

Gradient thresholds
~~~~~~~~~~~~~~~~~~~

T1, T2 and T3 are constant for a frame and carried in every packet header. A threshold register that holds zero
selects the ITU-T T.87 default for B at NEAR 0:

.. code-block:: text

   FACTOR = (min(MAXVAL, 4095) + 128) >> 8
   T1 = FACTOR + 2
   T2 = 4 * FACTOR + 3
   T3 = 17 * FACTOR + 4

========  ======  ====  ====  ====
B         FACTOR  T1    T2    T3
========  ======  ====  ====  ====
8         1       3     7     21
9         2       4     11    38
10        4       6     19    72
11        8       10    35    140
12 to 16  16      18    67    276
========  ======  ====  ====  ====

A non-zero register value is used as written. Software must program T1 <= T2 <= T3 <= MAXVAL. The
thresholds are not adjusted for NEAR, unlike the defaults of ITU-T T.87 for NEAR > 0. A line whose NEAR is T1 or
more has empty bins inside its zero bin (see `Gradient quantization`_).

Neighbourhood
-------------

Ra is the reconstructed pixel to the left, Rb the one above, Rc above-left and Rd above-right. "Above" is the
row above of the band (see `Row above and band starts`_). At the stripe edges:

========  ===================================================================================
Position  Rule
========  ===================================================================================
x = 0     Ra = Rb and Rc = Rb
x = SW-1  Rd = Rb
========  ===================================================================================

At x = 0 ITU-T T.87 takes Rc from the line two above. Frogbit-LS uses Rb instead, so a lane never holds more
than one row above.

.. code-block:: text

   neighbours(x):
     Rb = above[x]
     Rd = (x == SW - 1) ? Rb : above[x + 1]
     if x == 0:  Ra = Rb;  Rc = Rb
     else:       Ra = R[x - 1];  Rc = above[x - 1]

Row above and band starts
~~~~~~~~~~~~~~~~~~~~~~~~~

On the first line of a band the row above is a constant. Every value of it is P0, the first source pixel
(x = 0) of that line, which the header carries. On every other line the row above is the reconstructed
previous line of the same stripe, whatever NEAR it was coded at and whether or not it was sent raw.

With the constant row above, the first pixel of a band's line has D1 = D2 = D3 = 0 and is coded in run mode
with RUNval = P0. At every NEAR its reconstruction equals the source pixel.

Context determination
---------------------

Gradients
~~~~~~~~~

.. code-block:: text

   D1 = Rd - Rb
   D2 = Rb - Rc
   D3 = Rc - Ra

Gradient quantization
~~~~~~~~~~~~~~~~~~~~~

Each gradient D is quantized to Q in -4 to 4 by the first test that holds, in this order:

.. code-block:: text

   -NEAR <= D <= NEAR : 0
   D <= -T3           : -4
   D <= -T2           : -3
   D <= -T1           : -2
   D <  0             : -1
   D <  T1            :  1
   D <  T2            :  2
   D <  T3            :  3
   otherwise          :  4

The zero bin is ``|D| <= NEAR`` of the current line, whatever the thresholds. When NEAR < T1 this is the order of
ITU-T T.87. When NEAR >= T1 the bins that lie inside the zero bin are empty, on both sides alike.

Q1, Q2 and Q3 are the quantized D1, D2 and D3. When Q1 = Q2 = Q3 = 0 the pixel starts run mode
(`Run mode`_). Otherwise it is a regular pixel.

Sign merging
~~~~~~~~~~~~

.. code-block:: text

   SIGN = +1
   if (Q1, Q2) != (0, 0):
     if Q1 < 0 or (Q1 == 0 and Q2 < 0):
       SIGN = -1;  Q1 = -Q1;  Q2 = -Q2;  Q3 = -Q3
   else if Q3 < 0:
     SIGN = -1;  Q3 = -Q3

After merging, the first non-zero of (Q1, Q2, Q3) is positive.

Context numbering
~~~~~~~~~~~~~~~~~

The context store has 9 banks of 41 rows. The bank is selected by Q3 and the row by (Q1, Q2), so that all nine
candidates of one (Q1, Q2) lie in one row:

.. code-block:: text

   bank = Q3 + 4                              0 to 8
   row  = 0                       if Q1 == 0 and Q2 == 0
          Q2                      if Q1 == 0                 (1 to 4)
          5 + (Q1 - 1) * 9 + Q2 + 4          if Q1 >= 1     (5 to 40)

Row 0 uses banks 5 to 8 only: bank 4 of row 0 is run mode and banks 0 to 3 of row 0 cannot occur after
merging. Of the 369 addresses, 364 are used. The two run-interruption contexts are held apart from the store
and are selected by RItype.

Regular mode
------------

A regular pixel is predicted, corrected by the bias of its context, and its error is quantized for NEAR,
reduced modulo RANGE, mapped to a non-negative value and coded with a limited-length Golomb code. The context
is then updated.

Prediction and bias correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   if Rc >= max(Ra, Rb):      Px = min(Ra, Rb)
   else if Rc <= min(Ra, Rb): Px = max(Ra, Rb)
   else:                      Px = Ra + Rb - Rc

   Px = Px + SIGN * C[Q]
   Px = clamp(Px, 0, MAXVAL)

Prediction error and near-lossless quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   Errval = SIGN * (Ix - Px)
   if NEAR > 0:
     if Errval > 0: Errval =  (Errval + NEAR) / (2 * NEAR + 1)
     else:          Errval = -((NEAR - Errval) / (2 * NEAR + 1))

Reconstruction
~~~~~~~~~~~~~~

The encoder and the decoder reconstruct with the same procedure:

.. code-block:: text

   reconstruct(Px, SIGN, Errval):
     Rx = Px + SIGN * Errval * (2 * NEAR + 1)
     if Rx < -NEAR:               Rx = Rx + RANGE * (2 * NEAR + 1)
     else if Rx > MAXVAL + NEAR:  Rx = Rx - RANGE * (2 * NEAR + 1)
     return clamp(Rx, 0, MAXVAL)

The encoder calls it with the quantized Errval before modulo reduction. Its Rx then lies within NEAR of Ix,
so the wrap never applies and ``|Rx - Ix| <= NEAR`` holds for every pixel. The decoder calls it with the
modulo-reduced Errval, which differs from the encoder's by a multiple of RANGE, and the wrap brings Rx back to
the encoder's value. At NEAR 0, Rx = Ix.

Modulo reduction
~~~~~~~~~~~~~~~~

.. code-block:: text

   if Errval < 0:                Errval = Errval + RANGE
   if Errval >= (RANGE + 1) / 2: Errval = Errval - RANGE

The reduced Errval lies in -(RANGE / 2) to (RANGE - 1) / 2. It is the value that is coded, and the value that
updates the context. A white-on-black edge at B = 8 and NEAR 0 has Errval = +255 before and -1 after the
reduction.

Golomb parameter
~~~~~~~~~~~~~~~~

.. code-block:: text

   k = the smallest k >= 0 with (N[Q] << k) >= A[Q]

k is taken from the context before its update.

Error mapping
~~~~~~~~~~~~~

.. code-block:: text

   if NEAR == 0 and k == 0 and 2 * B[Q] <= -N[Q]:
     MErrval = (Errval >= 0) ? 2 * Errval + 1 : -2 * (Errval + 1)
   else:
     MErrval = (Errval >= 0) ? 2 * Errval : -2 * Errval - 1

MErrval is coded with the limited-length Golomb code of `Limited-length Golomb code`_, with k and
L = LIMIT.

Context update
~~~~~~~~~~~~~~

.. code-block:: text

   B[Q] = B[Q] + Errval * (2 * NEAR + 1)
   A[Q] = A[Q] + |Errval|
   if N[Q] == RESET:
     A[Q] = A[Q] >> 1
     B[Q] = (B[Q] >= 0) ? B[Q] >> 1 : -((1 - B[Q]) >> 1)
     N[Q] = N[Q] >> 1
   N[Q] = N[Q] + 1

   if B[Q] <= -N[Q]:
     B[Q] = B[Q] + N[Q]
     if C[Q] > -128: C[Q] = C[Q] - 1
     if B[Q] <= -N[Q]: B[Q] = -N[Q] + 1
   else if B[Q] > 0:
     B[Q] = B[Q] - N[Q]
     if C[Q] < 127: C[Q] = C[Q] + 1
     if B[Q] > 0: B[Q] = 0

After an update, N is 2 to 64, B is -N + 1 to 0 and C is -128 to 127. The stored fields are A 21 bits unsigned,
B 8 bits signed, C 8 bits signed and N 7 bits. The sum formed before halving needs one more bit than the stored
A: at B = 16 and NEAR 0 a context that meets ``|Errval| = 32768`` on every pixel reaches
A = 1024 + 64 x 32768 = 2,098,176 before its first halving, while every stored A stays below 2^21. B before
the bias step lies within +-((RANGE / 2) x (2 x NEAR + 1) + 64), which fits 17 bits signed.

Run mode
--------

Run scan
~~~~~~~~

A pixel whose gradients all quantize to zero starts a run at position x with RUNval = Ra. The run extends over
every following pixel, this one included, whose source value is within NEAR of RUNval, and ends at the first
pixel that is not or at the end of the stripe-line. Every pixel of the run is reconstructed as RUNval.

.. code-block:: text

   RUNval = Ra
   R = 0
   while x + R < SW and |I[x + R] - RUNval| <= NEAR:
     Rx[x + R] = RUNval
     R = R + 1

Run length code
~~~~~~~~~~~~~~~

The J table has 32 entries:

.. code-block:: text

   J[0..31] = 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3,
              4, 4, 5, 5, 6, 6, 7, 7, 8, 9, 10, 11, 12, 13, 14, 15

A run that ends before the end of the stripe-line (x + R < SW) is coded as a number of segment bits, a zero and
the remainder:

.. code-block:: text

   while R >= 2^J[RUNindex]:
     emit 1
     R = R - 2^J[RUNindex]
     if RUNindex < 31: RUNindex = RUNindex + 1
   emit 0
   emit R in J[RUNindex] bits

The pixel at x + R, which ended the run, is then coded as a run interruption pixel.

End-of-line run
~~~~~~~~~~~~~~~

A run that reaches the end of the stripe-line (x + R = SW) is not coded: it contributes no bits at all, and the
stripe-line ends with it. RUNindex still advances as if the segments of the run had been coded:

.. code-block:: text

   while R >= 2^J[RUNindex]:
     R = R - 2^J[RUNindex]
     if RUNindex < 31: RUNindex = RUNindex + 1

There is no run interruption pixel and no decrement of RUNindex. The decoder knows that the run reaches the end
of the line because the payload is exhausted when the run starts (`Decoding`_). A stripe-line that is flat
within NEAR of its row above is therefore coded in zero bits.

Run interruption pixel
~~~~~~~~~~~~~~~~~~~~~~

Ra is the reconstructed pixel to the left of the interruption pixel (RUNval when R > 0), Rb the pixel above it.
The neighbourhood rules of `Neighbourhood`_ apply, so a run of length 0 at x = 0 has Ra = Rb.

.. code-block:: text

   RItype = (|Ra - Rb| <= NEAR) ? 1 : 0
   Px     = RItype ? Ra : Rb
   SIGN   = (RItype == 0 and Ra > Rb) ? -1 : +1
   Errval = SIGN * (Ix - Px)
   quantize Errval for NEAR as for a regular pixel
   Rx     = reconstruct(Px, SIGN, Errval)
   reduce Errval modulo RANGE as for a regular pixel

   TEMP = RItype ? A[1] + (N[1] >> 1) : A[0]
   k    = the smallest k >= 0 with (N[RItype] << k) >= TEMP
   map  = 1 if (k == 0 and Errval > 0 and 2 * Nn[RItype] < N[RItype])
             or (Errval < 0 and (2 * Nn[RItype] >= N[RItype] or k != 0))
          else 0
   EMErrval = 2 * |Errval| - RItype - map

EMErrval is coded with the limited-length Golomb code, with k and L = LIMIT - J[RUNindex] - 1, where RUNindex is
the value after the run length code. The context is then updated and RUNindex steps back:

.. code-block:: text

   if Errval < 0: Nn[RItype] = Nn[RItype] + 1
   A[RItype] = A[RItype] + ((EMErrval + 1 - RItype) >> 1)
   if N[RItype] == RESET:
     A[RItype] = A[RItype] >> 1
     N[RItype] = N[RItype] >> 1
     Nn[RItype] = Nn[RItype] >> 1
   N[RItype] = N[RItype] + 1
   if RUNindex > 0: RUNindex = RUNindex - 1

With RItype = 1 the quantized Errval is never zero, because the interruption pixel differs from RUNval by more
than NEAR, so EMErrval is never negative. The pixel after the interruption pixel is classified afresh and may
start another run.

Limited-length Golomb code
--------------------------

Regular pixels and run interruption pixels share one code for a non-negative value M with parameter k and
limit L:

.. code-block:: text

   golomb(M, k, L):
     if (M >> k) < L - qbpp - 1:
       emit (M >> k) zero bits
       emit 1
       emit M in k bits
     else:
       emit (L - qbpp - 1) zero bits
       emit 1
       emit M - 1 in qbpp bits

An escape is exactly L bits long. At B = 16, NEAR 0 and L = LIMIT = 64 it is 47 zeros, a one and 16 bits.

Coding a stripe-line
--------------------

.. code-block:: text

   encode_line(I[0..SW-1], above[0..SW-1]):
     apply a pending context reset (see Context resets)
     x = 0
     while x < SW:
       (Ra, Rb, Rc, Rd) = neighbours(x)
       classify the context (gradients, quantization)
       if Q1 == Q2 == Q3 == 0:
         run scan from x, giving R
         if x + R == SW:
           advance RUNindex for R without emitting
           x = SW
         else:
           emit the run length code of R
           x = x + R
           code the run interruption pixel at x
           x = x + 1
       else:
         code the regular pixel at x
         x = x + 1
     if the number of bits emitted > SW * B:
       the line is sent raw (see Raw lines)

Raw lines
---------

A stripe-line whose coded length would be greater than SW x B bits is sent raw. A coded length of exactly
SW x B is sent coded. The encoder codes the whole line first, updating its state as it goes, and then decides.
The raw payload is the encoder's reconstructed pixels Rx of the line, x = 0 to SW - 1, each emitted in B bits.
At NEAR 0 they are the source pixels. The raw flag is set in the header and the payload length is SW x B.

The decoder copies the raw payload into its reconstructed line and does not touch its contexts. The line is the
row above of the next line of the band on both ends.

Context resets
--------------

A context reset sets the whole coding state of a lane, except the row above, to its initial values:

========================  ============================================
Field                     Initial value
========================  ============================================
A of every context        INITIAL_A
B and C                   0
N                         1
A of RItype 0 and 1       INITIAL_A
N and Nn of RItype 0, 1   1 and 0
RUNindex                  0
========================  ============================================

INITIAL_A is computed from the RANGE of the line that begins after the reset, that is with that line's NEAR.

A reset happens at two points:

* before the first line of every band, on both ends,
* at the end of every raw line, on both ends. The encoder has updated its contexts while it sized the raw line
  and the decoder has not, so both discard them. Since INITIAL_A depends on the NEAR of the next line, a
  reset at the end of a raw line takes effect, in the terms of this specification, when the next line begins.

The header flag CTXRST is set on a line that begins with a reset, which is every band's first line and every
line after a raw line. A line after a raw line uses the raw line as its row above.

Decoding
--------

The decoder holds the same state as the encoder and runs the same classification, prediction and context update
from the same reconstructed values, so it always selects the same mode, context and k. It reads the payload bit
by bit from position 0, and knows the payload length LENGTH from the header.

.. code-block:: text

   decode_line(payload, LENGTH, RAW, above[0..SW-1]):
     apply a pending context reset
     if RAW:
       read R[x] in B bits for x = 0 to SW - 1
       request a context reset for the next line
       return
     pos = 0
     x = 0
     while x < SW:
       (Ra, Rb, Rc, Rd) = neighbours(x)
       classify the context
       if Q1 == Q2 == Q3 == 0:
         RUNval = Ra
         if pos == LENGTH:
           R[x .. SW-1] = RUNval
           advance RUNindex for SW - x without reading
           x = SW
         else:
           R = 0
           loop:
             read a bit
             if it is 1:
               R = R + 2^J[RUNindex]
               if RUNindex < 31: RUNindex = RUNindex + 1
             else:
               R = R + (read J[RUNindex] bits)
               leave the loop
           R[x .. x+R-1] = RUNval
           x = x + R
           decode the run interruption pixel at x
           x = x + 1
       else:
         decode the regular pixel at x
         x = x + 1

Reading a Golomb code counts zero bits up to the first one. A count below L - qbpp - 1 is followed by the k low
bits of M. A count of exactly L - qbpp - 1 is an escape and is followed by M - 1 in qbpp bits.

A regular pixel is decoded by inverting the mapping and reconstructing:

.. code-block:: text

   if NEAR == 0 and k == 0 and 2 * B[Q] <= -N[Q]:
     Errval = (MErrval odd) ? (MErrval - 1) / 2 : -(MErrval / 2) - 1
   else:
     Errval = (MErrval odd) ? -((MErrval + 1) / 2) : MErrval / 2
   R[x] = reconstruct(Px, SIGN, Errval)
   update the context with Errval

A run interruption pixel is decoded with the k and limit of the encoder, then:

.. code-block:: text

   map = (EMErrval + RItype) & 1
   magnitude = (EMErrval + RItype + map) / 2
   if k == 0 and 2 * Nn[RItype] < N[RItype]:
     Errval = map ? magnitude : -magnitude
   else:
     Errval = map ? -magnitude : magnitude
   R[x] = reconstruct(Px, SIGN, Errval)
   update the interruption context with Errval and EMErrval, and step RUNindex back

The payload can only be exhausted at the start of a run, because every coded element that is not an
end-of-line run emits at least one bit. A conforming payload ends exactly after the last pixel of the line.
Any of the following means the payload was not made by a conforming encoder:

* the payload is exhausted inside a pixel's code or inside a run length code,
* a zero count exceeds L - qbpp - 1,
* a run length code reaches or passes x = SW,
* bits remain after the last pixel.

The reference model treats such a line like a lost line, so the lane decodes again from the next band start.
The CRC makes these cases unreachable on an intact link.

Differences from ITU-T T.87
---------------------------

==========================================  ==========================================================
Topic                                       Frogbit-LS
==========================================  ==========================================================
Image                                       Each stripe-line is a packet, each stripe an image of width SW
Rc at x = 0                                 Rb, not the first pixel of the line two above
Row above a band's first line               The constant P0, the line's own first source pixel
Run that reaches the end of the line        Not coded. RUNindex advances, the decoder detects it from
                                            the exhausted payload
Default thresholds                          The NEAR 0 defaults, not adjusted for NEAR
Gradient zero bin                           Tested first, so it is ``|D| <= NEAR`` for any thresholds
NEAR                                        Per stripe-line, contexts carried across NEAR changes
Context reset                               Every band start and after every raw line, INITIAL_A from the
                                            NEAR of the line after the reset
Raw lines                                   Reconstructed pixels, B bits each, when the code exceeds SW x B
Markers                                     None, and no byte stuffing
==========================================  ==========================================================

Worked examples
---------------

The two examples below code one stripe-line of SW = 8 at B = 8 with default thresholds T1 = 3, T2 = 7 and
T3 = 21. Both start from a context reset. Errval is shown after quantization and modulo reduction.

Lossless band start
~~~~~~~~~~~~~~~~~~~

The line is the first of a band, NEAR = 0, so RANGE = 256, qbpp = 8, LIMIT = 32 and INITIAL_A = 4. The source
pixels are 50, 50, 50, 50, 50, 50, 60, 63, so P0 = 50 and the row above is 50 throughout.

==  ====  ==============================================================  =========
x   Ix    Coding                                                          Bits
==  ====  ==============================================================  =========
0   50    Run start, RUNval = 50, the run covers x = 0 to 5, R = 6.       1111100
          Segments of 1, 1, 1, 1 and 2 pixels (RUNindex 0 to 5), then 0
          and R = 0 in J[5] = 1 bit.
6   60    Interruption: Ra = Rb = 50, RItype 1, Px = 50, Errval = 10,     0000111
          TEMP = 4 + 0, k = 2, map 0, EMErrval = 19, L = 30. 19 >> 2 = 4
          zeros, 1, then 11. RUNindex steps back to 4.
7   63    Regular: Ra = 60, Rb = Rc = Rd = 50, D3 = -10, Q = (0, 0, -3),  0101
          SIGN -1, bank 7, row 0. Px = 60, Errval = -(63 - 60) = -3,
          A = 4, N = 1, k = 2, MErrval = 5: 0, 1, then 01.
==  ====  ==============================================================  =========

The payload is the 18 bits ``111110000001110101``, and the line reconstructs exactly. In the packet it is the
bytes F8 1D 40 at bytes 0 to 2 of the first payload beat, which is the 128-bit value 32'h00401DF8 in its low
bits. After the line, RUNindex is 4, interruption context 1 holds A = 13, N = 2, Nn = 0, and context (bank 7,
row 0) holds A = 7, B = -1, C = -1, N = 2.

Near-lossless line after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line follows a raw line, so its contexts start reset with NEAR = 2: RANGE = 52, qbpp = 6, LIMIT = 32 and
INITIAL_A = 2. The row above is 100, 102, 104, 106, 108, 110, 112, 114 and the source pixels are 101, 104, 103,
109, 108, 120, 113, 90.

==  ====  ==========================================================  ============  ===
x   Ix    Coding                                                      Bits          Rx
==  ====  ==========================================================  ============  ===
0   101   Run start (D1 = 2 is within NEAR), RUNval = 100, R = 1.     10            100
          One segment (RUNindex 0 to 1), then 0.
1   104   Interruption: Ra = 100, Rb = 102, RItype 1, Px = 100,       11            105
          Errval = (4 + 2) / 5 = 1, TEMP = 2, k = 1, EMErrval = 1.
          RUNindex steps back to 0.
2   103   Regular: Q = (0, 0, -2), SIGN -1, bank 6, row 0. Px = 105,  10            105
          Errval = (2 + 2) / 5 = 0, k = 1, MErrval = 0.
3   109   Run start, RUNval = 105, R = 0: the bit 0. Interruption:    0 11          110
          Ra = 105, Rb = 106, RItype 1, Errval = 1, TEMP = 2 + 1,
          k = 1, EMErrval = 1.
4   108   Regular, same context as x = 2 (A = 2, N = 2): Px = 110,    1             110
          Errval = 0, k = 0, MErrval = 0.
5   120   Run start, RUNval = 110, R = 0: the bit 0. Interruption:    0 001         120
          Ra = Rb = 110, RItype 1, Errval = (10 + 2) / 5 = 2,
          TEMP = 2 + 1, N = 3, k = 0, 2 Nn < N so map = 1,
          EMErrval = 4 - 1 - 1 = 2.
6   113   Regular: D3 = -10, Q = (0, 0, -3), SIGN -1, bank 7, row 0.  010           115
          Px = 120, Errval = (7 + 2) / 5 = 1, k = 1, MErrval = 2.
          Rx = 120 - 5 = 115.
7   90    Regular: Rd = Rb at the edge, Q = (0, 0, -2), bank 6, row   00000000001   90
          0, A = 2, B = 0, C = 0, N = 3, Px = 115,
          Errval = (25 + 2) / 5 = 5, k = 0, MErrval = 10: ten zeros
          and a one.
==  ====  ==========================================================  ============  ===

The payload is the 28 bits ``1011100111000101000000000001``, the bytes B9 C5 00 10. Every Rx is within 2 of
its Ix. At x = 2 the error of -2 quantizes to 0, so the decoder reconstructs 105 for a source value of 103.
After the line RUNindex is 0.

Three-component color
---------------------

In a color frame a lane codes each stripe-line as three component-lines, component 0, then 1, then 2, and the
code of each component-line is the payload of one packet. Every rule of the sections above holds for each
component-line, with the B, NEAR and thresholds of its stripe-line, except for the coding state and, with the
transform, the prediction. The three component-lines of a stripe-line have the same NEAR.

Coding state
~~~~~~~~~~~~

=============  =====================================================================================
State          Contents
=============  =====================================================================================
Regular        One store of A, B, C and N for the three components, as for grayscale
Interruption   One pair of run-interruption contexts for the three components
RUNindex       One for each component, RUNindex(k)
Row above      One for each component, above_k, the previous line of that component in the band
=============  =====================================================================================

A band's component-lines are coded in the order (y, 0), (y, 1), (y, 2), (y + 1, 0), and the contexts pass from
each component-line to the next in that order, so component 1 of line y begins with the contexts that
component 0 of line y left. A run length code and a run interruption sample of component k use and update
RUNindex(k) only.

On a band's first line the row above of component k is the constant c(k), the first source sample (x = 0) of
that component-line, which its header carries as P0. On every other line it is the reconstructed previous line
of the same component and stripe, whether or not that was sent raw.

A raw component-line carries the reconstructed samples of its component, B bits each, and the decoder copies
them into that component's line without touching the contexts.

A context reset sets the whole state except the rows above to the initial values of `Context resets`_, which
includes RUNindex of all three components. INITIAL_A is computed with the NEAR of the component-line that begins
after the reset. A reset happens at two points:

* before every component-line whose BAND flag is set, which is each of the three component-lines of a band's
  first line,
* at the end of every raw component-line, taking effect when the next component-line in coding order begins.
  After component 2 that is component 0 of the next line, whose NEAR can differ.

CTXRST is set on every component-line that begins with a reset.

Without the transform
~~~~~~~~~~~~~~~~~~~~~

With MODE 1 every component-line is coded exactly as a grayscale stripe-line, with its own row above and its own
RUNindex, and with the contexts shared as described above.

With the transform
~~~~~~~~~~~~~~~~~~

With MODE 2 component 0 is coded as in MODE 1. Components 1 and 2 are coded on differences with component 0's
reconstruction. For component k of line y, R_k[x] is the reconstructed current line and above_k[x] its row
above, and g(x) = R_0[x] is component 0's reconstruction of the same line, which the lane has finished before
component k begins. Differences are formed only at positions inside the stripe, and the stripe-edge rules are
then applied to the differences:

.. code-block:: text

   b'(x) = above_k[x] - above_0[x]          x = 0 to SW - 1
   a'(x) = R_k[x] - g(x)                    x = 0 to SW - 1

   neighbours'(x):
     Rb' = b'(x)
     Rd' = (x == SW - 1) ? Rb' : b'(x + 1)
     if x == 0:  Ra' = Rb';  Rc' = Rb'
     else:       Ra' = a'(x - 1);  Rc' = b'(x - 1)

On a band's first line above_k is c(k) and above_0 is c(0) at every x, so Rb' = Rc' = Rd' = c(k) - c(0), and a
band reads no row of an earlier band in any component. Since g(0) = c(0), the first sample of a band's line
starts a run with RUNval' = c(k) - c(0) and is reconstructed exactly, as in grayscale. At x = 0, Rc' is Rb' as
in grayscale, not the previous line's Rb'(0) that the first fix of finding DR14 in *Frogbit-LS design review*
gave, so a lane keeps no register of the previous line. The differences are B + 1 bits signed and the gradients
B + 2 bits signed.

The gradients D1 = Rd' - Rb', D2 = Rb' - Rc' and D3 = Rc' - Ra' are quantized, sign-merged and numbered exactly
as in `Context determination`_, with the frame's thresholds and the line's NEAR. When Q1 = Q2 = Q3 = 0 the
sample starts run mode, otherwise it is a regular sample.

A regular sample is predicted on the differences and the prediction is then returned to the sample's own values.
The bias correction has no clamp of its own, and only the final prediction is clamped:

.. code-block:: text

   if Rc' >= max(Ra', Rb'):      P' = min(Ra', Rb')
   else if Rc' <= min(Ra', Rb'): P' = max(Ra', Rb')
   else:                         P' = Ra' + Rb' - Rc'

   P' = P' + SIGN * C[Q]
   Px = clamp(P' + g(x), 0, MAXVAL)

From there the sample is coded exactly as a grayscale regular pixel of B bits with prediction Px, from
Errval = SIGN * (Ix - Px) on: near-lossless quantization, reconstruction, modulo reduction, Golomb parameter,
mapping, code and context update.

A run starts with RUNval' = Ra' and continues over every sample whose run reconstruction lies within NEAR of
its source:

.. code-block:: text

   RUNval' = Ra'
   R = 0
   while x + R < SW and |I[x + R] - clamp(RUNval' + g(x + R), 0, MAXVAL)| <= NEAR:
     R_k[x + R] = clamp(RUNval' + g(x + R), 0, MAXVAL)
     R = R + 1

The run length code and the end-of-line run are those of `Run mode`_, with RUNindex(k). A run that reaches the
stripe edge is not coded, and the decoder fills it with the same clamped values.

The run interruption sample takes Ra' = RUNval' and Rb' = b'(x) at its own position x. When the run had R > 0
samples this Ra' is RUNval' even if the last of them was clamped, in the same way that grayscale takes Ra as
RUNval:

.. code-block:: text

   Ra'    = RUNval'
   Rb'    = b'(x)
   RItype = (|Ra' - Rb'| <= NEAR) ? 1 : 0
   Px     = clamp((RItype ? Ra' : Rb') + g(x), 0, MAXVAL)
   SIGN   = (RItype == 0 and Ra' > Rb') ? -1 : +1
   Errval = SIGN * (Ix - Px)

From there the sample is coded exactly as a grayscale run interruption pixel: quantization, reconstruction,
modulo reduction, TEMP, k, map, EMErrval, the code with L = LIMIT - J[RUNindex(k)] - 1, the update of the
interruption context of RItype and the step back of RUNindex(k). With RItype = 1 the run test has failed at x
for the same Px, so the quantized Errval is never zero, as in grayscale.

The decoder forms the same differences from its own reconstruction, which equals the encoder's, and runs the same
classification, prediction and context update. Where the grayscale decoder writes RUNval into a run, the
decoder of component 1 or 2 writes clamp(RUNval' + g(x), 0, MAXVAL) at each position x of the run, up to the
stripe edge when the payload is exhausted at the start of the run.

Every Rx is reconstructed in the sample's own values, so ``|Rx - Ix| <= NEAR`` holds for every sample of every
component, and at NEAR 0 every component is exact. At NEAR 0 and with no clamp active the transform is the
reversible (G, R - G, B - G) of an RGB source with green in component 0.

Color example
~~~~~~~~~~~~~

The example codes component 1 of a band's first line under the transform, with SW = 8, B = 8, NEAR = 0 and the
default thresholds T1 = 3, T2 = 7 and T3 = 21, so RANGE = 256, qbpp = 8, LIMIT = 32 and INITIAL_A = 4. BAND is
set, so the contexts are reset before the component-line and RUNindex(1) is 0. Component 0 of the line is 10,
10, 10, 10, 210, 200, 250, 250, and at NEAR 0 that is also g. Component 1 is 60, 60, 60, 60, 255, 240, 255, 245,
so c(1) = 60, c(0) = 10 and Rb' = Rc' = Rd' = 50 at every x.

==  ====  ===  ==============================================================  =========  ===
x   Ix    g    Coding                                                          Bits       Rx
==  ====  ===  ==============================================================  =========  ===
0   60    10   Run start, Ra' = Rb' = 50, RUNval' = 50. x = 0 to 3             111101     60
               reconstruct as 60. At x = 4, 50 + 210 = 260 is clamped to
               255, which equals Ix, so the run goes on. At x = 5 it gives
               250, not 240, so R = 5. Segments of 1, 1, 1 and 1 sample
               (RUNindex(1) 0 to 4), then 0 and R = 1 in J[4] = 1 bit.
5   240   200  Interruption: Ra' = RUNval' = 50, Rb' = 50, RItype 1,           0000110    240
               Px = 250, Errval = -10, TEMP = 4, k = 2, map 1,
               EMErrval = 18, L = 30. 4 zeros, 1, then 10. RUNindex(1)
               steps back to 3.
6   255   250  Regular: Ra' = 240 - 200 = 40, Rc' = Rd' = 50, D3 = 10,         100        255
               Q = (0, 0, 3), SIGN +1, bank 7, row 0. P' = min(40, 50) =
               40, Px = clamp(290) = 255, Errval = 0, k = 2, MErrval = 0.
7   245   250  Regular: Ra' = 5, Rd' = Rb' at the edge, D3 = 45,               0000111    245
               Q = (0, 0, 4), bank 8, row 0. P' = 5, Px = 255,
               Errval = -10, k = 2, MErrval = 19.
==  ====  ===  ==============================================================  =========  ===

The payload is the 23 bits ``11110100001101000000111``, the bytes F4 34 0E. The clamped run sample at x = 4 has
a'(4) = 255 - 210 = 45, but the interruption sample at x = 5 uses RUNval' = 50. After the line RUNindex(1) is 3,
interruption context 1 holds A = 13, N = 2, Nn = 1, context (bank 7, row 0) holds A = 4, B = 0, C = 0, N = 2 and
context (bank 8, row 0) holds A = 14, B = -1, C = -1, N = 2.
