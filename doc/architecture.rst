Frogbit-LS design
=================

Frogbit-LS is built as LANES independent encoder lanes and LANES independent decoder lanes between shared
memory and stream units. Every unit runs on ``clk_i`` and on the synchronized reset. This document describes
the units and the interfaces between them. What is seen at the block's ports is specified in *Frogbit-LS
interface specification*, and the coding in *Frogbit-LS bitstream specification*.

Hierarchy
---------

=============  =============================================================================================
Module         Contents
=============  =============================================================================================
fb_top         Reset synchronizer, fb_csr, fb_rdma, LANES x fb_enc_lane, fb_rate, fb_txmux, fb_rxparse,
               LANES x fb_dec_lane, fb_wdma
fb_enc_lane    fb_linebuf (encoder mode), fb_ctx with fb_ctx_seq, fb_ctx_walk, fb_ctx_loop, fb_run and
               fb_ctxmem, fb_genc, fb_pack with fb_pack_coded, fb_pack_raw, fb_pack_header, fb_pack_read and
               fb_crc32
fb_dec_lane    fb_dlane with its line sequencer fb_dlane_seq, its line control fb_dlane_ctl, its loop
               sub-modules and fb_ctxmem, fb_dlane_owe, fb_linebuf (decoder mode)
=============  =============================================================================================

Shared leaves keep the encoder and the decoder bit-exact. Both lanes instantiate the same gradient quantizer
(fb_gradq, fb_gradq_bound, fb_gradq_sel), RANGE and LIMIT table (fb_range), run-length table (fb_jtab), context update (fb_ctxupd, fb_riupd), error multiplication and reconstruction (fb_nearmul,
fb_nearrec) and context store (fb_ctxmem). The encoder adds the residue-based quantizer (fb_nearq, fb_resid_table, fb_resid_weigh, fb_resid_reduce,
fb_resid_sum),
modulo reduction (fb_modred), bias thresholds (fb_ctxthr, fb_ctxbias), k selection (fb_ksel) and error mapping
(fb_errmap). The decoder adds the error unmapping (fb_errunmap). The median predictor is not a shared leaf.
Each loop forms the prediction of every case of the median before Ra selects one (fb_ctx_recon in the
encoder, fb_dlane_rec in the decoder), and the top-level tests hold both bit-exact with the reference model.

Memories sit behind ``fb_ram_1r1w``, which keeps arrays of 4,096 bits or fewer in flops and builds larger ones
from IHP SG13G2 two-port SRAM macros. A macro write is delayed by one register, so a read of the address
being written returns the old data on both kinds, and a macro read is always a pipeline stage of its own.
``fb_fifo`` and ``fb_rst_sync`` are the FIFO and reset synchronizer wrappers.

Configuration
-------------

fb_csr holds the APB registers. At an encoder frame start fb_rdma pulses ``rdma_frame_start_o`` with the
frame parity, and fb_csr copies the encoder fields into applied copy 0 or 1. The copies are flat buses laid
out by ``fb_cfg.vh``, and every line carries its frame number, so each unit selects the copy of the line it
is working on. The decoder copies work the same way, started by fb_rxparse. Effective gradient thresholds are
computed into the copy when it is applied.

Encoder lane
------------

Read DMA and line buffer
~~~~~~~~~~~~~~~~~~~~~~~~

fb_rdma credits ``lines_ready_i`` pulses, applies the frame-start rules and, for each credited line, allocates
one source slot in every lane's line buffer before it issues a read. Each source slot holds the stripe's
container bytes as up to 31 beats of 256 bits with a landed bit per beat, so a beat lands in one cycle without
a central unpacker and ``axi_rready_o`` never falls. Bursts of up to 16 beats go round-robin across the lanes.

