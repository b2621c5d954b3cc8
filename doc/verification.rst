Frogbit-LS verification
=======================

Reference model
---------------

The reference model is a C99 program in ``dv/model``, written from *Frogbit-LS bitstream specification* and
*Frogbit-LS interface specification* without reference to the RTL. The library ``fbref.c`` codes and decodes
stripe-lines, builds whole frames into packets exactly as they leave the transmit port, and decodes a packet
sequence with losses into frames and counters. The program ``fbref`` wraps the library for files, and
``fbref_dpi.c`` exposes it to a SystemVerilog testbench through DPI-C, with the matching imports in
``fbref_dpi.svh``. ``make -C dv/model`` builds ``build/model/fbref`` with ``-O2``, and
``make -C dv/model test`` runs the self-tests, whose last line is ``N passed, N failed``.

Commands
~~~~~~~~

==========================================================  ======================================================
Command                                                     Effect
==========================================================  ======================================================
``fbref encode --cfg CFG --in FRAMES --out PACKETS``        Codes every frame of FRAMES into packets in transmit
                                                            order
``--recon FILE``                                            Also writes the encoder's reconstructed frames
``--ctxdump FILE``                                          Also writes the encoder's context stores at every band
                                                            end
``--near-from PACKETS``                                     Takes the NEAR of every stripe-line from the headers
                                                            of a packet file, for runs with rate control enabled
``--near-map FILE``                                         Takes the NEAR of every stripe-line from a text file of
                                                            frames x HEIGHT x LANES numbers in line order
``--counters FILE``                                         Also writes ``frames``, ``packets`` and ``raw_lines``
``fbref decode --in PACKETS --out FRAMES``                  Decodes a packet file, with losses and errors, into
                                                            frames
``--counters FILE``, ``--lines FILE``, ``--ctxdump FILE``   Also writes the counters, the state of every
                                                            stripe-line and the decoder's context stores
``--lanes N``, ``--max-bits N``                             The build's LANES and MAX_BITS for the header checks
``fbref line --bits B --near N --pixels P,P,...``           Codes one stripe-line and prints every pixel's coding
                                                            step and the payload bits (``--above`` gives the row
                                                            above, by default the band-start constant)
``fbref selftest [-v]``                                     Runs the self-tests
==========================================================  ======================================================

Without ``--near-from`` or ``--near-map``, locked stripes are coded at NEAR 0 and the others at the NEAR ceiling,
which is the device's behaviour with rate control disabled.

Files
~~~~~

