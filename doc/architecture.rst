Frogbit-LS design
=================

Frogbit-LS is built as LANES independent encoder lanes and LANES independent decoder lanes between shared
memory and stream units. Every unit runs on ``clk_i`` and on the synchronized reset. This document describes
the units and the interfaces between them. A build with COLOR 1 codes frames of three components as well as
grayscale frames, with the additions described in `Three-component color`_. What is seen at the block's ports
is specified in *Frogbit-LS interface specification*, and the coding in *Frogbit-LS bitstream specification*.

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
is working on. The decoder has four copies. fb_rxparse gives every decoder frame start the next of four tags
and fb_csr copies the decoder fields into the copy of that tag. Each packet carries its tag to its lane, a
lane keeps the tag of the packet that started its frame, and every line that the lane writes back carries it. Effective gradient thresholds are
computed into the copy when it is applied. The encoder copy also holds FRAME_FMT.MODE and the bases of source
planes 1 and 2, and the decoder copy the bases of destination planes 1 and 2. The decoder takes the mode of
each frame from its packets.

Encoder lane
------------

Read DMA and line buffer
~~~~~~~~~~~~~~~~~~~~~~~~

fb_rdma credits ``lines_ready_i`` pulses, applies the frame-start rules and, for each credited line, allocates
one source slot in every lane's line buffer before it issues a read. Each source slot holds the stripe's
container bytes as up to 31 beats of 256 bits with a landed bit per beat, so a beat lands in one cycle without
a central unpacker and ``axi_rready_o`` never falls. Bursts of up to 16 beats go round-robin across the lanes.

``lines_ready_i`` and ``frame_start_i`` are registered before the line sequence (fb_rdma_seq) sees them, so a
pulse is acted on one cycle after it arrives. fb_rdma_seq keeps its credits in three counters: the pulses of
the frame being fetched, the whole frames credited ahead of it (two bits, so at most three), and the pulses of
the last of these, the frame whose pulses are arriving. A frame start is judged against the captured HEIGHT
while the arriving frame is the one being fetched, and against FRAME_SIZE.HEIGHT, which fb_csr passes on
beside the copies, while it is not begun. A frame start in the two setup cycles before HEIGHT is captured is
credited at once and judged at the capture. When the frame being fetched has issued its last line, the next
credited frame begins. It starts from the arriving pulse count when it is the arriving frame, and with every
line taken as ready otherwise or after a sync error. The sequence runs while ENC_EN is set and numbers frames
from 0 after ``enc_start``, which fb_csr pulses only for an enable while STATUS.ENC_BUSY is low, and which is
also what clears V and NEAR in fb_rate. Every lane's first beat address for the next line is computed
while the current one is read, and each lane forms its own burst length from its own address and beats left.
A line start then only loads these registers, and the round-robin pick only selects among them. Bursts enter
a two-entry address queue in front of ``axi_ar*``, so the issue decision waits for room in the queue and never
for ``axi_arready_i``. When no earlier line is waiting and a source slot is free, ``axi_arvalid_o`` rises for a
credited line at most 3 cycles after the edge that takes its pulse, and for a frame's first line at most 8.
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