``lines_ready_i`` and ``frame_start_i`` are registered before the line sequence (fb_rdma_seq) sees them, so a
pulse is acted on one cycle after it arrives. Every lane's first beat address for the next line is computed
while the current one is read, and each lane forms its own burst length from its own address and beats left.
A line start then only loads these registers, and the round-robin pick only selects among them. Bursts enter
a two-entry address queue in front of ``axi_ar*``, so the issue decision waits for room in the queue and never
for ``axi_arready_i``. A credited line reaches the read address port within 3 cycles of its pulse. A frame's
first line waits in addition for the frame geometry, which takes 5 cycles to capture.
The line buffer unpacks its own words with a fixed byte shift and streams them to the loop unit as 8-pixel
words, together with the matching words of the reconstructed row above.

Loop unit
~~~~~~~~~

fb_ctx joins the units of the lane and holds its symbol and pixel output registers, which stall the lane
together. fb_ctx_seq sequences the lane. It starts a line when the line buffer has one, the packer has a free
packet half and fb_rate has answered with the line's NEAR, and emits the line symbol. fb_ctx_walk holds the
window of two 8-pixel words, forms the gradients of the next pixel and decides which pixel is issued. A word
from the line buffer waits one cycle in a stage in front of the window. The residues modulo 2 x NEAR + 1 of
its 8 source pixels and its 8 pixels above are formed on the way, the sums of the bit weights as the word
enters the stage and their reduction as it leaves. The window carries them beside the pixels, so the pixel
issued and the run's interruption pixel only pick registered residues. These units, the residues of the
row's C in fb_ctx_loop and the residue of MAXVAL read the bit weights and the multiples of 2 x NEAR + 1 from
registers of their own group, loaded with the line constants, so they do not decode NEAR themselves.

fb_ctx_loop codes one regular pixel a cycle in four stages: the row read, the loop stage, the update stage and
the write. The gradients q1 and q2 depend only on the row above, so the row of 9 candidate contexts for the
next pixel is read from fb_ctxmem ahead of time, and the residue of every candidate's C is formed as the row
arrives. In the loop stage Ra is compared against bounds that were computed from Rc ahead of the loop. The
compares give q3 as a one-hot level, and with the sign of (q1, q2) a one-hot bank. The context used is one
of 13 candidates: the 9 banks of the row, the write in flight, and the three values that C can take after the
update of the previous pixel (C - 1, C and C + 1). When the previous pixel used the same context, its update
stage picks one of the three by two compares of its error against thresholds formed from the old B and N, so
the forwarding path is a compare and not an add. Everything that does not depend on Ra is formed for every
candidate and both signs ahead of the select: the bias, its residue, and the offset of the reconstruction
from Ix modulo 2 x NEAR + 1 for the case of the predictor. Ra then only selects. The clamp of the prediction
is decided on its low byte, because the bias moves it by at most 128, and Ix less the offset is added on its
five low bits, because the offset is at most 15. fb_ctx_recon holds this arithmetic and fb_ctx_fwd the update
stage, whose full update reaches the next pixel's register and, through the store's forwarding, the rows
read later, including the halving step. Ra is kept in three copies that load together, one for the q3
compares, one for the reconstruction and one for the run unit. The first pixel of a line takes Ra from the
row above, loaded as it enters the loop stage, because lines never overlap in the loop.

The line constants (NEAR, the modulus, MAXVAL and its residue, the range and its scaled forms, the inverse of
2 x NEAR + 1 and T1 to T3) are registered by fb_ctx_seq at the line start or within the next three cycles,
the residue of MAXVAL last, because its sum of bit weights takes a cycle of its own. Every group
of readers then loads its own copy of them in the next cycle: the word residues and the gradient quantizers
of fb_ctx_walk, the bounds and residues of fb_ctx_loop's first stage, its loop stage, its update stage, and
the scan and the interruption pixel of fb_run. The copies are marked ``keep``, so synthesis does not merge
them, and no single register drives the residue units of the whole lane. The copies of MAXVAL in
fb_ctx_loop and fb_run hold only its bits from 8 upward and tie its low byte to ones, because the depth is at
least 8 bits. A copy follows its source one cycle later. The first pixel of a line is issued five cycles after the line start at the earliest, when every
copy read at the issue has settled, and it reaches the loop stage two cycles after its issue, when the copies
of MAXVAL and its residue have settled too. The lane's checker asserts that every copy equals its source
where it is read. fb_ctx_walk keeps two further copies of its pixel pointer and of its ahead flag, one for the
selects of the source word and one for those of the row above, for the same reason.