The configuration file has one ``key value`` pair a line (``key = value`` also works, ``#`` starts a comment):

=================  ========  =========================================================
Key                Default   Meaning
=================  ========  =========================================================
width, height      none      Frame size in pixels
bits               8         Bits per pixel B
lanes              8         LANES
t1, t2, t3         0         Threshold registers, 0 selects the default
restart_lines      16        RESTART_LINES, 0 for one band a frame
near_ceiling       0         NEAR.CEILING
lock_mask          0         NEAR.LOCK, bit s locks stripe s
frame_number       0         Frame number of the first frame, incremented per frame
=================  ========  =========================================================

A frame file is either a binary PGM (P5, one frame, 8-bit or big-endian 16-bit samples) or raw 16-bit
little-endian pixels in raster order, holding one or more frames back to back. Decoded and reconstructed frames
are written raw in the same way.

A packet file holds one 128-bit beat a line as 33 hexadecimal digits: the first digit is ``tlast`` (0 or 1) and
the other 32 are ``tdata[127:0]``, most significant first. ``$readmemh`` therefore loads it into an array of
``logic [128:0]``. On reading, blank lines, underscores and ``//`` comments are ignored, and the file must end on
a beat with ``tlast``.

The decoder's counters file has one ``name value`` pair a line: ``frames``, ``lines_decoded``, ``lines_written``
(decoded and concealed, as DEC_LINES counts them), ``crc_errors``, ``header_errors``, ``lost_lines``,
``concealed_lines``, ``raw_lines``, ``decode_errors`` (always 0 for packets made by a conforming encoder) and
``near_max_seen``. The lines file has one line per stripe-line of every decoded frame: frame number, line,
stripe, NEAR (-1 if not decoded) and status (0 decoded, 1 concealed, -1 never written because the stream ended).

Context store dumps
~~~~~~~~~~~~~~~~~~~

A dump is written for every stripe at the end of every band, after the band's last line, with the encoder's lines
prefixed ``enc`` and the decoder's ``dec``. Every line gives frame number, stripe and the band's last line, then:

=============================================  ==================================================
Line                                           Contents
=============================================  ==================================================
``ctx F S Y bank row valid A B C N``           One of the 364 used addresses, bank 0 to 8 and row
                                               0 to 40
``ri F S Y type valid A N Nn``                 Run-interruption context 0 or 1
``runindex F S Y value``                       RUNindex
=============================================  ==================================================

A context is valid when it has been updated since the last reset. An invalid context is printed with zero
fields, since its contents are the initial values that a read after the reset returns. After a raw last line
every context shows invalid and RUNindex 0, because the reset at the end of the raw line has taken effect. The
encoder and decoder dumps of the same band are identical line for line once the prefix is removed, and the
testbench compares the device's stores with them in the same terms: equal valid bits, and equal fields where
valid. The decoder writes a band's dump only when it decoded the whole band.

DPI-C
~~~~~

``fbref_dpi_config`` takes the configuration fields as arguments and clears the frame. ``fbref_dpi_set_pixel``
or ``fbref_dpi_load_frame`` fills it, ``fbref_dpi_set_near`` optionally fixes the NEAR of stripe-lines, and
``fbref_dpi_encode_frame`` codes it and returns the packet count. ``fbref_dpi_next_beat`` then returns the beats in
transmit order as four 32-bit words (word 0 is ``tdata[31:0]``) and ``tlast``, and ``fbref_dpi_recon_pixel``
returns the encoder's reconstruction. On the decoder side ``fbref_dpi_rx_beat`` collects received beats,
``fbref_dpi_rx_decode`` decodes them, and ``fbref_dpi_dec_pixel``, ``fbref_dpi_dec_line_status`` and
``fbref_dpi_counter`` return the result.

Self-tests
~~~~~~~~~~

==============================================  ============================================================
Test                                            Check
==============================================  ============================================================
Constants                                       RANGE, qbpp, LIMIT, INITIAL_A and default thresholds at
                                                chosen B and NEAR, context row numbering
CRC-32                                          "123456789" gives 32'hCBF43926
Golomb codes                                    Bit strings worked out by hand, the escape boundary and the
                                                64-bit escape at B = 16
Run mode                                        A flat line codes in zero bits and leaves RUNindex 6, a run
                                                interrupted at the stripe edge, the two worked examples of
                                                the bitstream specification with their bits, reconstruction
                                                and final contexts
Header                                          Field positions byte by byte, pack and unpack
Round trips                                     Every B from 8 to 16 with every NEAR from 0 to 15 on five
                                                kinds of random frame, with lock masks, and NEAR changing
                                                every line at B = 8, 12 and 16: decoded frames equal the
                                                encoder's reconstruction, every pixel is within its line's
                                                NEAR (exact at NEAR 0), and the encoder and decoder context
                                                dumps are identical
Corners reached                                 The round trips must reach escapes, the decoder's modulo wrap,
                                                halving of both context kinds, both interruption types,
                                                end-of-line runs, empty payloads and raw lines
Checkerboard                                    A half-scale checkerboard sends every line raw and decodes
                                                exactly
Losses                                          A lost packet, a corrupted packet, a frame cut short, an
                                                encoder restart, header errors, with concealed pixels and
                                                counters checked against values worked out from the loss rules
Packet files                                    Write and read back
==============================================  ============================================================

A checkerboard of 0 and MAXVAL does not force raw lines: modulo reduction turns its errors of plus or minus
MAXVAL into errors of one, and its lines code in well under half their raw size. Tests that need raw lines use
a checkerboard of 0 and 2^(B-1), or noise.