fb_txmux takes one packet from each lane in turn, from lane 0 to LANES-1, and passes each at one beat a
cycle. For grayscale frames this sends line n of every lane, then line n+1. Every lane codes every line, and
each lane's next packet uses its other half, so a slow lane only delays the stream and the mux cannot
deadlock.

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
forwarding or the store's bypass, as a slot registered with it. The store chooses among the write of the
next cycle, a later write to the row in view, the array and the initial entry by select registers set one-hot
a cycle ahead, so its view is a single AND-OR of registers. For the rows of the reconstruction the
registered escape test puts the escape's value into every slot of k beforehand, so the banks' pick of them
depends on k alone. An escape's value field is cut from the registered window, incremented and registered,
and the escape is decoded one cycle later, so an escape takes two cycles.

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
line. The even and odd words of a slot sit in two RAM banks, so fb_wdma reads 16 pixels a cycle. Outside the
transform the lane reads both words of a pair of its row above and keeps the odd one in a register, so it takes
the read port for every other word.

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
frame, and fb_wdma counts it as finished with the frame, as if that line's write had returned. Every lane also
reports the tag of each frame it starts. fb_wdma keeps one lane mask a tag and notes which lanes have joined
each frame. A lane that starts a frame is finished with every older frame that it never joined, so lanes can
be any number of frames apart. A frame start clears the mask of its tag and ends the frame that held the tag
before, if that frame has not ended. The write master counts, for each tag, the frames' last lines between
their setup and their write response. A frame start of the tag marks every such line of the tag as belonging
to an older frame, and because write responses return in order, that many of the tag's last-line responses
end no frame, however late they come.

A frame start that retakes a tag rewrites that tag's copy, so it must not come while a line of the older frame
can still read it. fb_rxparse holds the frame start's packet at its last beat while any lane reports the tag
as held: by the packet at the head of its receive buffer, by the lane's frame while it takes a packet, or by
the decoded line that its line buffer offers first, which is the oldest. Lines that the write master has taken
read their copy in the next cycle, and fb_wdma_setup takes no line in the cycle of the frame start. Owed runs
are not waited for. The frame start drops the runs of its tag, and a lane still in the older frame leaves it.

fb_wdma collects finished stripe-lines from the lanes, packs them into the destination container and writes
them with byte strobes, up to 8 bursts outstanding. A line's slot is freed when its last data beat has left.
Its packer takes 16 pixels a cycle, one 32-byte beat in the 16-bit container. It reads the next line's words
from the cycle after the last read of a line, while the last words of the line before are packed. The last word
of a line can leave two beats, which the beat buffer takes in the same cycle, since it is built of two queues
that take beats in turn. Decoded lines take 39% of its cycles at 4K60 and an outage of half a frame on every lane
is written within a third of a frame. *Frogbit-LS interface specification*, section "Write-back order", gives
the figures.

Three-component color
---------------------

A build with COLOR 1 also codes frames of three components. The encoder takes the mode from FRAME_FMT.MODE at
each frame start, and the decoder takes it from the header of each packet. A lane codes a color stripe-line as
three component-lines in turn, component 0, then 1, then 2, and each unit handles a component-line as it
handles a grayscale stripe-line, with the additions below. The coding of both color modes is defined in
*Frogbit-LS bitstream specification*, section "Three-component color".

Source fetch
~~~~~~~~~~~~

fb_rdma_seq serves one ``lines_ready_i`` credit as three component-lines. It starts component 0 of line y in
every lane, then component 1, then component 2, and counts the line after component 2, so that only component 2
of a frame's last line is marked last. fb_rdma_burst keeps a line address for each plane. The three are loaded
from SRC_BASE_*, SRC_BASE1_* and SRC_BASE2_* at the frame start, and each is stepped by the stride after a
component-line of its plane. The first beat addresses of the next component-line are formed from its plane's
address while the current one is read, as in grayscale. Each allocation to a lane carries the component index
(``rdma_alloc_comp``) beside the frame and line number. The two source slots of a lane hold component-lines, so
the source storage keeps its grayscale size. Component 2 of a line is fetched once every lane has finished
component 0 and freed its slot.

Encoder line buffer
~~~~~~~~~~~~~~~~~~~

The encoder line buffer keeps two reconstructed rows of each component. Component 0 has one memory for each of
its two rows, and components 1 and 2 have one memory of two rows each. Under the transform a line of component
1 or 2 needs three words for each word it codes: the row above of that component, component 0's current row and
component 0's row above. They lie in three different memories and are read in the same cycle. The two words of
component 0 travel with the source and row-above words through the output queue, whose entries are four words
wide in a build with COLOR 1. For component 0, for MODE 1 and for grayscale they are zero.