fb_run takes over when the gradients quantize to zero. It compares up to 8 source pixels a cycle against the
run value, completes up to 8 run segments a cycle, and ends a run inside its first word without a rewind. A
run that reaches the end of the stripe-line only advances RUNindex. The interruption pixel is coded with the
two run-interruption contexts, which fb_ctxmem keeps beside the regular ones. The interruption pixel is
reconstructed in the cycle after the run stops. In that cycle fb_run_quot registers the products of Ix, Ra,
Rb and the size of the reconstruction's offset with the inverse of 2 x NEAR + 1, each in its own register,
and whether the error times 2 x NEAR + 1 must be raised or lowered by the scaled range. The symbol follows
at the earliest one cycle later. There the interruption type and the sign pick among the registered
products, and their sum is the quantized error, because the error before its reduction is Ix - Px less the
offset. The reduction modulo the range is applied to that sum by adding or taking away the range itself. At NEAR 0 a run
that stops at its first pixel is handled in the loop's own cycle, and its run end and interruption pixel
travel as one merged symbol, so a band-start line of a pixel checkerboard still codes one pixel a cycle.
The error of the merged symbol is reduced for both interruption types at once, and the type picks last.

Coder and packer
~~~~~~~~~~~~~~~~

fb_genc turns each symbol into a token of up to 64 bits, split into a k-selection stage and a coding stage.
fb_pack packs tokens most significant bit first into 128-bit words in the current half of its packet store,
and writes the reconstructed pixels into the raw region of the same half as the line is coded. When the coded
length passes SW x B the half is marked raw and the coded words are dropped, so a raw packet is ready at the end
of its line. fb_pack reports the raw decision to fb_ctx, which resets the contexts after a raw line, and the
line's size to fb_rate. fb_pack_read streams a ready half to fb_txmux and computes the CRC on the way.

fb_pack keeps the line descriptor, the line sequence, the halves and the store's write port. The coded words
and the raw decision are formed in fb_pack_coded, the raw words in fb_pack_raw, and the two header beats in
fb_pack_header. Both word paths hand over words in stream order, and fb_pack puts the first stream bit at bit
7 of byte 0 as it writes them. A coded word is written before a raw word in the same cycle, and the header
beats are written last, once both paths have drained.

Transmit mux
~~~~~~~~~~~~

fb_txmux takes the packets of line n from lanes 0 to LANES-1 in turn, then those of line n+1, and passes
each at one beat a cycle. Every lane codes every line, and each lane's next packet uses its other half, so a
slow lane only delays the stream and the mux cannot deadlock.

Decoder lane
------------

fb_rxparse parses each packet, writes it into a free half of the addressed lane's receive store and checks
the CRC on the way. A packet is committed to the lane at ``tlast`` when every check holds, and discarded
otherwise. ``rx_tready_o`` falls only after header beat 0 of a packet whose lane has both halves in use.

fb_dlane tracks the frame and line of its stripe and decodes each committed packet. Its loop has two
registers, the reconstruction Ra and the bit position. Every value that does not depend on Ra is formed before
Ra is known, and Ra only selects among them.

The bit fetch (fb_dlane_fetch) registers the code window together with its leading-zero count, the escape test
(zero count at least LIMIT - qbpp - 1), the 16 bits that follow its first one and the position of the code's
k-bit field. For the next code it cuts the window, the zero count, the escape test, the tail and the field
position for each of the 17 steps of k from that field position, so the k that Ra picks only selects among
them. A run symbol moves the window by one of two short steps, which come from the code's first bits and from
J of the run index. fb_dlane_fwd keeps that J registered beside the index. The other moves (the interruption
code and raw pixels) and the window at the held position are cut with their own counts. A payload beat read
from the receive store is registered before it is placed in a slot.

fb_dlane_code forms, from the registered zero count and tail, the code value of every k and of the escape. For
each it splits off the error's sign bit and forms the error times 2 x NEAR + 1, as sum and carry rows for the
reconstruction and as sums for the context update. Each of the 9 banks then picks a value by the k of its
context, which the k store reads out one-hot. The k of the last update reaches the pick, through the
forwarding or the store's bypass, as a slot registered with it. For the rows of the reconstruction the
registered escape test puts the escape's value into every slot of k beforehand, so the banks' pick of them
depends on k alone. An escape's value field is cut from the registered window and registered, and the escape
is decoded one cycle later, so an escape takes two cycles.

fb_dlane_rec forms the reconstruction of each q3 value for each case of the median (Rb, Ra and Ra + Rb - Rc).
The prediction of each case is clamped by the sign bits of two sums formed side by side, each a single sum of
its operands, because the read stage registers Rb and Rb - Rc also with MAXVAL + 1 subtracted. The error rows
enter the sums of the modulo wrap and clamp before the prediction does. The compares of Ra against Rb and Rc
and against the q3 bounds, which were computed from Rc a stage earlier, then only select. For each bank the
loop also forms the next bit position and the context update (k, bias flags and sum). The context updated by
the previous pixel replaces the stored one through the forwarding of fb_dlane_fwd. Its hit is registered a
cycle ahead, and its C comes from C - 1, C and C + 1, registered with the update and picked by the registered
bias flags.

The line constants (NEAR, MAXVAL, the range and scaled range, qbpp, LIMIT and T1 to T3) are registered by
fb_dlane_line when the packet is checked. Every group of their readers in the loop sub-modules keeps its own copy,
loaded each cycle from those registers and held apart through synthesis, so no constant drives the loop from
afar. The copies lag by one cycle, which the line start covers, because the loop starts a cycle after it.
MAXVAL's low 8 bits are ones at every depth, so only its bits from 8 upward are copied and the low bits are
tied to one, which synthesis folds into the sums.

The line state machine, the Ra register and the writes to the line buffer sit in fb_dlane_ctl, which also
selects the bits each state takes from the window. A raw packet is copied at 8 pixels a cycle. The
reconstructed words go to the decoder line buffer, which hands each finished line to fb_wdma and keeps it as
the row above of the next line.

The decoder line buffer has four reconstructed slots. At any time one slot is the row above, one is being
written, and the others are free, queued for write-back or held as a concealment copy. A line starts when a
slot is free. A line found malformed at its end is dropped with its slot, so the row above stays the last good
line. The even and odd words of a slot sit in two RAM banks, so fb_wdma reads 16 pixels a cycle while the lane
reads one word of the row above.

Loss handling
~~~~~~~~~~~~~

fb_dlane_seq, the line sequencer of fb_dlane, takes each committed packet, tracks the lane's frame and expected
line, counts lost lines and hands a line to decode to the pixel datapath. It reports every run of lines to
conceal to fb_dlane_owe: lines skipped by a
packet, a packet dropped while the lane waits for a band start, a malformed line, and the rest of the frame
when the decoder is stopped with the link quiet. A run that follows the newest one with no decoded line
between them lengthens it. Otherwise a new run takes the row-above slot as its copy, which stays held until
the run's last line has been read, or no slot when no line of the frame was decoded, so the run is written as
zeros. fb_dlane_owe keeps two runs. The sequencer holds a packet that would start a third until the oldest run
has been written, which is the only case in which concealment can stall reception. A packet of a new frame
drops every run at once. fb_dlane_owe forms its next runs both for a take by fb_wdma and for none, each with
the new run already added, and the take selects between them last, because it arrives late through fb_wdma's
round-robin pick. The cancel of the frame's last line is formed the same way.