Shared contexts and RUNindex
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three components share the lane's fb_ctxmem, the regular contexts and the two run-interruption contexts
alike. fb_ctx_seq starts a component-line under the grayscale conditions. Components 1 and 2 take the NEAR and
the band flag of component 0 of their stripe-line, and no request is made to fb_rate for them. A band's first
line therefore clears the store before each of its three component-lines, and all three packets carry CTXRST.

As for grayscale lines, the next component-line may start, claim its packet half and read from the line buffer
while fb_pack still decides whether the previous one is raw. Only its line symbol and its first context read
wait for the decision. A raw result clears the store, with the NEAR of the new component-line, before that
read. No sample of the next component-line is therefore coded with contexts that the decoder has reset.

Each component has its own RUNindex. The store holds that of the component being coded, and fb_ctx keeps the
other two in registers. One cycle after a component-line of another component starts, the store's value is
saved for its previous owner and the new component's value is written into the store, several cycles before the
first pixel is issued. A clear of the store also clears the saved values.

The transform in the encoder loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Under the transform components 1 and 2 are coded on differences with g, the reconstruction of component 0. Ra
stays a sample value inside the loop, and each term that the difference Ra' = Ra - g(x - 1) would add is folded
into the operands ahead of it, so the loop compares and adds Ra as it does in grayscale.

fb_ctx_walk forms the differences as a word enters the window. The row above becomes b' = above_k - above_0,
one bit wider than a sample and signed, and its residue modulo 2 x NEAR + 1 is formed beside it. Component 0's
current word and the differences of the source with it are kept in the window as well. On a band's first line
the row above is the single value c(k) - c(0), formed as the component-line's first source sample less
component 0's first reconstructed sample, which equals c(0). For the pixel issued, the walker then forms
Rb' + g(x - 1), Rc' + g(x - 1), Rb' + g(x) and g(x) - g(x - 1) with their residues. At x = 0 the value taken
for g(x - 1) is component 0's sample above (its constant on a band's first line). Ra is then the sample above
of the component itself, and Ra' comes out equal to Rb', as the stripe-edge rule requires. These operands are
two bits wider than a sample, and the gradient quantizers take differences one bit wider than in a grayscale
build.

fb_ctx_loop compares Ra with the shifted operands. An operand below zero or above the sample range decides its
compare from its top bits, which are known before Ra. The prediction is formed directly in sample values as
P' + g(x), the bias is added, and the result is clamped once, to 0 and MAXVAL. Under the transform the sum
before the clamp can lie anywhere from -MAXVAL to 2 x MAXVAL, so the clamp is decided from the high bits of the
prediction and the low sum together. From there the error, its quantization, the reconstruction and the context
update are those of a grayscale pixel.

Runs under the transform
~~~~~~~~~~~~~~~~~~~~~~~~

The run value is Ra' of the run's first sample, and each run sample is clamp(RUNval' + g(x), 0, MAXVAL), which
differs from pixel to pixel. fb_run takes component 0's words and the source differences from the walker. A
pixel continues the run when its source lies within NEAR of its clamped run sample. The first step of a run
compares the loop's Ra with a word shifted ahead by g(x - 1), so that Ra stays the last operand, and the later
steps compare the run value with the word's differences. The interruption sample takes the clamped run sample
at its position as the prediction of RItype 1, and Rb' + g(x), clamped, as that of RItype 0, both picked from
values formed ahead. Because the run samples of one word differ, fb_ctx sends the run fill to the line buffer
and to the packer as a whole word, where a grayscale run repeats one value.

Packets, rate control and transmit order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every component-line is one packet, with a packet half, LENGTH, raw decision and CRC. The raw decision is the
grayscale test against SW x B, made for each component-line separately. The line symbol carries the component
and the mode, and fb_pack_header writes VERSION 2, COMP and MODE into header beat 0 of a color packet. A
grayscale packet keeps VERSION 1 with those bits zero. P0 of each component-line of a band's first line is the
first source sample of that component-line.

fb_rate is the grayscale controller. It is asked for a NEAR only at component 0, and it updates V at the end of
every packet, so that a stripe-line adds three payloads and drains three budgets.

fb_txmux is also unchanged. Each lane emits its packets in coding order and the mux takes one packet from each
lane in turn, so a color line leaves as component 0 of lanes 0 to LANES-1, then component 1, then component 2.
The frame-end flag is carried by component 2 of the last line, and ENC_FRAME follows the frame's last packet.

Receive parser
~~~~~~~~~~~~~~

In a build with COLOR 1, fb_rxparse accepts VERSION 1 and VERSION 2 headers. A VERSION 2 header passes only
with COMP at most 2 and MODE 1 or 2, and the grayscale checks apply to it as well. COMP and MODE are appended
to the packet descriptor. A VERSION 1 packet is given COMP 0 and MODE 0 whatever its reserved bits hold. The
decoder frame start that applies the destination copy also follows a change of mode, and it compares LINE and
COMP together with the last component-line committed to the lane, where grayscale compares LINE alone. In a
build with COLOR 0 a VERSION 2 header fails the version check and counts in HDR_ERRORS.

Decoding a component-line
~~~~~~~~~~~~~~~~~~~~~~~~~

fb_dlane_seq tracks a lane's position in coding order, 3 x LINE + COMP for a color frame and LINE for a
grayscale frame, and applies the grayscale frame and loss rules to it. A packet whose position comes before the
expected one, or whose mode differs from that of the lane's frame, starts a new frame. A packet further on
counts every component-line between as lost. Only component 0 with BAND set is a band start at which decoding
resumes after a loss. The sequencer records for each component whether the frame has a row of it, so that a
concealed component-line is written as zeros only when its component has none.

fb_dlane keeps the RUNindex of each component in a register. At the start of a coded color component-line the
component's value is written into the store, and each later write of the store's index is copied to the
component's register. A component-line that begins with a reset, or is raw, leaves the store alone, so the
store is written only by component-lines that are decoded. fb_dlane_line keeps c(0) from the header of
component 0 for components 1 and 2 of the same band-start line.

Under the transform fb_dlane_above turns the row above into differences with component 0's row above as words
are placed, and keeps a second set of slots for component 0's current row. It gives the loop Rb', Rc' and Rd'
together with g(x) and g(x - 1), and at x = 0 it takes component 0's sample above for g(x - 1), as the encoder
does. fb_dlane_loop moves the neighbours by g(x - 1) and the prediction by g(x) - g(x - 1) ahead of the loop.
In fb_dlane_rec the Ra case of the median gains g(x) - g(x - 1) as a third operand, as the plane case already
has one, so Ra enters each sum as it does in grayscale. fb_dlane_ctl fills a run with words of distinct
samples, each clamp(Ra' + g(x), 0, MAXVAL) from component 0's word at that position. A run that reaches the end
of the line is therefore filled only as component 0's words arrive, where grayscale fills it without waiting
for words.

Decoder line buffer and concealment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a build with COLOR 1 a decoder slot is named by its component and an index, and each component has four
slots, twelve in all. A component-line is written to a free slot of its component. The slots sit in four groups
of an even and an odd word bank: component 0's slots of even index, component 0's slots of odd index, component
1's and component 2's. Under the transform a new row of component 0 takes a slot whose index parity differs
from that of its row above, so that a line of component 1 or 2 reads its own row above and both rows of
component 0 from three groups in the same cycle. A slot stays busy while it is the row above of any component,
and component 0's previous row is also held until component 2 of the line has been decoded.

fb_dlane_owe keeps two runs of owed component-lines, as it keeps two runs of lines in grayscale. Each run holds
a copy slot and a zero flag for every component, and the owed component-line at its head is written from the
copy of the same component. A packet that would start a third run waits until the oldest run has been written.

Write master
~~~~~~~~~~~~

The decoded line descriptor carries the component and a color flag. fb_wdma_setup takes the base of the
component's plane (DST_BASE_*, DST_BASE1_* or DST_BASE2_*) from the destination copy of the line's tag. Only component 2 of a frame's last line finishes the lane's frame, so DEC_FRAME follows the last write
of the frame.

Builds without color
~~~~~~~~~~~~~~~~~~~~

A build with COLOR 0 is the grayscale design. fb_csr has no plane base registers and takes MODE 1 and 2 as an
invalid configuration, fb_rdma keeps one line address, and fb_rxparse rejects VERSION 2 headers. The encoder
line buffer keeps two rows and the decoder line buffer four slots, the output queue carries two words, fb_ctx
keeps no RUNindex registers, and the datapaths of both loops, the run units and the gradient quantizers keep
their grayscale widths.

Internal interfaces
-------------------

Every handshake is valid and ready: a transfer happens on a clock edge with both high, and valid, once high,
stays high with stable data until ready. Bound checkers in ``dv/checkers`` assert these rules on every
interface below.

===================  ==========================  =============================================================
Interface            Between                     Contents
===================  ==========================  =============================================================
Line                 fb_linebuf, fb_ctx or       A line to start with its frame, line number and component, a
                     fb_dlane                    stream of 8-pixel source and row-above words, with component
                                                 0's current and above words beside them in a build with
                                                 COLOR 1, masked writes of reconstructed pixels, and line done
Symbol               fb_ctx, fb_genc             One symbol a cycle in pixel order: line start, regular pixel
                                                 (error, A, B, N), run segments, run end, interruption pixel,
                                                 run end merged with its interruption pixel, end of line. The
                                                 line start carries the component and the mode. Layout in
                                                 ``fb_sym.vh``
Pixel                fb_ctx, fb_pack             Up to 8 reconstructed pixels a cycle for the raw payload
Half                 fb_pack, fb_ctx             A free packet half, its claim at line start, and the line's
                                                 raw decision
NEAR                 fb_ctx, fb_rate             Request with the line's frame parity, answered within a few
                                                 cycles
Token                fb_genc, fb_pack            Up to 64 right-aligned bits and their length
Packet               fb_pack, fb_txmux           One beat stream per lane with ``tlast``
Receive              fb_rxparse, fb_dlane        The head packet's parsed header with its component and mode,
                                                 a one-cycle payload read port and release
Write-back           fb_linebuf, fb_wdma         A finished or concealed line's descriptor with its component,
                                                 its take, a 16-pixel read port and slot release
===================  ==========================  =============================================================

Memories
--------

=====================  =====================================  ==========================================
Store                  Size a lane                            Built from
=====================  =====================================  ==========================================
Source slots           2 slots of up to 31 x 256 bits         SRAM macros, two half-beat banks
Reconstructed slots    2 x 60 x 128 bits, decoder 4           SRAM macros, decoder in two word banks
                       With COLOR 1: 6, decoder 12            Encoder in four memories, decoder in four
                                                              groups of two word banks
Context store          9 banks x 41 rows x 44 bits            Flops, one bank a q3 value
Packet store           2 halves x 128 x 128 bits              SRAM macros
Receive store          2 halves x 64 x 128 bits               SRAM macros
=====================  =====================================  ==========================================

The output buffer and the raw fallback are sized by the reasoning of *Final Technical Report for Low-Cost
Packet Radio Decoders*, Appendix I, section 1.1.2 (General Coding Objectives): a variable-rate engine that feeds a fixed buffer is bounded by falling back
to raw symbols for a known window. Here the window is one stripe-line, so a packet half holds the worst raw
line and the double buffer lets the mux wait for a slow lane without stopping the others.