The line buffer offers fb_wdma its decoded lines first, then the next line of the oldest run, with the
concealed bit set in the descriptor. fb_wdma takes decoded lines before concealed lines across lanes, one line
at a time per lane, and tells the line buffer which one it took. On the read port of the two banks, fb_wdma
goes before the lane's row-above reads on a decoded line, so decoding waits at most one own write-back. On a
concealed line, which has no deadline, it goes first only while the lane's word buffer holds two words, so
the lane never runs dry and the concealed line is rarely held up. A zero line reads nothing.

A lane that starts a new frame before it has written the old frame's last line reports that it left the
frame, and fb_wdma counts it as finished with the frame, as if that line's write had returned. fb_wdma keeps
one lane mask a frame parity, because lanes can be up to a frame apart.

fb_wdma collects finished stripe-lines from the lanes, packs them into the destination container and writes
them with byte strobes, up to 8 bursts outstanding. A line's slot is freed when its last data beat has left.
Its packer takes 16 pixels a cycle, one 32-byte beat in the 16-bit container, so decoded lines take 39% of its
cycles at 4K60 and an outage of half a frame on every lane is written within the next frame. *Frogbit-LS
interface specification*, section "Write-back order", gives the figures.

Internal interfaces
-------------------

Every handshake is valid and ready: a transfer happens on a clock edge with both high, and valid, once high,
stays high with stable data until ready. Bound checkers in ``dv/checkers`` assert these rules on every
interface below.

===================  ==========================  =============================================================
Interface            Between                     Contents
===================  ==========================  =============================================================
Line                 fb_linebuf, fb_ctx or       A line to start with its frame and line number, a stream of
                     fb_dlane                    8-pixel source and row-above words, masked writes of
                                                 reconstructed pixels, and line done
Symbol               fb_ctx, fb_genc             One symbol a cycle in pixel order: line start, regular pixel
                                                 (error, A, B, N), run segments, run end, interruption pixel,
                                                 run end merged with its interruption pixel, end of line.
                                                 Layout in ``fb_sym.vh``
Pixel                fb_ctx, fb_pack             Up to 8 reconstructed pixels a cycle for the raw payload
Half                 fb_pack, fb_ctx             A free packet half, its claim at line start, and the line's
                                                 raw decision
NEAR                 fb_ctx, fb_rate             Request with the line's frame parity, answered within a few
                                                 cycles
Token                fb_genc, fb_pack            Up to 64 right-aligned bits and their length
Packet               fb_pack, fb_txmux           One beat stream per lane with ``tlast``
Receive              fb_rxparse, fb_dlane        The head packet's parsed header, a one-cycle payload read port
                                                 and release
Write-back           fb_linebuf, fb_wdma         A finished or concealed line's descriptor, its take, a
                                                 16-pixel read port and slot release
===================  ==========================  =============================================================

Memories
--------

=====================  =====================================  ==========================================
Store                  Size a lane                            Built from
=====================  =====================================  ==========================================
Source slots           2 slots of up to 31 x 256 bits         SRAM macros, two half-beat banks
Reconstructed slots    2 x 60 x 128 bits, decoder 4           SRAM macros, decoder in two word banks
Context store          9 banks x 41 rows x 44 bits            Flops, one bank a q3 value
Packet store           2 halves x 128 x 128 bits              SRAM macros
Receive store          2 halves x 64 x 128 bits               SRAM macros
=====================  =====================================  ==========================================

The output buffer and the raw fallback are sized by the reasoning of *Final Technical Report for Low-Cost
Packet Radio Decoders*, Appendix I, section 1.1.2 (General Coding Objectives): a variable-rate engine that feeds a fixed buffer is bounded by falling back
to raw symbols for a known window. Here the window is one stripe-line, so a packet half holds the worst raw
line and the double buffer lets the mux wait for a slow lane without stopping the others.
